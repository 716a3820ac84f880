// Best-effort window test of a calendar step
module hfg_window_check
  import hfg_pkg::*;
  import hfg_booker_pkg::*;
#(
    parameter int unsigned BOOK_NS_W = BT_NS_W
) (
    input  logic         clk,
    input  logic         calendar_check_take,
    input  logic         tracker_check_passed_valid,
    input  bt_t          tracker_check_passed_stop,
    input  window_t      tracker_check_current,
    input  window_t      tracker_check_next,
    input  window_ns_t   tracker_check_cycle_time,
    input  duration_t    calendar_check_head_duration,
    input  logic         calendar_check_head_ptp,
    input  bt_t          calendar_check_gap,
    input  logic         calendar_check_candidate,
    input  bt_t          calendar_check_earliest,
    input  bt_t          calendar_check_horizon,
    input  fine_t        calendar_check_next_free,
    input  bt_t          calendar_check_deadline,
    input  logic         calendar_check_pick_early,
    input  logic         calendar_check_pick_horizon,
    input  fine_t        calendar_check_header_finish,
    input  duration_t    calendar_check_header_duration,
    output window_pass_t check_calendar_tail,
    output logic         check_calendar_tail_block,
    output bt_t          check_calendar_tail_block_stop,
    output bt_t          check_calendar_tail_deadline,
    output logic         check_calendar_tail_over,
    output window_pass_t check_calendar_header
);

  localparam int unsigned BOOK_W = BOOK_NS_W + BT_FRAC_W;

  // Compares of one candidate start against the windows
  typedef struct packed {
    logic known;
    logic past_current;
    logic past_next;
    logic fit_current;
    logic fit_next;
  } compare_t;

  // Outcome of one candidate
  typedef struct packed {
    logic ok;
    logic via_current;
    logic via_next;
    logic block_current;
    logic block_next;
  } judgement_t;

  // Windows and bounds taken when the step starts
  logic        passed_valid_q;
  bt_t         passed_stop_q;
  window_t     current_q;
  window_t     next_q;
  bt_t         head_offset;
  fine_t       latest_current_q;
  fine_t       latest_next_q;
  fine_split_t latest_shifted_current_q;
  fine_split_t latest_shifted_next_q;
  bt_t         passed_shifted_q;
  bt_t         stop_shifted_current_q;
  bt_t         stop_shifted_next_q;

  // Candidate stage
  compare_t    early;
  compare_t    horizon;
  compare_t    next_free;
  bt_t         next_free_time;

  // Selection stage
  logic        early_known_q;
  logic        early_past_current_q;
  logic        early_past_next_q;
  judgement_t  early_judgement_q;
  judgement_t  horizon_judgement_q;
  judgement_t  next_free_judgement_q;
  logic        over_current_q;
  logic        over_next_q;
  bt_t         tail_limit_current_q;
  bt_t         tail_limit_next_q;
  judgement_t  tail;
  logic        header_fit_current;
  logic        header_fit_next;
  bt_t         header_limit_current;
  bt_t         header_limit_next;
  bt_t         deadline_current;
  bt_t         deadline_next;

  // Judge a start from its compares: the first window that ends after the start decides
  function automatic judgement_t judge(compare_t compare, logic current_valid, logic next_valid);
    judgement_t judgement;
    judgement.via_current = current_valid && compare.fit_current;
    judgement.via_next = current_valid && !compare.fit_current && compare.past_current &&
        next_valid && compare.fit_next;
    judgement.block_current = compare.known && current_valid && !compare.fit_current &&
        !compare.past_current;
    judgement.block_next = compare.known && current_valid && !compare.fit_current &&
        compare.past_current && next_valid && !compare.fit_next && !compare.past_next;
    judgement.ok = compare.known && (!current_valid || compare.fit_current ||
        (compare.past_current && (!next_valid || compare.fit_next)));
    return judgement;
  endfunction

  // Take the windows and the latest starts of the queue head that still end before them
  // The start from next-free carries the PTP gap, so its bounds are moved back by the gap
  // here, to keep the add off the next-free loop. The shifted bounds are kept in halves and
  // joined at the compare, because the three-operand subtract does not fit one cycle.
  assign head_offset = calendar_check_head_ptp ? calendar_check_gap : '0;

  always_ff @(posedge clk) begin
    if (calendar_check_take) begin
      passed_valid_q <= tracker_check_passed_valid;
      passed_stop_q <= tracker_check_passed_stop;
      current_q <= tracker_check_current;
      next_q <= tracker_check_next;
      latest_current_q <= fine_time_difference(
          tracker_check_current.limit, calendar_check_head_duration
      );
      latest_next_q <= fine_time_difference(tracker_check_next.limit, calendar_check_head_duration);
      latest_shifted_current_q <= fine_split_difference(
          bt_to_fine(tracker_check_current.limit), calendar_check_head_duration, head_offset
      );
      latest_shifted_next_q <= fine_split_difference(
          bt_to_fine(tracker_check_next.limit), calendar_check_head_duration, head_offset
      );
      passed_shifted_q <= calendar_check_head_ptp ? bt_difference(
          tracker_check_passed_stop, calendar_check_gap
      ) : tracker_check_passed_stop;
      stop_shifted_current_q <= calendar_check_head_ptp ? bt_difference(
          tracker_check_current.stop, calendar_check_gap
      ) : tracker_check_current.stop;
      stop_shifted_next_q <= calendar_check_head_ptp ? bt_difference(
          tracker_check_next.stop, calendar_check_gap
      ) : tracker_check_next.stop;
    end
  end

  // Form the guard limits of the head, which only a best-effort tail reads in its selection
  // stage, when the take has not moved them yet
  always_ff @(posedge clk) begin
    if (calendar_check_take) begin
      tail_limit_current_q <= fine_to_bt(
          fine_time_difference(tracker_check_current.guard, calendar_check_head_duration)
      );
      tail_limit_next_q <= fine_to_bt(
          fine_time_difference(tracker_check_next.guard, calendar_check_head_duration)
      );
    end
  end

  // Compare every candidate start with both windows side by side
  assign next_free_time = fine_to_bt(calendar_check_next_free);

  always_comb begin
    early.known = !passed_valid_q || !book_before(BOOK_W, calendar_check_earliest, passed_stop_q);
    early.past_current = !book_before(BOOK_W, calendar_check_earliest, current_q.stop);
    early.past_next = !book_before(BOOK_W, calendar_check_earliest, next_q.stop);
    early.fit_current = !fine_before(BOOK_W, latest_current_q, bt_to_fine(calendar_check_earliest));
    early.fit_next = !fine_before(BOOK_W, latest_next_q, bt_to_fine(calendar_check_earliest));

    horizon.known = !passed_valid_q || !book_before(BOOK_W, calendar_check_horizon, passed_stop_q);
    horizon.past_current = !book_before(BOOK_W, calendar_check_horizon, current_q.stop);
    horizon.past_next = !book_before(BOOK_W, calendar_check_horizon, next_q.stop);
    horizon.fit_current =
        !fine_before(BOOK_W, latest_current_q, bt_to_fine(calendar_check_horizon));
    horizon.fit_next = !fine_before(BOOK_W, latest_next_q, bt_to_fine(calendar_check_horizon));

    next_free.known = !passed_valid_q || !book_before(BOOK_W, next_free_time, passed_shifted_q);
    next_free.past_current = !book_before(BOOK_W, next_free_time, stop_shifted_current_q);
    next_free.past_next = !book_before(BOOK_W, next_free_time, stop_shifted_next_q);
    next_free.fit_current =
        !fine_before(BOOK_W, fine_split_join(latest_shifted_current_q), calendar_check_next_free);
    next_free.fit_next =
        !fine_before(BOOK_W, fine_split_join(latest_shifted_next_q), calendar_check_next_free);
  end

  always_ff @(posedge clk) begin
    if (calendar_check_candidate) begin
      early_known_q <= early.known;
      early_past_current_q <= early.past_current;
      early_past_next_q <= early.past_next;
      early_judgement_q <= judge(early, current_q.valid, next_q.valid);
      horizon_judgement_q <= judge(horizon, current_q.valid, next_q.valid);
      next_free_judgement_q <= judge(next_free, current_q.valid, next_q.valid);
      over_current_q <= !book_before(BOOK_W, current_q.stop, calendar_check_deadline);
      over_next_q <= !book_before(BOOK_W, next_q.stop, calendar_check_deadline);
    end
  end

  // Select the outcome of the chosen tail start
  always_comb begin
    if (calendar_check_pick_early) begin
      tail = early_judgement_q;
    end else if (calendar_check_pick_horizon) begin
      tail = horizon_judgement_q;
    end else begin
      tail = next_free_judgement_q;
    end
  end

  assign check_calendar_tail.ok = tail.ok;
  assign check_calendar_tail.guard_open = !tail.via_current && !tail.via_next;
  assign check_calendar_tail.guard_limit = tail.via_current ? tail_limit_current_q :
      tail_limit_next_q;
  assign check_calendar_tail_block = tail.block_current || tail.block_next;
  assign check_calendar_tail_block_stop = tail.block_current ? current_q.stop : next_q.stop;
  assign check_calendar_tail_over = tail.block_current ? over_current_q : over_next_q;

  // Add a cycle time to both window ends and choose afterwards, off the selection path
  assign deadline_current = current_q.stop + ns_to_bt(tracker_check_cycle_time);
  assign deadline_next = next_q.stop + ns_to_bt(tracker_check_cycle_time);
  assign check_calendar_tail_deadline = tail.block_current ? deadline_current : deadline_next;

  // A cut-through start is its departure, and its end is known only now
  assign header_fit_current = !fine_before(
      BOOK_W, bt_to_fine(current_q.limit), calendar_check_header_finish
  );
  assign header_fit_next = !fine_before(
      BOOK_W, bt_to_fine(next_q.limit), calendar_check_header_finish
  );
  assign header_limit_current = fine_to_bt(
      fine_time_difference(current_q.guard, calendar_check_header_duration)
  );
  assign header_limit_next = fine_to_bt(
      fine_time_difference(next_q.guard, calendar_check_header_duration)
  );

  assign check_calendar_header.ok = early_known_q && (!current_q.valid || header_fit_current ||
      (early_past_current_q && (!next_q.valid || (header_fit_next && !early_past_next_q))));
  assign check_calendar_header.guard_open = !current_q.valid || (!header_fit_current &&
      !next_q.valid);
  assign check_calendar_header.guard_limit = header_fit_current ? header_limit_current :
      header_limit_next;

endmodule
