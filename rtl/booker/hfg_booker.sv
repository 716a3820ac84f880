// Egress slot booker
module hfg_booker
  import hfg_pkg::*;
  import hfg_booker_pkg::*;
#(
    parameter int unsigned BOOK_NS_W = BT_NS_W
) (
    input  logic                                          clk,
    input  logic                                          rst_n,
    input  logic                                          mode_booker_header_valid,
    input  book_req_t                                     mode_booker_header,
    output logic                                          booker_mode_header_result_valid,
    output header_result_t                                booker_mode_header_result,
    input  logic           [NUM_PORTS-1:0]                mode_booker_tail_valid,
    input  book_req_t      [NUM_PORTS-1:0]                mode_booker_tail,
    output logic           [NUM_PORTS-1:0]                booker_mode_tail_ready,
    output logic           [NUM_PORTS-1:0]                booker_mode_tail_drop,
    // Tail requests booked or dropped for want of a gap, one-hot by ingress per egress
    output logic           [NUM_PORTS-1:0][NUM_PORTS-1:0] booker_mode_tail_done,
    input  bt_t                                           time_booker_now,
    input  bt_t                                           time_booker_setup,
    input  bt_t                                           time_booker_period,
    input  byte_time_t     [NUM_PORTS-1:0]                time_booker_byte_time,
    // Only the overheads, the minimum latency, the PTP margin and the guard band are used here.
    /* verilator lint_off UNUSEDSIGNAL */
    input  config_t                                       regs_booker_config,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                                          regs_booker_window_write,
    input  window_write_t                                 regs_booker_window_write_data,
    input  logic                                          regs_booker_window_commit,
    input  window_commit_t                                regs_booker_window_commit_data,
    output logic           [NUM_PORTS-1:0]                booker_regs_window_pending,
    output logic           [NUM_PORTS-1:0]                booker_launch_valid,
    output departure_t     [NUM_PORTS-1:0]                booker_launch_departure,
    input  logic           [NUM_PORTS-1:0]                launch_booker_ready,
    output logic                                          booker_buffer_release_valid,
    output release_req_t                                  booker_buffer_release,
    input  logic                                          buffer_booker_release_ready,
    output booker_event_t  [NUM_PORTS-1:0]                booker_stats_event
);

  localparam int unsigned BOOK_W = BOOK_NS_W + BT_FRAC_W;

  // A narrower booking time must still hold the longest booking lead within a quarter range
  if (BOOK_NS_W < 21 || BOOK_NS_W > BT_NS_W) begin : g_bad_book_width
    $error("hfg_booker BOOK_NS_W must lie from 21 to BT_NS_W");
  end

  // First header stage: duration products and the PTP-adjusted departure
  typedef struct packed {
    book_req_t      request;
    bt_t            departure_adjusted;
    products_t      products;
    overhead_time_t overhead_time;
  } header_first_t;

  // Later header stages: booking end and duration
  typedef struct packed {
    book_req_t request;
    fine_t     finish;
    duration_t duration;
  } header_later_t;

  // Time terms
  bt_t                                           gap_q;
  bt_t                                           setup_horizon_q;
  bt_t                                           horizon_q;
  bt_t                                           horizon_ptp_q;
  bt_t                                           past_q;
  bt_t                                           past_ptp_q;
  overhead_time_t [NUM_PORTS-1:0]                overhead_time_q;
  bt_t                                           guard_q;
  bt_t                                           guard_period_q;
  logic                                          read_slot_q;

  // Header pipeline
  byte_time_t                                    header_byte_time;
  overhead_time_t                                header_overhead_time;
  bt_t                                           header_departure_adjusted;
  header_offer_t  [          1:0]                header_offer;
  logic                                          first_valid_q;
  logic                                          first_taken_q;
  header_first_t                                 header_first_q;
  logic                                          second_valid_q;
  header_later_t                                 header_second_q;
  logic                                          third_valid_q;
  header_later_t                                 header_third_q;
  logic                                          third_granted_q;
  logic                                          result_valid_q;
  header_result_t                                result_q;
  book_req_t      [          1:0]                header_request;
  fine_t          [          1:0]                header_finish;
  duration_t      [          1:0]                header_duration;
  duration_t                                     first_duration;
  duration_pair_t                                first_words;

  // Calendar outputs
  logic           [NUM_PORTS-1:0]                take_first;
  logic           [NUM_PORTS-1:0]                grant_second;
  logic           [NUM_PORTS-1:0]                grant_third;
  logic           [NUM_PORTS-1:0][NUM_PORTS-1:0] tail_ready;
  logic           [NUM_PORTS-1:0][NUM_PORTS-1:0] tail_drop;
  logic           [NUM_PORTS-1:0]                release_want;
  logic           [NUM_PORTS-1:0]                release_grant;
  logic           [NUM_PORTS-1:0]                release_valid;
  release_req_t   [NUM_PORTS-1:0]                release_request;

  // Release register
  logic                                          release_free;
  port_t                                         release_pointer_q;
  logic                                          release_valid_q;
  release_req_t                                  release_q;
  release_req_t                                  release_next;

  // Register the PTP gap and the booking horizon of the next cycle
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      gap_q <= '0;
      setup_horizon_q <= '0;
      horizon_q <= '0;
      horizon_ptp_q <= '0;
    end else begin
      gap_q <= bt_sum(time_booker_period, latency_to_bt(regs_booker_config.ptp_margin));
      setup_horizon_q <= time_booker_setup + latency_to_bt(regs_booker_config.min_latency);
      horizon_q <= setup_horizon_q;
      horizon_ptp_q <= bt_difference(setup_horizon_q, gap_q);
    end
  end

  // Keep a time already past, alone and less the PTP gap, to stand in for late earliest times
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      past_q <= '0;
      past_ptp_q <= '0;
    end else begin
      past_q <= time_booker_now;
      past_ptp_q <= bt_difference(time_booker_now, gap_q);
    end
  end

  // Guard band, alone and with one period, for the window bounds
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      guard_q <= '0;
      guard_period_q <= '0;
    end else begin
      guard_q <= latency_to_bt(regs_booker_config.guard_band);
      guard_period_q <= bt_sum(latency_to_bt(regs_booker_config.guard_band), time_booker_period);
    end
  end

  // Give window table reads and software writes alternate cycles
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_slot_q <= 1'b0;
    end else begin
      read_slot_q <= !read_slot_q;
    end
  end

  // Multiply each port's overhead by its byte time, leaving the final add to the duration sum
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      overhead_time_q <= '0;
    end else begin
      for (int unsigned port = 0; port < NUM_PORTS; port++) begin
        overhead_time_q[port] <=
            overhead_product(regs_booker_config.port[port].overhead, time_booker_byte_time[port]);
      end
    end
  end

  // Select the egress byte time of the header request
  always_comb begin
    header_byte_time = '0;
    header_overhead_time = '0;
    for (int unsigned port = 0; port < NUM_PORTS; port++) begin
      if (mode_booker_header.egress == port_t'(port)) begin
        header_byte_time = time_booker_byte_time[port];
        header_overhead_time = overhead_time_q[port];
      end
    end
  end

  assign header_departure_adjusted = mode_booker_header.status.ptp_event ? bt_difference(
      mode_booker_header.earliest, gap_q
  ) : mode_booker_header.earliest;

  // Offer a header in its first two cycles, unless the launcher could no longer meet it
  assign header_offer[0].valid = mode_booker_header_valid && !book_before(
      BOOK_W, mode_booker_header.earliest, time_booker_setup
  );
  assign header_offer[0].protect = mode_booker_header.protect;
  assign header_offer[0].ptp = mode_booker_header.status.ptp_event;
  assign header_offer[0].egress = mode_booker_header.egress;
  assign header_offer[0].departure = mode_booker_header.earliest;
  assign header_offer[0].departure_adjusted = header_departure_adjusted;

  assign header_offer[1].valid = first_valid_q && !first_taken_q && !book_before(
      BOOK_W, header_first_q.request.earliest, time_booker_setup
  );
  assign header_offer[1].protect = header_first_q.request.protect;
  assign header_offer[1].ptp = header_first_q.request.status.ptp_event;
  assign header_offer[1].egress = header_first_q.request.egress;
  assign header_offer[1].departure = header_first_q.request.earliest;
  assign header_offer[1].departure_adjusted = header_first_q.departure_adjusted;

  // Start the duration multiply
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      first_valid_q <= 1'b0;
      first_taken_q <= 1'b0;
    end else begin
      first_valid_q <= mode_booker_header_valid;
      first_taken_q <= |take_first;
    end
  end

  always_ff @(posedge clk) begin
    if (mode_booker_header_valid) begin
      header_first_q.request <= mode_booker_header;
      header_first_q.departure_adjusted <= header_departure_adjusted;
      header_first_q.products <= duration_products(mode_booker_header.length, header_byte_time);
      header_first_q.overhead_time <= header_overhead_time;
    end
  end

  // Add the duration to the departure
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      second_valid_q  <= 1'b0;
      third_valid_q   <= 1'b0;
      third_granted_q <= 1'b0;
    end else begin
      second_valid_q  <= first_valid_q;
      third_valid_q   <= second_valid_q;
      third_granted_q <= |grant_second;
    end
  end

  assign first_duration = duration_sum(header_first_q.products, header_first_q.overhead_time);
  assign first_words = duration_fold(header_first_q.products, header_first_q.overhead_time);

  always_ff @(posedge clk) begin
    if (first_valid_q) begin
      header_second_q.request  <= header_first_q.request;
      header_second_q.finish   <= fine_time_words_sum(header_first_q.request.earliest, first_words);
      header_second_q.duration <= first_duration;
    end
  end

  always_ff @(posedge clk) begin
    if (second_valid_q) begin
      header_third_q <= header_second_q;
    end
  end

  assign header_request[0]  = header_second_q.request;
  assign header_request[1]  = header_third_q.request;
  assign header_finish[0]   = header_second_q.finish;
  assign header_finish[1]   = header_third_q.finish;
  assign header_duration[0] = header_second_q.duration;
  assign header_duration[1] = header_third_q.duration;

  // Answer every header exactly four cycles after it arrived
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      result_valid_q <= 1'b0;
    end else begin
      result_valid_q <= third_valid_q;
    end
  end

  always_ff @(posedge clk) begin
    if (third_valid_q) begin
      result_q.ingress <= header_third_q.request.ingress;
      result_q.seq <= header_third_q.request.seq;
      result_q.granted <= third_granted_q || (|grant_third);
    end
  end

  assign booker_mode_header_result_valid = result_valid_q;
  assign booker_mode_header_result = result_q;

  // Calendars, each with its window table and tracker
  for (genvar port = 0; port < NUM_PORTS; port++) begin : g_calendar
    logic            [1:0] grant;
    logic                  table_write;
    logic                  table_commit;
    logic                  table_read;
    window_address_t       table_address;
    window_entry_t         table_entry;
    logic                  admin_half;
    logic                  locked;
    window_view_t          view;
    logic                  committed;
    logic                  refused;
    bt_t                   next_free;
    booker_event_t         calendar_event;

    assign table_write = regs_booker_window_write &&
        (regs_booker_window_write_data.port == port_t'(port));
    assign table_commit = regs_booker_window_commit &&
        (regs_booker_window_commit_data.port == port_t'(port));

    hfg_window_table window_table (
        .clk                     (clk),
        .rst_n                   (rst_n),
        .booker_table_read_slot  (read_slot_q),
        .regs_table_write        (table_write),
        .regs_table_index        (regs_booker_window_write_data.index),
        .regs_table_entry        (regs_booker_window_write_data.entry),
        .tracker_table_admin_half(admin_half),
        .tracker_table_locked    (locked),
        .tracker_table_read      (table_read),
        .tracker_table_address   (table_address),
        .table_tracker_entry     (table_entry)
    );

    hfg_window_tracker #(
        .BOOK_NS_W(BOOK_NS_W)
    ) window_tracker (
        .clk                        (clk),
        .rst_n                      (rst_n),
        .booker_tracker_read_slot   (read_slot_q),
        .regs_tracker_commit        (table_commit),
        .regs_tracker_cycle_time    (regs_booker_window_commit_data.cycle_time),
        .regs_tracker_count         (regs_booker_window_commit_data.count),
        .regs_tracker_base          (regs_booker_window_commit_data.base),
        .booker_tracker_guard       (guard_q),
        .booker_tracker_guard_period(guard_period_q),
        .booker_tracker_horizon     (horizon_q),
        .calendar_tracker_next_free (next_free),
        .tracker_table_read         (table_read),
        .tracker_table_address      (table_address),
        .table_tracker_entry        (table_entry),
        .tracker_table_admin_half   (admin_half),
        .tracker_table_locked       (locked),
        .tracker_calendar_view      (view),
        .tracker_calendar_commit    (committed),
        .tracker_stats_refused      (refused)
    );

    assign booker_regs_window_pending[port] = locked;

    hfg_calendar #(
        .PORT     (port_t'(port)),
        .BOOK_NS_W(BOOK_NS_W)
    ) calendar (
        .clk                          (clk),
        .rst_n                        (rst_n),
        .mode_calendar_tail_valid     (mode_booker_tail_valid),
        .mode_calendar_tail           (mode_booker_tail),
        .calendar_mode_tail_ready     (tail_ready[port]),
        .calendar_mode_tail_drop      (tail_drop[port]),
        .calendar_mode_tail_done      (booker_mode_tail_done[port]),
        .header_calendar_offer        (header_offer),
        .calendar_header_take         (take_first[port]),
        .header_calendar_request      (header_request),
        .header_calendar_finish       (header_finish),
        .header_calendar_duration     (header_duration),
        .calendar_header_grant        (grant),
        .time_calendar_now            (time_booker_now),
        .time_calendar_setup          (time_booker_setup),
        .time_calendar_byte_time      (time_booker_byte_time[port]),
        .booker_calendar_gap          (gap_q),
        .booker_calendar_horizon      (horizon_q),
        .booker_calendar_horizon_ptp  (horizon_ptp_q),
        .booker_calendar_past         (past_q),
        .booker_calendar_past_ptp     (past_ptp_q),
        .booker_calendar_overhead_time(overhead_time_q[port]),
        .tracker_calendar_view        (view),
        .tracker_calendar_commit      (committed),
        .calendar_tracker_next_free   (next_free),
        .calendar_release_want        (release_want[port]),
        .release_calendar_grant       (release_grant[port]),
        .calendar_release_valid       (release_valid[port]),
        .calendar_release             (release_request[port]),
        .calendar_launch_valid        (booker_launch_valid[port]),
        .calendar_launch_departure    (booker_launch_departure[port]),
        .launch_calendar_ready        (launch_booker_ready[port]),
        .calendar_stats_event         (calendar_event)
    );

    assign booker_stats_event[port] = calendar_event | booker_event_t'{
            queue_full_drop: 1'b0,
            no_gap_drop: 1'b0,
            commit_refused: refused
        };

    assign grant_second[port] = grant[0];
    assign grant_third[port] = grant[1];
  end

  // Combine tail ready and intake drops over calendars
  always_comb begin
    booker_mode_tail_ready = '0;
    booker_mode_tail_drop  = '0;
    for (int unsigned port = 0; port < NUM_PORTS; port++) begin
      booker_mode_tail_ready = booker_mode_tail_ready | tail_ready[port];
      booker_mode_tail_drop  = booker_mode_tail_drop | tail_drop[port];
    end
  end

  // Give the release register to one dropping calendar, round-robin
  assign release_free  = !release_valid_q || buffer_booker_release_ready;
  assign release_grant = release_free ? round_robin(release_want, release_pointer_q) : '0;

  always_comb begin
    release_next = '0;
    for (int unsigned port = 0; port < NUM_PORTS; port++) begin
      if (release_valid[port]) begin
        release_next = release_next | release_request[port];
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      release_pointer_q <= '0;
    end else if (|release_grant) begin
      release_pointer_q <= next_port(one_hot_index(release_grant));
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      release_valid_q <= 1'b0;
    end else if (release_free) begin
      release_valid_q <= |release_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (|release_valid) begin
      release_q <= release_next;
    end
  end

  assign booker_buffer_release_valid = release_valid_q;
  assign booker_buffer_release = release_q;

endmodule
