// Formal booker bench
module hfg_formal_booker_bench
  import hfg_pkg::*;
  import hfg_booker_pkg::*;
#(
    parameter bit FIXED_BYTE_TIME  = 1'b0,
    parameter bit FIXED_SETTINGS   = 1'b0,
    // Check the invariants that an induction needs
    parameter bit LEMMAS           = 1'b1,
    // Take queue RAM reads as free words on their PTP adjustment, which no_overlap/queue proves,
    // and bound a header's end by the width of its duration words instead of by the multiply
    parameter bit FREE_QUEUE_READS = 1'b0
) (
    input  logic                           clk,
    input  incr_t                          free_increment,
    input  byte_time_t     [NUM_PORTS-1:0] free_byte_time,
    input  config_t                        free_config,
    input  logic                           free_header_valid,
    input  book_req_t                      free_header,
    input  logic           [NUM_PORTS-1:0] free_tail_valid,
    input  book_req_t      [NUM_PORTS-1:0] free_tail,
    input  logic           [NUM_PORTS-1:0] free_launch_ready,
    input  logic                           free_release_ready,
    input  logic                           free_window_write,
    input  window_write_t                  free_window_write_data,
    input  logic                           free_window_commit,
    input  window_commit_t                 free_window_commit_data,
    output logic                           rst_n,
    output bt_t                            time_bt_now,
    output bt_t                            time_bt_setup,
    output bt_t                            time_bt_period,
    output byte_time_t     [NUM_PORTS-1:0] time_byte_time,
    output config_t                        regs_config,
    output logic                           mode_booker_header_valid,
    output book_req_t                      mode_booker_header,
    output logic                           booker_mode_header_result_valid,
    output header_result_t                 booker_mode_header_result,
    output logic           [NUM_PORTS-1:0] mode_booker_tail_valid,
    output book_req_t      [NUM_PORTS-1:0] mode_booker_tail,
    output logic           [NUM_PORTS-1:0] booker_mode_tail_ready,
    output logic           [NUM_PORTS-1:0] booker_launch_valid,
    output departure_t     [NUM_PORTS-1:0] booker_launch_departure,
    output logic           [NUM_PORTS-1:0] launch_booker_ready,
    output logic                           booker_buffer_release_valid,
    output release_req_t                   booker_buffer_release,
    output logic                           buffer_booker_release_ready
);

  // A request reaches the booker with its earliest time less than 2^17 ns ahead of now
  // (latency registers stop at 2^16 ns) and less than 2^20 ns behind it
  localparam bt_t AHEAD = bt_t'(1) << (BT_FRAC_W + 17);
  localparam bt_t BEHIND = bt_t'(1) << (BT_FRAC_W + 20);

  // A calendar takes no queued request that has waited long enough to be 2^24 ns old
  localparam bt_t AGE_LIMIT = bt_t'(1) << (BT_FRAC_W + 24);

  // The launcher takes no departure while the calendar has booked 2^20 ns ahead
  localparam bt_t REACH = bt_t'(1) << (BT_FRAC_W + 20);

  // No request in the first cycles after reset, as a frame needs 15 cycles to its descriptor
  localparam int unsigned QUIET_CYCLES = 4;

  // A calendar books at most the launcher reach ahead, plus one step for each departure it
  // holds and one more. A step of 2^16 ns covers any duration the calendar can hold (below
  // 2^15 ns) and the PTP gap.
  localparam int unsigned STEP_SHIFT = BT_FRAC_W + 16;

  logic                          started_q = 1'b0;
  lt_t                           time_lt;
  lt_t                           time_lt_next;
  lt_t                           time_step;
  bt_t                           time_bt_next;
  bt_t                           time_bt_after_two;
  bt_t                           gap;
  bt_t                           min_latency;
  booker_event_t [NUM_PORTS-1:0] booker_stats_event;
  logic          [NUM_PORTS-1:0] booker_regs_window_pending;
  logic          [          2:0] quiet_q;
  logic                          quiet;
  logic          [NUM_PORTS-1:0] held_q;
  book_req_t     [NUM_PORTS-1:0] held_request_q;

  function automatic logic near_now(bt_t value, bt_t now);
    return !bt_before(value, now - BEHIND) && bt_before(value, now + AHEAD);
  endfunction

  function automatic logic queued_in_range(bt_t value, bt_t now);
    return !bt_before(value, now - AGE_LIMIT) && bt_before(value, now + AHEAD);
  endfunction

  // Reset in the first cycle only
  always_ff @(posedge clk) begin
    started_q <= 1'b1;
  end

  assign rst_n = started_q;

  hfg_formal_time #(
      .FIXED_BYTE_TIME(FIXED_BYTE_TIME),
      .FIXED_INCREMENT(FIXED_SETTINGS)
  ) time_model (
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

  hfg_formal_config #(
      .FIXED_SETTINGS(FIXED_SETTINGS)
  ) settings (
      .clk           (clk),
      .rst_n         (rst_n),
      .free_config   (free_config),
      .time_bt_period(time_bt_period),
      .regs_config   (regs_config)
  );

  // Count the quiet cycles after reset, which also let the booker's time terms settle
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      quiet_q <= '0;
    end else if (quiet) begin
      quiet_q <= quiet_q + 1'b1;
    end
  end

  assign quiet = 32'(quiet_q) < QUIET_CYCLES;

  // Header requests from the mode selector
  always_comb begin
    if (!rst_n || quiet) begin
      assume (!free_header_valid);
    end
    if (free_header_valid) begin
      assume (free_header.header);
      assume (near_now(free_header.earliest, time_bt_now));
    end
  end

  // Tail requests hold until taken, one per ingress port
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      held_q <= '0;
    end else begin
      held_q <= free_tail_valid & ~booker_mode_tail_ready;
    end
  end

  always_ff @(posedge clk) begin
    held_request_q <= free_tail;
  end

  always_comb begin
    for (int unsigned port = 0; port < NUM_PORTS; port++) begin
      if (!rst_n || quiet) begin
        assume (!free_tail_valid[port]);
      end
      if (held_q[port]) begin
        assume (free_tail_valid[port] && free_tail[port] == held_request_q[port]);
      end
      if (free_tail_valid[port] && !held_q[port]) begin
        assume (!free_tail[port].header);
        assume (free_tail[port].ingress == port_t'(port));
        assume (near_now(free_tail[port].earliest, time_bt_now));
      end
    end
  end

  assign mode_booker_header_valid = free_header_valid;
  assign mode_booker_header = free_header;
  assign mode_booker_tail_valid = free_tail_valid;
  assign mode_booker_tail = free_tail;
  assign launch_booker_ready = free_launch_ready;
  assign buffer_booker_release_ready = free_release_ready;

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
      .booker_mode_tail_drop          (),
      .booker_mode_tail_done          (),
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
      .launch_booker_ready            (launch_booker_ready),
      .booker_buffer_release_valid    (booker_buffer_release_valid),
      .booker_buffer_release          (booker_buffer_release),
      .buffer_booker_release_ready    (buffer_booker_release_ready),
      .booker_stats_event             (booker_stats_event)
  );

  // Keep the launcher and the queues to what the rest of the block allows
  // The launcher holds four departures and frees a slot only after a launch, so bookings never
  // reach 2^20 ns ahead while it takes one. Requests older than 2^24 ns would need a port
  // stalled for 16 ms, which the proofs leave out.
  for (genvar port = 0; port < NUM_PORTS; port++) begin : g_port
    bt_t next_free;

    assign next_free = booker.g_calendar[port].calendar.next_free;

    always_comb begin
      if (launch_booker_ready[port]) begin
        assume (!bt_before(time_bt_now + REACH, next_free));
      end
      if (booker.g_calendar[port].calendar.protected_take) begin
        assume (
            queued_in_range(booker.g_calendar[port].calendar.protected_head.earliest, time_bt_now));
      end
      if (booker.g_calendar[port].calendar.best_effort_take) begin
        assume (queued_in_range(booker.g_calendar[port].calendar.best_effort_head.earliest,
                                time_bt_now));
      end
    end
  end

  // Invariants of the booker for the induction, each proved with the properties
  assign gap = time_bt_period + latency_to_bt(regs_config.ptp_margin);
  assign min_latency = latency_to_bt(regs_config.min_latency);
  assign time_bt_after_two = lt_to_bt(time_lt_next + time_step);

  function automatic bt_t adjusted(bt_t earliest, logic ptp, bt_t offset);
    return ptp ? earliest - offset : earliest;
  endfunction

  // Loosen the lower bound by one BEHIND for each stage a header request has passed
  function automatic logic consistent(queued_t entry, bt_t offset);
    return entry.earliest_adjusted == adjusted(entry.earliest, entry.status.ptp_event, offset);
  endfunction

  function automatic logic header_in_range(bt_t value, bt_t now, int unsigned stage);
    return !bt_before(value, now - bt_t'(stage + 1) * BEHIND) && bt_before(value, now + AHEAD);
  endfunction

  function automatic logic finish_in_range(fine_t finish, bt_t earliest);
    fine_t duration;
    duration = finish - bt_to_fine(earliest);
    return duration < (fine_t'(1) << (FREE_QUEUE_READS ? DURATION_W + 1 : DURATION_W));
  endfunction

  always_comb begin
    if (LEMMAS && rst_n) begin
      // Keep the booker empty while no request can reach it
      if (quiet) begin
        assert (!booker.first_valid_q && !booker.second_valid_q && !booker.third_valid_q);
        assert (!booker.result_valid_q && !booker.release_valid_q);
      end

      // Keep the time terms on the time base once they have settled
      if (quiet_q >= 3'd1) begin
        assert (booker.gap_q == gap);
      end
      if (quiet_q >= 3'd2) begin
        assert (booker.setup_horizon_q == time_bt_after_two + min_latency);
      end
      if (quiet_q >= 3'd3) begin
        assert (booker.horizon_q == time_bt_next + min_latency);
        assert (booker.horizon_ptp_q == booker.horizon_q - gap);
      end

      // Keep header requests in the pipeline near now, with their PTP adjustment and end
      if (booker.first_valid_q) begin
        assert (booker.header_first_q.departure_adjusted == adjusted(
            booker.header_first_q.request.earliest,
            booker.header_first_q.request.status.ptp_event,
            gap
        ));
        assert (header_in_range(booker.header_first_q.request.earliest, time_bt_now, 1));
      end
      if (booker.second_valid_q) begin
        assert (header_in_range(booker.header_second_q.request.earliest, time_bt_now, 2));
        assert (finish_in_range(
            booker.header_second_q.finish, booker.header_second_q.request.earliest
        ));
      end
      if (booker.third_valid_q) begin
        assert (header_in_range(booker.header_third_q.request.earliest, time_bt_now, 3));
        assert (finish_in_range(
            booker.header_third_q.finish, booker.header_third_q.request.earliest
        ));
      end
    end
  end

  for (genvar port = 0; port < NUM_PORTS; port++) begin : g_lemma
    fine_t                         next_free_q;
    bt_t                           next_free;
    logic  [DEPARTURE_COUNT_W-1:0] departure_count;
    logic  [  DEPARTURE_COUNT_W:0] held;

    assign next_free_q = booker.g_calendar[port].calendar.next_free_q;
    assign next_free = next_free_q[FINE_W-1-:BT_W];
    assign departure_count = booker.g_calendar[port].calendar.departure_count;
    assign held = (DEPARTURE_COUNT_W + 1)'(departure_count) + 1'b1;

    always_comb begin
      if (LEMMAS && rst_n) begin
        // Keep the calendar idle while no request can reach it
        if (quiet) begin
          assert (!booker.g_calendar[port].calendar.first_valid_q);
          assert (!booker.g_calendar[port].calendar.second_valid_q);
          assert (!booker.g_calendar[port].calendar.candidate_valid_q);
          assert (!booker.g_calendar[port].calendar.select_valid_q);
          assert (booker.g_calendar[port].calendar.protected_count == '0);
          assert (booker.g_calendar[port].calendar.best_effort_count == '0);
          assert (departure_count == '0);
          assert (!booker.g_calendar[port].calendar.gap_release_valid_q);
          assert (!booker.g_calendar[port].calendar.hold_valid_q);
        end

        // Keep the next-free time between the last cycle and the calendar's reach
        assert (!bt_before(next_free, time_bt_now - time_bt_period - bt_t'(1)));
        assert (bt_before(next_free, time_bt_now + REACH + (bt_t'(held) << STEP_SHIFT)));

        // Keep the calendar's departure count on the queue's own
        assert (booker.g_calendar[port].calendar.departure_queue.count == departure_count);

        // Make one step at a time, into departure queue space held for it
        assert (!(booker.g_calendar[port].calendar.candidate_valid_q &&
                  booker.g_calendar[port].calendar.select_valid_q));
        assert (32'(departure_count) +
                32'(booker.g_calendar[port].calendar.candidate_valid_q) +
                32'(booker.g_calendar[port].calendar.select_valid_q) <= DEPARTURE_DEPTH);

        // Keep a header step on the header request it took, in its stage of the pipeline
        if (booker.g_calendar[port].calendar.candidate_valid_q &&
            booker.g_calendar[port].calendar.step_q.header) begin
          if (booker.g_calendar[port].calendar.step_q.late_stage) begin
            assert (booker.second_valid_q);
            assert (booker.g_calendar[port].calendar.step_q.earliest ==
                    booker.header_second_q.request.earliest);
            assert (booker.header_second_q.request.egress == port_t'(port));
          end else begin
            assert (booker.first_valid_q);
            assert (booker.g_calendar[port].calendar.step_q.earliest ==
                    booker.header_first_q.request.earliest);
            assert (booker.header_first_q.request.egress == port_t'(port));
          end
        end
        if (booker.g_calendar[port].calendar.select_valid_q &&
            booker.g_calendar[port].calendar.select_header_q) begin
          if (booker.g_calendar[port].calendar.select_late_stage_q) begin
            assert (booker.third_valid_q);
            assert (booker.header_third_q.request.egress == port_t'(port));
          end else begin
            assert (booker.second_valid_q);
            assert (booker.header_second_q.request.egress == port_t'(port));
          end
        end

        // Keep the request in the intake and the step on its PTP adjustment and near now
        if (booker.g_calendar[port].calendar.second_valid_q) begin
          assert (booker.g_calendar[port].calendar.intake_second_q.earliest_adjusted == adjusted(
              booker.g_calendar[port].calendar.intake_second_q.request.earliest,
              booker.g_calendar[port].calendar.intake_second_q.request.status.ptp_event,
              gap
          ));
        end
        if (booker.g_calendar[port].calendar.candidate_valid_q) begin
          assert (booker.g_calendar[port].calendar.step_q.earliest_adjusted == adjusted(
              booker.g_calendar[port].calendar.step_q.earliest,
              booker.g_calendar[port].calendar.step_q.ptp,
              gap
          ));
          assert (!bt_before(
              booker.g_calendar[port].calendar.step_q.earliest, time_bt_now - AGE_LIMIT - AGE_LIMIT
          ));
          assert (bt_before(booker.g_calendar[port].calendar.step_q.earliest, time_bt_now + AHEAD));
        end
      end
    end

    // Keep every queued request on its PTP adjustment, through the queue lemmas, which only
    // the induction proofs read
    if (LEMMAS) begin : g_queue
      localparam int unsigned PROTECTED_SLOTS = PROTECTED_DEPTH + 7;
      localparam int unsigned BEST_EFFORT_SLOTS = BEST_EFFORT_DEPTH + 7;

      // Slots of the queue lemmas that hold the RAM read, and the first after it
      localparam int unsigned READ_SLOT = 3;
      localparam int unsigned WRITE_SLOT = 5;

      logic    [  PROTECTED_SLOTS-1:0] protected_live;
      queued_t [  PROTECTED_SLOTS-1:0] protected_entry;
      logic    [BEST_EFFORT_SLOTS-1:0] best_effort_live;
      queued_t [BEST_EFFORT_SLOTS-1:0] best_effort_entry;

      assign protected_live =
          booker.g_calendar[port].calendar.protected_queue.queue_lemmas.slot_live;
      assign protected_entry =
          booker.g_calendar[port].calendar.protected_queue.queue_lemmas.slot_entry;
      assign best_effort_live =
          booker.g_calendar[port].calendar.best_effort_queue.queue_lemmas.slot_live;
      assign best_effort_entry =
          booker.g_calendar[port].calendar.best_effort_queue.queue_lemmas.slot_entry;

      // Push and pop only as no_overlap/queue assumes
      always_comb begin
        if (rst_n && FREE_QUEUE_READS) begin
          if (booker.g_calendar[port].calendar.protected_push) begin
            assert (32'(booker.g_calendar[port].calendar.protected_count) < PROTECTED_DEPTH);
          end
          if (booker.g_calendar[port].calendar.best_effort_push) begin
            assert (32'(booker.g_calendar[port].calendar.best_effort_count) < BEST_EFFORT_DEPTH);
          end
          if (booker.g_calendar[port].calendar.protected_take) begin
            assert (booker.g_calendar[port].calendar.protected_valid);
          end
          if (booker.g_calendar[port].calendar.best_effort_pop) begin
            assert (booker.g_calendar[port].calendar.best_effort_valid);
          end
        end
      end

      always_comb begin
        if (rst_n) begin
          for (int unsigned slot = 0; slot < PROTECTED_SLOTS; slot++) begin
            if (protected_live[slot] && (!FREE_QUEUE_READS || slot < READ_SLOT)) begin
              assert (consistent(protected_entry[slot], gap));
            end
            if (protected_live[slot] && FREE_QUEUE_READS && slot >= READ_SLOT &&
                slot < WRITE_SLOT) begin
              assume (consistent(protected_entry[slot], gap));
            end
          end
          for (int unsigned slot = 0; slot < BEST_EFFORT_SLOTS; slot++) begin
            if (best_effort_live[slot] && (!FREE_QUEUE_READS || slot < READ_SLOT)) begin
              assert (consistent(best_effort_entry[slot], gap));
            end
            if (best_effort_live[slot] && FREE_QUEUE_READS && slot >= READ_SLOT &&
                slot < WRITE_SLOT) begin
              assume (consistent(best_effort_entry[slot], gap));
            end
          end
        end
      end
    end

    always_comb begin
      if (LEMMAS && rst_n) begin
        // Keep a best-effort step's request at the head until the step ends
        if ((booker.g_calendar[port].calendar.candidate_valid_q &&
             booker.g_calendar[port].calendar.step_q.best_effort) ||
            (booker.g_calendar[port].calendar.select_valid_q &&
             booker.g_calendar[port].calendar.select_best_effort_q)) begin
          assert (booker.g_calendar[port].calendar.best_effort_valid);
        end
        assert (32'(booker.g_calendar[port].calendar.best_effort_count) +
                32'(booker.g_calendar[port].calendar.best_effort_inflight) <= BEST_EFFORT_DEPTH);
        assert (32'(booker.g_calendar[port].calendar.protected_count) +
                32'(booker.g_calendar[port].calendar.protected_inflight) <= PROTECTED_DEPTH);
      end
    end
  end

endmodule
