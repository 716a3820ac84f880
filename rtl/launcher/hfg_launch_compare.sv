// Launch time compare
module hfg_launch_compare
  import hfg_pkg::*;
  import hfg_launch_pkg::*;
#(
    parameter bit STRICT = 1'b0,
    parameter bit RECENT = 1'b0
) (
    input  logic clk,
    input  logic rst_n,
    input  bt_t  time_compare_bt_next,
    input  bt_t  port_compare_stay,
    input  bt_t  port_compare_move,
    input  logic port_compare_retire,
    // The upper bits of the current target were compared a cycle ahead.
    /* verilator lint_off UNUSEDSIGNAL */
    input  bt_t  port_compare_target,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic compare_port_reached,
    output logic compare_port_past
);

  typedef logic [NEAR_W-1:0] near_t;

  // Only the booking-time bits of the prefix sums are used.
  /* verilator lint_off UNUSEDSIGNAL */
  word_t stay_difference;
  word_t move_difference;
  word_t fine;
  /* verilator lint_on UNUSEDSIGNAL */
  logic  stay_past_q;
  logic  stay_near_q;
  logic  move_past_q;
  logic  move_near_q;
  logic  retired_q;
  logic  past;
  logic  near;
  near_t now_low;
  near_t target_low;
  bt_t   now_negated;
  near_t target_negated;

  // Order both candidate targets against the next cycle's time, one cycle ahead
  // The full-width compare is registered, so the launch decision only waits for a short
  // compare of the low bits, which is exact while the target is less than 128 ns ahead.
  // With RECENT set a target counts as past only within a quarter range behind. An open
  // guard limit sits just under half a range after its start, so against a time still
  // before the start it would otherwise wrap into the past.
  assign now_negated = ~time_compare_bt_next;
  assign stay_difference = prefix_sum(word_t'(port_compare_stay), word_t'(now_negated), 1'b1);
  assign move_difference = prefix_sum(word_t'(port_compare_move), word_t'(now_negated), 1'b1);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stay_past_q <= 1'b0;
      stay_near_q <= 1'b0;
      move_past_q <= 1'b0;
      move_near_q <= 1'b0;
      retired_q   <= 1'b0;
    end else begin
      stay_past_q <= stay_difference[BT_W-1] && (!RECENT || stay_difference[BT_W-2]);
      stay_near_q <= stay_difference[BT_W-1:NEAR_W-1] == '0;
      move_past_q <= move_difference[BT_W-1] && (!RECENT || move_difference[BT_W-2]);
      move_near_q <= move_difference[BT_W-1:NEAR_W-1] == '0;
      retired_q   <= port_compare_retire;
    end
  end

  // Pick the flags of the current head
  assign past = retired_q ? move_past_q : stay_past_q;
  assign near = retired_q ? move_near_q : stay_near_q;

  // Finish the compare on the low bits
  assign now_low = time_compare_bt_next[NEAR_W-1:0];
  assign target_low = port_compare_target[NEAR_W-1:0];
  assign target_negated = ~target_low;
  assign fine = prefix_sum(word_t'(now_low), word_t'(target_negated), 1'b1);
  assign compare_port_reached = past ||
      (near && !fine[NEAR_W-1] && (!STRICT || now_low != target_low));
  assign compare_port_past = past;

endmodule
