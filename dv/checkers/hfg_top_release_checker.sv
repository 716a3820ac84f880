// Release rate measurement
module hfg_top_release_checker
  import hfg_pkg::*;
(
    input logic clk,
    input logic rst_n
);

  // Measure only after the first reset, because the design starts from unknown values
  bit reset_seen;
  always @(posedge clk or negedge rst_n) begin
    if (rst_n === 1'b0) reset_seen <= 1'b1;
  end

  // Cells of a released list
  function automatic longint list_cells(input frame_len_t length);
    return (length == '0) ? 1 : (longint'(length) + CELL_BYTES - 1) / CELL_BYTES;
  endfunction

  // Signed, so that a lag ahead of the rate stays negative
  localparam longint PER_CELL = longint'(NUM_PORTS) + 1;

  longint cycle = 0;
  longint waiting = 0;
  longint busy_start = 0;
  longint busy_freed = 0;
  longint worst_lag = -PER_CELL;
  longint longest_busy = 0;
  longint periods = 0;
  longint freed_total = 0;

  // Follow the cells of dropped frames from their push into the release path to the free list
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      waiting = 0;
      busy_freed = 0;
    end else if (reset_seen) begin
      longint added;
      bit freed;
      added = 0;
      for (int port = 0; port < NUM_PORTS; port++) begin
        if (u_mode_select.release_queue.select_release_queue_valid[port]) begin
          added += list_cells(u_mode_select.release_queue.select_release_queue[port].length);
        end
        if (u_mode_select.release_queue.select_release_tail_valid[port]) begin
          added += list_cells(u_mode_select.release_queue.select_release_tail[port].length);
        end
      end
      if (u_booker.booker_buffer_release_valid && u_booker.buffer_booker_release_ready) begin
        added += list_cells(u_booker.booker_buffer_release.length);
      end
      freed = u_cell_buffer.walker_free_valid && u_cell_buffer.free_walker_ready;

      // Measure each busy period against one cell per N + 1 cycles
      if (waiting == 0 && added > 0) begin
        busy_start = cycle;
        busy_freed = 0;
        periods++;
      end
      if (freed && waiting > 0) begin
        longint lag;
        busy_freed++;
        freed_total++;
        lag = cycle - busy_start - PER_CELL * busy_freed;
        if (lag > worst_lag) begin
          worst_lag = lag;
        end
        if (cycle - busy_start > longest_busy) begin
          longest_busy = cycle - busy_start;
        end
      end
      waiting += added - longint'(freed);
      if (waiting < 0) begin
        waiting = 0;
      end
    end
    cycle++;
  end

  final begin
    $display("release rate: %0d cells freed in %0d busy periods, longest %0d cycles, ",
             freed_total, periods, longest_busy,
             "worst lag %0d cycles behind one cell per %0d cycles", worst_lag, PER_CELL);
  end

endmodule

bind hfg_top hfg_top_release_checker u_hfg_top_release_checker (
    .clk  (clk),
    .rst_n(rst_n)
);
