// Frame outcome proof
module hfg_formal_frame_once
  import hfg_pkg::*;
  import hfg_booker_pkg::*;
  import hfg_mode_pkg::*;
(
    input logic                           clk,
    input incr_t                          free_increment,
    input byte_time_t     [NUM_PORTS-1:0] free_byte_time,
    input config_t                        free_config,
    input port_t                          free_watch_ingress,
    input seq_t                           free_watch_seq,
    input logic                           free_desc_valid,
    input ingress_desc_t                  free_desc,
    input logic           [NUM_PORTS-1:0] free_tail_valid,
    input tail_record_t   [NUM_PORTS-1:0] free_tail,
    input logic           [NUM_PORTS-1:0] free_tap_free,
    input cell_count_t                    free_free_cells,
    input logic                           free_mode_release_ready,
    input logic                           free_booker_release_ready,
    input logic           [NUM_PORTS-1:0] free_launch_ready,
    input logic                           free_window_write,
    input window_write_t                  free_window_write_data,
    input logic                           free_window_commit,
    input window_commit_t                 free_window_commit_data
);

  // Descriptors and tail records carry times within 2^10 ns before now
  localparam bt_t RECENT = bt_t'(1) << (BT_FRAC_W + 10);

  // No frame reaches the mode selector in the first cycles after reset
  localparam int unsigned QUIET_CYCLES = 4;

  localparam int unsigned FLIGHT_W = $clog2(hfg_classifier_pkg::ADMIT_FRAMES + 1);

  logic                                            started_q = 1'b0;
  logic                                            rst_n;
  lt_t                                             time_lt;
  lt_t                                             time_lt_next;
  lt_t                                             time_step;
  bt_t                                             time_bt_now;
  bt_t                                             time_bt_next;
  bt_t                                             time_bt_setup;
  bt_t                                             time_bt_period;
  byte_time_t       [NUM_PORTS-1:0]                time_byte_time;
  config_t                                         regs_config;
  logic             [          2:0]                quiet_q;
  logic                                            quiet;
  port_t                                           watch_ingress_q;
  seq_t                                            watch_seq_q;
  seq_t             [NUM_PORTS-1:0]                desc_seq_q;
  seq_t             [NUM_PORTS-1:0]                tail_seq_q;
  logic             [NUM_PORTS-1:0]                tail_held_q;
  tail_record_t     [NUM_PORTS-1:0]                tail_q;

  // Frames holding an admission credit, and the credits returned
  logic             [NUM_PORTS-1:0][ FLIGHT_W-1:0] flight_q;
  logic             [NUM_PORTS-1:0]                mode_admit_context_free;

  // Mode selector and booker wires
  logic             [NUM_PORTS-1:0]                mode_buffer_tail_ready;
  logic             [NUM_PORTS-1:0]                mode_buffer_decision_valid;
  header_decision_t [NUM_PORTS-1:0]                mode_buffer_decision;
  logic                                            mode_booker_header_valid;
  book_req_t                                       mode_booker_header;
  logic                                            booker_mode_header_result_valid;
  header_result_t                                  booker_mode_header_result;
  logic             [NUM_PORTS-1:0]                mode_booker_tail_valid;
  book_req_t        [NUM_PORTS-1:0]                mode_booker_tail;
  logic             [NUM_PORTS-1:0]                booker_mode_tail_ready;
  logic             [NUM_PORTS-1:0]                booker_mode_tail_drop;
  logic             [NUM_PORTS-1:0][NUM_PORTS-1:0] booker_mode_tail_done;
  logic                                            mode_buffer_release_valid;
  release_req_t                                    mode_buffer_release;
  mode_event_t      [NUM_PORTS-1:0]                mode_stats_event;
  logic             [NUM_PORTS-1:0]                booker_regs_window_pending;
  logic             [NUM_PORTS-1:0]                booker_launch_valid;
  departure_t       [NUM_PORTS-1:0]                booker_launch_departure;
  logic                                            booker_buffer_release_valid;
  release_req_t                                    booker_buffer_release;
  booker_event_t    [NUM_PORTS-1:0]                booker_stats_event;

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
      .time_step     (time_step),
      .time_byte_time(time_byte_time)
  );

  hfg_formal_config settings (
      .clk           (clk),
      .rst_n         (rst_n),
      .free_config   (free_config),
      .time_bt_period(time_bt_period),
      .regs_config   (regs_config)
  );

  // Count the quiet cycles after reset
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      quiet_q <= '0;
    end else if (quiet) begin
      quiet_q <= quiet_q + 1'b1;
    end
  end

  assign quiet = 32'(quiet_q) < QUIET_CYCLES;

  // Hold the watched frame from the reset cycle on
  always_ff @(posedge clk) begin
    watch_ingress_q <= free_watch_ingress;
    watch_seq_q <= free_watch_seq;
  end

  always_comb begin
    if (rst_n) begin
      assume (free_watch_ingress == watch_ingress_q);
      assume (free_watch_seq == watch_seq_q);
    end
  end

  // Number the frames of each ingress port in order, for descriptors and tail records alike
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      desc_seq_q  <= '0;
      tail_seq_q  <= '0;
      tail_held_q <= '0;
    end else begin
      for (int unsigned port = 0; port < NUM_PORTS; port++) begin
        if (free_desc_valid && free_desc.ingress == port_t'(port)) begin
          desc_seq_q[port] <= desc_seq_q[port] + 1'b1;
        end
        if (free_tail_valid[port] && mode_buffer_tail_ready[port]) begin
          tail_seq_q[port] <= tail_seq_q[port] + 1'b1;
        end
      end
      tail_held_q <= free_tail_valid & ~mode_buffer_tail_ready;
    end
    tail_q <= free_tail;
  end

  // Count the frames of each ingress port that hold an admission credit
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      flight_q <= '0;
    end else begin
      for (int unsigned port = 0; port < NUM_PORTS; port++) begin
        flight_q[port] <= flight_q[port] +
            FLIGHT_W'(free_desc_valid && free_desc.ingress == port_t'(port)) -
            FLIGHT_W'(mode_admit_context_free[port]);
      end
    end
  end

  // Descriptors come one per cycle at most, from a port that exists, near their arrival, and
  // only while the classifier holds a credit for the frame
  always_comb begin
    if (!rst_n || quiet) begin
      assume (!free_desc_valid);
    end
    if (free_desc_valid) begin
      assume (32'(free_desc.ingress) < NUM_PORTS);
      assume (32'(free_desc.egress) < NUM_PORTS);
      assume (free_desc.seq == desc_seq_q[free_desc.ingress]);
      assume (32'(flight_q[free_desc.ingress]) < hfg_classifier_pkg::ADMIT_FRAMES);
      assume (!bt_before(time_bt_now, free_desc.arrival));
      assume (!bt_before(free_desc.arrival, time_bt_now - RECENT));
    end
  end

  // Tail records hold until taken and come in frame order per ingress port
  always_comb begin
    for (int unsigned port = 0; port < NUM_PORTS; port++) begin
      if (!rst_n || quiet) begin
        assume (!free_tail_valid[port]);
      end
      if (tail_held_q[port]) begin
        assume (free_tail_valid[port] && free_tail[port] == tail_q[port]);
      end
      if (free_tail_valid[port]) begin
        assume (free_tail[port].ingress == port_t'(port));
        assume (free_tail[port].seq == tail_seq_q[port]);
        assume (!bt_before(time_bt_now, free_tail[port].tail));
        assume (!bt_before(free_tail[port].tail, time_bt_now - RECENT));
      end
    end
  end

  hfg_mode_select mode_select (
      .clk                            (clk),
      .rst_n                          (rst_n),
      .class_mode_desc_valid          (free_desc_valid),
      .class_mode_desc                (free_desc),
      .buffer_mode_tail_valid         (free_tail_valid),
      .buffer_mode_tail               (free_tail),
      .mode_buffer_tail_ready         (mode_buffer_tail_ready),
      .mode_admit_context_free        (mode_admit_context_free),
      .buffer_mode_tap_free           (free_tap_free),
      .buffer_free_cells              (free_free_cells),
      .regs_mode_config               (regs_config),
      .mode_buffer_decision_valid     (mode_buffer_decision_valid),
      .mode_buffer_decision           (mode_buffer_decision),
      .mode_booker_header_valid       (mode_booker_header_valid),
      .mode_booker_header             (mode_booker_header),
      .booker_mode_header_result_valid(booker_mode_header_result_valid),
      .booker_mode_header_result      (booker_mode_header_result),
      .mode_booker_tail_valid         (mode_booker_tail_valid),
      .mode_booker_tail               (mode_booker_tail),
      .booker_mode_tail_ready         (booker_mode_tail_ready),
      .booker_mode_tail_drop          (booker_mode_tail_drop),
      .booker_mode_tail_done          (booker_mode_tail_done),
      .mode_buffer_release_valid      (mode_buffer_release_valid),
      .mode_buffer_release            (mode_buffer_release),
      .buffer_mode_release_ready      (free_mode_release_ready),
      .mode_stats_event               (mode_stats_event)
  );

  hfg_booker booker (
      .clk                            (clk),
      .rst_n                          (rst_n),
      .mode_booker_header_valid       (mode_booker_header_valid),
      .mode_booker_header             (mode_booker_header),
      .booker_mode_header_result_valid(booker_mode_header_result_valid),
      .booker_mode_header_result      (booker_mode_header_result),
      .mode_booker_tail_valid         (mode_booker_tail_valid),
      .mode_booker_tail               (mode_booker_tail),
      .booker_mode_tail_ready         (booker_mode_tail_ready),
      .booker_mode_tail_drop          (booker_mode_tail_drop),
      .booker_mode_tail_done          (booker_mode_tail_done),
      .time_booker_now                (time_bt_now),
      .time_booker_setup              (time_bt_setup),
      .time_booker_period             (time_bt_period),
      .time_booker_byte_time          (time_byte_time),
      .regs_booker_config             (regs_config),
      .regs_booker_window_write       (free_window_write),
      .regs_booker_window_write_data  (free_window_write_data),
      .regs_booker_window_commit      (free_window_commit),
      .regs_booker_window_commit_data (free_window_commit_data),
      .booker_regs_window_pending     (booker_regs_window_pending),
      .booker_launch_valid            (booker_launch_valid),
      .booker_launch_departure        (booker_launch_departure),
      .launch_booker_ready            (free_launch_ready),
      .booker_buffer_release_valid    (booker_buffer_release_valid),
      .booker_buffer_release          (booker_buffer_release),
      .buffer_booker_release_ready    (free_booker_release_ready),
      .booker_stats_event             (booker_stats_event)
  );

  // Outcomes of the watched frame
  function automatic logic watched(port_t ingress, seq_t seq);
    return ingress == watch_ingress_q && seq == watch_seq_q;
  endfunction

  logic [NUM_PORTS-1:0] tail_take;
  logic [NUM_PORTS-1:0] mode_drop;
  logic [NUM_PORTS-1:0] mode_request;
  logic [NUM_PORTS-1:0] booked;
  logic [NUM_PORTS-1:0] booker_drop;
  logic                 cut_through;
  logic [          2:0] mode_outcomes;
  logic [          2:0] booker_outcomes;
  logic                 mode_done_q;
  logic                 booker_done_q;
  logic                 described_q;
  logic                 requested_q;
  logic                 request_taken_q;
  logic                 request_take;

  assign cut_through = mode_select.result_granted && watched(
      mode_select.result_stage.ingress, mode_select.result_stage.seq
  );

  for (genvar port = 0; port < NUM_PORTS; port++) begin : g_port
    logic       matched_cut_through;
    departure_t departure;
    book_req_t  dropped;
    queued_t    gap_dropped;

    assign tail_take[port] = free_tail_valid[port] && mode_buffer_tail_ready[port] && watched(
        port_t'(port), free_tail[port].seq
    );
    assign matched_cut_through = mode_select.tail_matched[port] &&
        mode_select.head_cut_through[port];
    assign mode_drop[port] = tail_take[port] && !mode_select.tail_forward[port] &&
        !matched_cut_through;
    assign mode_request[port] = tail_take[port] && mode_select.tail_forward[port];

    assign departure = booker.g_calendar[port].calendar.departure;
    assign dropped = booker.g_calendar[port].calendar.picked_request;
    assign booked[port] = booker.g_calendar[port].calendar.book_tail && watched(
        departure.ingress, departure.seq
    );
    assign booker_drop[port] = (booker.g_calendar[port].calendar.drop && watched(
        dropped.ingress, dropped.seq
    )) || (booker.g_calendar[port].calendar.gap_drop && watched(
        booker.g_calendar[port].calendar.payload_q.ingress,
        booker.g_calendar[port].calendar.payload_q.seq
    ));
  end

  // Count the outcomes at the mode selector (cut-through grant, tail request or drop) and at
  // the booker (booking or drop of the tail request)
  assign mode_outcomes = 3'(cut_through) + 3'($countones(mode_drop)) + 3'($countones(mode_request));
  assign booker_outcomes = 3'($countones(booked)) + 3'($countones(booker_drop));
  assign request_take = mode_booker_tail_valid[watch_ingress_q] &&
      booker_mode_tail_ready[watch_ingress_q] &&
      watched(
      mode_booker_tail[watch_ingress_q].ingress, mode_booker_tail[watch_ingress_q].seq
  );

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      mode_done_q <= 1'b0;
      booker_done_q <= 1'b0;
      described_q <= 1'b0;
      requested_q <= 1'b0;
      request_taken_q <= 1'b0;
    end else begin
      if (mode_outcomes != '0) begin
        mode_done_q <= 1'b1;
      end
      if (booker_outcomes != '0) begin
        booker_done_q <= 1'b1;
      end
      if (free_desc_valid && watched(free_desc.ingress, free_desc.seq)) begin
        described_q <= 1'b1;
      end
      if (|mode_request) begin
        requested_q <= 1'b1;
      end
      if (request_take) begin
        request_taken_q <= 1'b1;
      end
    end
  end

  // Follow the watched frame while it waits for its booking: from a descriptor that forwards it
  // until its grant, its drop or its booking
  port_t watch_egress_q;
  logic  desc_forward;
  logic  stored_q;
  logic  stored_before_q;
  logic  stored_end;

  always_comb begin
    desc_forward = free_desc.hit &&
        (free_desc.mode == FWD_CUT_THROUGH || free_desc.mode == FWD_STORE);
    for (int unsigned port = 0; port < NUM_PORTS; port++) begin
      if (free_desc.egress == port_t'(port)) begin
        desc_forward = desc_forward && regs_config.port[port].enable &&
            (free_desc.status.protect || free_free_cells >= regs_config.protected_reserve);
      end
    end
  end

  assign stored_end = cut_through || (|mode_drop) || (|booked) || (|booker_drop);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      stored_q <= 1'b0;
      stored_before_q <= 1'b0;
    end else begin
      if (free_desc_valid && watched(free_desc.ingress, free_desc.seq) && desc_forward) begin
        stored_q <= 1'b1;
        watch_egress_q <= free_desc.egress;
      end else if (stored_end) begin
        stored_q <= 1'b0;
      end
      stored_before_q <= stored_q;
    end
  end

  // The order proof defines FRAME_ORDER and checks this property alone, because together with
  // the outcome properties it takes several times as long to solve.
`ifdef FRAME_ORDER
  // No later frame of the same ingress to the same egress is offered for cut-through meanwhile
  always_comb begin
    if (rst_n && mode_booker_header_valid && mode_booker_header.ingress == watch_ingress_q &&
        mode_booker_header.egress == watch_egress_q && mode_booker_header.seq != watch_seq_q) begin
      assert (!stored_before_q);
    end
  end
`else
  always_comb begin
    if (rst_n) begin
      // The mode selector ends every frame in exactly one of a cut-through grant, a tail
      // request or a drop, and only after its descriptor
      assert (mode_outcomes <= 3'd1);
      assert (mode_outcomes == '0 || !mode_done_q);
      if (mode_outcomes != '0) begin
        assert (described_q);
      end

      // The tail record of a frame taken without a grant ends at once in a request or a drop
      for (int unsigned port = 0; port < NUM_PORTS; port++) begin
        if (tail_take[port] && !mode_done_q) begin
          assert (mode_drop[port] || mode_request[port]);
        end
      end

      // The booker ends a tail request it took in exactly one booking or drop
      assert (booker_outcomes <= 3'd1);
      assert (booker_outcomes == '0 || !booker_done_q);
      if (booker_outcomes != '0) begin
        assert (request_taken_q || request_take);
      end
      if (request_take) begin
        assert (requested_q);
      end
    end
  end
`endif

endmodule
