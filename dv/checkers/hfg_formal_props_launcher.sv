// Launch properties of the formal proofs
module hfg_formal_props_launcher
  import hfg_pkg::*;
  import hfg_launch_pkg::*;
(
    input logic  clk,
    input logic  rst_n,
    input lt_t   time_launch_lt,
    input logic  launch,
    input slot_t head,
    input logic  launch_tx_tvalid,
    input logic  tx_launch_tready,
    input logic  launch_tx_tlast
);

  logic taken;
  logic in_frame_q;
  logic shown_q;
  logic launched_q;
  bt_t  start_q;
  logic first_shown;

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

  // Nothing departs before its booked start
  first_beat_launched :
  assert property (@(posedge clk) disable iff (!rst_n) first_shown |-> launched_q)
  else $error("first beat on TX without a launch");

  first_beat_not_early :
  assert property (@(posedge clk) disable iff (!rst_n) first_shown |-> !bt_before(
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

bind hfg_launch_port hfg_formal_props_launcher formal_props_launcher (
    .clk             (clk),
    .rst_n           (rst_n),
    .time_launch_lt  (time_launch_lt),
    .launch          (launch),
    .head            (head),
    .launch_tx_tvalid(launch_tx_tvalid),
    .tx_launch_tready(tx_launch_tready),
    .launch_tx_tlast (launch_tx_tlast)
);
