// Calendar queue entry proof
module hfg_formal_queue_entries
  import hfg_pkg::*;
  import hfg_booker_pkg::*;
#(
    parameter int unsigned DEPTH = PROTECTED_DEPTH
) (
    input logic    clk,
    input logic    free_push,
    input queued_t free_push_data,
    input logic    free_pop,
    input bt_t     free_gap
);

  localparam int unsigned COUNT_W = $clog2(DEPTH) + 1;
  localparam int unsigned SLOTS = DEPTH + 7;

  logic                  started_q = 1'b0;
  logic                  rst_n;
  bt_t                   gap_q;
  logic                  head_valid;
  queued_t               head;
  logic    [COUNT_W-1:0] count;
  logic    [  SLOTS-1:0] live;
  queued_t [  SLOTS-1:0] entry;

  function automatic logic consistent(queued_t value, bt_t gap);
    return value.earliest_adjusted == (value.status.ptp_event ? value.earliest - gap :
        value.earliest);
  endfunction

  // Both calendar queues have the depth proved here
  if (BEST_EFFORT_DEPTH != DEPTH) begin : g_bad_depth
    $error("hfg_formal_queue_entries proves one depth, but the calendar queues differ");
  end

  // Reset in the first cycle only
  always_ff @(posedge clk) begin
    started_q <= 1'b1;
  end

  assign rst_n = started_q;

  // Hold the PTP gap, as the booker does once its settings have settled
  always_ff @(posedge clk) begin
    gap_q <= free_gap;
  end

  // Push into counted space only, pop only a head, and push entries on their PTP adjustment
  always_comb begin
    if (rst_n) begin
      assume (free_gap == gap_q);
    end
    if (free_push) begin
      assume (32'(count) < DEPTH);
      assume (consistent(free_push_data, free_gap));
    end
    if (free_pop) begin
      assume (head_valid);
    end
  end

  hfg_ram_queue #(
      .WIDTH($bits(queued_t)),
      .DEPTH(DEPTH)
  ) queue (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(free_push),
      .push_data (free_push_data),
      .head_valid(head_valid),
      .head      (head),
      .pop       (free_pop),
      .count     (count)
  );

  assign live  = queue.queue_lemmas.slot_live;
  assign entry = queue.queue_lemmas.slot_entry;

  // Every stored entry, the RAM read and the head keep their PTP adjustment
  always_comb begin
    if (rst_n) begin
      for (int unsigned slot = 0; slot < SLOTS; slot++) begin
        if (live[slot]) begin
          assert (consistent(entry[slot], free_gap));
        end
      end
      if (head_valid) begin
        assert (consistent(head, free_gap));
      end
    end
  end

endmodule
