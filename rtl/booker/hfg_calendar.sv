// Egress calendar
module hfg_calendar
  import hfg_pkg::*;
  import hfg_booker_pkg::*;
#(
    parameter port_t       PORT      = '0,
    parameter int unsigned BOOK_NS_W = BT_NS_W
) (
    input  logic                           clk,
    input  logic                           rst_n,
    input  logic           [NUM_PORTS-1:0] mode_calendar_tail_valid,
    input  book_req_t      [NUM_PORTS-1:0] mode_calendar_tail,
    output logic           [NUM_PORTS-1:0] calendar_mode_tail_ready,
    input  header_offer_t  [          1:0] header_calendar_offer,
    output logic                           calendar_header_take,
    input  book_req_t      [          1:0] header_calendar_request,
    input  fine_t          [          1:0] header_calendar_finish,
    input  duration_t      [          1:0] header_calendar_duration,
    output logic           [          1:0] calendar_header_grant,
    input  bt_t                            time_calendar_now,
    input  bt_t                            time_calendar_setup,
    input  byte_time_t                     time_calendar_byte_time,
    input  bt_t                            booker_calendar_gap,
    input  bt_t                            booker_calendar_horizon,
    input  bt_t                            booker_calendar_horizon_ptp,
    input  bt_t                            booker_calendar_past,
    input  bt_t                            booker_calendar_past_ptp,
    input  overhead_time_t                 booker_calendar_overhead_time,
    input  window_view_t                   tracker_calendar_view,
    input  logic                           tracker_calendar_commit,
    output bt_t                            calendar_tracker_next_free,
    output logic           [NUM_PORTS-1:0] calendar_mode_tail_drop,
    output logic           [NUM_PORTS-1:0] calendar_mode_tail_done,
    output logic                           calendar_release_want,
    input  logic                           release_calendar_grant,
    output logic                           calendar_release_valid,
    output release_req_t                   calendar_release,
    output logic                           calendar_launch_valid,
    output departure_t                     calendar_launch_departure,
    input  logic                           launch_calendar_ready,
    output booker_event_t                  calendar_stats_event
);

  localparam int unsigned BOOK_W = BOOK_NS_W + BT_FRAC_W;

  // Request taken for a calendar step
  typedef struct packed {
    logic      header;
    logic      late_stage;
    logic      protect;
    logic      best_effort;
    logic      ptp;
    bt_t       earliest;
    bt_t       earliest_adjusted;
    duration_t duration;
  } step_request_t;

  // Second intake stage
  typedef struct packed {
    book_req_t request;
    bt_t       earliest_adjusted;
    products_t products;
  } intake_second_t;

  // Departure as queued, with a note that its guard limit never fires
  typedef struct packed {
    logic       guard_open;
    departure_t departure;
  } queued_departure_t;

  // Tail request fields carried into the departure entry
  typedef struct packed {
    logic       protect;
    port_t      ingress;
    seq_t       seq;
    status_t    status;
    cell_t      head_cell;
    bank_t      start_bank;
    frame_len_t length;
    ts_t        sfd;
    corr_t      correction;
  } payload_t;

  // Intake arbitration
  logic              [          NUM_PORTS-1:0] tail_request;
  logic              [          NUM_PORTS-1:0] tail_pick;
  port_t                                       intake_pointer_q;
  book_req_t                                   picked_request;
  logic                                        accept;
  logic                                        drop;
  logic              [          NUM_PORTS-1:0] dropped_q;
  logic                                        protected_space;
  logic                                        best_effort_space;
  logic              [                    1:0] protected_inflight;
  logic              [                    1:0] best_effort_inflight;

  // Intake pipeline
  logic                                        first_valid_q;
  book_req_t                                   intake_first_q;
  logic                                        second_valid_q;
  intake_second_t                              intake_second_q;
  queued_t                                     intake_queued;

  // Queues
  logic                                        protected_push;
  logic                                        protected_valid;
  logic                                        protected_take;
  queued_t                                     protected_head;
  logic              [  PROTECTED_COUNT_W-1:0] protected_count;
  logic                                        best_effort_push;
  logic                                        best_effort_valid;
  logic                                        best_effort_take;
  logic                                        best_effort_pop;
  logic                                        best_effort_busy;
  logic                                        best_effort_ready;
  queued_t                                     best_effort_head;
  logic              [BEST_EFFORT_COUNT_W-1:0] best_effort_count;
  logic                                        protected_late;
  logic                                        best_effort_late;
  logic                                        pending_protected;
  logic                                        pending_best_effort;

  // Request selection
  logic                                        step_free;
  logic                                        departure_space;
  logic                                        can_start;
  logic              [                    1:0] header_ready;
  logic              [                    1:0] header_protected;
  logic              [                    1:0] header_best_effort;
  logic              [                    1:0] take_header;
  logic                                        start;
  queued_t                                     tail_head;
  logic                                        tail_head_late;
  step_request_t                               step_next;

  // Candidate stage
  logic                                        candidate_valid_q;
  step_request_t                               step_q;
  payload_t                                    payload_q;
  fine_t                                       next_free_q;
  bt_t                                         next_free;
  residue_t                                    residue;
  bt_t                                         offset;
  bt_t                                         horizon_adjusted;
  logic                                        early_before;
  logic                                        early_equal;
  logic                                        horizon_before;
  logic                                        horizon_equal;
  logic                                        early_below_horizon;
  logic                                        pick_early;
  logic                                        pick_horizon;
  logic                                        header_fits;
  fine_t                                       finish_early;
  fine_t                                       finish_horizon;
  fine_split_t                                 finish_next_free;
  bt_t                                         start_next_free;

  // Selection stage
  logic                                        select_valid_q;
  logic                                        select_header_q;
  logic                                        select_protect_q;
  logic                                        select_best_effort_q;
  logic                                        select_late_stage_q;
  logic                                        select_pick_early_q;
  logic                                        select_pick_horizon_q;
  logic                                        select_header_fits_q;
  bt_t                                         select_horizon_q;
  bt_t                                         select_start_next_free_q;
  fine_t                                       select_finish_early_q;
  fine_t                                       select_finish_horizon_q;
  fine_split_t                                 select_finish_next_free_q;
  logic                                        setup_met;
  logic                                        grant;
  logic                                        book_tail;
  logic                                        push;
  bt_t                                         tail_start;
  fine_t                                       tail_finish;
  // The header flag and egress of a header request are implied here.
  /* verilator lint_off UNUSEDSIGNAL */
  book_req_t                                   header_request;
  /* verilator lint_on UNUSEDSIGNAL */
  fine_t                                       header_finish;
  departure_t                                  departure;
  logic                                        behind_now;

  // Window test, deferral and no-gap drop
  bt_t                                         tail_block_deadline;
  window_pass_t                                tail_pass;
  logic                                        tail_block;
  bt_t                                         tail_block_stop;
  logic                                        tail_over;
  window_pass_t                                header_pass;
  duration_t                                   header_duration;
  logic                                        tail_best_effort;
  logic                                        tail_blocked;
  logic                                        gap_drop;
  logic                                        tail_hold;
  logic                                        hold_valid_q;
  logic                                        hold_release_q;
  bt_t                                         hold_stop_q;
  logic                                        deadline_valid_q;
  bt_t                                         deadline_q;
  logic                                        deadline_passed_q;
  logic                                        gap_release_valid_q;
  release_req_t                                gap_release_q;
  logic                                        intake_drop;

  // Departure queue
  logic              [  DEPARTURE_COUNT_W-1:0] departure_count;
  logic              [  DEPARTURE_COUNT_W-1:0] departure_count_q;
  logic                                        departure_push_q;
  logic                                        departure_pop_q;
  logic                                        departure_pop;
  queued_departure_t                           departure_entry;
  queued_departure_t                           departure_head;
  logic                                        departure_late;

  // Tell whether a count plus up to two more stays below a depth
  // The count is compared with each bound apart and the bound is chosen afterwards, to keep an
  // add off the intake and start decisions.
  function automatic logic queue_room(int unsigned count, logic [1:0] more, int unsigned depth);
    logic [3:0] below;
    for (int unsigned extra = 0; extra < 4; extra++) begin
      below[extra] = count < depth - extra;
    end
    return below[more];
  endfunction

  // Tell whether the departures counted with the last push and pop, and a booking in the last
  // step, leave room in the departure queue
  function automatic logic departure_room(logic [DEPARTURE_COUNT_W-1:0] count, logic pushed,
                                          logic stepped, logic popped);
    logic [3:0] below;
    for (int unsigned extra = 0; extra < 4; extra++) begin
      below[extra] = 32'(count) < DEPARTURE_DEPTH + 1 - extra;
    end
    return below[2'(pushed)+2'(stepped)+2'(!popped)];
  endfunction

  // Pick one tail request per cycle, round-robin over ingress ports
  always_comb begin
    for (int unsigned ingress = 0; ingress < NUM_PORTS; ingress++) begin
      tail_request[ingress] = mode_calendar_tail_valid[ingress] &&
          (mode_calendar_tail[ingress].egress == PORT);
    end
  end

  assign protected_inflight = 2'(first_valid_q && intake_first_q.protect) +
      2'(second_valid_q && intake_second_q.request.protect);
  assign best_effort_inflight = 2'(first_valid_q && !intake_first_q.protect) +
      2'(second_valid_q && !intake_second_q.request.protect);
  assign protected_space = queue_room(32'(protected_count), protected_inflight, PROTECTED_DEPTH);
  assign best_effort_space = queue_room(
      32'(best_effort_count), best_effort_inflight, BEST_EFFORT_DEPTH
  );

  // Take a request whatever its queue holds, so an ingress never waits on a full queue
  assign tail_pick = round_robin(tail_request, intake_pointer_q);
  assign calendar_mode_tail_ready = tail_pick;

  always_comb begin
    picked_request = '0;
    for (int unsigned ingress = 0; ingress < NUM_PORTS; ingress++) begin
      if (tail_pick[ingress]) begin
        picked_request = picked_request | mode_calendar_tail[ingress];
      end
    end
  end

  assign accept = |tail_pick;
  assign drop = accept && (picked_request.protect ? !protected_space : !best_effort_space);
  assign intake_drop = drop;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      intake_pointer_q <= '0;
    end else if (accept) begin
      intake_pointer_q <= next_port(one_hot_index(tail_pick));
    end
  end

  // Tell the ingress of a dropped request, which releases the frame's list itself
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dropped_q <= '0;
    end else begin
      dropped_q <= drop ? tail_pick : '0;
    end
  end

  assign calendar_mode_tail_drop = dropped_q;

  // Release a no-gap drop through the shared release register
  assign calendar_release_want = gap_release_valid_q;
  assign calendar_release_valid = release_calendar_grant;
  assign calendar_release = gap_release_q;

  // Register the accepted request
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      first_valid_q <= 1'b0;
    end else begin
      first_valid_q <= accept && !drop;
    end
  end

  always_ff @(posedge clk) begin
    if (accept) begin
      intake_first_q <= picked_request;
    end
  end

  // Multiply length by byte time and move earliest ahead of the PTP gap
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      second_valid_q <= 1'b0;
    end else begin
      second_valid_q <= first_valid_q;
    end
  end

  always_ff @(posedge clk) begin
    if (first_valid_q) begin
      intake_second_q.request <= intake_first_q;
      intake_second_q.products <= duration_products(intake_first_q.length, time_calendar_byte_time);
      intake_second_q.earliest_adjusted <= intake_first_q.status.ptp_event ? bt_difference(
          intake_first_q.earliest, booker_calendar_gap
      ) : intake_first_q.earliest;
    end
  end

  // Sum the duration and queue by class
  always_comb begin
    intake_queued.earliest = intake_second_q.request.earliest;
    intake_queued.earliest_adjusted = intake_second_q.earliest_adjusted;
    intake_queued.duration = duration_sum(intake_second_q.products, booker_calendar_overhead_time);
    intake_queued.protect = intake_second_q.request.protect;
    intake_queued.ingress = intake_second_q.request.ingress;
    intake_queued.seq = intake_second_q.request.seq;
    intake_queued.status = intake_second_q.request.status;
    intake_queued.head_cell = intake_second_q.request.head_cell;
    intake_queued.start_bank = intake_second_q.request.start_bank;
    intake_queued.length = intake_second_q.request.length;
    intake_queued.sfd = intake_second_q.request.sfd;
    intake_queued.correction = intake_second_q.request.correction;
  end

  assign protected_push   = second_valid_q && intake_second_q.request.protect;
  assign best_effort_push = second_valid_q && !intake_second_q.request.protect;

  // Queue each class in RAM, pushed only into space counted at the intake
  hfg_ram_queue #(
      .WIDTH($bits(queued_t)),
      .DEPTH(PROTECTED_DEPTH)
  ) protected_queue (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(protected_push),
      .push_data (intake_queued),
      .head_valid(protected_valid),
      .head      (protected_head),
      .pop       (protected_take),
      .count     (protected_count)
  );

  // Best-effort requests stay at the head until they are booked or dropped
  hfg_ram_queue #(
      .WIDTH($bits(queued_t)),
      .DEPTH(BEST_EFFORT_DEPTH)
  ) best_effort_queue (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(best_effort_push),
      .push_data (intake_queued),
      .head_valid(best_effort_valid),
      .head      (best_effort_head),
      .pop       (best_effort_pop),
      .count     (best_effort_count)
  );

  // Mark queued requests whose earliest time has surely passed, before their age can wrap
  hfg_queue_age #(
      .DEPTH   (PROTECTED_DEPTH),
      .TIME_W  (BT_W),
      .TICK_BIT(AGE_TICK_BIT)
  ) protected_age (
      .clk      (clk),
      .rst_n    (rst_n),
      .now      (time_calendar_now),
      .push     (protected_push),
      .pop      (protected_take),
      .head_late(protected_late)
  );

  hfg_queue_age #(
      .DEPTH   (BEST_EFFORT_DEPTH),
      .TIME_W  (BT_W),
      .TICK_BIT(AGE_TICK_BIT)
  ) best_effort_age (
      .clk      (clk),
      .rst_n    (rst_n),
      .now      (time_calendar_now),
      .push     (best_effort_push),
      .pop      (best_effort_pop),
      .head_late(best_effort_late)
  );

  // Requests of each class still waiting for a booking
  assign pending_protected = (protected_count != '0) || (first_valid_q &&
      intake_first_q.protect) || (second_valid_q && intake_second_q.request.protect);
  assign pending_best_effort = (best_effort_count != '0) || (first_valid_q &&
      !intake_first_q.protect) || (second_valid_q &&
      !intake_second_q.request.protect);

  // Start a step when none is in its candidate cycle and the departure queue has room
  assign step_free = !candidate_valid_q;
  assign departure_space = departure_room(
      departure_count_q, departure_push_q, select_valid_q, departure_pop_q
  );

  assign can_start = step_free && departure_space;

  // Header requests still able to get a grant from the next-free time known now
  always_comb begin
    for (int unsigned stage = 0; stage < 2; stage++) begin
      header_ready[stage] = header_calendar_offer[stage].valid &&
          (header_calendar_offer[stage].egress == PORT) &&
          !book_before(BOOK_W, header_calendar_offer[stage].departure, next_free) &&
          !(header_calendar_offer[stage].protect ? pending_protected : pending_best_effort) &&
          (header_calendar_offer[stage].protect || tracker_calendar_view.ready);
      header_protected[stage] = header_ready[stage] && header_calendar_offer[stage].protect;
      header_best_effort[stage] = header_ready[stage] && !header_calendar_offer[stage].protect;
    end
  end

  // A best-effort tail waits while its step is in flight, while it is deferred past a window,
  // while the windows are unknown and while an earlier no-gap drop waits for release
  assign best_effort_busy = (candidate_valid_q && step_q.best_effort) ||
      (select_valid_q && select_best_effort_q);
  assign best_effort_ready = best_effort_valid && !best_effort_busy &&
      (!hold_valid_q || hold_release_q) && tracker_calendar_view.ready && !gap_release_valid_q;

  // Serve protected headers, protected tails, best-effort headers, then best-effort tails. A
  // protected tail whose head is still on its way from the RAM holds back everything after it.
  always_comb begin
    take_header = '0;
    protected_take = 1'b0;
    best_effort_take = 1'b0;
    if (can_start) begin
      if (header_protected[1]) begin
        take_header[1] = 1'b1;
      end else if (header_protected[0]) begin
        take_header[0] = 1'b1;
      end else if (protected_count != '0) begin
        protected_take = protected_valid;
      end else if (header_best_effort[1]) begin
        take_header[1] = 1'b1;
      end else if (header_best_effort[0]) begin
        take_header[0] = 1'b1;
      end else if (best_effort_ready) begin
        best_effort_take = 1'b1;
      end
    end
  end

  assign calendar_header_take = take_header[0];
  assign start = |take_header || protected_take || best_effort_take;

  // The tail head is chosen by queue state alone to keep the compares off the wide path
  assign tail_head = protected_valid ? protected_head : best_effort_head;
  assign tail_head_late = protected_valid ? protected_late : best_effort_late;

  always_comb begin
    step_next.header = |take_header;
    step_next.late_stage = take_header[1];
    step_next.best_effort = best_effort_take;
    step_next.duration = tail_head.duration;
    if (take_header[1]) begin
      step_next.protect = header_calendar_offer[1].protect;
      step_next.ptp = header_calendar_offer[1].ptp;
      step_next.earliest = header_calendar_offer[1].departure;
      step_next.earliest_adjusted = header_calendar_offer[1].departure_adjusted;
    end else if (take_header[0]) begin
      step_next.protect = header_calendar_offer[0].protect;
      step_next.ptp = header_calendar_offer[0].ptp;
      step_next.earliest = header_calendar_offer[0].departure;
      step_next.earliest_adjusted = header_calendar_offer[0].departure_adjusted;
    end else if (tail_head_late) begin
      step_next.protect = tail_head.protect;
      step_next.ptp = tail_head.status.ptp_event;
      step_next.earliest = booker_calendar_past;
      step_next.earliest_adjusted = tail_head.status.ptp_event ? booker_calendar_past_ptp :
          booker_calendar_past;
    end else begin
      step_next.protect = tail_head.protect;
      step_next.ptp = tail_head.status.ptp_event;
      step_next.earliest = tail_head.earliest;
      step_next.earliest_adjusted = tail_head.earliest_adjusted;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      candidate_valid_q <= 1'b0;
    end else begin
      candidate_valid_q <= start;
    end
  end

  always_ff @(posedge clk) begin
    if (start) begin
      step_q <= step_next;
    end
  end

  always_ff @(posedge clk) begin
    if (step_free) begin
      payload_q.protect <= tail_head.protect;
      payload_q.ingress <= tail_head.ingress;
      payload_q.seq <= tail_head.seq;
      payload_q.status <= tail_head.status;
      payload_q.head_cell <= tail_head.head_cell;
      payload_q.start_bank <= tail_head.start_bank;
      payload_q.length <= tail_head.length;
      payload_q.sfd <= tail_head.sfd;
      payload_q.correction <= tail_head.correction;
    end
  end

  // Compute every candidate start and end side by side
  assign {next_free, residue} = next_free_q;
  assign offset = step_q.ptp ? booker_calendar_gap : '0;
  assign horizon_adjusted = step_q.ptp ? booker_calendar_horizon_ptp : booker_calendar_horizon;

  assign early_before = book_before(BOOK_W, step_q.earliest_adjusted, next_free);
  assign early_equal = book_equal(BOOK_W, step_q.earliest_adjusted, next_free);
  assign horizon_before = book_before(BOOK_W, horizon_adjusted, next_free);
  assign horizon_equal = book_equal(BOOK_W, horizon_adjusted, next_free);
  assign early_below_horizon = book_before(BOOK_W, step_q.earliest, booker_calendar_horizon);

  assign pick_early = !early_before && !early_equal && !early_below_horizon;
  assign pick_horizon = !horizon_before && !horizon_equal && early_below_horizon;
  assign header_fits = !early_before && !(early_equal && (residue != '0));

  assign finish_early = fine_time_sum(step_q.earliest, step_q.duration);
  assign finish_horizon = fine_time_sum(booker_calendar_horizon, step_q.duration);
  assign finish_next_free = fine_split_sum(next_free_q, step_q.duration, offset);
  assign start_next_free = step_q.ptp ? bt_sum(next_free, booker_calendar_gap) : next_free;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      select_valid_q <= 1'b0;
    end else begin
      select_valid_q <= candidate_valid_q;
    end
  end

  always_ff @(posedge clk) begin
    if (candidate_valid_q) begin
      select_header_q <= step_q.header;
      select_protect_q <= step_q.protect;
      select_best_effort_q <= step_q.best_effort;
      select_late_stage_q <= step_q.late_stage;
      select_pick_early_q <= pick_early;
      select_pick_horizon_q <= pick_horizon;
      select_header_fits_q <= header_fits;
      select_horizon_q <= booker_calendar_horizon;
      select_start_next_free_q <= start_next_free;
      select_finish_early_q <= finish_early;
      select_finish_horizon_q <= finish_horizon;
      select_finish_next_free_q <= finish_next_free;
    end
  end

  // Test best-effort candidates against the windows beside the candidate compares
  assign header_duration = select_late_stage_q ? header_calendar_duration[1] :
      header_calendar_duration[0];

  hfg_window_check #(
      .BOOK_NS_W(BOOK_NS_W)
  ) window_check (
      .clk                           (clk),
      .calendar_check_take           (start),
      .tracker_check_passed_valid    (tracker_calendar_view.passed_valid),
      .tracker_check_passed_stop     (tracker_calendar_view.passed_stop),
      .tracker_check_current         (tracker_calendar_view.current),
      .tracker_check_next            (tracker_calendar_view.next),
      .tracker_check_cycle_time      (tracker_calendar_view.cycle_time),
      .calendar_check_head_duration  (best_effort_head.duration),
      .calendar_check_head_ptp       (best_effort_head.status.ptp_event),
      .calendar_check_gap            (booker_calendar_gap),
      .calendar_check_candidate      (candidate_valid_q),
      .calendar_check_earliest       (step_q.earliest),
      .calendar_check_horizon        (booker_calendar_horizon),
      .calendar_check_next_free      (next_free_q),
      .calendar_check_deadline       (deadline_q),
      .calendar_check_pick_early     (select_pick_early_q),
      .calendar_check_pick_horizon   (select_pick_horizon_q),
      .calendar_check_header_finish  (header_finish),
      .calendar_check_header_duration(header_duration),
      .check_calendar_tail           (tail_pass),
      .check_calendar_tail_block     (tail_block),
      .check_calendar_tail_block_stop(tail_block_stop),
      .check_calendar_tail_deadline  (tail_block_deadline),
      .check_calendar_tail_over      (tail_over),
      .check_calendar_header         (header_pass)
  );

  // Select the booking and grant headers that the launcher can still meet
  assign setup_met = !book_before(BOOK_W, step_q.earliest, time_calendar_setup);
  assign grant = select_valid_q && select_header_q && select_header_fits_q && setup_met &&
      (select_protect_q || header_pass.ok);
  assign book_tail = select_valid_q && !select_header_q && (!select_best_effort_q || tail_pass.ok);
  assign push = grant || book_tail;

  // A best-effort tail waits out a window it meets, or is dropped on meeting it a cycle later
  assign tail_best_effort = select_valid_q && select_best_effort_q;
  assign tail_blocked = tail_best_effort && tail_block;
  assign gap_drop = tail_blocked && deadline_valid_q && (tail_over || deadline_passed_q);
  assign tail_hold = tail_blocked && !gap_drop;
  assign best_effort_pop = (tail_best_effort && tail_pass.ok) || gap_drop;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hold_valid_q <= 1'b0;
    end else if (best_effort_pop || tracker_calendar_commit) begin
      hold_valid_q <= 1'b0;
    end else if (tail_hold) begin
      hold_valid_q <= 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (tail_hold) begin
      hold_stop_q <= tail_block_stop;
    end
  end

  // Release once LT plus the launcher set-up time reaches the window end, when no booking can
  // start inside the window any more. The release is sticky, so a request held up for longer
  // than half the booking time range never sees the window end come back.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hold_release_q <= 1'b0;
    end else if (tail_hold) begin
      hold_release_q <= 1'b0;
    end else if (!hold_release_q) begin
      hold_release_q <= !book_before(BOOK_W, time_calendar_setup, hold_stop_q);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      deadline_valid_q <= 1'b0;
    end else if (best_effort_pop || tracker_calendar_commit) begin
      deadline_valid_q <= 1'b0;
    end else if (tail_hold) begin
      deadline_valid_q <= 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (tail_hold && !deadline_valid_q) begin
      deadline_q <= tail_block_deadline;
    end
  end

  // Note a no-gap deadline once LT has passed it, for the same reason
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      deadline_passed_q <= 1'b0;
    end else if (!deadline_valid_q) begin
      deadline_passed_q <= 1'b0;
    end else if (!deadline_passed_q) begin
      deadline_passed_q <= !book_before(BOOK_W, time_calendar_now, deadline_q);
    end
  end

  // Hold the list of a no-gap drop until the release register is free
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      gap_release_valid_q <= 1'b0;
    end else if (gap_drop) begin
      gap_release_valid_q <= 1'b1;
    end else if (release_calendar_grant) begin
      gap_release_valid_q <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (gap_drop) begin
      gap_release_q.head_cell <= payload_q.head_cell;
      gap_release_q.length <= payload_q.length;
    end
  end

  // Tell the ingress of a tail request that is booked or dropped for want of a gap
  logic [NUM_PORTS-1:0] tail_done_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tail_done_q <= '0;
    end else begin
      for (int unsigned ingress = 0; ingress < NUM_PORTS; ingress++) begin
        tail_done_q[ingress] <= (book_tail || gap_drop) && payload_q.ingress == port_t'(ingress);
      end
    end
  end

  assign calendar_mode_tail_done = tail_done_q;

  always_comb begin
    if (select_pick_early_q) begin
      tail_start  = step_q.earliest;
      tail_finish = select_finish_early_q;
    end else if (select_pick_horizon_q) begin
      tail_start  = select_horizon_q;
      tail_finish = select_finish_horizon_q;
    end else begin
      tail_start  = select_start_next_free_q;
      tail_finish = fine_split_join(select_finish_next_free_q);
    end
  end

  assign header_request = select_late_stage_q ? header_calendar_request[1] :
      header_calendar_request[0];
  assign header_finish = select_late_stage_q ? header_calendar_finish[1] :
      header_calendar_finish[0];

  assign calendar_header_grant[0] = grant && !select_late_stage_q;
  assign calendar_header_grant[1] = grant && select_late_stage_q;

  // Build the departure entry
  always_comb begin
    if (select_header_q) begin
      departure.cut_through = 1'b1;
      departure.protect = header_request.protect;
      departure.ingress = header_request.ingress;
      departure.seq = header_request.seq;
      departure.status = header_request.status;
      departure.head_cell = header_request.head_cell;
      departure.start_bank = header_request.start_bank;
      departure.length = header_request.length;
      departure.start = header_request.earliest;
      departure.sfd = header_request.sfd;
      departure.correction = header_request.correction;
    end else begin
      departure.cut_through = 1'b0;
      departure.protect = payload_q.protect;
      departure.ingress = payload_q.ingress;
      departure.seq = payload_q.seq;
      departure.status = payload_q.status;
      departure.head_cell = payload_q.head_cell;
      departure.start_bank = payload_q.start_bank;
      departure.length = payload_q.length;
      departure.start = tail_start;
      departure.sfd = payload_q.sfd;
      departure.correction = payload_q.correction;
    end
    // Without a window ahead the limit sits a half range ahead and never triggers
    if (select_header_q && !select_protect_q && !header_pass.guard_open) begin
      departure.guard_limit = header_pass.guard_limit;
    end else if (!select_header_q && select_best_effort_q && !tail_pass.guard_open) begin
      departure.guard_limit = tail_pass.guard_limit;
    end else begin
      departure.guard_limit = bt_sum(departure.start, book_open(BOOK_W));
    end
  end

  // Update next-free, and pull it up to now when it falls behind so it never ages
  assign behind_now = book_before(BOOK_W, next_free, time_calendar_now);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      next_free_q <= '0;
    end else if (book_tail) begin
      next_free_q <= tail_finish;
    end else if (grant) begin
      next_free_q <= header_finish;
    end else if (behind_now) begin
      next_free_q <= bt_to_fine(time_calendar_now);
    end
  end

  // Departure queue to the launcher, pushed only into space counted at the start of a step
  assign departure_pop = calendar_launch_valid && launch_calendar_ready;
  assign departure_entry.departure = departure;
  assign departure_entry.guard_open = (select_header_q && (select_protect_q ||
      header_pass.guard_open)) || (!select_header_q && (!select_best_effort_q ||
      tail_pass.guard_open));

  // The queue's own count follows the booking decision too closely, so it is left unused.
  /* verilator lint_off PINCONNECTEMPTY */
  hfg_ram_queue #(
      .WIDTH ($bits(queued_departure_t)),
      .DEPTH (DEPARTURE_DEPTH),
      .STAGED(1'b1)
  ) departure_queue (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(push),
      .push_data (departure_entry),
      .head_valid(calendar_launch_valid),
      .head      (departure_head),
      .pop       (departure_pop),
      .count     ()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  // Count departures from the push and pop of the previous cycle
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      departure_push_q <= 1'b0;
      departure_pop_q  <= 1'b0;
    end else begin
      departure_push_q <= push;
      departure_pop_q  <= departure_pop;
    end
  end

  assign departure_count = departure_count_q + DEPARTURE_COUNT_W'(departure_push_q) -
      DEPARTURE_COUNT_W'(departure_pop_q);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      departure_count_q <= '0;
    end else if (departure_push_q != departure_pop_q) begin
      departure_count_q <= departure_count;
    end
  end

  // Mark departures that waited long enough for their start and guard limit to have passed
  hfg_queue_age #(
      .DEPTH   (DEPARTURE_DEPTH),
      .TIME_W  (BT_W),
      .TICK_BIT(BOOK_W - DEPARTURE_TICK_OFFSET),
      .AGE_W   (DEPARTURE_AGE_W),
      .LATE    (DEPARTURE_LATE)
  ) departure_age (
      .clk      (clk),
      .rst_n    (rst_n),
      .now      (time_calendar_now),
      .push     (push),
      .pop      (departure_pop),
      .head_late(departure_late)
  );

  // Hand a late departure over already due, as the launcher's own compares hold for three
  // quarters of the booking range only. Its start follows a PTP gap behind LT of the previous
  // cycle while it waits, so it never ages again, and a guard limit that can fire follows that LT,
  // so it has passed but stays a period after the start.
  always_comb begin
    calendar_launch_departure = departure_head.departure;
    if (departure_late) begin
      calendar_launch_departure.start = booker_calendar_past_ptp;
      calendar_launch_departure.guard_limit = departure_head.guard_open ?
          booker_calendar_past_ptp ^ (bt_t'(1) << (BOOK_W - 1)) : booker_calendar_past;
    end
  end

  assign calendar_tracker_next_free = next_free;

  // Events
  assign calendar_stats_event.queue_full_drop = intake_drop;
  assign calendar_stats_event.no_gap_drop = gap_drop;
  assign calendar_stats_event.commit_refused = 1'b0;

endmodule
