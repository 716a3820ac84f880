// Egress port launcher checker
module hfg_launcher_checker
  import hfg_pkg::*;
  import hfg_launch_pkg::*;
#(
    parameter int unsigned BOOK_NS_W = BT_NS_W
) (
    input logic                         clk,
    input logic                         rst_n,
    // ports of the launcher
    input logic                         booker_launch_valid,
    input departure_t                   booker_launch_departure,
    input logic                         launch_booker_ready,
    input logic                         launch_buffer_read_valid,
    input read_req_t                    launch_buffer_read,
    input logic                         buffer_launch_read_ready,
    input logic                         launch_buffer_tap_attach,
    input logic                         launch_buffer_tap_ready,
    input logic                         launch_buffer_tap_discard,
    input lt_t                          time_launch_lt,
    input byte_time_t                   time_launch_byte_time,
    input logic                         launch_tx_tvalid,
    input logic                         tx_launch_tready,
    input logic            [BEAT_W-1:0] launch_tx_tdata,
    input logic            [KEEP_W-1:0] launch_tx_tkeep,
    input logic                         launch_tx_tlast,
    input launcher_event_t              launch_stats_event,
    // internals of the launcher
    input logic                         head_valid,
    input logic                         start_reached,
    input logic                         guard_passed,
    input slot_t                        head,
    input logic                         launch,
    input logic                         go,
    input logic                         retire,
    input launch_beat_t                 beat,
    input logic                         beat_last,
    input beat_index_t                  beat_index,
    input logic                         chunk_valid,
    input logic                         chunk_pop,
    input logic                         chunk_last,
    input logic                         drain_stored,
    input logic                         tap_idle,
    input logic                         window_space
);

  // Check only after the first reset, because the design starts from unknown values
  bit reset_seen;
  always @(posedge clk or negedge rst_n) begin
    if (rst_n === 1'b0) reset_seen <= 1'b1;
  end

  localparam int unsigned TIME_W = LT_NS_W + FRAC_W + BYTE_TIME_FRAC_W - FRAC_W;
  localparam int unsigned CHUNK_SHIFT = $clog2(CHUNK_BYTES);
  localparam int unsigned WIDE_W = LT_NS_W + BT_FRAC_W;
  localparam int unsigned BOOK_W = BOOK_NS_W + BT_FRAC_W;
  localparam bt_t BOOK_MASK = (bt_t'(1) << BOOK_W) - 1'b1;

  // Booking time without wrap, over the whole LT range
  typedef logic [WIDE_W-1:0] wide_t;

  function automatic wide_t wide(lt_t lt);
    return {lt.ns, lt.frac[FRAC_W-1-:BT_FRAC_W]};
  endfunction

  // Place a start against LT by the launcher's rule: ahead only while less than a quarter range
  function automatic wide_t unwrap(bt_t start, lt_t lt);
    bt_t difference;
    bt_t behind;
    difference = (start - lt_to_bt(lt)) & BOOK_MASK;
    behind = (lt_to_bt(lt) - start) & BOOK_MASK;
    if ((difference >> (BOOK_W - 2)) == '0) return wide(lt) + wide_t'(difference);
    return wide(lt) - wide_t'(behind);
  endfunction

  typedef logic [TIME_W-1:0] fine_time_t;

  function automatic fine_time_t fine(lt_t lt);
    return {lt, (BYTE_TIME_FRAC_W - FRAC_W)'(0)};
  endfunction

  logic       frame_open_q;
  logic       first_pending_q;
  logic       first_presented_q;
  wide_t      start_q;
  wide_t      start_wide_q      [QUEUE_DEPTH];
  wide_t      guard_wide_q      [QUEUE_DEPTH];
  logic       guard_open_q      [QUEUE_DEPTH];
  wide_t      head_start;
  wide_t      head_guard;
  logic       head_guard_open;
  int         intake_count_q;
  int         retire_count_q;
  logic       cut_through_q;
  logic       presented_q;
  fine_time_t due_q;
  fine_time_t beat_due;
  fine_time_t step_time_q;
  wide_t      now_previous_q;
  int         chunk_index_q;
  int         chunk_last_index;
  wide_t      now;
  fine_time_t beat_time;
  logic       first_accept;
  int         held_q;

  assign now = wide(time_launch_lt);
  assign beat_time = fine_time_t'(time_launch_byte_time) << LANE_W;
  assign first_accept = launch_tx_tvalid && tx_launch_tready && first_pending_q;

  // Frame bookkeeping
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      frame_open_q <= 1'b0;
      first_pending_q <= 1'b0;
      first_presented_q <= 1'b0;
      now_previous_q <= '0;
    end else begin
      now_previous_q <= now;
      if (launch || go) frame_open_q <= !beat_last;
      if (launch || first_accept) first_pending_q <= launch;
      first_presented_q <= launch;
    end
  end

  always_ff @(posedge clk) begin
    if (launch) begin
      start_q <= start_wide_q[retire_count_q%QUEUE_DEPTH];
      cut_through_q <= head.cut_through;
    end
  end

  // Track the due time of each presented beat
  // The first beat is due at its own LT. Each later beat is due eight byte times after the beat
  // before it, taken with the byte time of the cycle before that beat was presented.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      presented_q <= 1'b0;
    end else begin
      presented_q <= launch || go;
    end
  end

  always_ff @(posedge clk) begin
    if (launch || go) step_time_q <= beat_time;
  end

  always_ff @(posedge clk) begin
    if (presented_q) due_q <= beat_due + step_time_q;
  end

  assign beat_due = first_presented_q ? fine(time_launch_lt) : due_q;

  // Starts of the departures taken, placed on the unwrapped time when they arrive
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      intake_count_q <= 0;
      retire_count_q <= 0;
    end else begin
      if (booker_launch_valid && launch_booker_ready) begin
        start_wide_q[intake_count_q%QUEUE_DEPTH] <= unwrap(
            booker_launch_departure.start, time_launch_lt
        );
        guard_wide_q[intake_count_q%QUEUE_DEPTH] <= unwrap(
            booker_launch_departure.guard_limit, time_launch_lt
        );
        guard_open_q[intake_count_q%QUEUE_DEPTH] <=
            ((booker_launch_departure.guard_limit - booker_launch_departure.start) & BOOK_MASK) >=
            (bt_t'(1) << (BOOK_W - 2));
        intake_count_q <= intake_count_q + 1;
      end
      if (retire) retire_count_q <= retire_count_q + 1;
    end
  end

  assign head_start = start_wide_q[retire_count_q%QUEUE_DEPTH];
  assign head_guard = guard_wide_q[retire_count_q%QUEUE_DEPTH];
  assign head_guard_open = guard_open_q[retire_count_q%QUEUE_DEPTH];

  // Departures taken and not yet retired
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      held_q <= 0;
    end else begin
      held_q <= held_q + int'(booker_launch_valid && launch_booker_ready) - int'(retire);
    end
  end

  // Chunk count of the stored frame at the head
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      chunk_index_q <= 0;
    end else if (retire) begin
      chunk_index_q <= 0;
    end else if (chunk_pop && chunk_valid) begin
      chunk_index_q <= chunk_index_q + 1;
    end
  end

  assign chunk_last_index = int'((32'(head.length) - 1) >> CHUNK_SHIFT);

  // TX holds a beat until the MAC takes it
  a_tx_stable :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      launch_tx_tvalid && !tx_launch_tready |=> launch_tx_tvalid &&
      $stable(
      launch_tx_tdata
  ) && $stable(
      launch_tx_tkeep
  ) && $stable(
      launch_tx_tlast
  ));

  a_tx_keep :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      launch_tx_tvalid && !launch_tx_tlast |-> launch_tx_tkeep == '1);

  // No first beat before its booked start
  a_no_early_start :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) first_presented_q |->
      now >= start_q);

  // A first beat taken more than a period after its start is counted late
  a_late_counted :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      first_accept && start_q < now_previous_q |=> launch_stats_event.late_launch);

  a_late_only_when_late :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      first_accept && start_q >= now_previous_q |=>
      !launch_stats_event.late_launch || launch_stats_event.late_drop);

  // A head whose start or guard limit LT has passed is seen so, however long it waited
  a_due_head_reached :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      head_valid && head_start <= now |-> start_reached);

  a_passed_guard_seen :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      head_valid && !head_guard_open && head_guard < now |-> guard_passed);

  // One frame at a time
  a_one_frame :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) launch |-> !frame_open_q);

  a_follower_in_frame :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) go |-> frame_open_q);

  a_launch_with_head :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) launch |-> head_valid);

  // No follower beat of a cut-through frame before its due time
  a_pacing :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      presented_q && !first_presented_q && cut_through_q |-> fine(
      time_launch_lt
  ) >= due_q)
  else
    $error(
        "cut-through beat presented at LT %0h, before its due time %0h", fine(time_launch_lt), due_q
    );

  // Chunks of a stored frame end exactly at its last chunk
  a_chunk_last :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      chunk_pop && chunk_valid && !head.cut_through |->
      chunk_last == (chunk_index_q == chunk_last_index));

  a_chunk_drain :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) drain_stored && chunk_valid |-> chunk_pop);

  a_stored_last_beat :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      (launch || go) && !head.cut_through |-> beat.last == (beat_index == head.last_beat));

  // Every departure taken is retired once
  a_held_bounds :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) held_q >= 0 && held_q <= QUEUE_DEPTH);

  a_retire_held :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) retire |-> head_valid && held_q > 0);

  a_head_held :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) head_valid == (held_q > 0));

  // A frame dropped with a bad tail is reported once
  a_bad_tail_drop_pulse :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      launch_stats_event.ct_bad_tail_drop |=> !launch_stats_event.ct_bad_tail_drop);

  // Requests and the tap
  a_read_stable :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      launch_buffer_read_valid && !buffer_launch_read_ready |=> launch_buffer_read_valid &&
      $stable(
      launch_buffer_read
  ));

  a_attach_idle :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) launch_buffer_tap_attach |-> tap_idle);

  a_discard_attached :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) launch_buffer_tap_discard |-> !tap_idle);

  a_tap_ready_space :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      launch_buffer_tap_ready |-> window_space && !tap_idle);

endmodule
