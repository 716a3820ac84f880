// Egress port launcher
module hfg_launch_port
  import hfg_pkg::*;
  import hfg_launch_pkg::*;
#(
    parameter int unsigned BOOK_NS_W = BT_NS_W
) (
    input  logic                            clk,
    input  logic                            rst_n,
    input  logic                            booker_launch_valid,
    input  departure_t                      booker_launch_departure,
    output logic                            launch_booker_ready,
    output logic                            launch_buffer_read_valid,
    output read_req_t                       launch_buffer_read,
    input  logic                            buffer_launch_read_ready,
    input  logic                            buffer_launch_chunk_valid,
    input  read_chunk_t                     buffer_launch_chunk,
    output logic                            launch_buffer_chunk_ready,
    output logic                            launch_buffer_tap_attach,
    output port_t                           launch_buffer_tap_ingress,
    output seq_t                            launch_buffer_tap_seq,
    input  logic                            buffer_launch_tap_valid,
    input  beat_t                           buffer_launch_tap_beat,
    output logic                            launch_buffer_tap_ready,
    input  logic                            buffer_launch_tap_tail_seen,
    input  logic                            buffer_launch_tap_tail_bad,
    output logic                            launch_buffer_tap_discard,
    input  logic                            buffer_launch_tap_fault,
    input  lt_t                             time_launch_lt,
    input  lt_t                             time_launch_lt_next,
    input  bt_t                             time_launch_bt_next,
    input  byte_time_t                      time_launch_byte_time,
    input  latency_t        [NUM_PORTS-1:0] regs_launch_ingress_latency,
    input  latency_t                        regs_launch_egress_latency,
    output logic                            launch_tx_tvalid,
    input  logic                            tx_launch_tready,
    output logic            [   BEAT_W-1:0] launch_tx_tdata,
    output logic            [   KEEP_W-1:0] launch_tx_tkeep,
    output logic                            launch_tx_tlast,
    output launcher_event_t                 launch_stats_event,
    output port_t                           launch_stats_ingress
);

  localparam int unsigned BOOK_W = BOOK_NS_W + BT_FRAC_W;

  typedef enum logic [1:0] {
    FRAME_WAIT,
    FRAME_SEND,
    FRAME_DRAIN_STORED,
    FRAME_DRAIN_TAP
  } frame_state_e;

  typedef enum logic [1:0] {
    TAP_IDLE,
    TAP_ACTIVE,
    TAP_HALT
  } tap_state_e;

  // Queue
  logic                              intake;
  slot_index_t                       intake_index;
  logic                              head_valid;
  slot_index_t                       head_index;
  // The read and attach fields of the head are used inside the queue.
  /* verilator lint_off UNUSEDSIGNAL */
  slot_t                             head;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                              head_attached;
  logic                              retire;
  // A narrower test booking width leaves the upper bits of these unread.
  /* verilator lint_off UNUSEDSIGNAL */
  bt_t                               stay_start;
  bt_t                               stay_guard;
  bt_t                               move_start;
  bt_t                               move_guard;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                              move_start_late;
  logic                              move_guard_late;
  logic                              attach;
  slot_index_t                       attach_index;

  // Time compares
  logic                              start_reached;
  logic                              start_past;
  logic                              guard_passed;
  logic                              pace_due;
  logic                              pace_due_after;

  // Tap
  tap_state_e                        tap_state_q;
  slot_index_t                       tap_slot_q;
  logic            [QUEUE_DEPTH-1:0] slot_tail_bad_q;
  logic            [QUEUE_DEPTH-1:0] slot_fault_q;
  logic                              tap_take;
  logic                              tap_on_head;
  logic                              tap_release;
  logic                              window_space;
  logic                              window_pop;
  logic                              window_flush;
  logic                              first_valid;
  beat_t                             first;
  logic                              second_valid;
  // Only the shape of the beat behind the first one is looked at.
  /* verilator lint_off UNUSEDSIGNAL */
  beat_t                             second;
  /* verilator lint_on UNUSEDSIGNAL */

  // Stored chunks
  logic                              chunk_valid;
  read_chunk_t                       chunk;
  logic                              chunk_pop;
  logic            [     BEAT_W-1:0] stored_data;

  // Frame control
  frame_state_e                      frame_state_q;
  frame_state_e                      frame_state_d;
  beat_index_t                       beat_index_q;
  beat_index_t                       beat_after_q;
  logic                              late_q;
  logic                              head_fault;
  logic                              head_tail_bad;
  logic                              ct_drop;
  logic                              guard_drop;
  logic                              beat_ready;
  logic                              launch;
  logic                              go_normal;
  logic                              go_dry;
  logic                              go_empty;
  logic                              go;
  logic                              load;
  logic                              frame_end;
  logic                              drain_after;

  // Beat shape
  logic                              at_last_beat;
  logic                              before_last_beat;
  byte_count_t                       first_bytes;
  byte_count_t                       second_bytes;
  logic                              end_here;
  logic                              end_next;
  logic                              over_here;
  logic                              over_next;
  byte_count_t                       tail_here;
  byte_count_t                       tail_next;
  logic                              bad_here;
  logic                              bad_next;
  logic            [     KEEP_W-1:0] first_mask;
  logic            [     KEEP_W-1:0] second_mask;
  logic            [     KEEP_W-1:0] tail_mask;
  logic            [     KEEP_W-1:0] mask_here;
  logic            [     KEEP_W-1:0] mask_next;
  logic                              fcs_start;
  lane_t                             fcs_lane;
  logic            [     KEEP_W-1:0] crc_keep;
  logic            [     KEEP_W-1:0] fcs_mask;
  logic                              corr_first;
  logic                              corr_second;
  logic                              corr_needed;
  logic                              corr_valid;
  corr_t                             corr_value;
  launch_beat_t                      beat;
  logic                              beat_last;
  frame_len_t                        beat_bytes_before;

  // Output stage
  logic                              out_free;
  logic                              out_first_waiting;
  logic                              out_first_accept;
  logic                              out_last_accept;
  frame_len_t                        out_bytes;
  logic                              out_stomp;
  launcher_event_t                   event_d;
  launcher_event_t                   event_q;
  port_t                             event_ingress_q;

  // Queue departures
  hfg_launch_queue #(
      .BOOK_NS_W(BOOK_NS_W)
  ) queue (
      .clk                       (clk),
      .rst_n                     (rst_n),
      .booker_queue_valid        (booker_launch_valid),
      .booker_queue_departure    (booker_launch_departure),
      .queue_booker_ready        (launch_booker_ready),
      .regs_queue_ingress_latency(regs_launch_ingress_latency),
      .regs_queue_egress_latency (regs_launch_egress_latency),
      .time_queue_bt_next        (time_launch_bt_next),
      .queue_port_intake         (intake),
      .queue_port_intake_index   (intake_index),
      .queue_port_head_valid     (head_valid),
      .queue_port_head_index     (head_index),
      .queue_port_head           (head),
      .queue_port_head_attached  (head_attached),
      .port_queue_retire         (retire),
      .queue_port_stay_start     (stay_start),
      .queue_port_stay_guard     (stay_guard),
      .queue_port_move_start     (move_start),
      .queue_port_move_guard     (move_guard),
      .queue_port_move_start_late(move_start_late),
      .queue_port_move_guard_late(move_guard_late),
      .launch_buffer_read_valid  (launch_buffer_read_valid),
      .launch_buffer_read        (launch_buffer_read),
      .buffer_launch_read_ready  (buffer_launch_read_ready),
      .port_queue_attach_enable  (tap_state_q == TAP_IDLE),
      .queue_port_attach         (attach),
      .queue_port_attach_index   (attach_index),
      .queue_port_attach_ingress (launch_buffer_tap_ingress),
      .queue_port_attach_seq     (launch_buffer_tap_seq)
  );

  assign launch_buffer_tap_attach = attach;

  // Compare the booked start and the guard limit
  hfg_launch_compare #(
      .STRICT(1'b0),
      .WIDTH (BOOK_W)
  ) start_compare (
      .clk                   (clk),
      .rst_n                 (rst_n),
      .time_compare_now_next (time_launch_bt_next[BOOK_W-1:0]),
      .port_compare_valid    (head_valid),
      .port_compare_stay     (stay_start[BOOK_W-1:0]),
      .port_compare_move     (move_start[BOOK_W-1:0]),
      .port_compare_move_late(move_start_late),
      .port_compare_retire   (retire),
      .port_compare_target   (head.start[BOOK_W-1:0]),
      .compare_port_reached  (start_reached),
      .compare_port_past     (start_past)
  );

  /* verilator lint_off PINCONNECTEMPTY */
  hfg_launch_compare #(
      .STRICT(1'b1),
      .WIDTH (BOOK_W)
  ) guard_compare (
      .clk                   (clk),
      .rst_n                 (rst_n),
      .time_compare_now_next (time_launch_bt_next[BOOK_W-1:0]),
      .port_compare_valid    (head_valid),
      .port_compare_stay     (stay_guard[BOOK_W-1:0]),
      .port_compare_move     (move_guard[BOOK_W-1:0]),
      .port_compare_move_late(move_guard_late),
      .port_compare_retire   (retire),
      .port_compare_target   (head.guard_limit[BOOK_W-1:0]),
      .compare_port_reached  (guard_passed),
      .compare_port_past     ()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  // Pace follower beats
  hfg_launch_pacer pacer (
      .clk                 (clk),
      .rst_n               (rst_n),
      .time_pacer_lt_next  (time_launch_lt_next),
      .time_pacer_byte_time(time_launch_byte_time),
      .port_pacer_launch   (launch),
      .port_pacer_step     (go),
      .pacer_port_due      (pace_due),
      .pacer_port_due_after(pace_due_after)
  );

  // Buffer stored chunks in frame order
  /* verilator lint_off PINCONNECTEMPTY */
  hfg_fifo #(
      .WIDTH($bits(read_chunk_t)),
      .DEPTH(CHUNK_SLOTS)
  ) chunk_fifo (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(buffer_launch_chunk_valid),
      .push_ready(launch_buffer_chunk_ready),
      .push_data (buffer_launch_chunk),
      .pop_valid (chunk_valid),
      .pop_ready (chunk_pop),
      .pop_data  (chunk),
      .count     (),
      .full      (),
      .empty     ()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  assign stored_data = chunk.data[BEAT_W*beat_index_q[CHUNK_BEAT_W-1:0]+:BEAT_W];

  // Track the tap
  assign tap_on_head = head_valid && tap_state_q != TAP_IDLE && tap_slot_q == head_index;
  assign tap_release = frame_state_q == FRAME_DRAIN_TAP && tap_on_head;
  assign launch_buffer_tap_ready = tap_state_q == TAP_ACTIVE && window_space && !tap_release;
  assign tap_take = buffer_launch_tap_valid && launch_buffer_tap_ready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tap_state_q <= TAP_IDLE;
      tap_slot_q  <= '0;
    end else begin
      case (tap_state_q)
        TAP_IDLE: begin
          if (attach) begin
            tap_state_q <= TAP_ACTIVE;
            tap_slot_q  <= attach_index;
          end
        end
        TAP_ACTIVE: begin
          if (tap_release || (tap_take && buffer_launch_tap_beat.last)) begin
            tap_state_q <= TAP_IDLE;
          end else if (buffer_launch_tap_fault) begin
            tap_state_q <= TAP_HALT;
          end
        end
        TAP_HALT: begin
          if (tap_release) tap_state_q <= TAP_IDLE;
        end
        default: tap_state_q <= TAP_IDLE;
      endcase
    end
  end

  // Keep the tail and fault flags of the attached frame with its slot
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      slot_tail_bad_q <= '0;
      slot_fault_q <= '0;
    end else begin
      if (intake) begin
        slot_tail_bad_q[intake_index] <= 1'b0;
        slot_fault_q[intake_index] <= 1'b0;
      end
      if (tap_state_q == TAP_ACTIVE && !tap_release) begin
        if ((buffer_launch_tap_tail_seen && buffer_launch_tap_tail_bad) ||
            (tap_take && buffer_launch_tap_beat.last && buffer_launch_tap_beat.fcs_error)) begin
          slot_tail_bad_q[tap_slot_q] <= 1'b1;
        end
        if (buffer_launch_tap_fault) slot_fault_q[tap_slot_q] <= 1'b1;
      end
    end
  end

  assign head_fault = slot_fault_q[head_index];
  assign head_tail_bad = slot_tail_bad_q[head_index];

  // Take cut-through beats into the window
  hfg_tap_window window (
      .clk                     (clk),
      .rst_n                   (rst_n),
      .buffer_window_valid     (buffer_launch_tap_valid),
      .buffer_window_beat      (buffer_launch_tap_beat),
      .port_window_take        (launch_buffer_tap_ready),
      .port_window_pop         (window_pop),
      .port_window_flush       (window_flush),
      .window_port_space       (window_space),
      .window_port_first_valid (first_valid),
      .window_port_first       (first),
      .window_port_second_valid(second_valid),
      .window_port_second      (second)
  );

  // Locate the next beat in its frame
  assign at_last_beat = beat_index_q == head.last_beat;
  assign before_last_beat = beat_after_q == head.last_beat;
  assign first_bytes = keep_bytes(first.keep);
  assign second_bytes = keep_bytes(second.keep);

  // Take the lengths also as lane masks, which the output stage needs without a decode
  assign first_mask = keep_fill(first.keep);
  assign second_mask = keep_fill(second.keep);
  assign tail_mask = keep_first(head.tail_bytes);

  // Find where the frame ends, cut at its booked length
  always_comb begin
    if (head.cut_through) begin
      end_here  = at_last_beat || first.last;
      over_here = at_last_beat && !(first.last && (first_mask & ~tail_mask) == '0);
      tail_here = over_here ? head.tail_bytes : first_bytes;
      mask_here = over_here ? tail_mask : first_mask;
      bad_here  = over_here || (first.last && first.fcs_error);
      end_next  = second_valid && (before_last_beat || second.last);
      over_next = before_last_beat && !(second.last && (second_mask & ~tail_mask) == '0);
      tail_next = over_next ? head.tail_bytes : second_bytes;
      mask_next = over_next ? tail_mask : second_mask;
      bad_next  = over_next || (second.last && second.fcs_error);
    end else begin
      end_here  = at_last_beat;
      over_here = 1'b0;
      tail_here = head.tail_bytes;
      mask_here = tail_mask;
      bad_here  = 1'b0;
      end_next  = before_last_beat;
      over_next = 1'b0;
      tail_next = head.tail_bytes;
      mask_next = tail_mask;
      bad_next  = 1'b0;
    end
  end

  // The FCS starts in this beat when the frame ends here with four bytes or more, or ends in
  // the next beat with three bytes or fewer
  assign fcs_start = end_here ? mask_here[FCS_BYTES-1] : end_next && !mask_next[FCS_BYTES-1];
  assign fcs_lane = end_here ? lane_t'(tail_here - byte_count_t'(FCS_BYTES)) :
      lane_t'(tail_next + byte_count_t'(FCS_BYTES));

  // Mark the lanes ahead of the FCS and the lanes that carry it
  always_comb begin
    if (fcs_start && end_here) begin
      crc_keep = mask_here >> FCS_BYTES;
      fcs_mask = mask_here & ~(mask_here >> FCS_BYTES);
    end else if (fcs_start) begin
      crc_keep = (mask_next << FCS_BYTES) | KEEP_W'((1 << FCS_BYTES) - 1);
      fcs_mask = ~((mask_next << FCS_BYTES) | KEEP_W'((1 << FCS_BYTES) - 1));
    end else begin
      crc_keep = end_here ? '0 : '1;
      fcs_mask = end_here ? mask_here : '0;
    end
  end

  // Mark the correctionField lanes
  assign corr_first = head.ptp_event && beat_index_q == beat_index_t'(head.corr_beat);
  assign corr_second = head.ptp_event && head.corr_lane != '0 &&
      beat_index_q == beat_index_t'(head.corr_beat) + 1'b1;
  assign corr_needed = corr_first || corr_second;

  hfg_correction correction (
      .clk                    (clk),
      .rst_n                  (rst_n),
      .time_correction_lt     (time_launch_lt),
      .time_correction_lt_next(time_launch_lt_next),
      .port_correction_valid  (head_valid),
      .port_correction_offset (head.offset),
      .port_correction_old    (head.correction),
      .port_correction_retire (retire),
      .port_correction_launch (out_first_accept),
      .correction_port_valid  (corr_valid),
      .correction_port_value  (corr_value)
  );

  // Decide launch or drop for the head
  assign ct_drop = head.cut_through && head_attached && (head_fault || head_tail_bad);
  assign guard_drop = start_reached && guard_passed && !head.protect && !head.guard_open &&
      (!head.cut_through || head_attached);
  assign beat_ready = head.cut_through ? head_attached && first_valid : chunk_valid;
  assign launch = frame_state_q == FRAME_WAIT && head_valid && !ct_drop && !guard_drop &&
      start_reached && beat_ready && out_free;

  // Send stored beats as they come and tap beats on their pacing
  // A tap beat waits for the one behind it, which tells where the FCS goes. When that beat is
  // due and still missing, the tap has run dry and the frame ends stomped.
  always_comb begin
    go_normal = 1'b0;
    go_dry = 1'b0;
    go_empty = 1'b0;
    if (frame_state_q == FRAME_SEND && out_free) begin
      if (!head.cut_through) begin
        go_normal = chunk_valid && (!corr_needed || corr_valid);
      end else begin
        go_normal = pace_due && first_valid && (end_here || second_valid) &&
            (!corr_needed || corr_valid);
        go_dry = !go_normal && pace_due_after && first_valid && !end_here && !second_valid;
        go_empty = pace_due && !first_valid;
      end
    end
  end

  assign go = go_normal || go_dry || go_empty;
  assign load = launch || go;

  // Shape the beat
  assign beat_bytes_before = frame_len_t'({beat_index_q, LANE_W'(0)});

  always_comb begin
    beat.data = head.cut_through ? first.data : stored_data;
    beat.keep = end_here ? mask_here : '1;
    beat.first = frame_state_q == FRAME_WAIT;
    beat.last = end_here;
    beat.fcs_start = fcs_start;
    beat.fcs_lane = fcs_lane;
    beat.crc_keep = crc_keep;
    beat.fcs_mask = fcs_mask;
    beat.stomp = head.cut_through &&
        (head_fault || (end_here ? bad_here : (fcs_start && bad_next)));
    beat.corr_here = corr_needed && corr_valid;
    beat.corr_mask = corr_first ? ~keep_first(byte_count_t'(head.corr_lane)) :
        keep_first(byte_count_t'(head.corr_lane));
    beat.corr_lane = head.corr_lane;
    beat.bytes = head.cut_through ? beat_bytes_before + frame_len_t'(tail_here) : head.length;
    if (go_dry) beat.bytes = beat_bytes_before + frame_len_t'(BEAT_BYTES);
    else if (go_empty) beat.bytes = beat_bytes_before + frame_len_t'(FCS_BYTES);
  end

  // A dry or empty tap ends the frame in this beat, which the output stage shapes
  assign beat_last = beat.last || go_dry || go_empty;

  // Consume chunks and tap beats
  assign frame_end = load && beat_last;
  assign drain_after = head.cut_through && (go_dry || go_empty || (over_here && !first.last));
  assign window_pop = (head.cut_through && load && !go_empty) ||
      (frame_state_q == FRAME_DRAIN_TAP && !tap_on_head);
  assign window_flush = tap_release;
  assign chunk_pop = (!head.cut_through && load &&
      (beat_index_q[CHUNK_BEAT_W-1:0] == '1 || end_here)) ||
      frame_state_q == FRAME_DRAIN_STORED;
  assign launch_buffer_tap_discard = tap_release && tap_state_q == TAP_ACTIVE;

  // Step the frame state
  always_comb begin
    frame_state_d = frame_state_q;
    retire = 1'b0;
    case (frame_state_q)
      FRAME_WAIT: begin
        if (head_valid) begin
          if (ct_drop) begin
            frame_state_d = FRAME_DRAIN_TAP;
          end else if (guard_drop) begin
            frame_state_d = head.cut_through ? FRAME_DRAIN_TAP : FRAME_DRAIN_STORED;
          end else if (launch) begin
            if (frame_end && !drain_after) retire = 1'b1;
            else frame_state_d = frame_end ? FRAME_DRAIN_TAP : FRAME_SEND;
          end
        end
      end
      FRAME_SEND: begin
        if (frame_end) begin
          if (drain_after) begin
            frame_state_d = FRAME_DRAIN_TAP;
          end else begin
            frame_state_d = FRAME_WAIT;
            retire = 1'b1;
          end
        end
      end
      FRAME_DRAIN_STORED: begin
        if (chunk_valid && chunk.last) begin
          frame_state_d = FRAME_WAIT;
          retire = 1'b1;
        end
      end
      FRAME_DRAIN_TAP: begin
        if (tap_on_head || (first_valid && first.last)) begin
          frame_state_d = FRAME_WAIT;
          retire = 1'b1;
        end
      end
      default: frame_state_d = FRAME_WAIT;
    endcase
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      frame_state_q <= FRAME_WAIT;
    end else if (frame_state_d != frame_state_q) begin
      frame_state_q <= frame_state_d;
    end
  end

  // Count beats
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      beat_index_q <= '0;
      beat_after_q <= beat_index_t'(1);
    end else if (retire) begin
      beat_index_q <= '0;
      beat_after_q <= beat_index_t'(1);
    end else if (load) begin
      beat_index_q <= beat_after_q;
      beat_after_q <= beat_after_q + 1'b1;
    end
  end

  // Write the correction and FCS, then hold the beat for TX
  hfg_fcs_insert insert (
      .clk                      (clk),
      .rst_n                    (rst_n),
      .port_insert_load         (load),
      .port_insert_beat         (beat),
      .port_insert_dry          (go_dry),
      .port_insert_empty        (go_empty),
      .correction_insert_value  (corr_value),
      .insert_port_free         (out_free),
      .insert_port_first_waiting(out_first_waiting),
      .insert_port_first_accept (out_first_accept),
      .insert_port_last_accept  (out_last_accept),
      .insert_port_bytes        (out_bytes),
      .insert_port_stomp        (out_stomp),
      .launch_tx_tvalid         (launch_tx_tvalid),
      .tx_launch_tready         (tx_launch_tready),
      .launch_tx_tdata          (launch_tx_tdata),
      .launch_tx_tkeep          (launch_tx_tkeep),
      .launch_tx_tlast          (launch_tx_tlast)
  );

  // Judge lateness as of the cycle before the MAC takes the first beat
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      late_q <= 1'b0;
    end else if (launch || (out_first_waiting && frame_state_q == FRAME_SEND)) begin
      late_q <= start_past;
    end
  end

  // Report events
  always_comb begin
    event_d = '0;
    event_d.tx_frame = out_last_accept;
    event_d.tx_bytes = out_last_accept ? out_bytes : '0;
    event_d.stomp = out_last_accept && out_stomp;
    event_d.late_launch = (out_first_accept && late_q) ||
        (frame_state_q == FRAME_WAIT && head_valid && !ct_drop && guard_drop && start_past);
    event_d.late_drop = frame_state_q == FRAME_WAIT && head_valid && !ct_drop && guard_drop;
    event_d.ct_bad_tail_drop = frame_state_q == FRAME_WAIT && head_valid && ct_drop &&
        head_tail_bad;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      event_q <= '0;
    end else if (event_d != event_q) begin
      event_q <= event_d;
    end
  end

  // Keep the ingress of a dropped cut-through frame, whose counter belongs to that port
  always_ff @(posedge clk) begin
    if (event_d.ct_bad_tail_drop) event_ingress_q <= head.ingress;
  end

  assign launch_stats_event   = event_q;
  assign launch_stats_ingress = event_ingress_q;

endmodule
