// Staging checker
module hfg_cell_buffer_staging_checker
  import hfg_pkg::*;
#(
    parameter int unsigned FRAME_SLOTS = 8
) (
    input logic                           clk,
    input logic                           rst_n,
    input logic [            STAGING_W:0] used,
    input logic                           full,
    input logic                           allocate,
    input logic                           head_release,
    input logic                           start,
    input logic                           runt,
    input logic                           runt_rollback,
    input logic                           drop_q,
    input logic [                    1:0] beat_q,
    input logic [            STAGING_W:0] allocate_q,
    input logic [          STAGING_W-1:0] chunk_q,
    input logic [$clog2(FRAME_SLOTS)-1:0] rx_slot,
    input logic [        FRAME_SLOTS-1:0] slot_valid,
    input logic                           writer_staging_emit,
    input logic [$clog2(FRAME_SLOTS)-1:0] emit_slot,
    input logic                           mode_staging_decision_valid,
    input logic [$clog2(FRAME_SLOTS)-1:0] decision_slot,
    input logic [        TAP_READERS-1:0] reserve,
    input logic [        TAP_READERS-1:0] tap_busy,
    input logic                           no_reader
);

  // Check only after the first reset, because the design starts from unknown values
  bit reset_seen;
  always @(posedge clk or negedge rst_n) begin
    if (rst_n === 1'b0) reset_seen <= 1'b1;
  end

  // Chunk ring
  used_in_range :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) 32'(used) <= STAGING_CHUNKS)
  else $error("staging holds %0d chunks", used);

  no_allocate_when_full :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) allocate |-> !full)
  else $error("chunk allocated with staging full");

  no_release_when_empty :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) head_release |-> used != '0)
  else $error("chunk released from empty staging");

  // Frame slots
  frame_slot_free :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      start |-> !slot_valid[rx_slot] || (writer_staging_emit && emit_slot == rx_slot))
  else
    $error("more than %0d frames between first beat and tail record on one ingress", FRAME_SLOTS);

  record_of_known_frame :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      writer_staging_emit |-> slot_valid[emit_slot])
  else $error("tail record for a frame slot that is not in use");

  decision_of_started_frame :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      mode_staging_decision_valid |-> slot_valid[decision_slot])
  else $error("header decision for a frame that has not started");

  // Runts end inside their first chunk, which is the newest one
  runt_in_first_chunk :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      runt && !start |-> drop_q || beat_q < 2'd3)
  else $error("runt past its first chunk");

  runt_rollback_newest :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      runt_rollback |-> used != '0 && chunk_q == STAGING_W'(allocate_q - 1'b1))
  else $error("runt chunk is not the newest in staging");

  // Tap readers
  reserve_idle_reader :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) $onehot0(
      reserve
  ) && (reserve & tap_busy) == '0)
  else $error("tap reader reserved twice");

  reader_for_cut_through :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) !no_reader)
  else $error("cut-through decision with no idle tap reader");

endmodule
