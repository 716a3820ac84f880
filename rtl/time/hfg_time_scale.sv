// Time base scaling multiplier
module hfg_time_scale
  import hfg_pkg::*;
  import hfg_time_pkg::*;
(
    input  logic                                clk,
    input  logic                                rst_n,
    input  incr_t                               regs_time_incr,
    input  logic                                regs_time_incr_write,
    input  freq_t                               regs_time_freq,
    input  logic                                regs_time_freq_write,
    input  byte_time_t  [        NUM_PORTS-1:0] regs_time_byte_time,
    input  logic        [        NUM_PORTS-1:0] regs_time_byte_time_write,
    input  logic                                convert_scale_valid,
    input  logic signed [CONVERT_SECONDS_W-1:0] convert_scale_seconds,
    output logic                                scale_convert_valid,
    output logic        [          LT_NS_W-1:0] scale_convert_offset,
    output fine_incr_t                          scale_count_incr,
    output byte_time_t  [        NUM_PORTS-1:0] time_byte_time,
    output logic                                scale_busy
);

  // Jobs
  localparam int unsigned JOB_INCR = 0;
  localparam int unsigned JOB_CONVERT = 1;
  localparam int unsigned JOB_BYTE_TIME = 2;
  localparam int unsigned NUM_JOBS = NUM_PORTS + JOB_BYTE_TIME;
  localparam int unsigned JOB_W = $clog2(NUM_JOBS);
  localparam int unsigned RESOLVE_W = $clog2(SCALE_CHUNKS);

  typedef logic [SCALE_PRODUCT_W-1:0] product_t;
  typedef logic [JOB_W-1:0] job_t;

  // Carry-save pair of a partial sum
  typedef struct packed {
    product_t sum;
    product_t carry;
  } pair_t;

  // The increment and the byte times are the operand times (2^40 + F), so the product carries
  // the operand shifted up as its base, and the rounding constant cuts it at the result's LSB
  localparam product_t ROUND_INCR = product_t'(1) << (FRAC_W - 1);
  localparam product_t ROUND_BYTE_TIME = (product_t'(1) << SCALE_BASE_SHIFT) - 1'b1;
  localparam logic [SCALE_A_W-1:0] SECOND_NS = SCALE_A_W'(NS_PER_SECOND);

  // Result fields of the product
  localparam int unsigned INCR_LSB = FRAC_W;
  localparam int unsigned INCR_TOP = INCR_LSB + FINE_INCR_W;
  localparam int unsigned BYTE_TIME_LSB = SCALE_BASE_SHIFT;
  localparam int unsigned BYTE_TIME_TOP = BYTE_TIME_LSB + BYTE_TIME_W;

  if (SCALE_DIGIT_W != 4) begin : gen_digit_check
    $error("hfg_time_scale compresses exactly four copies of the multiplicand a step");
  end

  if (SCALE_PRODUCT_W <= BYTE_TIME_TOP || SCALE_PRODUCT_W <= INCR_TOP) begin : gen_width_check
    $error("hfg_time_scale needs a product wider than its results");
  end

  typedef enum logic [1:0] {
    SCALE_IDLE,
    SCALE_MULTIPLY,
    SCALE_RESOLVE,
    SCALE_FINISH
  } scale_state_e;

  scale_state_e                            state_q;
  logic         [            NUM_JOBS-1:0] pending_q;
  logic         [            NUM_JOBS-1:0] pending_set;
  logic         [            NUM_JOBS-1:0] pending_clear;
  job_t                                    last_job_q;
  job_t                                    job_q;
  logic                                    grant_valid;
  job_t                                    grant_job;
  logic                                    issue;

  logic         [           SCALE_A_W-1:0] operand_a;
  logic         [              FREQ_W-1:0] operand_b;
  product_t                                operand_round;
  product_t                                operand_base;
  logic         [SCALE_MULTIPLICAND_W-1:0] multiplicand_q;
  logic         [              FREQ_W-1:0] multiplier_q;
  logic         [        SCALE_STEP_W-1:0] step_q;
  logic         [           RESOLVE_W-1:0] chunk_q;
  product_t                                sum_q;
  product_t                                carry_q;
  logic                                    resolve_carry_q;
  pair_t                                   step_pair;
  logic         [         SCALE_CHUNK_W:0] chunk_sum;

  fine_incr_t                              incr_result;
  byte_time_t                              byte_time_result;

  logic                                    convert_valid_q;
  logic         [             LT_NS_W-1:0] convert_offset_q;
  fine_incr_t                              count_incr_q;
  byte_time_t   [           NUM_PORTS-1:0] byte_time_q;

  // Three-to-two compression
  function automatic pair_t compress(product_t a, product_t b, product_t c);
    pair_t pair;
    pair.sum   = a ^ b ^ c;
    pair.carry = ((a & b) | (a & c) | (b & c)) << 1;
    return pair;
  endfunction

  // Collect pending jobs
  always_comb begin
    pending_set = '0;
    pending_set[JOB_INCR] = regs_time_incr_write | regs_time_freq_write;
    pending_set[JOB_CONVERT] = convert_scale_valid;
    for (int unsigned port = 0; port < NUM_PORTS; port++) begin
      pending_set[JOB_BYTE_TIME+port] = regs_time_freq_write | regs_time_byte_time_write[port];
    end
  end

  // Pick the first pending job after the last one, wrapping to the lowest
  always_comb begin
    logic [NUM_JOBS-1:0] after_last;
    logic [NUM_JOBS-1:0] candidates;
    for (int unsigned job = 0; job < NUM_JOBS; job++) begin
      after_last[job] = (job_t'(job) > last_job_q);
    end
    candidates  = (|(pending_q & after_last)) ? (pending_q & after_last) : pending_q;
    grant_valid = |pending_q;
    grant_job   = '0;
    for (int job = NUM_JOBS - 1; job >= 0; job--) begin
      if (candidates[job]) begin
        grant_job = job_t'(job);
      end
    end
  end

  assign issue = (state_q == SCALE_IDLE) && grant_valid;

  always_comb begin
    pending_clear = '0;
    if (issue) begin
      pending_clear = NUM_JOBS'(1) << grant_job;
    end
  end

  // Keep a write that arrives during its own job pending
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pending_q <= '0;
    end else if (|pending_set || issue) begin
      pending_q <= (pending_q & ~pending_clear) | pending_set;
    end
  end

  // Select operands of the granted job
  always_comb begin
    operand_a     = SECOND_NS;
    operand_b     = convert_scale_seconds;
    operand_round = '0;
    operand_base  = '0;
    if (grant_job == job_t'(JOB_INCR)) begin
      operand_a     = SCALE_A_W'(regs_time_incr);
      operand_b     = regs_time_freq;
      operand_round = ROUND_INCR;
      operand_base  = product_t'(regs_time_incr) << SCALE_BASE_SHIFT;
    end
    for (int unsigned port = 0; port < NUM_PORTS; port++) begin
      if (grant_job == job_t'(JOB_BYTE_TIME + port)) begin
        operand_a     = regs_time_byte_time[port];
        operand_b     = regs_time_freq;
        operand_round = ROUND_BYTE_TIME;
        operand_base  = product_t'(regs_time_byte_time[port]) << SCALE_BASE_SHIFT;
      end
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
      job_q           <= '0;
      last_job_q      <= '0;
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
            job_q          <= grant_job;
            multiplicand_q <= SCALE_MULTIPLICAND_W'(operand_a);
            multiplier_q   <= operand_b;
            step_q         <= '0;
            sum_q          <= operand_round;
            carry_q        <= operand_base;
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
          state_q    <= SCALE_IDLE;
          last_job_q <= job_q;
        end
        default: begin
          state_q <= SCALE_IDLE;
        end
      endcase
    end
  end

  // Cut the product and saturate
  always_comb begin
    if (|sum_q[SCALE_PRODUCT_W-1:INCR_TOP]) begin
      incr_result = '1;
    end else begin
      incr_result = sum_q[INCR_TOP-1:INCR_LSB];
    end
    if (|sum_q[SCALE_PRODUCT_W-1:BYTE_TIME_TOP]) begin
      byte_time_result = '1;
    end else begin
      byte_time_result = sum_q[BYTE_TIME_TOP-1:BYTE_TIME_LSB];
    end
  end

  // Write the results
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      count_incr_q <= DEFAULT_FINE_INCR;
      for (int unsigned port = 0; port < NUM_PORTS; port++) begin
        byte_time_q[port] <= DEFAULT_BYTE_TIME;
      end
    end else if (state_q == SCALE_FINISH) begin
      if (job_q == job_t'(JOB_INCR)) begin
        count_incr_q <= incr_result;
      end
      for (int unsigned port = 0; port < NUM_PORTS; port++) begin
        if (job_q == job_t'(JOB_BYTE_TIME + port)) begin
          byte_time_q[port] <= byte_time_result;
        end
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      convert_valid_q  <= 1'b0;
      convert_offset_q <= '0;
    end else begin
      convert_valid_q <= (state_q == SCALE_FINISH) && (job_q == job_t'(JOB_CONVERT));
      if ((state_q == SCALE_FINISH) && (job_q == job_t'(JOB_CONVERT))) begin
        convert_offset_q <= sum_q[LT_NS_W-1:0];
      end
    end
  end

  assign scale_convert_valid = convert_valid_q;
  assign scale_convert_offset = convert_offset_q;
  assign scale_count_incr = count_incr_q;
  assign time_byte_time = byte_time_q;
  assign scale_busy = (|pending_q) || (state_q != SCALE_IDLE);

endmodule
