// Booking latency proof
module hfg_formal_book_latency
  import hfg_pkg::*;
  import hfg_booker_pkg::*;
#(
    parameter bit FIXED_BYTE_TIME  = 1'b0,
    parameter bit FIXED_SETTINGS   = 1'b0,
    parameter bit LEMMAS           = 1'b1,
    parameter bit FREE_QUEUE_READS = 1'b0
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

  hfg_formal_booker_bench #(
      .FIXED_BYTE_TIME (FIXED_BYTE_TIME),
      .FIXED_SETTINGS  (FIXED_SETTINGS),
      .LEMMAS          (LEMMAS),
      .FREE_QUEUE_READS(FREE_QUEUE_READS)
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

  // Header requests of the last three cycles, to find the one a cut-through booking grants
  localparam int unsigned HEADER_STAGES = 3;

  logic      [HEADER_STAGES-1:0] header_valid_q;
  book_req_t [HEADER_STAGES-1:0] header_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      header_valid_q <= '0;
    end else begin
      header_valid_q <= {header_valid_q[HEADER_STAGES-2:0], mode_booker_header_valid};
    end
    header_q <= {header_q[HEADER_STAGES-2:0], mode_booker_header};
  end

  // Two header requests of one frame never come within three cycles, as each frame gets one
  always_comb begin
    for (int unsigned stage = 0; stage < HEADER_STAGES; stage++) begin
      if (mode_booker_header_valid && header_valid_q[stage]) begin
        assume (!(header_q[stage].ingress == mode_booker_header.ingress &&
                  header_q[stage].seq == mode_booker_header.seq));
      end
    end
  end

  // Keep the copies on the booker's header pipeline
  always_comb begin
    if (LEMMAS && rst_n) begin
      assert (header_valid_q[0] == bench.booker.first_valid_q);
      assert (header_valid_q[1] == bench.booker.second_valid_q);
      assert (header_valid_q[2] == bench.booker.third_valid_q);
      if (header_valid_q[0]) begin
        assert (header_q[0] == bench.booker.header_first_q.request);
      end
      if (header_valid_q[1]) begin
        assert (header_q[1] == bench.booker.header_second_q.request);
      end
      if (header_valid_q[2]) begin
        assert (header_q[2] == bench.booker.header_third_q.request);
      end
    end
  end

  // Check the start of every booking against the time it was made
  for (genvar port = 0; port < NUM_PORTS; port++) begin : g_port
    logic       push;
    logic       book_tail;
    departure_t departure;
    bt_t        step_earliest;
    logic       header_found;
    bt_t        header_earliest;

    assign push = bench.booker.g_calendar[port].calendar.push;
    assign book_tail = bench.booker.g_calendar[port].calendar.book_tail;
    assign departure = bench.booker.g_calendar[port].calendar.departure;
    assign step_earliest = bench.booker.g_calendar[port].calendar.step_q.earliest;

    // Find the header request of a cut-through booking
    always_comb begin
      header_found = 1'b0;
      header_earliest = '0;
      for (int unsigned stage = 1; stage < HEADER_STAGES; stage++) begin
        if (header_valid_q[stage] && header_q[stage].ingress == departure.ingress &&
            header_q[stage].seq == departure.seq && header_q[stage].egress == port_t'(port)) begin
          header_found = 1'b1;
          header_earliest = header_q[stage].earliest;
        end
      end
    end

    always_comb begin
      if (rst_n && push && book_tail) begin
        // A store-and-forward frame starts no earlier than now plus the minimum latency, and
        // no earlier than its tail plus the store-and-forward latency
        assert (!bt_before(departure.start, time_bt_now + latency_to_bt(regs_config.min_latency)));
        assert (!bt_before(departure.start, step_earliest));
      end
      if (rst_n && push && !book_tail) begin
        // A cut-through frame starts at its arrival plus the cut-through latency, and the
        // launcher has its set-up time
        assert (header_found);
        assert (departure.start == header_earliest);
        assert (!bt_before(departure.start, time_bt_setup));
      end
    end
  end

endmodule
