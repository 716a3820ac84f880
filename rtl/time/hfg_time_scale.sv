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

  // Rounding constants added before the product is cut at 2^-32
  localparam logic [SCALE_ACC_W-1:0] ROUND_INCR = SCALE_ACC_W'(64'h8000_0000);
  localparam logic [SCALE_ACC_W-1:0] ROUND_BYTE_TIME = SCALE_ACC_W'((64'd1 << BYTE_TIME_W) - 1);
  localparam logic [SCALE_A_W-1:0] SECOND_NS = SCALE_A_W'(NS_PER_SECOND);

  // Saturation limits
  localparam logic [SCALE_ACC_W-1:0] INCR_MAX = SCALE_ACC_W'((64'd1 << FINE_INCR_W) - 1);
  localparam logic [SCALE_ACC_W-1:0] BYTE_TIME_MAX = SCALE_ACC_W'((64'd1 << BYTE_TIME_W) - 1);

  typedef enum logic [1:0] {
    SCALE_IDLE,
    SCALE_MULTIPLY,
    SCALE_FINISH
  } scale_state_e;

  typedef logic [JOB_W-1:0] job_t;

  scale_state_e                    state_q;
  logic         [    NUM_JOBS-1:0] pending_q;
  logic         [    NUM_JOBS-1:0] pending_set;
  logic         [    NUM_JOBS-1:0] pending_clear;
  job_t                            last_job_q;
  job_t                            job_q;
  logic                            grant_valid;
  job_t                            grant_job;
  logic                            issue;

  logic         [   SCALE_A_W-1:0] operand_a;
  logic         [      FREQ_W-1:0] operand_b;
  logic         [ SCALE_ACC_W-1:0] operand_round;
  logic         [   SCALE_A_W-1:0] multiplicand_q;
  logic         [      FREQ_W-1:0] multiplier_q;
  logic         [SCALE_STEP_W-1:0] step_q;
  logic signed  [ SCALE_ACC_W-1:0] accumulator_q;
  logic         [      FRAC_W-1:0] low_bits_q;
  logic signed  [ SCALE_ACC_W-1:0] partial_q;
  logic                            partial_valid_q;
  logic signed  [ SCALE_ACC_W-1:0] partial;
  logic signed  [ SCALE_ACC_W-1:0] accumulator_sum;

  logic signed  [ SCALE_ACC_W-1:0] incr_sum;
  logic signed  [ SCALE_ACC_W-1:0] byte_time_sum;
  fine_incr_t                      incr_result;
  byte_time_t                      byte_time_result;

  logic                            convert_valid_q;
  logic         [     LT_NS_W-1:0] convert_offset_q;
  fine_incr_t                      count_incr_q;
  byte_time_t   [   NUM_PORTS-1:0] byte_time_q;

  // Collect pending jobs
  always_comb begin
    pending_set = '0;
    pending_set[JOB_INCR] = regs_time_incr_write | regs_time_freq_write;
    pending_set[JOB_CONVERT] = convert_scale_valid;
    for (int unsigned port = 0; port < NUM_PORTS; port++) begin
      pending_set[JOB_BYTE_TIME+port] = regs_time_freq_write | regs_time_byte_time_write[port];
    end
  end

  // Pick the next pending job after the last one
  always_comb begin
    grant_valid = 1'b0;
    grant_job   = '0;
    for (int unsigned offset = NUM_JOBS; offset >= 1; offset--) begin
      logic [JOB_W:0] candidate;
      candidate = {1'b0, last_job_q} + (JOB_W + 1)'(offset);
      if (candidate >= (JOB_W + 1)'(NUM_JOBS)) begin
        candidate = candidate - (JOB_W + 1)'(NUM_JOBS);
      end
      if (pending_q[candidate[JOB_W-1:0]]) begin
        grant_valid = 1'b1;
        grant_job   = candidate[JOB_W-1:0];
      end
    end
  end

  assign issue = (state_q == SCALE_IDLE) && grant_valid;

  always_comb begin
    pending_clear = '0;
    if (issue) begin
      pending_clear[grant_job] = 1'b1;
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
    if (grant_job == job_t'(JOB_INCR)) begin
      operand_a     = SCALE_A_W'(regs_time_incr);
      operand_b     = regs_time_freq;
      operand_round = ROUND_INCR;
    end else if (grant_job >= job_t'(JOB_BYTE_TIME)) begin
      operand_a     = regs_time_byte_time[grant_job-job_t'(JOB_BYTE_TIME)];
      operand_b     = regs_time_freq;
      operand_round = ROUND_BYTE_TIME;
    end
  end

  // Form the partial product of one signed radix-16 digit
  always_comb begin
    logic        [SCALE_DIGIT_W-1:0] digit;
    logic                            top_digit;
    logic signed [  SCALE_ACC_W-1:0] multiplicand;
    digit        = multiplier_q[SCALE_DIGIT_W-1:0];
    top_digit    = (step_q == SCALE_STEP_W'(SCALE_STEPS - 1));
    multiplicand = SCALE_ACC_W'(multiplicand_q);
    partial      = '0;
    for (int unsigned bit_index = 0; bit_index < SCALE_DIGIT_W; bit_index++) begin
      if (digit[bit_index]) begin
        if (top_digit && bit_index == SCALE_DIGIT_W - 1) begin
          partial = partial - (multiplicand <<< bit_index);
        end else begin
          partial = partial + (multiplicand <<< bit_index);
        end
      end
    end
  end

  assign accumulator_sum = accumulator_q + partial_q;

  // Run the multiply one digit a cycle
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q         <= SCALE_IDLE;
      job_q           <= '0;
      last_job_q      <= '0;
      multiplicand_q  <= '0;
      multiplier_q    <= '0;
      step_q          <= '0;
      accumulator_q   <= '0;
      low_bits_q      <= '0;
      partial_q       <= '0;
      partial_valid_q <= 1'b0;
    end else begin
      case (state_q)
        SCALE_IDLE: begin
          if (issue) begin
            state_q         <= SCALE_MULTIPLY;
            job_q           <= grant_job;
            multiplicand_q  <= operand_a;
            multiplier_q    <= operand_b;
            step_q          <= '0;
            accumulator_q   <= operand_round;
            low_bits_q      <= '0;
            partial_valid_q <= 1'b0;
          end
        end
        SCALE_MULTIPLY: begin
          step_q          <= step_q + 1'b1;
          partial_valid_q <= (step_q < SCALE_STEP_W'(SCALE_STEPS));
          if (step_q < SCALE_STEP_W'(SCALE_STEPS)) begin
            partial_q    <= partial;
            multiplier_q <= $signed(multiplier_q) >>> SCALE_DIGIT_W;
          end
          if (partial_valid_q) begin
            accumulator_q <= accumulator_sum >>> SCALE_DIGIT_W;
            low_bits_q <= {accumulator_sum[SCALE_DIGIT_W-1:0], low_bits_q[FRAC_W-1:SCALE_DIGIT_W]};
          end
          if (step_q == SCALE_STEP_W'(SCALE_STEPS)) begin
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

  // Add the rounded trim to the base and saturate
  assign incr_sum = ($signed(SCALE_ACC_W'(multiplicand_q)) <<< HIDDEN_W) + accumulator_q;
  assign byte_time_sum = $signed(SCALE_ACC_W'(multiplicand_q)) + (accumulator_q >>> HIDDEN_W);

  always_comb begin
    if (incr_sum > $signed(INCR_MAX)) begin
      incr_result = '1;
    end else begin
      incr_result = incr_sum[FINE_INCR_W-1:0];
    end
    if (byte_time_sum > $signed(BYTE_TIME_MAX)) begin
      byte_time_result = '1;
    end else begin
      byte_time_result = byte_time_sum[BYTE_TIME_W-1:0];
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
        convert_offset_q <= {accumulator_q[LT_NS_W-FRAC_W-1:0], low_bits_q};
      end
    end
  end

  assign scale_convert_valid = convert_valid_q;
  assign scale_convert_offset = convert_offset_q;
  assign scale_count_incr = count_incr_q;
  assign time_byte_time = byte_time_q;
  assign scale_busy = (|pending_q) || (state_q != SCALE_IDLE);

endmodule
