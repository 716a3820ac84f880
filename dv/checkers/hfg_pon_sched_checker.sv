// PON scheduler interface checker
module hfg_pon_sched_checker
  import hfg_pkg::*;
  import hfg_pon_pkg::*;
(
    input logic       clk,
    input logic       rst_n,
    input logic       regs_pon_pattern_write,
    input logic       pon_regs_pattern_ready,
    input lead_t      regs_pon_lead,
    input lt_t        time_pon_lt_next,
    input logic       pon_req_valid,
    input logic       pon_req_ready,
    input grant_req_t pon_req,
    input logic       pon_stats_late,
    input logic       pon_stats_skip
);

  // Check only after the first reset, because the design starts from unknown values
  bit reset_seen;
  always @(posedge clk or negedge rst_n) begin
    if (rst_n === 1'b0) reset_seen <= 1'b1;
  end

  typedef logic [TS_NS_W-1:0] ts_ns_t;

  ts_ns_t now_ns_q;
  ts_ns_t late_limit_q;
  ts_ns_t next_ns;
  logic   expiring;
  logic   late_now;
  bit     reset_applied = 1'b0;

  // Wrap-aware order of the request's 32-bit nanoseconds
  function automatic logic ts_before(ts_ns_t a, ts_ns_t b);
    ts_ns_t difference;
    difference = a - b;
    return difference[TS_NS_W-1];
  endfunction

  // Follow LT and LT plus lead of this cycle
  always_ff @(posedge clk) begin
    now_ns_q     <= time_pon_lt_next.ns[TS_NS_W-1:0];
    late_limit_q <= time_pon_lt_next.ns[TS_NS_W-1:0] + TS_NS_W'(regs_pon_lead);
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      reset_applied <= 1'b1;
    end
  end

  assign next_ns  = time_pon_lt_next.ns[TS_NS_W-1:0];
  assign expiring = !ts_before(next_ns, pon_req.start.ns);
  assign late_now = ts_before(pon_req.start.ns, late_limit_q);

  // Reset and known values. A reset held from time zero reaches the flops only at the first
  // rising edge, so the reset check starts once the flops have seen it.
  a_idle_in_reset :
  assert property (@(posedge clk) !rst_n && reset_applied |-> !pon_req_valid)
  else $error("pon_req_valid high in reset");

  a_controls_known :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) !$isunknown(
      {pon_req_valid, pon_stats_late, pon_stats_skip, pon_regs_pattern_ready}
  ))
  else $error("PON control output unknown");

  a_request_known :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) pon_req_valid |-> !$isunknown(
      pon_req
  ))
  else $error("PON request unknown while valid");

  // Handshake: held while stalled, withdrawn only when LT reaches the burst start
  a_held_while_stalled :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      pon_req_valid && !pon_req_ready && !expiring |=> pon_req_valid && $stable(
      pon_req
  ))
  else $error("request changed or dropped while stalled");

  a_withdrawn_at_start :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      pon_req_valid && !pon_req_ready && expiring |=> !pon_req_valid && pon_stats_skip)
  else $error("stalled request not withdrawn and counted at its burst start");

  a_before_start :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) pon_req_valid |-> ts_before(
      now_ns_q, pon_req.start.ns
  ))
  else
    $error("request presented at or after its burst start %0d, LT %0d", pon_req.start.ns, now_ns_q);

  // Late count follows every handshake exactly
  a_late_rule :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      pon_req_valid && pon_req_ready |=> pon_stats_late == $past(
      late_now
  ))
  else $error("late count disagrees with the lead rule");

  a_late_only_on_handshake :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) pon_stats_late |-> $past(
      pon_req_valid && pon_req_ready
  ))
  else $error("late counted without a handshake");

  // Commits only while the scheduler is ready
  a_commit_when_ready :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      regs_pon_pattern_write |-> pon_regs_pattern_ready)
  else $error("pattern commit while a commit is in progress");

endmodule
