// Dropped frame release
module hfg_mode_release
  import hfg_pkg::*;
  import hfg_build_pkg::NUM_CELLS;
  import hfg_mode_pkg::*;
(
    input  logic                         clk,
    input  logic                         rst_n,
    input  logic         [NUM_PORTS-1:0] select_release_queue_valid,
    input  release_req_t [NUM_PORTS-1:0] select_release_queue,
    input  logic         [NUM_PORTS-1:0] select_release_tail_valid,
    input  release_req_t [NUM_PORTS-1:0] select_release_tail,
    output logic                         release_buffer_valid,
    output release_req_t                 release_buffer_list,
    input  logic                         buffer_release_ready
);

  localparam int unsigned ENTRY_W = $clog2(RELEASE_PORT_DEPTH);
  localparam int unsigned COUNT_W = $clog2(RELEASE_PORT_DEPTH + 1);
  localparam int unsigned QUEUE_COUNT_W = $clog2(NUM_CELLS) + 1;

  typedef logic [ENTRY_W-1:0] entry_t;
  typedef logic [COUNT_W-1:0] count_t;

  // Entry after the given one, wrapping at the depth
  function automatic entry_t entry_after(entry_t entry);
    return (32'(entry) == RELEASE_PORT_DEPTH - 1) ? '0 : entry + 1'b1;
  endfunction

  logic         [NUM_PORTS-1:0] port_valid;
  release_req_t [NUM_PORTS-1:0] port_head;
  logic         [NUM_PORTS-1:0] merge_grant;
  port_t                        merge_pointer_q;
  logic                         merge_valid_q;
  release_req_t                 merge_q;
  release_req_t                 merge_next;

  // Lists of each ingress port, up to two pushes per cycle
  for (genvar port = 0; port < NUM_PORTS; port++) begin : g_port
    release_req_t [RELEASE_PORT_DEPTH-1:0] entries_q;
    entry_t                                write_q;
    entry_t                                read_q;
    count_t                                count_q;
    entry_t                                second;
    release_req_t                          first_list;
    logic         [                   1:0] pushes;
    logic                                  pop;

    assign pushes = 2'(select_release_queue_valid[port]) + 2'(select_release_tail_valid[port]);
    assign pop = merge_grant[port];
    assign second = entry_after(write_q);
    assign first_list = select_release_queue_valid[port] ? select_release_queue[port] :
        select_release_tail[port];

    // Write an intake drop ahead of a tail drop of the same cycle
    always_ff @(posedge clk) begin
      for (int unsigned entry = 0; entry < RELEASE_PORT_DEPTH; entry++) begin
        if (pushes != 2'd0 && write_q == entry_t'(entry)) begin
          entries_q[entry] <= first_list;
        end else if (pushes == 2'd2 && second == entry_t'(entry)) begin
          entries_q[entry] <= select_release_tail[port];
        end
      end
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        write_q <= '0;
      end else if (pushes != 2'd0) begin
        write_q <= (pushes == 2'd2) ? entry_after(second) : second;
      end
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        read_q <= '0;
      end else if (pop) begin
        read_q <= entry_after(read_q);
      end
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        count_q <= '0;
      end else if (pushes != 2'd0 || pop) begin
        count_q <= count_q + count_t'(pushes) - count_t'(pop);
      end
    end

    assign port_valid[port] = count_q != '0;
    assign port_head[port]  = (32'(read_q) < RELEASE_PORT_DEPTH) ? entries_q[read_q] : '0;
  end

  // Merge one list per cycle, round-robin over ingress ports
  assign merge_grant = round_robin(port_valid, merge_pointer_q);

  always_comb begin
    merge_next = '0;
    for (int unsigned port = 0; port < NUM_PORTS; port++) begin
      if (merge_grant[port]) begin
        merge_next = port_head[port];
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      merge_pointer_q <= '0;
    end else if (|merge_grant) begin
      merge_pointer_q <= pointer_after(merge_grant);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      merge_valid_q <= 1'b0;
    end else begin
      merge_valid_q <= |merge_grant;
    end
  end

  always_ff @(posedge clk) begin
    if (|merge_grant) begin
      merge_q <= merge_next;
    end
  end

  // Queue every dropped list, one entry per cell at most
  // Each queued list holds at least one cell that no other list holds, so a queue of NUM_CELLS
  // entries never fills and the merge needs no ready.
  logic                             queue_valid;
  release_req_t                     queue_head;
  logic                             queue_pop;
  // Only the checker reads the count.
  /* verilator lint_off UNUSEDSIGNAL */
  logic         [QUEUE_COUNT_W-1:0] queue_count;
  /* verilator lint_on UNUSEDSIGNAL */

  hfg_ram_queue #(
      .WIDTH($bits(release_req_t)),
      .DEPTH(NUM_CELLS)
  ) list_queue (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(merge_valid_q),
      .push_data (merge_q),
      .head_valid(queue_valid),
      .head      (queue_head),
      .pop       (queue_pop),
      .count     (queue_count)
  );

  // Hand the oldest list to the drop walker
  // The register loads only when empty, so the walker's ready stays off the queue's pop. A list
  // per two cycles is still far more than the walker frees.
  logic         release_valid_q;
  release_req_t release_q;

  assign queue_pop = !release_valid_q && queue_valid;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      release_valid_q <= 1'b0;
    end else if (queue_pop || buffer_release_ready) begin
      release_valid_q <= queue_pop;
    end
  end

  always_ff @(posedge clk) begin
    if (queue_pop) begin
      release_q <= queue_head;
    end
  end

  assign release_buffer_valid = release_valid_q;
  assign release_buffer_list  = release_q;

endmodule
