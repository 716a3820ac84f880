// Launch properties of the formal proofs
module hfg_formal_props_launcher
  import hfg_pkg::*;
  import hfg_launch_pkg::*;
#(
    parameter int unsigned BOOK_NS_W = BT_NS_W
) (
    input logic clk,
    input logic rst_n,
    input lt_t time_launch_lt,
    input logic launch,
    input slot_t head,
    input slot_index_t head_index,
    input logic intake,
    input slot_index_t intake_index,
    input slot_t [QUEUE_DEPTH-1:0] slots,
    input logic launch_tx_tvalid,
    input logic tx_launch_tready,
    input logic launch_tx_tlast
);

  localparam int unsigned BOOK_W = BOOK_NS_W + BT_FRAC_W;

  logic taken;
  logic in_frame_q;
  logic shown_q;
  logic launched_q;
  bt_t start_q;
  logic first_shown;
  logic [QUEUE_DEPTH-1:0] passed_q;
  logic passed_at_launch_q;

  // Order booking times over the width in use, which a test may narrow so that it wraps
  function automatic logic book_before(bt_t a, bt_t b);
    bt_t difference;
    difference = (a - b) << (BT_W - BOOK_W);
    return difference[BT_W-1];
  endfunction

  assign taken = launch_tx_tvalid && tx_launch_tready;
  assign first_shown = launch_tx_tvalid && !in_frame_q && !shown_q;

  // Follow frames on TX and the booked start of the last frame launched
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      in_frame_q <= 1'b0;
      shown_q <= 1'b0;
      launched_q <= 1'b0;
      start_q <= '0;
    end else begin
      if (taken) begin
        in_frame_q <= !launch_tx_tlast;
      end
      shown_q <= launch_tx_tvalid && !taken;
      if (launch) begin
        launched_q <= 1'b1;
        start_q <= head.start;
      end
    end
  end

  // Remember every queued start once LT has reached it, because a departure may then wait longer
  // than half the booking range, after which its start compares as a future time
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      passed_q <= '0;
      passed_at_launch_q <= 1'b0;
    end else begin
      for (int slot = 0; slot < QUEUE_DEPTH; slot++) begin
        if (intake && intake_index == slot_index_t'(slot)) begin
          passed_q[slot] <= 1'b0;
        end else if (!book_before(lt_to_bt(time_launch_lt), slots[slot].start)) begin
          passed_q[slot] <= 1'b1;
        end
      end
      if (launch) begin
        passed_at_launch_q <= passed_q[head_index];
      end
    end
  end

  // Nothing departs before its booked start
  first_beat_launched :
  assert property (@(posedge clk) disable iff (!rst_n) first_shown |-> launched_q)
  else $error("first beat on TX without a launch");

  first_beat_not_early :
  assert property (@(posedge clk) disable iff (!rst_n) first_shown |-> passed_at_launch_q ||
      !book_before(
      lt_to_bt(time_launch_lt), start_q
  ))
  else
    $error(
        "first beat on TX at %h before its booked start %h",
        $sampled(
            lt_to_bt(time_launch_lt)
        ),
        $sampled(
            start_q
        )
    );

endmodule
