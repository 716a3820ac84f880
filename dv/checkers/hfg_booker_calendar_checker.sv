// Calendar checker
module hfg_booker_calendar_checker
  import hfg_pkg::*;
  import hfg_booker_pkg::*;
#(
    parameter int unsigned BOOK_NS_W = BT_NS_W
) (
    input logic                                    clk,
    input logic                                    rst_n,
    input logic                                    candidate_valid_q,
    input logic                                    push,
    input logic                                    book_tail,
    input logic                                    grant,
    input departure_t                              departure,
    input fine_t                                   tail_finish,
    input fine_t                                   header_finish,
    input bt_t                                     select_horizon_q,
    input fine_t                                   next_free_q,
    input bt_t                                     time_calendar_now,
    input bt_t                                     time_calendar_setup,
    input logic          [                    1:0] calendar_header_grant,
    input logic                                    protected_push,
    input logic          [  PROTECTED_COUNT_W-1:0] protected_count,
    input logic                                    best_effort_push,
    input logic          [BEST_EFFORT_COUNT_W-1:0] best_effort_count,
    input logic          [  DEPARTURE_COUNT_W-1:0] departure_count,
    input logic                                    start,
    input logic                                    best_effort_take,
    input logic                                    best_effort_valid,
    input logic                                    best_effort_pop,
    input logic                                    select_valid_q,
    input logic                                    select_protect_q,
    input logic                                    select_best_effort_q,
    input logic                                    hold_valid_q,
    input bt_t                                     hold_stop_q,
    input window_view_t                            tracker_calendar_view,
    input booker_event_t                           calendar_stats_event,
    input logic          [          NUM_PORTS-1:0] tail_request,
    input logic          [          NUM_PORTS-1:0] calendar_mode_tail_ready,
    input logic                                    intake_drop,
    input logic          [          NUM_PORTS-1:0] calendar_mode_tail_drop,
    input logic          [          NUM_PORTS-1:0] calendar_mode_tail_done,
    input logic                                    first_valid_q,
    input logic                                    second_valid_q,
    input logic                                    step_header,
    input logic                                    select_header_q,
    input book_req_t                               picked_request,
    input logic          [                    1:0] protected_inflight,
    input logic          [                    1:0] best_effort_inflight,
    input logic                                    calendar_launch_valid,
    input logic                                    launch_calendar_ready
);

  localparam int unsigned BOOK_W = BOOK_NS_W + BT_FRAC_W;

  // Check only after the first reset, because the design starts from unknown values
  bit reset_seen;
  always @(posedge clk or negedge rst_n) begin
    if (rst_n === 1'b0) reset_seen <= 1'b1;
  end

  window_t window_current_q;
  window_t window_next_q;
  logic    best_effort_booking;
  fine_t   booking_finish;

  logic [1:0] settled_q;
  logic booked_q;
  bt_t last_start_q;
  bt_t last_end_q;
  fine_t finish;
  bt_t finish_bt;

  assign finish = book_tail ? tail_finish : header_finish;
  assign finish_bt = finish[FINE_W-1-:BT_W];

  // Cycles since reset, for properties that look back
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      settled_q <= '0;
    end else if (settled_q != 2'b11) begin
      settled_q <= settled_q + 1'b1;
    end
  end

  // Remember the last booking
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      booked_q <= 1'b0;
      last_start_q <= '0;
      last_end_q <= '0;
    end else if (push) begin
      booked_q <= 1'b1;
      last_start_q <= departure.start;
      last_end_q <= finish_bt;
    end else if (book_before(BOOK_W, last_end_q, time_calendar_now)) begin
      // A booking that has ended is dropped from view before its time can wrap
      last_start_q <= time_calendar_now;
      last_end_q   <= time_calendar_now;
    end
  end

  // Windows the step was taken against
  always_ff @(posedge clk) begin
    if (start) begin
      window_current_q <= tracker_calendar_view.current;
      window_next_q <= tracker_calendar_view.next;
    end
  end

  assign best_effort_booking = (book_tail && select_best_effort_q) || (grant && !select_protect_q);
  assign booking_finish = book_tail ? tail_finish : header_finish;

  // Best-effort bookings stay clear of every guarded window
  best_effort_clear_of_current :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      best_effort_booking && window_current_q.valid |->
      !fine_before(
      BOOK_W, bt_to_fine(window_current_q.guard), booking_finish
  ) || !book_before(
      BOOK_W, departure.start, window_current_q.stop
  ))
  else
    $error(
        "best-effort booking at %h ends at %h, after the window start minus guard %h",
        $sampled(
            departure.start
        ),
        $sampled(
            booking_finish[FINE_W-1-:BT_W]
        ),
        $sampled(
            window_current_q.guard
        )
    );

  best_effort_clear_of_next :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      best_effort_booking && window_next_q.valid |->
      !fine_before(
      BOOK_W, bt_to_fine(window_next_q.guard), booking_finish
  ) || !book_before(
      BOOK_W, departure.start, window_next_q.stop
  ))
  else
    $error(
        "best-effort booking at %h ends at %h, after the next window start minus guard %h",
        $sampled(
            departure.start
        ),
        $sampled(
            booking_finish[FINE_W-1-:BT_W]
        ),
        $sampled(
            window_next_q.guard
        )
    );

  // The launch may be a period late and must still clear the guard band
  best_effort_period_margin :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      best_effort_booking && window_current_q.valid |->
      !fine_before(
      BOOK_W, bt_to_fine(window_current_q.limit), booking_finish
  ) || !book_before(
      BOOK_W, departure.start, window_current_q.stop
  ))
  else
    $error(
        "best-effort booking at %h within a period of the guard band", $sampled(departure.start)
    );

  protected_guard_open :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      push && departure.protect |-> book_equal(
      BOOK_W, departure.guard_limit, departure.start + book_open(BOOK_W)
  ))
  else $error("protected booking at %h carries a guard limit", $sampled(departure.start));

  // Deferral
  held_request_waits :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      best_effort_take && hold_valid_q |-> !book_before(
      BOOK_W, $past(time_calendar_setup), hold_stop_q
  ))
  else $error("deferred best-effort request taken before its window could close");

  held_request_after_window :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      book_tail && select_best_effort_q && hold_valid_q |-> !book_before(
      BOOK_W, departure.start, hold_stop_q
  ))
  else
    $error(
        "deferred best-effort booking at %h before the window end %h",
        $sampled(
            departure.start
        ),
        $sampled(
            hold_stop_q
        )
    );

  best_effort_needs_windows :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      best_effort_take |-> tracker_calendar_view.ready)
  else $error("best-effort request taken while the windows were unknown");

  best_effort_one_step :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      best_effort_take |=> !best_effort_take ##1 !best_effort_take)
  else $error("best-effort head taken while its step was in flight");

  no_gap_drop_best_effort :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      calendar_stats_event.no_gap_drop |-> select_valid_q && select_best_effort_q && !push)
  else $error("no-gap drop of a request that was not a best-effort tail");

  best_effort_pop_has_head :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) best_effort_pop |-> best_effort_valid)
  else $error("best-effort queue popped while empty");

  best_effort_count_bounded :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) 32'(best_effort_count) <= BEST_EFFORT_DEPTH)
  else $error("best-effort queue holds %0d requests", $sampled(best_effort_count));

  // Bookings
  no_overlap :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) push && booked_q |-> !book_before(
      BOOK_W, departure.start, last_end_q
  ))
  else
    $error(
        "booking at %h overlaps the one ending at %h",
        $sampled(
            departure.start
        ),
        $sampled(
            last_end_q
        )
    );

  departure_order :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) push && booked_q |-> book_before(
      BOOK_W, last_start_q, departure.start
  ))
  else
    $error(
        "booking at %h not after the one at %h", $sampled(departure.start), $sampled(last_start_q)
    );

  ends_after_start :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) push |-> book_before(
      BOOK_W, departure.start, finish_bt
  ))
  else $error("booking at %h ends at %h", $sampled(departure.start), $sampled(finish_bt));

  store_forward_not_early :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) book_tail |-> !book_before(
      BOOK_W, departure.start, select_horizon_q
  ))
  else
    $error(
        "booking at %h before now plus the minimum latency %h",
        $sampled(
            departure.start
        ),
        $sampled(
            select_horizon_q
        )
    );

  cut_through_meets_setup :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      grant |-> departure.cut_through && !book_before(
      BOOK_W, departure.start, time_calendar_setup
  ))
  else
    $error(
        "cut-through booking at %h granted after set-up time %h",
        $sampled(
            departure.start
        ),
        $sampled(
            time_calendar_setup
        )
    );

  grant_reported :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      (|calendar_header_grant) == grant && $onehot0(
      calendar_header_grant
  ))
  else $error("header grant not reported once");

  // Loop and state
  one_step_per_two_cycles :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) candidate_valid_q |=> !candidate_valid_q)
  else $error("calendar started steps in consecutive cycles");

  next_free_current :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) settled_q == 2'b11 |-> !book_before(
      BOOK_W, next_free_q[FINE_W-1-:BT_W], $past(time_calendar_now)
  ))
  else $error("next-free %h fell behind now", $sampled(next_free_q[FINE_W-1-:BT_W]));

  // The intake takes every request within one round of the ingress ports
  for (genvar ingress = 0; ingress < NUM_PORTS; ingress++) begin : g_intake
    int unsigned waited_q;

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        waited_q <= 0;
      end else if (!tail_request[ingress] || calendar_mode_tail_ready[ingress]) begin
        waited_q <= 0;
      end else begin
        waited_q <= waited_q + 1;
      end
    end

    intake_bound :
    assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
        tail_request[ingress] |-> waited_q < NUM_PORTS - 1 ||
        calendar_mode_tail_ready[ingress])
    else $error("tail request of ingress %0d waited %0d cycles", ingress, $sampled(waited_q));
  end

  // A request is dropped only when its own queue has no room
  drop_only_when_full :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      intake_drop |-> (picked_request.protect ?
      32'(protected_count) + 32'(protected_inflight) >= PROTECTED_DEPTH :
      32'(best_effort_count) + 32'(best_effort_inflight) >= BEST_EFFORT_DEPTH))
  else
    $error(
        "request of ingress %0d dropped with room in its queue", $sampled(picked_request.ingress)
    );

  // The ingress of a dropped request hears of it in the next cycle, and of nothing else
  drop_told :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      ##1 calendar_mode_tail_drop == ($past(
      intake_drop
  ) ? $past(
      calendar_mode_tail_ready
  ) : '0))
  else $error("intake drop not told to its ingress");

  full_drop_counted :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      calendar_stats_event.queue_full_drop == intake_drop)
  else $error("queue-full drop not counted once");

  // Every request queued by the intake is reported to its ingress once, when it is booked or
  // dropped for want of a gap, and before the calendar is empty of tail requests
  logic calendar_empty;

  assign calendar_empty = !first_valid_q && !second_valid_q && protected_count == '0 &&
      best_effort_count == '0 && !(candidate_valid_q && !step_header) &&
      !(select_valid_q && !select_header_q);

  for (genvar ingress = 0; ingress < NUM_PORTS; ingress++) begin : g_report
    int held_q;
    int held;

    assign held = held_q - int'(calendar_mode_tail_done[ingress]);

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        held_q <= 0;
      end else begin
        held_q <= held + int'(calendar_mode_tail_ready[ingress] && !intake_drop);
      end
    end

    report_of_held :
    assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
        calendar_mode_tail_done[ingress] |-> held_q > 0)
    else $error("booking report for ingress %0d, which has no request queued", ingress);

    report_before_empty :
    assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
        calendar_empty |-> held == 0)
    else
      $error(
          "ingress %0d: %0d tail requests left the calendar unreported", ingress, $sampled(held)
      );
  end

  // Follow departures in unwrapped time, because a departure held by a stalled launcher can be
  // older than half the booking range when it leaves
  longint unsigned lt_unwrapped;
  bt_t             lt_previous;
  longint unsigned booked_start [$];
  longint unsigned booked_end   [$];
  longint unsigned launched_end;
  bit              launched;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lt_unwrapped = 0;
      lt_previous  = time_calendar_now;
      booked_start.delete();
      booked_end.delete();
      launched = 1'b0;
    end else if (reset_seen) begin
      lt_unwrapped = lt_unwrapped + 64'(bt_t'(time_calendar_now - lt_previous));
      lt_previous  = time_calendar_now;
      if (calendar_launch_valid && launch_calendar_ready && booked_start.size() > 0) begin
        if (launched && booked_start[0] < launched_end) begin
          $error("departure at %h leaves before the one ahead of it ends at %h",
                 bt_t'(booked_start[0]), bt_t'(launched_end));
        end
        launched = 1'b1;
        launched_end = booked_end[0];
        void'(booked_start.pop_front());
        void'(booked_end.pop_front());
      end
      if (push) begin
        booked_start.push_back(lt_unwrapped + 64'($signed(bt_t'(departure.start - time_calendar_now)
                               )));
        booked_end.push_back(lt_unwrapped + 64'($signed(bt_t'(finish_bt - time_calendar_now))));
      end
    end
  end

  // Queues only take what fits
  protected_fits :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      protected_push |-> 32'(protected_count) < PROTECTED_DEPTH)
  else $error("protected queue pushed while full");

  best_effort_fits :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      best_effort_push |-> 32'(best_effort_count) < BEST_EFFORT_DEPTH)
  else $error("best-effort queue pushed while full");

  departure_fits :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      push |-> 32'(departure_count) < DEPARTURE_DEPTH)
  else $error("departure queue pushed while full");

endmodule

bind hfg_calendar hfg_booker_calendar_checker #(
    .BOOK_NS_W(BOOK_NS_W)
) calendar_checker (
    .clk                     (clk),
    .rst_n                   (rst_n),
    .candidate_valid_q       (candidate_valid_q),
    .push                    (push),
    .book_tail               (book_tail),
    .grant                   (grant),
    .departure               (departure),
    .tail_finish             (tail_finish),
    .header_finish           (header_finish),
    .select_horizon_q        (select_horizon_q),
    .next_free_q             (next_free_q),
    .time_calendar_now       (time_calendar_now),
    .time_calendar_setup     (time_calendar_setup),
    .calendar_header_grant   (calendar_header_grant),
    .protected_push          (protected_push),
    .protected_count         (protected_count),
    .best_effort_push        (best_effort_push),
    .best_effort_count       (best_effort_count),
    .departure_count         (departure_count),
    .start                   (start),
    .best_effort_take        (best_effort_take),
    .best_effort_valid       (best_effort_valid),
    .best_effort_pop         (best_effort_pop),
    .select_valid_q          (select_valid_q),
    .select_protect_q        (select_protect_q),
    .select_best_effort_q    (select_best_effort_q),
    .hold_valid_q            (hold_valid_q),
    .hold_stop_q             (hold_stop_q),
    .tracker_calendar_view   (tracker_calendar_view),
    .calendar_stats_event    (calendar_stats_event),
    .tail_request            (tail_request),
    .calendar_mode_tail_ready(calendar_mode_tail_ready),
    .intake_drop             (intake_drop),
    .calendar_mode_tail_drop (calendar_mode_tail_drop),
    .calendar_mode_tail_done (calendar_mode_tail_done),
    .first_valid_q           (first_valid_q),
    .second_valid_q          (second_valid_q),
    .step_header             (step_q.header),
    .select_header_q         (select_header_q),
    .picked_request          (picked_request),
    .protected_inflight      (protected_inflight),
    .best_effort_inflight    (best_effort_inflight),
    .calendar_launch_valid   (calendar_launch_valid),
    .launch_calendar_ready   (launch_calendar_ready)
);
