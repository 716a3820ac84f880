// Guarded window proof
module hfg_formal_guard_window
  import hfg_pkg::*;
  import hfg_booker_pkg::*;
#(
    parameter bit FIXED_BYTE_TIME = 1'b0,
    parameter bit FIXED_SETTINGS  = 1'b0,
    parameter bit LEMMAS          = 1'b0,
    // Facts of each booking that this proof asserts, one bit each
    parameter logic [9:0] FACTS   = '1
) (
    input logic                           clk,
    input incr_t                          free_increment,
    input byte_time_t     [NUM_PORTS-1:0] free_byte_time,
    input config_t                        free_config,
    input logic                           free_header_valid,
    input book_req_t                      free_header,
    input logic           [NUM_PORTS-1:0] free_tail_valid,
    input book_req_t      [NUM_PORTS-1:0] free_tail,
    input logic           [NUM_PORTS-1:0] free_launch_ready,
    input logic                           free_release_ready,
    input logic                           free_window_write,
    input window_write_t                  free_window_write_data,
    input logic                           free_window_commit,
    input window_commit_t                 free_window_commit_data,
    input window_view_t   [NUM_PORTS-1:0] free_view,
    input logic           [NUM_PORTS-1:0] free_accept,
    input logic           [NUM_PORTS-1:0] free_advance,
    input window_entry_t  [NUM_PORTS-1:0][WINDOW_ENTRIES-1:0] free_entries
);

  // A schedule cycle is at least 2^21 ns long, longer than any booking reaches ahead
  localparam int unsigned MIN_CYCLE_NS = 1 << 21;

  // A table is committed with its base time less than 2^24 ns ahead, so a base and a cycle
  // (below 2^25 ns) stay well inside half the booking time range
  localparam bt_t BASE_LEAD = bt_t'(1) << (BT_FRAC_W + 24);

  logic                           rst_n;
  bt_t                            time_bt_now;
  bt_t                            time_bt_setup;
  bt_t                            time_bt_period;
  byte_time_t     [NUM_PORTS-1:0] time_byte_time;
  config_t                        regs_config;
  logic                           mode_booker_header_valid;
  book_req_t                      mode_booker_header;
  logic                           booker_mode_header_result_valid;
  header_result_t                 booker_mode_header_result;
  logic           [NUM_PORTS-1:0] mode_booker_tail_valid;
  book_req_t      [NUM_PORTS-1:0] mode_booker_tail;
  logic           [NUM_PORTS-1:0] booker_mode_tail_ready;
  logic           [NUM_PORTS-1:0] booker_launch_valid;
  departure_t     [NUM_PORTS-1:0] booker_launch_departure;
  logic           [NUM_PORTS-1:0] launch_booker_ready;
  logic                           booker_buffer_release_valid;
  release_req_t                   booker_buffer_release;
  logic                           buffer_booker_release_ready;
  bt_t                            guard;

  hfg_formal_booker_bench #(
      .FIXED_BYTE_TIME(FIXED_BYTE_TIME),
      .FIXED_SETTINGS (FIXED_SETTINGS),
      .LEMMAS         (LEMMAS)
  ) bench (
      .clk                            (clk),
      .free_increment                 (free_increment),
      .free_byte_time                 (free_byte_time),
      .free_config                    (free_config),
      .free_header_valid              (free_header_valid),
      .free_header                    (free_header),
      .free_tail_valid                (free_tail_valid),
      .free_tail                      (free_tail),
      .free_launch_ready              (free_launch_ready),
      .free_release_ready             (free_release_ready),
      .free_window_write              (free_window_write),
      .free_window_write_data         (free_window_write_data),
      .free_window_commit             (free_window_commit),
      .free_window_commit_data        (free_window_commit_data),
      .rst_n                          (rst_n),
      .time_bt_now                    (time_bt_now),
      .time_bt_setup                  (time_bt_setup),
      .time_bt_period                 (time_bt_period),
      .time_byte_time                 (time_byte_time),
      .regs_config                    (regs_config),
      .mode_booker_header_valid       (mode_booker_header_valid),
      .mode_booker_header             (mode_booker_header),
      .booker_mode_header_result_valid(booker_mode_header_result_valid),
      .booker_mode_header_result      (booker_mode_header_result),
      .mode_booker_tail_valid         (mode_booker_tail_valid),
      .mode_booker_tail               (mode_booker_tail),
      .booker_mode_tail_ready         (booker_mode_tail_ready),
      .booker_launch_valid            (booker_launch_valid),
      .booker_launch_departure        (booker_launch_departure),
      .launch_booker_ready            (launch_booker_ready),
      .booker_buffer_release_valid    (booker_buffer_release_valid),
      .booker_buffer_release          (booker_buffer_release),
      .buffer_booker_release_ready    (buffer_booker_release_ready)
  );

  assign guard = latency_to_bt(regs_config.guard_band);

  // Window of the committed table by cycle base and index, as the contract keeps it
  typedef struct packed {
    bt_t           base;
    window_index_t index;
  } place_t;

  // Keep the guard band below 2^16 ns, as its register allows
  always_comb begin
    assume (regs_config.guard_band < latency_t'(32'hFFFF_0000));
  end

  // One table per port, committed once, inside the cycle and with its base near now
  // The entries are free, and the tracker stand-in takes the table at the commit.
  for (genvar port = 0; port < NUM_PORTS; port++) begin : g_port
    window_entry_t [WINDOW_ENTRIES-1:0] entries;
    window_entry_t [WINDOW_ENTRIES-1:0] entry_q;
    logic                               commit_asked_q;
    logic                               active_q;
    window_count_t                      count_q;
    bt_t                                cycle_q;
    bt_t                                cursor_q;
    place_t                             place_q;
    window_t                            current_expected_q;
    window_t                            next_expected_q;
    place_t                             previous_q;
    logic                               stepped_q;
    logic                               held_q;
    logic                               commit;
    logic                               push;
    logic                               best_effort;
    departure_t                         departure;
    fine_t                              finish;

    assign commit = free_window_commit && free_window_commit_data.port == port_t'(port);

    // Drive the tracker stand-in from free inputs
    assign bench.booker.g_calendar[port].window_tracker.free_view = free_view[port];
    assign bench.booker.g_calendar[port].window_tracker.free_accept = free_accept[port];
    assign bench.booker.g_calendar[port].window_tracker.free_advance = free_advance[port];
    assign bench.booker.g_calendar[port].window_tracker.free_entries = free_entries[port];
    assign entries = free_entries[port];
    assign entry_q = bench.booker.g_calendar[port].window_tracker.view_contract.entry_q;
    assign active_q = bench.booker.g_calendar[port].window_tracker.view_contract.active_q;

    always_comb begin
      if (rst_n && commit) begin
        assume (!commit_asked_q);
        assume (free_window_commit_data.count != '0);
        assume (32'(free_window_commit_data.count) <= WINDOW_ENTRIES);
        assume (32'(free_window_commit_data.cycle_time) >= MIN_CYCLE_NS);
        assume (!bt_before(free_window_commit_data.base, time_bt_now));
        assume (bt_before(free_window_commit_data.base, time_bt_now + BASE_LEAD));
        for (int unsigned index = 0; index < WINDOW_ENTRIES; index++) begin
          if (index < 32'(free_window_commit_data.count)) begin
            assume (entries[index].start < entries[index].stop);
            assume (entries[index].stop <= free_window_commit_data.cycle_time);
            if (index > 0) begin
              assume (entries[index-1].stop <= entries[index].start);
            end
          end
        end
      end
    end

    // Keep the cycle that now lies in
    always_ff @(posedge clk) begin
      if (!rst_n) begin
        commit_asked_q <= 1'b0;
      end else begin
        if (commit) begin
          commit_asked_q <= 1'b1;
          count_q <= free_window_commit_data.count;
          cycle_q <= bt_t'(free_window_commit_data.cycle_time) << BT_FRAC_W;
          cursor_q <= free_window_commit_data.base;
        end
        if (commit_asked_q && !bt_before(time_bt_now, cursor_q + cycle_q)) begin
          cursor_q <= cursor_q + cycle_q;
        end
      end
    end

    // Take each booking and its end
    assign push = bench.booker.g_calendar[port].calendar.push;
    assign departure = bench.booker.g_calendar[port].calendar.departure;
    assign best_effort = !departure.protect;
    assign finish = bench.booker.g_calendar[port].calendar.book_tail ?
        bench.booker.g_calendar[port].calendar.tail_finish :
        bench.booker.g_calendar[port].calendar.header_finish;

    // Reach a best-effort booking with the windows in force
    always_comb begin
      if (rst_n) begin
        cover (active_q && push && best_effort);
        cover (active_q && push && best_effort && !departure.cut_through);
        cover (active_q && push && best_effort &&
               bench.booker.g_calendar[port].window_tracker.view_contract.passed_valid_q);
        cover (active_q && bench.booker.g_calendar[port].calendar.tail_hold);
        cover (active_q && push && best_effort && held_q);
        cover (active_q && push && best_effort && !departure.cut_through &&
               (bench.booker.g_calendar[port].calendar.departure_count != '0));
      end
    end

    // Note a best-effort request held by a window until it is booked or dropped
    always_ff @(posedge clk) begin
      if (!rst_n) begin
        held_q <= 1'b0;
      end else if (bench.booker.g_calendar[port].calendar.tail_hold) begin
        held_q <= 1'b1;
      end else if (bench.booker.g_calendar[port].calendar.best_effort_pop) begin
        held_q <= 1'b0;
      end
    end

    // Take the split adders of the window check and the calendar as the plain sums and
    // differences that guard_window/arith proves them equal to, for every input
    always_comb begin
      assume (fine_split_join(fine_split_difference(
          bt_to_fine(bench.booker.g_calendar[port].calendar.window_check.tracker_check_current.limit),
          bench.booker.g_calendar[port].calendar.window_check.calendar_check_head_duration,
          bench.booker.g_calendar[port].calendar.window_check.head_offset
      )) == bt_to_fine(
          bench.booker.g_calendar[port].calendar.window_check.tracker_check_current.limit
      ) - fine_t'(
          bench.booker.g_calendar[port].calendar.window_check.calendar_check_head_duration
      ) - bt_to_fine(
          bench.booker.g_calendar[port].calendar.window_check.head_offset
      ));
      assume (fine_split_join(fine_split_difference(
          bt_to_fine(bench.booker.g_calendar[port].calendar.window_check.tracker_check_next.limit),
          bench.booker.g_calendar[port].calendar.window_check.calendar_check_head_duration,
          bench.booker.g_calendar[port].calendar.window_check.head_offset
      )) == bt_to_fine(
          bench.booker.g_calendar[port].calendar.window_check.tracker_check_next.limit
      ) - fine_t'(
          bench.booker.g_calendar[port].calendar.window_check.calendar_check_head_duration
      ) - bt_to_fine(
          bench.booker.g_calendar[port].calendar.window_check.head_offset
      ));
      assume (fine_split_join(fine_split_sum(
          bench.booker.g_calendar[port].calendar.next_free_q,
          bench.booker.g_calendar[port].calendar.step_q.duration,
          bench.booker.g_calendar[port].calendar.offset
      )) == bench.booker.g_calendar[port].calendar.next_free_q + fine_t'(
          bench.booker.g_calendar[port].calendar.step_q.duration
      ) + bt_to_fine(
          bench.booker.g_calendar[port].calendar.offset
      ));
    end

    // Note the window the calendar is at, and the one it passed last, when a step starts
    always_ff @(posedge clk) begin
      if (bench.booker.g_calendar[port].calendar.start) begin
        place_q    <= bench.booker.g_calendar[port].window_tracker.view_contract.current_q;
        previous_q <= bench.booker.g_calendar[port].window_tracker.view_contract.previous_q;
        stepped_q  <= bench.booker.g_calendar[port].window_tracker.view_contract.stepped_q;
        current_expected_q <= '{
            valid: 1'b1,
            stop: bench.booker.g_calendar[port].window_tracker.view_contract.current_stop,
            guard: bench.booker.g_calendar[port].window_tracker.view_contract.current_start -
                bench.booker.guard_q,
            limit: bench.booker.g_calendar[port].window_tracker.view_contract.current_start -
                bench.booker.guard_period_q
        };
        next_expected_q <= '{
            valid: 1'b1,
            stop: bench.booker.g_calendar[port].window_tracker.view_contract.next_stop,
            guard: bench.booker.g_calendar[port].window_tracker.view_contract.next_start -
                bench.booker.guard_q,
            limit: bench.booker.g_calendar[port].window_tracker.view_contract.next_start -
                bench.booker.guard_period_q
        };
      end
    end

    // Give the facts of every best-effort booking made while the table is in force
    hfg_formal_guard_facts #(
        .CHECKED(FACTS)
    ) facts (
        .check         (rst_n && active_q && push && best_effort),
        .count         (count_q),
        .table_base    (bench.booker.g_calendar[port].window_tracker.view_contract.base_q),
        .cycle_time    (bench.booker.g_calendar[port].window_tracker.view_contract.cycle_q),
        .entries       (entry_q),
        .cursor        (cursor_q),
        .stepped       (stepped_q),
        .place_base    (place_q.base),
        .place_index   (place_q.index),
        .previous_base (previous_q.base),
        .previous_index(previous_q.index),
        .current_seen  (bench.booker.g_calendar[port].calendar.window_check.current_q),
        .next_seen     (bench.booker.g_calendar[port].calendar.window_check.next_q),
        .current_expected(current_expected_q),
        .next_expected (next_expected_q),
        .guard         (guard),
        .period        (time_bt_period),
        .guard_period  (bench.booker.guard_period_q),
        .start         (departure.start),
        .finish        (finish)
    );
  end

endmodule
