// Window view contract
module hfg_formal_window_view
  import hfg_pkg::*;
  import hfg_booker_pkg::*;
#(
    parameter int unsigned BOOK_NS_W = BT_NS_W,
    // Assert the contract of a tracker, or assume it of a stand-in
    parameter bit          CHECK     = 1'b1
) (
    input logic                                clk,
    input logic                                rst_n,
    input logic                                table_commit,
    input window_ns_t                          table_cycle,
    input window_count_t                       table_count,
    input bt_t                                 table_base,
    input window_entry_t [WINDOW_ENTRIES-1:0] table_entries,
    input bt_t                                 guard,
    input bt_t                                 guard_period,
    input bt_t                                 horizon,
    input bt_t                                 next_free,
    input window_view_t                        view,
    input logic                                accept,
    input logic                                advance
);

  localparam int unsigned BOOK_W = BOOK_NS_W + BT_FRAC_W;
  localparam int unsigned TERMS = 7;

  // Window of the committed table by cycle base and index
  typedef struct packed {
    bt_t           base;
    window_index_t index;
  } place_t;

  logic                                pending_q;
  logic                                active_q;
  logic                                ready_last_q;
  window_count_t                       count_q;
  window_ns_t                          cycle_q;
  bt_t                                 base_q;
  window_entry_t [WINDOW_ENTRIES-1:0] entry_q;
  place_t                              current_q;
  place_t                              previous_q;
  logic                                stepped_q;
  place_t                              next;
  logic                                passed_valid_q;
  bt_t                                 passed_stop_q;
  bt_t                                 horizon_q;
  bt_t                                 current_start;
  bt_t                                 current_stop;
  bt_t                                 next_start;
  bt_t                                 next_stop;
  logic                                take;
  logic          [         TERMS-1:0] holds;

  // Take the first commit of the port
  assign take = table_commit && !pending_q && !active_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pending_q <= 1'b0;
      active_q  <= 1'b0;
    end else if (accept) begin
      pending_q <= 1'b0;
      active_q  <= 1'b1;
    end else if (take) begin
      pending_q <= 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (take) begin
      count_q <= table_count;
      cycle_q <= table_cycle;
      base_q  <= table_base;
      entry_q <= table_entries;
    end
  end

  // Step from the current window to the one after it
  always_comb begin
    next = current_q;
    if ((32'(current_q.index) + 1) < 32'(count_q)) begin
      next.index = current_q.index + 1'b1;
    end else begin
      next.base  = current_q.base + ns_to_bt(cycle_q);
      next.index = '0;
    end
  end

  assign current_start = current_q.base + ns_to_bt(entry_q[current_q.index].start);
  assign current_stop = current_q.base + ns_to_bt(entry_q[current_q.index].stop);
  assign next_start = next.base + ns_to_bt(entry_q[next.index].start);
  assign next_stop = next.base + ns_to_bt(entry_q[next.index].stop);

  always_ff @(posedge clk) begin
    if (accept) begin
      current_q.base  <= base_q;
      current_q.index <= '0;
    end else if (advance) begin
      current_q  <= next;
      previous_q <= current_q;
    end
  end

  // Note whether a window of the table has been passed
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stepped_q <= 1'b0;
    end else if (accept) begin
      stepped_q <= 1'b0;
    end else if (advance) begin
      stepped_q <= 1'b1;
    end
  end

  // Follow the end of the last window passed and the horizon as the tracker does
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      passed_valid_q <= 1'b0;
      passed_stop_q  <= '0;
      horizon_q      <= '0;
      ready_last_q   <= 1'b0;
    end else begin
      if (advance) begin
        passed_valid_q <= 1'b1;
        passed_stop_q  <= current_stop;
      end else if (!book_before(BOOK_W, next_free, passed_stop_q)) begin
        passed_valid_q <= 1'b0;
      end
      horizon_q    <= book_max(BOOK_W, horizon, next_free);
      ready_last_q <= view.ready;
    end
  end

  // Terms of the contract
  always_comb begin
    holds = '1;

    // Accept a pending commit only while no best-effort step can be under way
    holds[0] = !accept || (pending_q && !view.ready && !ready_last_q);

    // Pass a window only once the horizon has reached its end
    holds[1] = !advance || (active_q && !book_before(BOOK_W, horizon_q, current_stop));

    // Offer no windows before the table is in force
    holds[2] = active_q || (!view.current.valid && !view.next.valid && !view.passed_valid);

    // Offer the current window and the one after it once ready
    if (active_q && view.ready) begin
      holds[3] = view.current.valid && view.next.valid;
      holds[4] = (view.current.stop == current_stop) &&
          (view.current.guard == current_start - guard) &&
          (view.current.limit == current_start - guard_period);
      holds[5] = (view.next.stop == next_stop) && (view.next.guard == next_start - guard) &&
          (view.next.limit == next_start - guard_period);
      holds[6] = (view.passed_valid == passed_valid_q) &&
          (!passed_valid_q || (view.passed_stop == passed_stop_q));
    end
  end

  if (CHECK) begin : g_check
    always_comb begin
      if (rst_n) begin
        for (int unsigned term = 0; term < TERMS; term++) begin
          assert (holds[term]);
        end
      end
    end
  end else begin : g_assume
    always_comb begin
      if (rst_n) begin
        for (int unsigned term = 0; term < TERMS; term++) begin
          assume (holds[term]);
        end
      end
    end
  end

endmodule
