// Conversion multiplier
module hfg_time_scale
  import hfg_pkg::*;
  import hfg_time_pkg::*;
(
    input  logic                                clk,
    input  logic                                rst_n,
    input  logic                                convert_scale_valid,
    input  logic signed [CONVERT_SECONDS_W-1:0] convert_scale_seconds,
    output logic                                scale_convert_valid,
    output logic        [          LT_NS_W-1:0] scale_convert_offset
);

  localparam int unsigned RESOLVE_W = $clog2(SCALE_CHUNKS);

  typedef logic [SCALE_PRODUCT_W-1:0] product_t;

  // Carry-save pair of a partial sum
  typedef struct packed {
    product_t sum;
    product_t carry;
  } pair_t;

  localparam logic [SCALE_A_W-1:0] SECOND_NS = SCALE_A_W'(NS_PER_SECOND);

  if (SCALE_DIGIT_W != 4) begin : gen_digit_check
    $error("hfg_time_scale compresses exactly four copies of the multiplicand a step");
  end

  if (SCALE_PRODUCT_W <= LT_NS_W || SCALE_STEPS * SCALE_DIGIT_W != CONVERT_SECONDS_W)
  begin : gen_width_check
    $error("hfg_time_scale needs a product wider than its result and whole digits of seconds");
  end

  typedef enum logic [1:0] {
    SCALE_IDLE,
    SCALE_MULTIPLY,
    SCALE_RESOLVE,
    SCALE_FINISH
  } scale_state_e;

  scale_state_e                            state_q;
  logic                                    pending_q;
  logic                                    issue;

  logic         [SCALE_MULTIPLICAND_W-1:0] multiplicand_q;
  logic         [   CONVERT_SECONDS_W-1:0] multiplier_q;
  logic         [        SCALE_STEP_W-1:0] step_q;
  logic         [           RESOLVE_W-1:0] chunk_q;
  product_t                                sum_q;
  product_t                                carry_q;
  logic                                    resolve_carry_q;
  pair_t                                   step_pair;
  logic         [         SCALE_CHUNK_W:0] chunk_sum;

  logic                                    convert_valid_q;
  logic         [             LT_NS_W-1:0] convert_offset_q;

  // Three-to-two compression
  function automatic pair_t compress(product_t a, product_t b, product_t c);
    pair_t pair;
    pair.sum   = a ^ b ^ c;
    pair.carry = ((a & b) | (a & c) | (b & c)) << 1;
    return pair;
  endfunction

  // Hold a request until the multiplier is idle
  assign issue = (state_q == SCALE_IDLE) && pending_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pending_q <= 1'b0;
    end else if (convert_scale_valid || issue) begin
      pending_q <= convert_scale_valid;
    end
  end

  // Add the copies of one multiplier digit to the carry-save pair. The top bit of the multiplier
  // weighs negative, so its copy is inverted and the one that completes the negation takes the
  // free LSB of the carry vector.
  always_comb begin
    logic     [SCALE_DIGIT_W-1:0] digit;
    logic                         negate;
    product_t [SCALE_DIGIT_W-1:0] copies;
    pair_t                        first;
    pair_t                        second;
    pair_t                        third;
    digit  = multiplier_q[SCALE_DIGIT_W-1:0];
    negate = (step_q == SCALE_STEP_W'(SCALE_STEPS - 1)) && digit[SCALE_DIGIT_W-1];
    for (int unsigned bit_index = 0; bit_index < SCALE_DIGIT_W; bit_index++) begin
      copies[bit_index] = digit[bit_index] ? (product_t'(multiplicand_q) << bit_index) : '0;
    end
    if (negate) begin
      copies[SCALE_DIGIT_W-1] = ~copies[SCALE_DIGIT_W-1];
    end
    first              = compress(sum_q, carry_q, copies[0]);
    second             = compress(copies[1], copies[2], copies[3]);
    third              = compress(first.sum, first.carry, second.sum);
    step_pair          = compress(third.sum, third.carry, second.carry);
    step_pair.carry[0] = negate;
  end

  // Resolve the lowest chunk of the pair, which the rotation then moves to the top
  assign chunk_sum = {1'b0, sum_q[SCALE_CHUNK_W-1:0]} + {1'b0, carry_q[SCALE_CHUNK_W-1:0]} +
      (SCALE_CHUNK_W + 1)'(resolve_carry_q);

  // Multiply one digit a cycle, then resolve one chunk a cycle
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q         <= SCALE_IDLE;
      multiplicand_q  <= '0;
      multiplier_q    <= '0;
      step_q          <= '0;
      chunk_q         <= '0;
      sum_q           <= '0;
      carry_q         <= '0;
      resolve_carry_q <= 1'b0;
    end else begin
      case (state_q)
        SCALE_IDLE: begin
          if (issue) begin
            state_q        <= SCALE_MULTIPLY;
            multiplicand_q <= SCALE_MULTIPLICAND_W'(SECOND_NS);
            multiplier_q   <= convert_scale_seconds;
            step_q         <= '0;
            sum_q          <= '0;
            carry_q        <= '0;
          end
        end
        SCALE_MULTIPLY: begin
          multiplicand_q <= multiplicand_q << SCALE_DIGIT_W;
          multiplier_q   <= multiplier_q >> SCALE_DIGIT_W;
          sum_q          <= step_pair.sum;
          carry_q        <= step_pair.carry;
          step_q         <= step_q + 1'b1;
          if (step_q == SCALE_STEP_W'(SCALE_STEPS - 1)) begin
            state_q         <= SCALE_RESOLVE;
            chunk_q         <= '0;
            resolve_carry_q <= 1'b0;
          end
        end
        SCALE_RESOLVE: begin
          sum_q           <= {chunk_sum[SCALE_CHUNK_W-1:0], sum_q[SCALE_PRODUCT_W-1:SCALE_CHUNK_W]};
          carry_q         <= {SCALE_CHUNK_W'(0), carry_q[SCALE_PRODUCT_W-1:SCALE_CHUNK_W]};
          resolve_carry_q <= chunk_sum[SCALE_CHUNK_W];
          chunk_q         <= chunk_q + 1'b1;
          if (chunk_q == RESOLVE_W'(SCALE_CHUNKS - 1)) begin
            state_q <= SCALE_FINISH;
          end
        end
        SCALE_FINISH: begin
          state_q <= SCALE_IDLE;
        end
        default: begin
          state_q <= SCALE_IDLE;
        end
      endcase
    end
  end

  // Return the offset
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      convert_valid_q  <= 1'b0;
      convert_offset_q <= '0;
    end else begin
      convert_valid_q <= (state_q == SCALE_FINISH);
      if (state_q == SCALE_FINISH) begin
        convert_offset_q <= sum_q[LT_NS_W-1:0];
      end
    end
  end

  assign scale_convert_valid  = convert_valid_q;
  assign scale_convert_offset = convert_offset_q;

endmodule
