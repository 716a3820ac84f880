// Frame outcome properties of the formal proofs
module hfg_formal_props_mode
  import hfg_pkg::*;
  import hfg_mode_pkg::*;
(
    input logic                          clk,
    input logic                          rst_n,
    input logic                          class_mode_desc_valid,
    input ingress_desc_t                 class_mode_desc,
    input logic          [NUM_PORTS-1:0] buffer_mode_tail_valid,
    input tail_record_t  [NUM_PORTS-1:0] buffer_mode_tail,
    input logic          [NUM_PORTS-1:0] mode_buffer_tail_ready,
    input logic                          result_granted,
    input decision_t                     result_stage,
    input logic          [NUM_PORTS-1:0] tail_forward,
    input logic          [NUM_PORTS-1:0] tail_matched,
    input logic          [NUM_PORTS-1:0] head_cut_through
);

  localparam int unsigned TAGS = 1 << (PORT_W + SEQ_W);

  typedef logic [PORT_W+SEQ_W-1:0] tag_t;

  // Frames with a descriptor and no outcome yet, and frames sent cut-through
  logic [     TAGS-1:0] open_q;
  logic [     TAGS-1:0] cut_through_q;
  logic [NUM_PORTS-1:0] tail_take;
  logic [NUM_PORTS-1:0] tail_of_cut_through;
  tag_t                 desc_tag;
  tag_t                 grant_tag;
  tag_t [NUM_PORTS-1:0] tail_tag;

  assign desc_tag  = {class_mode_desc.ingress, class_mode_desc.seq};
  assign grant_tag = {result_stage.ingress, result_stage.seq};
  assign tail_take = buffer_mode_tail_valid & mode_buffer_tail_ready;

  always_comb begin
    for (int unsigned port = 0; port < NUM_PORTS; port++) begin
      tail_tag[port] = {port_t'(port), buffer_mode_tail[port].seq};
      tail_of_cut_through[port] = tail_matched[port] && head_cut_through[port];
    end
  end

  // Open a frame at its descriptor and close it at its one outcome
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      open_q <= '0;
      cut_through_q <= '0;
    end else begin
      for (int unsigned port = 0; port < NUM_PORTS; port++) begin
        if (tail_take[port] && tail_of_cut_through[port]) begin
          cut_through_q[tail_tag[port]] <= 1'b0;
        end else if (tail_take[port]) begin
          open_q[tail_tag[port]] <= 1'b0;
        end
      end
      if (result_granted) begin
        open_q[grant_tag] <= 1'b0;
        cut_through_q[grant_tag] <= 1'b1;
      end
      if (class_mode_desc_valid) begin
        open_q[desc_tag] <= 1'b1;
      end
    end
  end

  // Every frame is forwarded or dropped exactly once
  descriptor_once :
  assert property (@(posedge clk) disable iff (!rst_n)
      class_mode_desc_valid |-> !open_q[desc_tag] && !cut_through_q[desc_tag])
  else $error("frame %h has a second descriptor before its outcome", $sampled(desc_tag));

  cut_through_once :
  assert property (@(posedge clk) disable iff (!rst_n) result_granted |-> open_q[grant_tag])
  else $error("frame %h sent cut-through without an open descriptor", $sampled(grant_tag));

  for (genvar port = 0; port < NUM_PORTS; port++) begin : g_ingress
    tail_outcome_once :
    assert property (@(posedge clk) disable iff (!rst_n)
        tail_take[port] && !tail_of_cut_through[port] |-> open_q[tail_tag[port]])
    else
      $error(
          "frame %h %s at its tail without an open descriptor",
          $sampled(
              tail_tag[port]
          ),
          $sampled(
              tail_forward[port]
          ) ? "booked" : "dropped"
      );

    cut_through_tail :
    assert property (@(posedge clk) disable iff (!rst_n)
        tail_take[port] && tail_of_cut_through[port] |-> cut_through_q[tail_tag[port]])
    else $error("tail of frame %h taken as cut-through without a grant", $sampled(tail_tag[port]));
  end

endmodule
