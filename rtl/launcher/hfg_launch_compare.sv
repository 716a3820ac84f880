// Launch time compare
module hfg_launch_compare
  import hfg_pkg::*;
  import hfg_launch_pkg::*;
#(
    parameter bit STRICT = 1'b0,
    parameter int unsigned WIDTH = BT_W,
    parameter int unsigned NEAR_WIDTH = NEAR_W
) (
    input  logic             clk,
    input  logic             rst_n,
    input  logic [WIDTH-1:0] time_compare_now_next,
    input  logic             port_compare_valid,
    input  logic [WIDTH-1:0] port_compare_stay,
    input  logic [WIDTH-1:0] port_compare_move,
    input  logic             port_compare_move_late,
    input  logic             port_compare_retire,
    // The upper bits of the current target were compared a cycle ahead.
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic [WIDTH-1:0] port_compare_target,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic             compare_port_reached,
    output logic             compare_port_past
);

  typedef logic [NEAR_WIDTH-1:0] near_t;

  // Only the low WIDTH bits of the prefix sums are used.
  /* verilator lint_off UNUSEDSIGNAL */
  word_t stay_difference;
  word_t move_difference;
  word_t fine;
  /* verilator lint_on UNUSEDSIGNAL */
  logic stay_past_q;
  logic stay_near_q;
  logic move_past_q;
  logic move_near_q;
  logic retired_q;
  logic late_q;
  logic past;
  logic near;
  near_t now_low;
  near_t target_low;
  near_t target_negated;
  logic [WIDTH-1:0] now_negated;

  // Order both candidate targets against the next cycle's time, one cycle ahead
  // A target counts as ahead only while it lies less than a quarter of the time range ahead,
  // and as past otherwise. Bookings never lie that far ahead, so a departure that has waited
  // up to three quarters of the range is still taken as past.
  assign now_negated = ~time_compare_now_next;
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
      stay_past_q <= stay_difference[WIDTH-1:WIDTH-2] != '0;
      stay_near_q <= stay_difference[WIDTH-1:NEAR_WIDTH-1] == '0;
      move_past_q <= move_difference[WIDTH-1:WIDTH-2] != '0;
      move_near_q <= move_difference[WIDTH-1:NEAR_WIDTH-1] == '0;
      retired_q   <= port_compare_retire;
    end
  end

  // Keep a target past once it was seen past
  // The wrapped compare turns back to ahead after three quarters of the range, as after a
  // long MAC stall, so the flag holds the target past until its departure retires. The next
  // departure brings the flag that the queue scan set for it.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      late_q <= 1'b0;
    end else if (port_compare_retire) begin
      late_q <= port_compare_move_late;
    end else begin
      late_q <= port_compare_valid && (late_q || past);
    end
  end

  // Pick the flags of the current head
  assign past = late_q || (retired_q ? move_past_q : stay_past_q);
  assign near = retired_q ? move_near_q : stay_near_q;

  // Finish the compare on the low bits
  assign now_low = time_compare_now_next[NEAR_WIDTH-1:0];
  assign target_low = port_compare_target[NEAR_WIDTH-1:0];
  assign target_negated = ~target_low;
  assign fine = prefix_sum(word_t'(now_low), word_t'(target_negated), 1'b1);
  assign compare_port_reached = past ||
      (near && !fine[NEAR_WIDTH-1] && (!STRICT || now_low != target_low));
  assign compare_port_past = past;

endmodule
