// Frame context queue of one ingress port
module hfg_mode_context
  import hfg_pkg::*;
  import hfg_mode_pkg::*;
(
    input  logic     clk,
    input  logic     rst_n,
    input  logic     select_context_push,
    input  context_t select_context_entry,
    input  logic     select_context_decided,
    output slot_t    context_select_slot,
    output logic     context_select_full,
    input  logic     select_context_decide,
    input  slot_t    select_context_decide_slot,
    input  logic     select_context_cut_through,
    output logic     context_tail_valid,
    output logic     context_tail_decided,
    output logic     context_tail_cut_through,
    output context_t context_tail_entry,
    input  logic     tail_context_pop
);

  localparam int unsigned COUNT_W = CONTEXT_W + 1;

  context_t [CONTEXT_DEPTH-1:0] entry_q;
  logic     [CONTEXT_DEPTH-1:0] valid_q;
  logic     [CONTEXT_DEPTH-1:0] decided_q;
  logic     [CONTEXT_DEPTH-1:0] cut_through_q;
  slot_t                        write_slot_q;
  slot_t                        read_slot_q;
  logic     [      COUNT_W-1:0] count_q;

  assign context_select_slot = write_slot_q;
  assign context_select_full = count_q == COUNT_W'(CONTEXT_DEPTH);

  // Store the descriptor
  always_ff @(posedge clk) begin
    if (select_context_push) begin
      entry_q[write_slot_q] <= select_context_entry;
    end
  end

  // Track slot state
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_q <= '0;
      decided_q <= '0;
      cut_through_q <= '0;
    end else begin
      for (int unsigned slot = 0; slot < CONTEXT_DEPTH; slot++) begin
        if (select_context_push && write_slot_q == slot_t'(slot)) begin
          valid_q[slot] <= 1'b1;
          decided_q[slot] <= select_context_decided;
          cut_through_q[slot] <= 1'b0;
        end else if (tail_context_pop && read_slot_q == slot_t'(slot)) begin
          valid_q[slot] <= 1'b0;
        end
        if (select_context_decide && select_context_decide_slot == slot_t'(slot)) begin
          decided_q[slot] <= 1'b1;
          cut_through_q[slot] <= select_context_cut_through;
        end
      end
    end
  end

  // Advance pointers
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      write_slot_q <= '0;
      read_slot_q <= '0;
      count_q <= '0;
    end else begin
      if (select_context_push) begin
        write_slot_q <= write_slot_q + 1'b1;
      end
      if (tail_context_pop) begin
        read_slot_q <= read_slot_q + 1'b1;
      end
      if (select_context_push != tail_context_pop) begin
        count_q <= select_context_push ? count_q + 1'b1 : count_q - 1'b1;
      end
    end
  end

  // Head for the tail record
  assign context_tail_valid = valid_q[read_slot_q];
  assign context_tail_decided = decided_q[read_slot_q];
  assign context_tail_cut_through = cut_through_q[read_slot_q];
  assign context_tail_entry = entry_q[read_slot_q];

endmodule
