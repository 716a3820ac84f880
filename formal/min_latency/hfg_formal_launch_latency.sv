// Launch time proof
module hfg_formal_launch_latency
  import hfg_pkg::*;
#(
    parameter int unsigned CHECKED_PORT = 0
) (
    input logic                        clk,
    input incr_t                       free_increment,
    input byte_time_t  [NUM_PORTS-1:0] free_byte_time,
    input config_t                     free_config,
    input logic        [NUM_PORTS-1:0] free_departure_valid,
    input departure_t  [NUM_PORTS-1:0] free_departure,
    input logic        [NUM_PORTS-1:0] free_read_ready,
    input logic        [NUM_PORTS-1:0] free_chunk_valid,
    input read_chunk_t [NUM_PORTS-1:0] free_chunk,
    input logic        [NUM_PORTS-1:0] free_tap_valid,
    input beat_t       [NUM_PORTS-1:0] free_tap_beat,
    input logic        [NUM_PORTS-1:0] free_tap_tail_seen,
    input logic        [NUM_PORTS-1:0] free_tap_tail_bad,
    input logic        [NUM_PORTS-1:0] free_tap_fault,
    input logic        [NUM_PORTS-1:0] free_tx_ready
);

  // A departure reaches the launcher less than 2^21 ns before its start and less than
  // 2^20 ns after it
  localparam bt_t AHEAD = bt_t'(1) << (BT_FRAC_W + 21);
  localparam bt_t BEHIND = bt_t'(1) << (BT_FRAC_W + 20);

  // No departure waits in the launcher until it is 2^24 ns late, because the MAC takes beats
  // when idle and the cell buffer delivers chunks within the read lead
  localparam bt_t AGE_LIMIT = bt_t'(1) << (BT_FRAC_W + 24);

  logic                                        started_q = 1'b0;
  logic                                        rst_n;
  lt_t                                         time_lt;
  lt_t                                         time_lt_next;
  bt_t                                         time_bt_now;
  bt_t                                         time_bt_next;
  bt_t                                         time_bt_setup;
  bt_t                                         time_bt_period;
  byte_time_t      [NUM_PORTS-1:0]             time_byte_time;
  config_t                                     regs_config;
  logic            [NUM_PORTS-1:0]             launch_booker_ready;
  logic            [NUM_PORTS-1:0]             launch_buffer_read_valid;
  read_req_t       [NUM_PORTS-1:0]             launch_buffer_read;
  logic            [NUM_PORTS-1:0]             launch_buffer_chunk_ready;
  logic            [NUM_PORTS-1:0]             launch_buffer_tap_attach;
  port_t           [NUM_PORTS-1:0]             launch_buffer_tap_ingress;
  seq_t            [NUM_PORTS-1:0]             launch_buffer_tap_seq;
  logic            [NUM_PORTS-1:0]             launch_buffer_tap_ready;
  logic            [NUM_PORTS-1:0]             launch_buffer_tap_discard;
  logic            [NUM_PORTS-1:0]             launch_tx_tvalid;
  logic            [NUM_PORTS-1:0][BEAT_W-1:0] launch_tx_tdata;
  logic            [NUM_PORTS-1:0][KEEP_W-1:0] launch_tx_tkeep;
  logic            [NUM_PORTS-1:0]             launch_tx_tlast;
  launcher_event_t [NUM_PORTS-1:0]             launch_stats_event;
  logic            [NUM_PORTS-1:0]             departure_held_q;
  departure_t      [NUM_PORTS-1:0]             departure_q;
  logic            [NUM_PORTS-1:0]             chunk_held_q;
  read_chunk_t     [NUM_PORTS-1:0]             chunk_q;
  logic            [NUM_PORTS-1:0]             tap_held_q;
  beat_t           [NUM_PORTS-1:0]             tap_beat_q;

  // Reset in the first cycle only
  always_ff @(posedge clk) begin
    started_q <= 1'b1;
  end

  assign rst_n = started_q;

  hfg_formal_time time_model (
      .clk           (clk),
      .rst_n         (rst_n),
      .free_increment(free_increment),
      .free_byte_time(free_byte_time),
      .time_lt       (time_lt),
      .time_lt_next  (time_lt_next),
      .time_bt_now   (time_bt_now),
      .time_bt_next  (time_bt_next),
      .time_bt_setup (time_bt_setup),
      .time_bt_period(time_bt_period),
      .time_step     (),
      .time_byte_time(time_byte_time)
  );

  hfg_formal_config settings (
      .clk           (clk),
      .rst_n         (rst_n),
      .free_config   (free_config),
      .time_bt_period(time_bt_period),
      .regs_config   (regs_config)
  );

  // Hold departures, chunks and tap beats until they are taken
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      departure_held_q <= '0;
      chunk_held_q <= '0;
      tap_held_q <= '0;
    end else begin
      departure_held_q <= free_departure_valid & ~launch_booker_ready;
      chunk_held_q <= free_chunk_valid & ~launch_buffer_chunk_ready;
      tap_held_q <= free_tap_valid & ~launch_buffer_tap_ready;
    end
    departure_q <= free_departure;
    chunk_q <= free_chunk;
    tap_beat_q <= free_tap_beat;
  end

  always_comb begin
    for (int unsigned port = 0; port < NUM_PORTS; port++) begin
      if (!rst_n) begin
        assume (!free_departure_valid[port]);
        assume (!free_chunk_valid[port]);
        assume (!free_tap_valid[port]);
      end
      if (departure_held_q[port]) begin
        assume (free_departure_valid[port] && free_departure[port] == departure_q[port]);
      end
      if (chunk_held_q[port]) begin
        assume (free_chunk_valid[port] && free_chunk[port] == chunk_q[port]);
      end
      if (tap_held_q[port]) begin
        assume (free_tap_valid[port] && free_tap_beat[port] == tap_beat_q[port]);
      end
      if (free_departure_valid[port] && !departure_held_q[port]) begin
        assume (!bt_before(free_departure[port].start, time_bt_now - BEHIND));
        assume (bt_before(free_departure[port].start, time_bt_now + AHEAD));
      end
    end
  end

  hfg_launcher launcher (
      .clk                        (clk),
      .rst_n                      (rst_n),
      .booker_launch_valid        (free_departure_valid),
      .booker_launch_departure    (free_departure),
      .launch_booker_ready        (launch_booker_ready),
      .launch_buffer_read_valid   (launch_buffer_read_valid),
      .launch_buffer_read         (launch_buffer_read),
      .buffer_launch_read_ready   (free_read_ready),
      .buffer_launch_chunk_valid  (free_chunk_valid),
      .buffer_launch_chunk        (free_chunk),
      .launch_buffer_chunk_ready  (launch_buffer_chunk_ready),
      .launch_buffer_tap_attach   (launch_buffer_tap_attach),
      .launch_buffer_tap_ingress  (launch_buffer_tap_ingress),
      .launch_buffer_tap_seq      (launch_buffer_tap_seq),
      .buffer_launch_tap_valid    (free_tap_valid),
      .buffer_launch_tap_beat     (free_tap_beat),
      .launch_buffer_tap_ready    (launch_buffer_tap_ready),
      .buffer_launch_tap_tail_seen(free_tap_tail_seen),
      .buffer_launch_tap_tail_bad (free_tap_tail_bad),
      .launch_buffer_tap_discard  (launch_buffer_tap_discard),
      .buffer_launch_tap_fault    (free_tap_fault),
      .time_launch_lt             (time_lt),
      .time_launch_lt_next        (time_lt_next),
      .time_launch_bt_next        (time_bt_next),
      .time_launch_byte_time      (time_byte_time),
      .regs_launch_config         (regs_config),
      .launch_tx_tvalid           (launch_tx_tvalid),
      .tx_launch_tready           (free_tx_ready),
      .launch_tx_tdata            (launch_tx_tdata),
      .launch_tx_tkeep            (launch_tx_tkeep),
      .launch_tx_tlast            (launch_tx_tlast),
      .launch_stats_event         (launch_stats_event)
  );

  // Keep the other ports idle
  // Check one port only, which keeps the proof short. Every launch port is the same module with
  // the same parameters and the checked port has a free byte time, so the proof covers them all.
  always_comb begin
    for (int unsigned port = 0; port < NUM_PORTS; port++) begin
      if (port != CHECKED_PORT) begin
        assume (!free_departure_valid[port]);
      end
    end
  end

  // Check the first beat of every frame against the booked start of the departure launched
  for (genvar port = CHECKED_PORT; port <= CHECKED_PORT; port++) begin : g_port
    hfg_launch_pkg::queue_count_t       count;
    hfg_launch_pkg::slot_index_t        head_index;
    hfg_launch_pkg::slot_index_t        tail_index;
    hfg_launch_pkg::slot_t              head;
    logic                               head_valid;
    logic                               launch;
    logic                         [1:0] frame_state;
    logic                               first_held;
    logic                               retired;
    logic                               past_flag;
    logic                               near_flag;
    bt_t                                ahead;
    logic                               taken;
    logic                               first_shown;
    logic                               in_frame_q;
    logic                               shown_q;
    logic                               launch_q;
    logic                               launched_q;
    bt_t                                start_q;

    assign count = launcher.g_port[port].launch_port.queue.count_q;
    assign head_index = launcher.g_port[port].launch_port.queue.head_q;
    assign tail_index = launcher.g_port[port].launch_port.queue.tail_q;
    assign head = launcher.g_port[port].launch_port.queue.head_slot_q;
    assign head_valid = launcher.g_port[port].launch_port.head_valid;
    assign launch = launcher.g_port[port].launch_port.launch;
    assign frame_state = launcher.g_port[port].launch_port.frame_state_q;
    assign first_held = launcher.g_port[port].launch_port.insert.first_q;
    assign retired = launcher.g_port[port].launch_port.start_compare.retired_q;
    assign past_flag = retired ? launcher.g_port[port].launch_port.start_compare.move_past_q :
        launcher.g_port[port].launch_port.start_compare.stay_past_q;
    assign near_flag = retired ? launcher.g_port[port].launch_port.start_compare.move_near_q :
        launcher.g_port[port].launch_port.start_compare.stay_near_q;
    assign ahead = head.start - time_bt_now;
    assign taken = launch_tx_tvalid[port] && free_tx_ready[port];
    assign first_shown = launch_tx_tvalid[port] && !in_frame_q && !shown_q;

    // Follow frames on TX and the start of the last departure launched
    always_ff @(posedge clk) begin
      if (!rst_n) begin
        in_frame_q <= 1'b0;
        shown_q <= 1'b0;
        launch_q <= 1'b0;
        launched_q <= 1'b0;
        start_q <= '0;
      end else begin
        if (taken) begin
          in_frame_q <= !launch_tx_tlast[port];
        end
        shown_q  <= launch_tx_tvalid[port] && !taken;
        launch_q <= launch;
        if (launch) begin
          launched_q <= 1'b1;
          start_q <= head.start;
        end
      end
    end

    // Keep held departures within the age limit
    for (genvar age = 0; age < hfg_launch_pkg::QUEUE_DEPTH; age++) begin : g_slot
      hfg_launch_pkg::slot_index_t index;
      bt_t start;

      assign index = head_index + hfg_launch_pkg::slot_index_t'(age);
      assign start = launcher.g_port[port].launch_port.queue.slot_q[index].start;

      always_comb begin
        if (rst_n && age < 32'(count)) begin
          assume (!bt_before(start, time_bt_now - AGE_LIMIT));
          assume (bt_before(start, time_bt_now + AHEAD));
          if (launcher.g_port[port].launch_port.queue.start_late_q[index]) begin
            assert (bt_before(start, time_bt_now));
          end
        end
      end
    end

    // Lemmas on the queue, the start compare and the output stage
    always_comb begin
      if (rst_n) begin
        // Keep the queue count on its pointers and the head copy on its slot
        assert (32'(count) <= hfg_launch_pkg::QUEUE_DEPTH);
        assert (tail_index - head_index == hfg_launch_pkg::slot_index_t'(count));
        if (count != '0) begin
          assert (head == launcher.g_port[port].launch_port.queue.slot_q[head_index]);
        end

        // Hold the compare flags of the head on its distance from now
        if (head_valid) begin
          assert (past_flag == (ahead[BT_W-1-:2] != '0));
          assert (near_flag == (ahead[BT_W-1:hfg_launch_pkg::NEAR_W-1] == '0));
        end
        if (head_valid && launcher.g_port[port].launch_port.start_compare.late_q) begin
          assert (bt_before(head.start, time_bt_now));
        end

        // A departure launches only once the next cycle has reached its start
        if (launch) begin
          assert (!bt_before(time_bt_next, head.start));
        end

        // Keep TX frame tracking on the frame state and the output stage
        if (launch_tx_tvalid[port]) begin
          assert (first_held == !in_frame_q);
        end
        if (launch_tx_tvalid[port] && !launch_tx_tlast[port]) begin
          assert (frame_state == 2'd1);
        end
        if (frame_state != 2'd0) begin
          assert (head_valid);
        end
        if (frame_state == 2'd1) begin
          assert (!(launch_tx_tvalid[port] && launch_tx_tlast[port]));
          assert (in_frame_q || (launch_tx_tvalid[port] && first_held));
        end
        if (in_frame_q) begin
          assert (frame_state == 2'd1 || (launch_tx_tvalid[port] && launch_tx_tlast[port]));
        end
        if (first_shown) begin
          assert (launch_q);
        end
      end
    end

    // A first beat is shown for the first time no earlier than its booked start
    always_comb begin
      if (rst_n && first_shown) begin
        assert (launched_q);
        assert (!bt_before(time_bt_now, start_q));
      end
    end
  end

endmodule
