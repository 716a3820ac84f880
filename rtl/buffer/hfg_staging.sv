// Ingress staging
module hfg_staging
  import hfg_pkg::*;
#(
    parameter  int unsigned FRAME_SLOTS = 8,
    localparam int unsigned SLOT_W      = $clog2(FRAME_SLOTS)
) (
    input  logic                               clk,
    input  logic                               rst_n,
    // RX beats
    input  logic                               rx_staging_valid,
    input  beat_t                              rx_staging_beat,
    input  bt_t                                time_staging_now,
    input  logic                               class_staging_runt,
    // header decisions
    input  logic                               mode_staging_decision_valid,
    input  header_decision_t                   mode_staging_decision,
    output logic                               staging_mode_tap_free,
    // chunk under the writer
    input  staging_index_t                     writer_staging_chunk,
    input  logic                               writer_staging_chunk_done,
    output logic                               staging_writer_chunk_valid,
    output seq_t                               staging_writer_chunk_seq,
    output logic                               staging_writer_chunk_last,
    output logic                               staging_writer_chunk_ready,
    output chunk_data_t                        staging_writer_chunk_data,
    // frame under the writer
    input  seq_t                               writer_staging_frame_seq,
    output logic                               staging_writer_frame_valid,
    output logic                               staging_writer_frame_cut_through,
    output logic                               staging_writer_frame_overflow,
    output logic                               staging_writer_frame_ended,
    // frame at the head of the tail record queue
    input  seq_t                               writer_staging_emit_seq,
    input  logic                               writer_staging_emit,
    output logic                               staging_writer_emit_valid,
    output logic                               staging_writer_emit_cut_through,
    output logic                               staging_writer_emit_overflow,
    output logic                               staging_writer_emit_fcs_error,
    output frame_len_t                         staging_writer_emit_length,
    output bt_t                                staging_writer_emit_tail,
    // tap readers towards the crossbar
    output logic             [TAP_READERS-1:0] tap_crossbar_busy,
    output seq_t             [TAP_READERS-1:0] tap_crossbar_seq,
    output logic             [TAP_READERS-1:0] tap_crossbar_attached,
    output port_t            [TAP_READERS-1:0] tap_crossbar_egress,
    output logic             [TAP_READERS-1:0] tap_crossbar_reserve,
    output seq_t                               tap_crossbar_reserve_seq,
    output logic             [TAP_READERS-1:0] tap_crossbar_valid,
    output beat_t            [TAP_READERS-1:0] tap_crossbar_beat,
    output logic             [TAP_READERS-1:0] tap_crossbar_tail_seen,
    output logic             [TAP_READERS-1:0] tap_crossbar_tail_bad,
    output logic             [TAP_READERS-1:0] tap_crossbar_fault,
    input  logic             [TAP_READERS-1:0] crossbar_tap_attach,
    input  port_t            [TAP_READERS-1:0] crossbar_tap_attach_egress,
    input  logic             [TAP_READERS-1:0] crossbar_tap_ready,
    input  logic             [TAP_READERS-1:0] crossbar_tap_discard,
    output logic                               staging_stats_tap_fault
);

  typedef logic [SLOT_W-1:0] slot_t;
  typedef logic [STAGING_W:0] pointer_t;

  typedef struct packed {
    logic              valid;
    seq_t              seq;
    logic              last;
    logic [2:0]        beats;
    logic [KEEP_W-1:0] keep;
    logic              fcs_error;
    logic              written;
    logic              decided;
    logic              hold;
  } chunk_meta_t;

  typedef struct packed {
    logic           valid;
    seq_t           seq;
    logic           staged;
    staging_index_t first_chunk;
    logic           ended;
    logic           fcs_error;
    logic           overflow;
    frame_len_t     length;
    bt_t            tail;
    logic           decided;
    logic           cut_through;
    logic           discard;
  } frame_entry_t;

  // Bytes in a beat with contiguous keep
  function automatic frame_len_t beat_bytes(input logic [KEEP_W-1:0] keep);
    frame_len_t count;
    count = '0;
    for (int unsigned lane = 0; lane < KEEP_W; lane++) begin
      count = count + frame_len_t'(keep[lane]);
    end
    return count;
  endfunction

  // Register RX
  logic  rx_valid_q;
  beat_t rx_beat_q;
  bt_t   rx_time_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rx_valid_q <= 1'b0;
    end else begin
      rx_valid_q <= rx_staging_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (rx_staging_valid) begin
      rx_beat_q <= rx_staging_beat;
      rx_time_q <= time_staging_now;
    end
  end

  // Storage
  logic [STAGING_CHUNKS-1:0][BEATS_PER_CHUNK-1:0][BEAT_W-1:0] data_q;
  chunk_meta_t [STAGING_CHUNKS-1:0] meta_q;
  chunk_meta_t [STAGING_CHUNKS-1:0] meta_d;
  frame_entry_t [FRAME_SLOTS-1:0] frame_q;
  frame_entry_t [FRAME_SLOTS-1:0] frame_d;
  pointer_t allocate_q;
  pointer_t head_q;
  pointer_t used;
  logic full;

  assign used = allocate_q - head_q;
  assign full = used == pointer_t'(STAGING_CHUNKS);

  // RX frame state
  logic in_frame_q;
  seq_t rx_seq_q;
  logic drop_q;
  logic [1:0] beat_q;
  staging_index_t chunk_q;
  frame_len_t length_q;

  logic start;
  logic runt;
  logic runt_rollback;
  logic need_chunk;
  logic drop_beat;
  logic store;
  logic overflow_event;
  logic allocate;
  logic tail_event;
  staging_index_t target;
  slot_t rx_slot;
  frame_len_t length_next;
  logic [FRAME_LEN_W:0] length_sum;

  assign start = rx_valid_q && !in_frame_q;
  assign need_chunk = start || beat_q == 2'd0;
  assign drop_beat = rx_valid_q && (start ? full : (drop_q || (need_chunk && full)));
  assign store = rx_valid_q && !drop_beat && !runt;
  assign overflow_event = drop_beat && (start || !drop_q) && !runt;
  assign allocate = store && need_chunk;
  assign tail_event = rx_valid_q && rx_beat_q.last && !runt;

  // Forget a runt as the classifier does, with its beats still inside its first chunk
  assign runt = rx_valid_q && class_staging_runt;
  assign runt_rollback = runt && !start && !drop_q;
  assign target = need_chunk ? allocate_q[STAGING_W-1:0] : chunk_q;
  assign rx_slot = rx_seq_q[SLOT_W-1:0];

  // Count bytes, saturating past the length field
  assign length_sum = {1'b0, start ? '0 : length_q} + {1'b0, beat_bytes(rx_beat_q.keep)};
  assign length_next = length_sum[FRAME_LEN_W] ? '1 : length_sum[FRAME_LEN_W-1:0];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      in_frame_q <= 1'b0;
      rx_seq_q <= '0;
      drop_q <= 1'b0;
      beat_q <= '0;
      chunk_q <= '0;
      length_q <= '0;
      allocate_q <= '0;
    end else begin
      if (rx_valid_q) begin
        in_frame_q <= !rx_beat_q.last;
        drop_q <= !rx_beat_q.last && drop_beat;
        length_q <= length_next;
        if (rx_beat_q.last) begin
          rx_seq_q <= runt ? rx_seq_q : rx_seq_q + 1'b1;
          beat_q   <= '0;
        end else if (store) begin
          beat_q <= beat_q + 1'b1;
        end
      end
      if (allocate) begin
        chunk_q <= allocate_q[STAGING_W-1:0];
        allocate_q <= allocate_q + 1'b1;
      end else if (runt_rollback) begin
        allocate_q <= allocate_q - 1'b1;
      end
    end
  end

  // Write beats as they arrive
  always_ff @(posedge clk) begin
    if (store) begin
      data_q[target][beat_q] <= rx_beat_q.data;
    end
  end

  // Header decision and tap reservation
  slot_t decision_slot;
  logic [TAP_READERS-1:0] tap_busy;
  logic [TAP_READERS-1:0] reserve;
  logic reader_free;
  logic no_reader;

  assign decision_slot = mode_staging_decision.seq[SLOT_W-1:0];

  always_comb begin
    reserve = '0;
    for (int reader = TAP_READERS - 1; reader >= 0; reader--) begin
      if (!tap_busy[reader]) begin
        reserve = '0;
        reserve[reader] = mode_staging_decision_valid && mode_staging_decision.cut_through;
      end
    end
  end

  assign reader_free = !(&tap_busy);
  assign no_reader = mode_staging_decision_valid && mode_staging_decision.cut_through &&
      !reader_free;
  assign staging_mode_tap_free = reader_free;

  // Tap reader events
  logic [TAP_READERS-1:0] tap_chunk_done;
  staging_index_t [TAP_READERS-1:0] tap_chunk_done_index;
  logic [TAP_READERS-1:0] tap_discard;
  seq_t [TAP_READERS-1:0] tap_discard_seq;
  logic [TAP_READERS-1:0] tap_fault_event;
  logic [TAP_READERS-1:0] tap_fault;

  // Release the head chunk once written, decided and no longer held for a tap
  staging_index_t head_index;
  logic head_done;
  logic head_release;
  logic head_held;

  assign head_index = head_q[STAGING_W-1:0];
  assign head_done = used != '0 && meta_q[head_index].valid && meta_q[head_index].written &&
      meta_q[head_index].decided &&
      (meta_q[head_index].beats == 3'(BEATS_PER_CHUNK) || meta_q[head_index].last);
  assign head_release = head_done && !meta_q[head_index].hold;
  assign head_held = head_done && meta_q[head_index].hold;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      head_q <= '0;
    end else if (head_release) begin
      head_q <= head_q + 1'b1;
    end
  end

  // Fault the tap that holds the head while RX is about to run out of chunks
  logic low_space;

  assign low_space = used >= pointer_t'(STAGING_CHUNKS - 1);

  always_comb begin
    for (int unsigned reader = 0; reader < TAP_READERS; reader++) begin
      tap_fault[reader] = low_space && head_held && tap_busy[reader] &&
          tap_crossbar_seq[reader] == meta_q[head_index].seq;
    end
  end

  // Chunk bookkeeping
  always_comb begin
    meta_d = meta_q;
    for (int unsigned chunk = 0; chunk < STAGING_CHUNKS; chunk++) begin
      if (head_release && 32'(head_index) == chunk) begin
        meta_d[chunk].valid = 1'b0;
      end
      if (store && 32'(target) == chunk) begin
        if (need_chunk) begin
          meta_d[chunk].valid = 1'b1;
          meta_d[chunk].seq = rx_seq_q;
          meta_d[chunk].beats = 3'd1;
          meta_d[chunk].written = 1'b0;
          meta_d[chunk].decided = !start && frame_q[rx_slot].decided;
          meta_d[chunk].hold = !start && frame_q[rx_slot].decided &&
              frame_q[rx_slot].cut_through && !frame_q[rx_slot].discard;
        end else begin
          meta_d[chunk].beats = meta_d[chunk].beats + 3'd1;
        end
        meta_d[chunk].last = rx_beat_q.last;
        meta_d[chunk].keep = rx_beat_q.keep;
        meta_d[chunk].fcs_error = rx_beat_q.fcs_error;
      end
      if (runt_rollback && 32'(chunk_q) == chunk) begin
        meta_d[chunk].valid = 1'b0;
      end
      if (writer_staging_chunk_done && 32'(writer_staging_chunk) == chunk) begin
        meta_d[chunk].written = 1'b1;
      end
      if (mode_staging_decision_valid && meta_d[chunk].valid &&
          meta_d[chunk].seq == mode_staging_decision.seq) begin
        meta_d[chunk].decided = 1'b1;
        meta_d[chunk].hold = mode_staging_decision.cut_through && !no_reader;
      end
      for (int unsigned reader = 0; reader < TAP_READERS; reader++) begin
        if (tap_chunk_done[reader] && 32'(tap_chunk_done_index[reader]) == chunk) begin
          meta_d[chunk].hold = 1'b0;
        end
        if (tap_discard[reader] && meta_d[chunk].valid &&
            meta_d[chunk].seq == tap_discard_seq[reader]) begin
          meta_d[chunk].hold = 1'b0;
        end
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      meta_q <= '0;
    end else begin
      meta_q <= meta_d;
    end
  end

  // Frame bookkeeping
  always_comb begin
    frame_d = frame_q;
    for (int unsigned slot = 0; slot < FRAME_SLOTS; slot++) begin
      if (writer_staging_emit && 32'(writer_staging_emit_seq[SLOT_W-1:0]) == slot) begin
        frame_d[slot].valid = 1'b0;
      end
      if (start && !runt && 32'(rx_slot) == slot) begin
        frame_d[slot] = '0;
        frame_d[slot].valid = 1'b1;
        frame_d[slot].seq = rx_seq_q;
        frame_d[slot].staged = store;
        frame_d[slot].first_chunk = allocate_q[STAGING_W-1:0];
      end
      if (overflow_event && 32'(rx_slot) == slot) begin
        frame_d[slot].overflow = 1'b1;
      end
      if (runt && !start && 32'(rx_slot) == slot) begin
        frame_d[slot].valid = 1'b0;
      end
      if (tail_event && 32'(rx_slot) == slot) begin
        frame_d[slot].ended = 1'b1;
        frame_d[slot].length = length_next;
        frame_d[slot].tail = rx_time_q;
        frame_d[slot].fcs_error = rx_beat_q.fcs_error;
      end
      if (mode_staging_decision_valid && 32'(decision_slot) == slot && frame_d[slot].valid &&
          frame_d[slot].seq == mode_staging_decision.seq) begin
        frame_d[slot].decided = 1'b1;
        frame_d[slot].cut_through = mode_staging_decision.cut_through;
        if (no_reader) begin
          frame_d[slot].discard = 1'b1;
        end
      end
      for (int unsigned reader = 0; reader < TAP_READERS; reader++) begin
        if (tap_discard[reader] && frame_d[slot].valid &&
            frame_d[slot].seq == tap_discard_seq[reader]) begin
          frame_d[slot].discard = 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      frame_q <= '0;
    end else begin
      frame_q <= frame_d;
    end
  end

  logic [FRAME_SLOTS-1:0] slot_valid;

  always_comb begin
    for (int unsigned slot = 0; slot < FRAME_SLOTS; slot++) begin
      slot_valid[slot] = frame_q[slot].valid;
    end
  end

  // Chunk under the writer, padded past the frame end
  staging_index_t writer_chunk;

  assign writer_chunk = writer_staging_chunk;
  assign staging_writer_chunk_valid = meta_q[writer_chunk].valid;
  assign staging_writer_chunk_seq = meta_q[writer_chunk].seq;
  assign staging_writer_chunk_last = meta_q[writer_chunk].last;
  assign staging_writer_chunk_ready = meta_q[writer_chunk].valid &&
      (meta_q[writer_chunk].beats == 3'(BEATS_PER_CHUNK) || meta_q[writer_chunk].last);

  always_comb begin
    for (int unsigned beat = 0; beat < BEATS_PER_CHUNK; beat++) begin
      staging_writer_chunk_data[beat*BEAT_W+:BEAT_W] =
          (3'(beat) < meta_q[writer_chunk].beats) ? data_q[writer_chunk][beat] : '0;
    end
  end

  // Frame under the writer
  slot_t writer_slot;

  assign writer_slot = writer_staging_frame_seq[SLOT_W-1:0];
  assign staging_writer_frame_valid = slot_valid[writer_slot] &&
      frame_q[writer_slot].seq == writer_staging_frame_seq;
  assign staging_writer_frame_cut_through = frame_q[writer_slot].decided &&
      frame_q[writer_slot].cut_through;
  assign staging_writer_frame_overflow = frame_q[writer_slot].overflow;
  assign staging_writer_frame_ended = frame_q[writer_slot].ended;

  // Frame at the head of the record queue
  slot_t emit_slot;

  assign emit_slot = writer_staging_emit_seq[SLOT_W-1:0];
  assign staging_writer_emit_valid = slot_valid[emit_slot] &&
      frame_q[emit_slot].seq == writer_staging_emit_seq && frame_q[emit_slot].ended &&
      frame_q[emit_slot].decided;
  assign staging_writer_emit_cut_through = frame_q[emit_slot].cut_through;
  assign staging_writer_emit_overflow = frame_q[emit_slot].overflow;
  assign staging_writer_emit_fcs_error = frame_q[emit_slot].fcs_error;
  assign staging_writer_emit_length = frame_q[emit_slot].length;
  assign staging_writer_emit_tail = frame_q[emit_slot].tail;

  // Tap readers
  logic [STAGING_CHUNKS-1:0] chunk_valid;
  seq_t [STAGING_CHUNKS-1:0] chunk_seq;
  logic [STAGING_CHUNKS-1:0][2:0] chunk_beats;
  logic [STAGING_CHUNKS-1:0] chunk_last;
  logic [STAGING_CHUNKS-1:0][KEEP_W-1:0] chunk_keep;
  logic [STAGING_CHUNKS-1:0] chunk_fcs_error;

  always_comb begin
    for (int unsigned chunk = 0; chunk < STAGING_CHUNKS; chunk++) begin
      chunk_valid[chunk] = meta_q[chunk].valid;
      chunk_seq[chunk] = meta_q[chunk].seq;
      chunk_beats[chunk] = meta_q[chunk].beats;
      chunk_last[chunk] = meta_q[chunk].last;
      chunk_keep[chunk] = meta_q[chunk].keep;
      chunk_fcs_error[chunk] = meta_q[chunk].fcs_error;
    end
  end

  for (genvar reader = 0; reader < TAP_READERS; reader++) begin : g_tap
    hfg_tap_reader u_tap (
        .clk              (clk),
        .rst_n            (rst_n),
        .staging_data     (data_q),
        .staging_valid    (chunk_valid),
        .staging_seq      (chunk_seq),
        .staging_beats    (chunk_beats),
        .staging_last     (chunk_last),
        .staging_keep     (chunk_keep),
        .staging_fcs_error(chunk_fcs_error),
        .reserve          (reserve[reader]),
        .reserve_seq      (mode_staging_decision.seq),
        .reserve_chunk    (frame_q[decision_slot].first_chunk),
        .reserve_staged   (frame_q[decision_slot].staged),
        .reserve_overflow (frame_q[decision_slot].overflow),
        .reserve_tail_seen(frame_q[decision_slot].ended),
        .reserve_tail_bad (frame_q[decision_slot].fcs_error),
        .tail_valid       (tail_event),
        .tail_seq         (rx_seq_q),
        .tail_bad         (rx_beat_q.fcs_error),
        .overflow_valid   (overflow_event),
        .overflow_seq     (rx_seq_q),
        .fault            (tap_fault[reader]),
        .attach           (crossbar_tap_attach[reader]),
        .attach_egress    (crossbar_tap_attach_egress[reader]),
        .ready            (crossbar_tap_ready[reader]),
        .discard          (crossbar_tap_discard[reader]),
        .busy             (tap_busy[reader]),
        .seq              (tap_crossbar_seq[reader]),
        .attached         (tap_crossbar_attached[reader]),
        .egress           (tap_crossbar_egress[reader]),
        .out_valid        (tap_crossbar_valid[reader]),
        .out_beat         (tap_crossbar_beat[reader]),
        .out_tail_seen    (tap_crossbar_tail_seen[reader]),
        .out_tail_bad     (tap_crossbar_tail_bad[reader]),
        .out_fault        (tap_crossbar_fault[reader]),
        .chunk_done       (tap_chunk_done[reader]),
        .chunk_done_index (tap_chunk_done_index[reader]),
        .discard_event    (tap_discard[reader]),
        .discard_seq      (tap_discard_seq[reader]),
        .fault_event      (tap_fault_event[reader])
    );
  end

  assign tap_crossbar_busy = tap_busy;
  assign tap_crossbar_reserve = reserve;
  assign tap_crossbar_reserve_seq = mode_staging_decision.seq;

  // Count each tap fault once
  logic tap_fault_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tap_fault_q <= 1'b0;
    end else begin
      tap_fault_q <= (|tap_fault_event) || no_reader;
    end
  end

  assign staging_stats_tap_fault = tap_fault_q;

endmodule
