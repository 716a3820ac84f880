// Scaled product pipeline
module hfg_time_product
  import hfg_pkg::*;
  import hfg_time_pkg::*;
#(
    parameter int unsigned                OPERAND_W    = BYTE_TIME_W,
    parameter int unsigned                RESULT_LSB   = BYTE_TIME_FRAC_W,
    parameter int unsigned                RESULT_W     = BYTE_TIME_W,
    parameter bit                         ROUND_UP     = 1'b1,
    parameter bit                         ADD_HEADROOM = 1'b1,
    parameter logic        [RESULT_W-1:0] RESET_RESULT = '0
) (
    input  logic                  clk,
    input  logic                  rst_n,
    input  logic  [OPERAND_W-1:0] time_product_operand,
    input  freq_t                 time_product_freq,
    output logic  [ RESULT_W-1:0] product_time_result
);

  localparam int unsigned PRODUCT_W = OPERAND_W + SCALE_BASE_SHIFT + 2;
  localparam int unsigned DIGIT_W = PRODUCT_DIGIT_W;
  localparam int unsigned OPERAND_DIGITS = (OPERAND_W + DIGIT_W - 1) / DIGIT_W;
  localparam int unsigned FREQ_DIGITS = FREQ_W / DIGIT_W;
  localparam int unsigned NUM_PARTIALS = OPERAND_DIGITS * FREQ_DIGITS;
  localparam int unsigned NUM_TERMS = 10;
  localparam int unsigned SPLIT = PRODUCT_W / 2;
  localparam int unsigned LOW_RESULT_W = SPLIT - RESULT_LSB;
  localparam int unsigned HIGH_W = PRODUCT_W - SPLIT;
  localparam int unsigned VALUE_W = PRODUCT_W - RESULT_LSB;

  typedef logic [PRODUCT_W-1:0] product_t;
  typedef logic [2*DIGIT_W-1:0] partial_t;

  // Carry-save pair of a partial sum
  typedef struct packed {
    product_t sum;
    product_t carry;
  } pair_t;

  // Round to nearest, a half up, or up to the next result LSB. The extra one completes the
  // negation of the bias term.
  localparam product_t ROUND = ROUND_UP ? (product_t'(1) << RESULT_LSB) - 1'b1 :
      product_t'(1) << (RESULT_LSB - 1);
  localparam product_t ROUND_TERM = ROUND + 1'b1;

  if (NUM_PARTIALS + 4 > NUM_TERMS) begin : gen_terms_check
    $error("hfg_time_product adds at most %0d terms", NUM_TERMS);
  end

  if (FREQ_W % DIGIT_W != 0 || VALUE_W <= RESULT_W || SPLIT <= RESULT_LSB) begin : gen_width_check
    $error("hfg_time_product needs whole frequency digits and a product wider than its result");
  end

  logic     [OPERAND_DIGITS*DIGIT_W-1:0]                  operand_wide;
  logic     [                FREQ_W-1:0]                  freq_offset;
  partial_t [        OPERAND_DIGITS-1:0][FREQ_DIGITS-1:0] partial_first_q;
  logic     [             OPERAND_W-1:0]                  operand_first_q;
  product_t [             NUM_TERMS-1:0]                  terms;
  pair_t                                                  pair;
  product_t                                               sum_second_q;
  product_t                                               carry_second_q;
  logic     [                   SPLIT:0]                  low_sum;
  logic     [          LOW_RESULT_W-1:0]                  low_third_q;
  logic                                                   low_carry_third_q;
  logic     [                HIGH_W-1:0]                  high_sum_third_q;
  logic     [                HIGH_W-1:0]                  high_carry_third_q;
  logic     [               VALUE_W-1:0]                  value_fourth_q;
  logic     [                       3:0]                  fill_q;
  logic     [              RESULT_W-1:0]                  result_q;

  // Three-to-two compression
  function automatic pair_t compress(product_t a, product_t b, product_t c);
    pair_t result;
    result.sum   = a ^ b ^ c;
    result.carry = ((a & b) | (a & c) | (b & c)) << 1;
    return result;
  endfunction

  // Multiply digit by digit. Flipping the sign bit adds 2^31 to the frequency word, which the
  // bias term takes off again, so every partial product is unsigned.
  assign operand_wide = (OPERAND_DIGITS * DIGIT_W)'(time_product_operand);
  assign freq_offset  = time_product_freq ^ {1'b1, (FREQ_W - 1)'(0)};

  always_ff @(posedge clk) begin
    operand_first_q <= time_product_operand;
    for (int unsigned a = 0; a < OPERAND_DIGITS; a++) begin
      for (int unsigned b = 0; b < FREQ_DIGITS; b++) begin
        partial_first_q[a][b] <= partial_t'(operand_wide[a*DIGIT_W+:DIGIT_W]) *
            partial_t'(freq_offset[b*DIGIT_W+:DIGIT_W]);
      end
    end
  end

  // Line up the terms
  always_comb begin
    terms = '0;
    for (int unsigned a = 0; a < OPERAND_DIGITS; a++) begin
      for (int unsigned b = 0; b < FREQ_DIGITS; b++) begin
        terms[a*FREQ_DIGITS+b] = product_t'(partial_first_q[a][b]) << ((a + b) * DIGIT_W);
      end
    end
    terms[NUM_PARTIALS]   = product_t'(operand_first_q) << SCALE_BASE_SHIFT;
    terms[NUM_PARTIALS+1] = ~(product_t'(operand_first_q) << (FREQ_W - 1));
    if (ADD_HEADROOM) begin
      terms[NUM_PARTIALS+2] = product_t'(operand_first_q) << SCALE_HEADROOM_SHIFT;
    end
    terms[NUM_PARTIALS+3] = ROUND_TERM;
  end

  // Compress the ten terms to a pair
  always_comb begin
    pair_t first;
    pair_t second;
    pair_t third;
    pair_t fourth;
    pair_t fifth;
    pair_t sixth;
    pair_t seventh;
    first   = compress(terms[0], terms[1], terms[2]);
    second  = compress(terms[3], terms[4], terms[5]);
    third   = compress(terms[6], terms[7], terms[8]);
    fourth  = compress(first.sum, first.carry, second.sum);
    fifth   = compress(second.carry, third.sum, third.carry);
    sixth   = compress(fourth.sum, fourth.carry, fifth.sum);
    seventh = compress(sixth.sum, sixth.carry, fifth.carry);
    pair    = compress(seventh.sum, seventh.carry, terms[9]);
  end

  always_ff @(posedge clk) begin
    sum_second_q   <= pair.sum;
    carry_second_q <= pair.carry;
  end

  // Resolve the low half with its carry, then the high half
  assign low_sum = {1'b0, sum_second_q[SPLIT-1:0]} + {1'b0, carry_second_q[SPLIT-1:0]};

  always_ff @(posedge clk) begin
    low_third_q <= low_sum[SPLIT-1:RESULT_LSB];
    low_carry_third_q <= low_sum[SPLIT];
    high_sum_third_q <= sum_second_q[PRODUCT_W-1:SPLIT];
    high_carry_third_q <= carry_second_q[PRODUCT_W-1:SPLIT];
    value_fourth_q <= {
      high_sum_third_q + high_carry_third_q + HIGH_W'(low_carry_third_q), low_third_q
    };
  end

  // Hold the reset result until the pipeline is full
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fill_q <= '0;
    end else begin
      fill_q <= {fill_q[2:0], 1'b1};
    end
  end

  // Saturate
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      result_q <= RESET_RESULT;
    end else if (fill_q[3]) begin
      if (|value_fourth_q[VALUE_W-1:RESULT_W]) begin
        result_q <= '1;
      end else begin
        result_q <= value_fourth_q[RESULT_W-1:0];
      end
    end
  end

  assign product_time_result = result_q;

endmodule
