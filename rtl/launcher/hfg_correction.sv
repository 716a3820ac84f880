// correctionField update
module hfg_correction
  import hfg_pkg::*;
  import hfg_launch_pkg::*;
(
    input  logic   clk,
    input  logic   rst_n,
    // Only nanosecond bits 31..0 and the top 16 fraction bits form the stamp.
    /* verilator lint_off UNUSEDSIGNAL */
    input  lt_t    time_correction_lt,
    input  lt_t    time_correction_lt_next,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic   port_correction_valid,
    input  stamp_t port_correction_offset,
    input  corr_t  port_correction_old,
    input  logic   port_correction_retire,
    input  logic   port_correction_launch,
    output logic   correction_port_valid,
    output corr_t  correction_port_value
);

  logic               launched_q;
  stamp_t             launch_stamp_q;
  stamp_t             stamp_in;
  logic               sum_valid_q;
  logic               sum_ahead_q;
  stamp_t             sum_q;
  stamp_t             old_low;
  stamp_t             stamp_terms_sum;
  logic   [STAMP_W:0] stamp_terms_carry;
  // Only the carries out of the stamp width are read from the wide sums.
  /* verilator lint_off UNUSEDSIGNAL */
  word_t              residence_sum;
  word_t              low_sum;
  /* verilator lint_on UNUSEDSIGNAL */
  logic               low_carry;
  logic               carry_q;
  corr_t              candidate;
  logic               candidate_good_q;
  corr_t              candidate_q;
  logic               hold_valid_q;
  corr_t              hold_q;

  // Capture the launch stamp
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      launched_q <= 1'b0;
    end else if (port_correction_retire || port_correction_launch) begin
      launched_q <= !port_correction_retire;
    end
  end

  always_ff @(posedge clk) begin
    if (port_correction_launch) launch_stamp_q <= lt_to_stamp(time_correction_lt);
  end

  // Take the stamp of the launch
  // Before launch the stage assumes a launch in the next cycle, and the second stage keeps
  // the result only if that launch happened.
  assign stamp_in = launched_q ? launch_stamp_q : lt_to_stamp(time_correction_lt_next);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sum_valid_q <= 1'b0;
      sum_ahead_q <= 1'b0;
    end else begin
      sum_valid_q <= port_correction_valid && !port_correction_retire;
      sum_ahead_q <= !launched_q;
    end
  end

  // Add the residence time, modulo 2^32 ns, to the low bits of the old value
  // The carry into the upper bits is the carry of stamp, offset and old low bits less the
  // residence's own wrap at 2^48. The second stage then has only an increment left, so no
  // wide add follows the queue head.
  assign old_low = port_correction_old[STAMP_W-1:0];
  assign stamp_terms_sum = stamp_in ^ port_correction_offset ^ old_low;
  assign stamp_terms_carry = {
    (stamp_in & port_correction_offset) | (stamp_in & old_low) | (port_correction_offset & old_low),
    1'b0
  };
  assign residence_sum = prefix_sum(word_t'(stamp_in), word_t'(port_correction_offset), 1'b0);
  assign low_sum = prefix_sum(word_t'(stamp_terms_sum), word_t'(stamp_terms_carry), 1'b0);
  assign low_carry = residence_sum[STAMP_W] ? low_sum[STAMP_W+1] : low_sum[STAMP_W];

  always_ff @(posedge clk) begin
    if (port_correction_valid) begin
      sum_q   <= low_sum[STAMP_W-1:0];
      carry_q <= low_carry;
    end
  end

  // Carry into the upper bits
  assign candidate = {port_correction_old[CORR_W-1:STAMP_W] + (CORR_W - STAMP_W)'(carry_q), sum_q};

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      candidate_good_q <= 1'b0;
    end else begin
      candidate_good_q <= sum_valid_q && !port_correction_retire &&
          (!sum_ahead_q || port_correction_launch);
    end
  end

  always_ff @(posedge clk) begin
    if (sum_valid_q) candidate_q <= candidate;
  end

  // Hold the value for the later beats
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hold_valid_q <= 1'b0;
    end else if (port_correction_retire || (candidate_good_q && !hold_valid_q)) begin
      hold_valid_q <= !port_correction_retire;
    end
  end

  always_ff @(posedge clk) begin
    if (candidate_good_q && !hold_valid_q) hold_q <= candidate_q;
  end

  assign correction_port_valid = candidate_good_q || hold_valid_q;
  assign correction_port_value = candidate_good_q ? candidate_q : hold_q;

endmodule
