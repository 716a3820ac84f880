// Window tracker contract proof
module hfg_formal_tracker_view
  import hfg_pkg::*;
  import hfg_booker_pkg::*;
(
    input logic           clk,
    input logic           free_write,
    input window_index_t  free_write_index,
    input window_entry_t  free_write_entry,
    input logic           free_commit,
    input window_ns_t     free_commit_cycle,
    input window_count_t  free_commit_count,
    input bt_t            free_commit_base,
    input bt_t            free_guard,
    input bt_t            free_guard_period,
    input bt_t            free_horizon,
    input bt_t            free_next_free
);

  localparam int unsigned BOOK_W = BT_NS_W + BT_FRAC_W;
  localparam int unsigned SETTLE_CYCLES = 2;

  typedef struct packed {
    bt_t           base;
    window_index_t index;
  } place_t;

  logic                                started_q = 1'b0;
  logic                                rst_n;
  logic                                read_slot_q;
  logic          [               1:0] settle_q;
  bt_t                                 guard_q;
  bt_t                                 guard_period_q;
  logic                                written_last_q;
  window_entry_t [WINDOW_ENTRIES-1:0] entry_q;
  logic          [WINDOW_ENTRIES-1:0] written_q;
  logic                                commit_asked_q;
  logic                                table_read;
  window_address_t                     table_address;
  window_entry_t                       table_entry;
  logic                                admin_half;
  logic                                locked;
  window_view_t                        view;
  logic                                committed;
  logic                                refused;

  // Reset in the first cycle only
  always_ff @(posedge clk) begin
    started_q <= 1'b1;
  end

  assign rst_n = started_q;

  // Alternate read slots from reset, as the booker does
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_slot_q <= 1'b0;
    end else begin
      read_slot_q <= !read_slot_q;
    end
  end

  // Hold the guard terms once the booker's registers have taken the settings
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      settle_q <= '0;
    end else if (32'(settle_q) < SETTLE_CYCLES) begin
      settle_q <= settle_q + 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    guard_q <= free_guard;
    guard_period_q <= free_guard_period;
  end

  always_comb begin
    if (rst_n && 32'(settle_q) >= SETTLE_CYCLES) begin
      assume (free_guard == guard_q);
      assume (free_guard_period == guard_period_q);
    end
  end

  // Register writes come from APB transfers, never in consecutive cycles
  always_ff @(posedge clk) begin
    written_last_q <= rst_n && free_write;
  end

  // Write the table first, then commit it once, well formed
  always_comb begin
    if (rst_n) begin
      if (written_last_q) begin
        assume (!free_write);
      end
      if (free_write) begin
        assume (!commit_asked_q && !free_commit);
      end
      if (free_commit) begin
        assume (!commit_asked_q);
        assume (free_commit_count != '0);
        assume (32'(free_commit_count) <= WINDOW_ENTRIES);
        assume (free_commit_cycle != '0);
        for (int unsigned index = 0; index < WINDOW_ENTRIES; index++) begin
          if (index < 32'(free_commit_count)) begin
            assume (written_q[index]);
            assume (entry_q[index].start < entry_q[index].stop);
            assume (entry_q[index].stop <= free_commit_cycle);
            if (index > 0) begin
              assume (entry_q[index-1].stop <= entry_q[index].start);
            end
          end
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      written_q <= '0;
      commit_asked_q <= 1'b0;
    end else begin
      if (free_write) begin
        entry_q[free_write_index]   <= free_write_entry;
        written_q[free_write_index] <= 1'b1;
      end
      if (free_commit) begin
        commit_asked_q <= 1'b1;
      end
    end
  end

  hfg_window_table window_table (
      .clk                     (clk),
      .rst_n                   (rst_n),
      .booker_table_read_slot  (read_slot_q),
      .regs_table_write        (free_write),
      .regs_table_index        (free_write_index),
      .regs_table_entry        (free_write_entry),
      .tracker_table_admin_half(admin_half),
      .tracker_table_locked    (locked),
      .tracker_table_read      (table_read),
      .tracker_table_address   (table_address),
      .table_tracker_entry     (table_entry)
  );

  hfg_window_tracker window_tracker (
      .clk                        (clk),
      .rst_n                      (rst_n),
      .booker_tracker_read_slot   (read_slot_q),
      .regs_tracker_commit        (free_commit),
      .regs_tracker_cycle_time    (free_commit_cycle),
      .regs_tracker_count         (free_commit_count),
      .regs_tracker_base          (free_commit_base),
      .booker_tracker_guard       (free_guard),
      .booker_tracker_guard_period(free_guard_period),
      .booker_tracker_horizon     (free_horizon),
      .calendar_tracker_next_free (free_next_free),
      .tracker_table_read         (table_read),
      .tracker_table_address      (table_address),
      .table_tracker_entry        (table_entry),
      .tracker_table_admin_half   (admin_half),
      .tracker_table_locked       (locked),
      .tracker_calendar_view      (view),
      .tracker_calendar_commit    (committed),
      .tracker_stats_refused      (refused)
  );

  hfg_formal_window_view #(
      .CHECK(1'b1)
  ) view_contract (
      .clk          (clk),
      .rst_n        (rst_n),
      .table_commit (free_commit),
      .table_cycle  (free_commit_cycle),
      .table_count  (free_commit_count),
      .table_base   (free_commit_base),
      .table_entries(entry_q),
      .guard        (free_guard),
      .guard_period (free_guard_period),
      .horizon      (free_horizon),
      .next_free    (free_next_free),
      .view         (view),
      .accept       (committed),
      .advance      (window_tracker.advance)
  );

  // Lemmas of the induction
  place_t [3:0] place;
  bt_t    [3:0] place_start;
  bt_t    [3:0] place_stop;
  bt_t          cycle_bt;
  logic         active;
  logic         active_last_q;

  assign active   = view_contract.active_q;
  assign cycle_bt = ns_to_bt(view_contract.cycle_q);

  always_ff @(posedge clk) begin
    active_last_q <= rst_n && active;
  end

  // Walk the windows from the current one, as the slots hold them
  always_comb begin
    place[0] = view_contract.current_q;
    for (int unsigned slot = 1; slot < 4; slot++) begin
      place[slot] = place[slot-1];
      if ((32'(place[slot-1].index) + 1) < 32'(view_contract.count_q)) begin
        place[slot].index = place[slot-1].index + 1'b1;
      end else begin
        place[slot].base  = place[slot-1].base + cycle_bt;
        place[slot].index = '0;
      end
    end
    for (int unsigned slot = 0; slot < 4; slot++) begin
      place_start[slot] = place[slot].base +
          ns_to_bt(view_contract.entry_q[place[slot].index].start);
      place_stop[slot] = place[slot].base + ns_to_bt(view_contract.entry_q[place[slot].index].stop);
    end
  end

  always_comb begin
    if (rst_n) begin
      // Keep the tracker empty until a commit is accepted
      assert (!(view_contract.pending_q && active));
      if (!active) begin
        assert (window_tracker.oper_count_q == '0);
        assert (!window_tracker.oper_half_q);
        assert (window_tracker.filled_q == '0);
        assert (!window_tracker.armed_q);
        assert (!window_tracker.passed_valid_q);
        assert (!window_tracker.fetch_reading_q);
      end
      if (window_tracker.commit_state_q != 2'd0) begin
        assert (view_contract.pending_q);
        assert (window_tracker.commit_count_q == view_contract.count_q);
        assert (window_tracker.commit_cycle_q == view_contract.cycle_q);
        assert (window_tracker.commit_base_q == view_contract.base_q);
      end
      if (window_tracker.commit_state_q >= 2'd2) begin
        assert (!view_contract.ready_last_q);
      end
      if (view_contract.pending_q || active) begin
        assert (commit_asked_q);
        assert (view_contract.count_q != '0);
        assert (32'(view_contract.count_q) <= WINDOW_ENTRIES);
        assert (view_contract.entry_q == entry_q);
        for (int unsigned index = 0; index < WINDOW_ENTRIES; index++) begin
          if (index < 32'(view_contract.count_q)) begin
            assert (written_q[index]);
          end
        end
      end
      if (active) begin
        assert (32'(settle_q) >= SETTLE_CYCLES);
      end

      // Keep the table RAM on the software writes
      if (window_table.write_valid_q) begin
        assert (!active);
        assert (written_q[window_table.write_index_q]);
        assert (window_table.write_entry_q == entry_q[window_table.write_index_q]);
        if (written_last_q == 1'b0) begin
          assert (!read_slot_q);
        end
      end
      for (int unsigned index = 0; index < WINDOW_ENTRIES; index++) begin
        if (written_q[index] &&
            !(window_table.write_valid_q && 32'(window_table.write_index_q) == index)) begin
          assert (window_table.storage.memory[WINDOW_ENTRIES+index] == entry_q[index]);
        end
      end

      // Keep the table in use, the fetch and the slots on the committed windows
      if (active) begin
        assert (window_tracker.commit_state_q == 2'd0);
        assert (window_tracker.oper_count_q == view_contract.count_q);
        assert (window_tracker.oper_cycle_q == view_contract.cycle_q);
        assert (window_tracker.oper_half_q);
        assert (!window_tracker.armed_q);
        assert (32'(view_contract.current_q.index) < 32'(view_contract.count_q));
        assert (32'(window_tracker.filled_q) + 32'(window_tracker.fetch_reading_q) <= 3);
        for (int unsigned slot = 0; slot < 4; slot++) begin
          if (32'(window_tracker.filled_q) == slot) begin
            assert (window_tracker.fetch_base_q == place[slot].base);
            assert (window_tracker.fetch_index_q == place[slot].index);
          end
        end
        for (int unsigned slot = 0; slot < 3; slot++) begin
          if (slot < 32'(window_tracker.filled_q)) begin
            assert (window_tracker.slot_q[slot].stop == place_stop[slot]);
            assert (window_tracker.slot_q[slot].guard == place_start[slot] - free_guard);
            assert (window_tracker.slot_q[slot].limit == place_start[slot] - free_guard_period);
          end
        end
        if (window_tracker.fetch_reading_q) begin
          assert (table_entry == entry_q[window_tracker.fetch_index_q]);
        end
        if (active_last_q) begin
          assert (window_tracker.fetch_guard_base_q == window_tracker.fetch_base_q - free_guard);
          assert (window_tracker.fetch_limit_base_q ==
                  window_tracker.fetch_base_q - free_guard_period);
        end else begin
          assert (!window_tracker.fetch_reading_q);
        end
      end

      // Follow the passed window and the horizon exactly
      assert (window_tracker.passed_valid_q == view_contract.passed_valid_q);
      assert (window_tracker.passed_stop_q == view_contract.passed_stop_q);
      assert (window_tracker.horizon_q == view_contract.horizon_q);
    end
  end

endmodule
