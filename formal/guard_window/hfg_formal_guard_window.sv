// Guarded window proof
module hfg_formal_guard_window
  import hfg_pkg::*;
  import hfg_booker_pkg::*;
#(
    parameter bit FIXED_BYTE_TIME = 1'b0,
    parameter bit FIXED_SETTINGS  = 1'b0,
    parameter bit LEMMAS          = 1'b0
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
    input window_commit_t                 free_window_commit_data
);

  // A schedule cycle is at least 2^21 ns long, longer than any booking reaches ahead, so the
  // windows of four cycles around now cover every booking
  localparam int unsigned MIN_CYCLE_NS = 1 << 21;
  localparam int unsigned CYCLES = 4;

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

  // Register writes come from APB transfers, so two never arrive in consecutive cycles
  logic written_last_q;

  always_ff @(posedge clk) begin
    written_last_q <= rst_n && free_window_write;
  end

  always_comb begin
    if (written_last_q) begin
      assume (!free_window_write);
    end
  end

  // Keep the guard band below 2^16 ns, as its register allows
  always_comb begin
    assume (regs_config.guard_band < latency_t'(32'hFFFF_0000));
  end

  // One table per port: every entry written first, then one commit, in order and inside the
  // cycle
  for (genvar port = 0; port < NUM_PORTS; port++) begin : g_port
    window_entry_t [WINDOW_ENTRIES-1:0] entry_q;
    logic          [WINDOW_ENTRIES-1:0] written_q;
    logic                               commit_asked_q;
    logic                               active_q;
    window_count_t                      count_q;
    bt_t                                cycle_q;
    bt_t                                cursor_q;
    logic                               advanced_q;
    logic                               write;
    logic                               commit;
    logic                               committed;
    logic                               push;
    logic                               best_effort;
    departure_t                         departure;
    fine_t                              finish;
    bt_t                                finish_bt;

    assign write = free_window_write && free_window_write_data.port == port_t'(port);
    assign commit = free_window_commit && free_window_commit_data.port == port_t'(port);
    assign committed = bench.booker.g_calendar[port].window_tracker.tracker_calendar_commit;

    always_comb begin
      if (write) begin
        assume (!commit_asked_q && !commit);
      end
      if (commit) begin
        assume (!commit_asked_q);
        assume (free_window_commit_data.count != '0);
        assume (32'(free_window_commit_data.count) <= WINDOW_ENTRIES);
        assume (32'(free_window_commit_data.cycle_time) >= MIN_CYCLE_NS);
        assume (!bt_before(free_window_commit_data.base, time_bt_now));
        assume (bt_before(free_window_commit_data.base, time_bt_now + BASE_LEAD));
        for (int unsigned index = 0; index < WINDOW_ENTRIES; index++) begin
          if (index < 32'(free_window_commit_data.count)) begin
            assume (written_q[index]);
            assume (entry_q[index].start < entry_q[index].stop);
            assume (entry_q[index].stop <= free_window_commit_data.cycle_time);
            if (index > 0) begin
              assume (entry_q[index-1].stop <= entry_q[index].start);
            end
          end
        end
      end
    end

    // Keep the shadow table and the cycle that now lies in
    always_ff @(posedge clk) begin
      if (!rst_n) begin
        commit_asked_q <= 1'b0;
        active_q <= 1'b0;
        advanced_q <= 1'b0;
        written_q <= '0;
      end else begin
        if (write) begin
          entry_q[free_window_write_data.index]   <= free_window_write_data.entry;
          written_q[free_window_write_data.index] <= 1'b1;
        end
        if (commit) begin
          commit_asked_q <= 1'b1;
          count_q <= free_window_commit_data.count;
          cycle_q <= bt_t'(free_window_commit_data.cycle_time) << BT_FRAC_W;
          cursor_q <= free_window_commit_data.base;
        end
        if (committed) begin
          active_q <= 1'b1;
        end
        if (commit_asked_q && !bt_before(time_bt_now, cursor_q + cycle_q)) begin
          cursor_q   <= cursor_q + cycle_q;
          advanced_q <= 1'b1;
        end
      end
    end

    // Test every best-effort booking against the windows of the cycles around now
    assign push = bench.booker.g_calendar[port].calendar.push;
    assign departure = bench.booker.g_calendar[port].calendar.departure;
    assign best_effort = !departure.protect;
    assign finish = bench.booker.g_calendar[port].calendar.book_tail ?
        bench.booker.g_calendar[port].calendar.tail_finish :
        bench.booker.g_calendar[port].calendar.header_finish;
    assign finish_bt = finish[FINE_W-1-:BT_W] + bt_t'(finish[RESIDUE_W-1:0] != '0);

    // Reach a best-effort booking with the windows in force
    always_comb begin
      if (rst_n) begin
        cover (active_q && push && best_effort);
      end
    end

    always_comb begin
      for (int cycle = -1; cycle < int'(CYCLES) - 1; cycle++) begin
        for (int unsigned index = 0; index < WINDOW_ENTRIES; index++) begin
          bt_t window_start;
          bt_t window_stop;
          window_start = cursor_q + bt_t'(cycle) * cycle_q +
              (bt_t'(entry_q[index].start) << BT_FRAC_W);
          window_stop = cursor_q + bt_t'(cycle) * cycle_q +
              (bt_t'(entry_q[index].stop) << BT_FRAC_W);
          if (rst_n && active_q && push && best_effort && index < 32'(count_q) &&
              (cycle >= 0 || advanced_q)) begin
            // No best-effort frame enters a guarded window
            assert (!bt_before(
                window_start - guard - time_bt_period, finish_bt
            ) || !bt_before(
                departure.start, window_stop
            ));
          end
        end
      end
    end
  end

endmodule
