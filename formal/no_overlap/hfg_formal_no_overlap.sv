// Booking overlap proof
module hfg_formal_no_overlap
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

  // Check every booking against the end of the one before on its port
  for (genvar port = 0; port < NUM_PORTS; port++) begin : g_port
    logic       push;
    logic       book_tail;
    departure_t departure;
    fine_t      finish;
    fine_t      next_free_q;
    logic       booked_q;
    bt_t        end_q;

    assign push = bench.booker.g_calendar[port].calendar.push;
    assign book_tail = bench.booker.g_calendar[port].calendar.book_tail;
    assign departure = bench.booker.g_calendar[port].calendar.departure;
    assign finish = book_tail ? bench.booker.g_calendar[port].calendar.tail_finish :
        bench.booker.g_calendar[port].calendar.header_finish;
    assign next_free_q = bench.booker.g_calendar[port].calendar.next_free_q;

    // Remember where the last booking ends, and let it go once it lies in the past
    always_ff @(posedge clk) begin
      if (!rst_n) begin
        booked_q <= 1'b0;
        end_q <= '0;
      end else if (push) begin
        booked_q <= 1'b1;
        end_q <= finish[FINE_W-1-:BT_W];
      end else if (bt_before(end_q, time_bt_now)) begin
        end_q <= time_bt_now;
      end
    end

    always_comb begin
      if (rst_n) begin
        // Keep the remembered end on the next-free time, which the calendar books from
        if (LEMMAS) begin
          assert (end_q == next_free_q[FINE_W-1-:BT_W]);
        end

        // No booking starts before the last one on its port ends
        if (push && booked_q) begin
          assert (!bt_before(departure.start, end_q));
        end
      end
    end
  end

endmodule
