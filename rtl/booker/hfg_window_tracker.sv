// Protected window tracker
module hfg_window_tracker
  import hfg_pkg::*;
  import hfg_booker_pkg::*;
#(
    parameter int unsigned BOOK_NS_W = BT_NS_W
) (
    input  logic            clk,
    input  logic            rst_n,
    input  logic            booker_tracker_read_slot,
    input  logic            regs_tracker_commit,
    input  window_ns_t      regs_tracker_cycle_time,
    input  window_count_t   regs_tracker_count,
    input  bt_t             regs_tracker_base,
    input  bt_t             booker_tracker_guard,
    input  bt_t             booker_tracker_guard_period,
    input  bt_t             booker_tracker_horizon,
    input  bt_t             calendar_tracker_next_free,
    output logic            tracker_table_read,
    output window_address_t tracker_table_address,
    input  window_entry_t   table_tracker_entry,
    output logic            tracker_table_admin_half,
    output logic            tracker_table_locked,
    output window_view_t    tracker_calendar_view,
    output logic            tracker_calendar_commit,
    output logic            tracker_stats_refused
);

  localparam int unsigned BOOK_W = BOOK_NS_W + BT_FRAC_W;

  // Window in LT together with its start
  typedef struct packed {
    bt_t start;
    bt_t stop;
    bt_t guard;
    bt_t limit;
  } slot_t;

  typedef enum logic [1:0] {
    COMMIT_IDLE,
    COMMIT_WALK,
    COMMIT_LAST,
    COMMIT_CHECK
  } commit_state_e;

  typedef logic [1:0] filled_t;

  // Table in use
  logic                             oper_half_q;
  window_count_t                    oper_count_q;
  window_ns_t                       oper_cycle_q;

  // Table committed and waiting for its base time
  logic                             armed_q;
  window_count_t                    admin_count_q;
  window_ns_t                       admin_cycle_q;
  bt_t                              admin_base_q;

  // Commit check
  commit_state_e                    commit_state_q;
  window_count_t                    commit_count_q;
  window_ns_t                       commit_cycle_q;
  bt_t                              commit_base_q;
  bt_t                              commit_limit_base_q;
  bt_t                              commit_first_limit_q;
  window_count_t                    walk_index_q;
  logic                             walk_last;
  logic                             walk_data_q;
  window_count_t                    walk_data_index_q;
  window_ns_t                       walk_stop_q;
  logic                             walk_entry_bad;
  logic                             table_bad_q;
  logic                             commit_lead_short;
  logic                             commit_bad;
  logic                             commit_start;
  logic                             commit_read;
  logic                             commit_refuse;
  logic                             commit_accept;
  logic          [WINDOW_SLOTS-1:0] stale;
  filled_t                          kept;
  logic                             switch_now;

  // Fetch
  window_index_t                    fetch_index_q;
  bt_t                              fetch_base_q;
  bt_t                              fetch_guard_base_q;
  bt_t                              fetch_limit_base_q;
  bt_t                              switch_offset_q;
  logic                             fetch_reading_q;
  logic                             fetch_read;
  logic                             fetch_last;
  logic                             fetch_stale;
  logic                             fetch_switch;
  logic                             fetch_keep;
  slot_t                            fetched;

  // Windows
  slot_t         [WINDOW_SLOTS-1:0] slot_q;
  slot_t         [WINDOW_SLOTS-1:0] slot_next;
  filled_t                          filled_q;
  filled_t                          filled_next;
  logic                             passed_valid_q;
  bt_t                              passed_stop_q;
  bt_t                              horizon_q;
  logic                             advance;

  // Take a commit unless one is already in hand or its table is malformed
  assign commit_bad = armed_q || (commit_state_q != COMMIT_IDLE) ||
      (32'(regs_tracker_count) > WINDOW_ENTRIES) ||
      ((regs_tracker_count != '0) && (regs_tracker_cycle_time == '0));
  assign commit_start = regs_tracker_commit && !commit_bad;

  // Walk the admin half, one entry per read slot, entry 0 also for an empty table
  assign commit_read = (commit_state_q == COMMIT_WALK) && booker_tracker_read_slot;
  assign walk_last = (32'(walk_index_q) + 1) >= 32'(commit_count_q);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      commit_state_q <= COMMIT_IDLE;
    end else begin
      case (commit_state_q)
        COMMIT_IDLE: begin
          if (commit_start) begin
            commit_state_q <= COMMIT_WALK;
          end
        end
        COMMIT_WALK: begin
          if (commit_read && walk_last) begin
            commit_state_q <= COMMIT_LAST;
          end
        end
        COMMIT_LAST: commit_state_q <= COMMIT_CHECK;
        default: commit_state_q <= COMMIT_IDLE;
      endcase
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      walk_index_q <= '0;
      walk_data_q  <= 1'b0;
    end else begin
      if (commit_start) begin
        walk_index_q <= '0;
      end else if (commit_read) begin
        walk_index_q <= walk_index_q + 1'b1;
      end
      walk_data_q <= commit_read;
    end
  end

  always_ff @(posedge clk) begin
    if (commit_read) begin
      walk_data_index_q <= walk_index_q;
    end
  end

  // Check each entry against the cycle time and the entry before it
  assign walk_entry_bad = (table_tracker_entry.start >= table_tracker_entry.stop) ||
      (table_tracker_entry.stop > commit_cycle_q) ||
      ((walk_data_index_q != '0) && (table_tracker_entry.start < walk_stop_q));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      table_bad_q <= 1'b0;
    end else if (commit_start) begin
      table_bad_q <= 1'b0;
    end else if (walk_data_q && (walk_data_index_q < commit_count_q) && walk_entry_bad) begin
      table_bad_q <= 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (walk_data_q) begin
      walk_stop_q <= table_tracker_entry.stop;
    end
  end

  always_ff @(posedge clk) begin
    if (commit_start) begin
      commit_count_q <= regs_tracker_count;
      commit_cycle_q <= regs_tracker_cycle_time;
      commit_base_q  <= regs_tracker_base;
    end
  end

  // Place the first new window from admin entry 0
  always_ff @(posedge clk) begin
    if (commit_state_q == COMMIT_WALK) begin
      commit_limit_base_q <= bt_difference(commit_base_q, booker_tracker_guard_period);
    end
  end

  always_ff @(posedge clk) begin
    if (walk_data_q && (walk_data_index_q == '0)) begin
      commit_first_limit_q <= commit_limit_base_q + ns_to_bt(table_tracker_entry.start);
    end
  end

  // Refuse a malformed table, or one whose first window would fall on bookings already made
  // The check runs at least three cycles after the tracker stopped offering windows, so every
  // best-effort step started on the old windows has updated next-free by then.
  assign commit_lead_short = book_before(BOOK_W, commit_first_limit_q, calendar_tracker_next_free);
  assign commit_refuse = (commit_state_q == COMMIT_CHECK) && (commit_count_q != '0) &&
      (table_bad_q || commit_lead_short);
  assign commit_accept = (commit_state_q == COMMIT_CHECK) && !commit_refuse;

  // Drop held windows that start at or after the base time
  always_comb begin
    for (int unsigned index = 0; index < WINDOW_SLOTS; index++) begin
      stale[index] = (filled_t'(index) < filled_q) &&
          !book_before(BOOK_W, slot_q[index].start, commit_base_q);
    end
    if (stale[0]) begin
      kept = 2'd0;
    end else if (stale[1]) begin
      kept = 2'd1;
    end else if (stale[2]) begin
      kept = 2'd2;
    end else begin
      kept = filled_q;
    end
  end

  assign switch_now = commit_accept && ((oper_count_q == '0) || (|stale));

  // Read the next entry of the table in use
  assign fetch_read = booker_tracker_read_slot && (commit_state_q == COMMIT_IDLE) &&
      (oper_count_q != '0) && (filled_q != filled_t'(WINDOW_SLOTS)) && !fetch_reading_q;
  assign tracker_table_read = fetch_read || commit_read;
  assign tracker_table_address = commit_read ? {!oper_half_q, window_index_t'(walk_index_q)} :
      {oper_half_q, fetch_index_q};

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fetch_reading_q <= 1'b0;
    end else begin
      fetch_reading_q <= fetch_read;
    end
  end

  // Place the fetched entry in LT, with bases prepared a cycle ahead
  assign fetched.start = fetch_base_q + ns_to_bt(table_tracker_entry.start);
  assign fetched.stop = fetch_base_q + ns_to_bt(table_tracker_entry.stop);
  assign fetched.guard = fetch_guard_base_q + ns_to_bt(table_tracker_entry.start);
  assign fetched.limit = fetch_limit_base_q + ns_to_bt(table_tracker_entry.start);

  // An old window at or after the base time hands over to the committed table
  assign fetch_stale = armed_q && !book_before(
      BOOK_W, ns_to_bt(table_tracker_entry.start), switch_offset_q
  );
  assign fetch_switch = fetch_reading_q && fetch_stale;
  assign fetch_keep = fetch_reading_q && !fetch_stale;
  assign fetch_last = (32'(fetch_index_q) + 1) >= 32'(oper_count_q);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fetch_index_q <= '0;
      fetch_base_q  <= '0;
    end else if (switch_now) begin
      fetch_index_q <= '0;
      fetch_base_q  <= commit_base_q;
    end else if (fetch_switch) begin
      fetch_index_q <= '0;
      fetch_base_q  <= admin_base_q;
    end else if (fetch_keep) begin
      if (fetch_last) begin
        fetch_index_q <= '0;
        fetch_base_q  <= fetch_base_q + ns_to_bt(oper_cycle_q);
      end else begin
        fetch_index_q <= fetch_index_q + 1'b1;
      end
    end
  end

  // Follow the base in the cycles between reads, which come at most every other cycle
  always_ff @(posedge clk) begin
    if (fetch_keep && fetch_last) begin
      fetch_guard_base_q <= fetch_guard_base_q + ns_to_bt(oper_cycle_q);
      fetch_limit_base_q <= fetch_limit_base_q + ns_to_bt(oper_cycle_q);
    end else begin
      fetch_guard_base_q <= bt_difference(fetch_base_q, booker_tracker_guard);
      fetch_limit_base_q <= bt_difference(fetch_base_q, booker_tracker_guard_period);
    end
  end

  always_ff @(posedge clk) begin
    switch_offset_q <= bt_difference(admin_base_q, fetch_base_q);
  end

  // Table in use and table waiting
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      oper_half_q   <= 1'b0;
      oper_count_q  <= '0;
      oper_cycle_q  <= '0;
      armed_q       <= 1'b0;
      admin_count_q <= '0;
      admin_cycle_q <= '0;
      admin_base_q  <= '0;
    end else if (switch_now) begin
      oper_half_q  <= !oper_half_q;
      oper_count_q <= commit_count_q;
      oper_cycle_q <= commit_cycle_q;
    end else if (commit_accept) begin
      armed_q       <= 1'b1;
      admin_count_q <= commit_count_q;
      admin_cycle_q <= commit_cycle_q;
      admin_base_q  <= commit_base_q;
    end else if (fetch_switch) begin
      oper_half_q  <= !oper_half_q;
      oper_count_q <= admin_count_q;
      oper_cycle_q <= admin_cycle_q;
      armed_q      <= 1'b0;
    end
  end

  // Pass the current window once the horizon reaches its end and the next two are known
  assign advance = (commit_state_q == COMMIT_IDLE) && (filled_q != '0) && !book_before(
      BOOK_W, horizon_q, slot_q[0].stop
  ) && ((filled_q == filled_t'(WINDOW_SLOTS)) || (oper_count_q == '0));

  always_comb begin
    slot_next   = slot_q;
    filled_next = filled_q;
    if (advance) begin
      for (int unsigned index = 0; index + 1 < WINDOW_SLOTS; index++) begin
        slot_next[index] = slot_q[index+1];
      end
      filled_next = filled_q - 1'b1;
    end
    if (fetch_keep) begin
      for (int unsigned index = 0; index < WINDOW_SLOTS; index++) begin
        if (filled_t'(index) == filled_next) begin
          slot_next[index] = fetched;
        end
      end
      filled_next = filled_next + 1'b1;
    end
    if (switch_now) begin
      filled_next = kept;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      filled_q <= '0;
    end else begin
      filled_q <= filled_next;
    end
  end

  always_ff @(posedge clk) begin
    if (advance || fetch_keep) begin
      slot_q <= slot_next;
    end
  end

  // Remember the end of the last window passed until next-free has left it behind
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      passed_valid_q <= 1'b0;
      passed_stop_q  <= '0;
    end else if (advance) begin
      passed_valid_q <= 1'b1;
      passed_stop_q  <= slot_q[0].stop;
    end else if (!book_before(BOOK_W, calendar_tracker_next_free, passed_stop_q)) begin
      passed_valid_q <= 1'b0;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      horizon_q <= '0;
    end else begin
      horizon_q <= book_max(BOOK_W, booker_tracker_horizon, calendar_tracker_next_free);
    end
  end

  // Windows offered to the calendar
  assign tracker_calendar_view.ready = (commit_state_q == COMMIT_IDLE) &&
      ((filled_q >= 2'd2) || (oper_count_q == '0));
  assign tracker_calendar_view.passed_valid = passed_valid_q;
  assign tracker_calendar_view.passed_stop = passed_stop_q;
  assign tracker_calendar_view.current.valid = filled_q >= 2'd1;
  assign tracker_calendar_view.current.stop = slot_q[0].stop;
  assign tracker_calendar_view.current.guard = slot_q[0].guard;
  assign tracker_calendar_view.current.limit = slot_q[0].limit;
  assign tracker_calendar_view.next.valid = filled_q >= 2'd2;
  assign tracker_calendar_view.next.stop = slot_q[1].stop;
  assign tracker_calendar_view.next.guard = slot_q[1].guard;
  assign tracker_calendar_view.next.limit = slot_q[1].limit;
  assign tracker_calendar_view.cycle_time = (armed_q && (admin_cycle_q > oper_cycle_q)) ?
      admin_cycle_q : oper_cycle_q;

  assign tracker_table_admin_half = !oper_half_q;
  assign tracker_table_locked = armed_q || (commit_state_q != COMMIT_IDLE);
  assign tracker_calendar_commit = commit_accept;
  assign tracker_stats_refused = (regs_tracker_commit && commit_bad) || commit_refuse;

endmodule
