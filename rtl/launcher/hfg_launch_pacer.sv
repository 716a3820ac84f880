// Cut-through follower pacing
module hfg_launch_pacer
  import hfg_pkg::*;
  import hfg_launch_pkg::*;
(
    input  logic       clk,
    input  logic       rst_n,
    // Only the low nanoseconds matter, because due times stay within 128 ns of LT.
    /* verilator lint_off UNUSEDSIGNAL */
    input  lt_t        time_pacer_lt_next,
    /* verilator lint_on UNUSEDSIGNAL */
    input  byte_time_t time_pacer_byte_time,
    input  logic       port_pacer_launch,
    input  logic       port_pacer_step,
    output logic       pacer_port_due,
    output logic       pacer_port_due_after
);

  localparam int unsigned DROP_W = PACE_W - NEAR_W;

  // A due time that lags LT by more than this moves up by the same amount, so the modular
  // compare holds.
  localparam pace_t LAG_LIMIT = pace_t'(1) << (PACE_W - 2);

  typedef logic [NEAR_W-1:0] near_t;

  pace_t now_next;
  pace_t beat_time;
  pace_t two_beat_time;
  pace_t due_q;
  pace_t due_after_q;
  near_t gap;
  near_t gap_after;
  logic  lagging;

  // Compare LT with a due time rounded up to 2^-24 ns, so the test is never early
  function automatic near_t gap_to(near_t now, pace_t due);
    near_t due_negated;
    due_negated = ~due[PACE_W-1-:NEAR_W];
    return near_t'(prefix_sum(word_t'(now), word_t'(due_negated), due[DROP_W-1:0] == '0));
  endfunction

  // Add a step to a due time
  function automatic pace_t advance(pace_t due, pace_t step);
    return pace_t'(prefix_sum(word_t'(due), word_t'(step), 1'b0));
  endfunction

  // Convert times to 2^-40 ns
  assign now_next = {
    time_pacer_lt_next.ns[PACE_NS_W-1:0], time_pacer_lt_next.frac, (BYTE_TIME_FRAC_W - FRAC_W)'(0)
  };
  assign beat_time = pace_t'(time_pacer_byte_time) << LANE_W;
  assign two_beat_time = pace_t'(time_pacer_byte_time) << (LANE_W + 1);

  // Test the next cycle's LT against the next two due times
  assign gap = gap_to(now_next[PACE_W-1-:NEAR_W], due_q);
  assign gap_after = gap_to(now_next[PACE_W-1-:NEAR_W], due_after_q);
  assign pacer_port_due = !gap[NEAR_W-1];
  assign pacer_port_due_after = !gap_after[NEAR_W-1];
  assign lagging = !gap[NEAR_W-1] && gap[NEAR_W-2];

  // Advance the due times by one beat per presented beat
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      due_q <= '0;
      due_after_q <= '0;
    end else if (port_pacer_launch) begin
      due_q <= advance(now_next, beat_time);
      due_after_q <= advance(now_next, two_beat_time);
    end else if (port_pacer_step) begin
      due_q <= advance(due_q, beat_time);
      due_after_q <= advance(due_q, two_beat_time);
    end else if (lagging) begin
      due_q <= due_q + LAG_LIMIT;
      due_after_q <= due_after_q + LAG_LIMIT;
    end
  end

endmodule
