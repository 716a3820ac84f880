// Cut-through tap reader
module hfg_tap_reader
  import hfg_pkg::*;
(
    input  logic                                                                 clk,
    input  logic                                                                 rst_n,
    // staging contents
    input  logic           [STAGING_CHUNKS-1:0][BEATS_PER_CHUNK-1:0][BEAT_W-1:0] staging_data,
    input  logic           [STAGING_CHUNKS-1:0]                                  staging_valid,
    input  seq_t           [STAGING_CHUNKS-1:0]                                  staging_seq,
    input  logic           [STAGING_CHUNKS-1:0][                2:0]             staging_beats,
    input  logic           [STAGING_CHUNKS-1:0]                                  staging_last,
    input  logic           [STAGING_CHUNKS-1:0][         KEEP_W-1:0]             staging_keep,
    input  logic           [STAGING_CHUNKS-1:0]                                  staging_fcs_error,
    // reservation at the header decision
    input  logic                                                                 reserve,
    input  seq_t                                                                 reserve_seq,
    input  staging_index_t                                                       reserve_chunk,
    input  logic                                                                 reserve_staged,
    input  logic                                                                 reserve_overflow,
    input  logic                                                                 reserve_tail_seen,
    input  logic                                                                 reserve_tail_bad,
    // frame events from the RX side
    input  logic                                                                 tail_valid,
    input  seq_t                                                                 tail_seq,
    input  logic                                                                 tail_bad,
    input  logic                                                                 overflow_valid,
    input  seq_t                                                                 overflow_seq,
    input  logic                                                                 fault,
    // launcher side through the crossbar
    input  logic                                                                 attach,
    input  port_t                                                                attach_egress,
    input  logic                                                                 ready,
    input  logic                                                                 discard,
    output logic                                                                 busy,
    output seq_t                                                                 seq,
    output logic                                                                 attached,
    output port_t                                                                egress,
    output logic                                                                 out_valid,
    output beat_t                                                                out_beat,
    output logic                                                                 out_tail_seen,
    output logic                                                                 out_tail_bad,
    output logic                                                                 out_fault,
    // staging bookkeeping
    output logic                                                                 chunk_done,
    output staging_index_t                                                       chunk_done_index,
    output logic                                                                 discard_event,
    output seq_t                                                                 discard_seq,
    output logic                                                                 fault_event
);

  localparam int unsigned FIFO_DEPTH = 2;

  logic busy_q;
  seq_t seq_q;
  logic attached_q;
  port_t egress_q;
  staging_index_t chunk_q;
  logic [1:0] beat_q;
  logic fetched_last_q;
  logic faulted_q;
  logic fault_out_q;
  logic tail_seen_q;
  logic tail_bad_q;
  beat_t [FIFO_DEPTH-1:0] fifo_q;
  logic [1:0] count_q;

  // Context of this cycle, taken from the reservation in its first cycle
  logic active;
  seq_t current_seq;
  staging_index_t current_chunk;
  logic [1:0] current_beat;

  assign active = busy_q || reserve;
  assign current_seq = busy_q ? seq_q : reserve_seq;
  assign current_chunk = busy_q ? chunk_q : reserve_chunk;
  assign current_beat = busy_q ? beat_q : '0;

  // Fault on a held chunk, on a frame that overflowed, or on one with nothing staged
  logic fault_start;
  logic linked;
  logic discard_now;
  logic pop;
  logic finish;
  logic release_reader;

  assign linked = attached_q || attach;
  assign fault_start = !faulted_q && active &&
      ((busy_q && fault) ||
       (overflow_valid && overflow_seq == current_seq) ||
       (!busy_q && (!reserve_staged || reserve_overflow)));
  assign discard_now = active && !faulted_q && !fault_start && discard && linked;
  assign pop = attached_q && ready && count_q != '0 && !fault_start && !discard_now;
  assign finish = busy_q && fetched_last_q && pop && count_q == 2'd1;
  assign release_reader = finish || discard_now || fault_out_q;

  // Fetch the next beat once the RX side has written it
  logic  available;
  logic  room;
  logic  fetch;
  logic  last_beat;
  beat_t fetched;

  assign available = staging_valid[current_chunk] && staging_seq[current_chunk] == current_seq &&
      staging_beats[current_chunk] > {1'b0, current_beat};
  assign room = count_q < 2'(FIFO_DEPTH) || pop;
  assign fetch = active && !faulted_q && !fault_start && !discard_now && !fetched_last_q &&
      available && room;
  assign last_beat = staging_last[current_chunk] &&
      ({1'b0, current_beat} == staging_beats[current_chunk] - 3'd1);

  always_comb begin
    fetched.data = staging_data[current_chunk][current_beat];
    fetched.keep = last_beat ? staging_keep[current_chunk] : '1;
    fetched.last = last_beat;
    fetched.fcs_error = last_beat && staging_fcs_error[current_chunk];
  end

  assign chunk_done = fetch && (current_beat == 2'd3 || last_beat);
  assign chunk_done_index = current_chunk;
  assign discard_event = fault_start || discard_now;
  assign discard_seq = current_seq;
  assign fault_event = fault_start;

  // Reader state
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      busy_q <= 1'b0;
      attached_q <= 1'b0;
      faulted_q <= 1'b0;
      fault_out_q <= 1'b0;
      fetched_last_q <= 1'b0;
      tail_seen_q <= 1'b0;
      tail_bad_q <= 1'b0;
      seq_q <= '0;
      egress_q <= '0;
      chunk_q <= '0;
      beat_q <= '0;
    end else begin
      busy_q <= active && !release_reader;
      attached_q <= linked && active && !release_reader;
      faulted_q <= (faulted_q || fault_start) && !release_reader;
      fault_out_q <= !fault_out_q && ((fault_start && linked) || (faulted_q && attach));
      if (reserve) begin
        seq_q <= reserve_seq;
      end
      if (attach) begin
        egress_q <= attach_egress;
      end
      if (fetch) begin
        beat_q  <= current_beat + 1'b1;
        chunk_q <= (current_beat == 2'd3) ? current_chunk + 1'b1 : current_chunk;
      end else if (reserve) begin
        beat_q  <= '0;
        chunk_q <= reserve_chunk;
      end
      if (fetch && last_beat) begin
        fetched_last_q <= 1'b1;
      end else if (reserve) begin
        fetched_last_q <= 1'b0;
      end
      if (reserve) begin
        tail_seen_q <= reserve_tail_seen || (tail_valid && tail_seq == reserve_seq);
        tail_bad_q  <= reserve_tail_bad || (tail_valid && tail_seq == reserve_seq && tail_bad);
      end else if (busy_q && tail_valid && tail_seq == seq_q) begin
        tail_seen_q <= 1'b1;
        tail_bad_q  <= tail_bad;
      end
    end
  end

  // Two-beat output FIFO, emptied on discard or fault
  logic flush;

  assign flush = fault_start || discard_now || release_reader;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      count_q <= '0;
    end else if (flush) begin
      count_q <= '0;
    end else if (fetch != pop) begin
      count_q <= fetch ? count_q + 1'b1 : count_q - 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (fetch || pop) begin
      if (pop) begin
        fifo_q[0] <= (count_q == 2'd1) ? fetched : fifo_q[1];
      end else if (count_q == 2'd0) begin
        fifo_q[0] <= fetched;
      end
      if (fetch && ((count_q == 2'd1 && !pop) || (count_q == 2'd2 && pop))) begin
        fifo_q[1] <= fetched;
      end
    end
  end

  assign busy = busy_q;
  assign seq = seq_q;
  assign attached = attached_q;
  assign egress = egress_q;
  assign out_valid = attached_q && count_q != '0;
  assign out_beat = fifo_q[0];
  assign out_tail_seen = tail_seen_q;
  assign out_tail_bad = tail_bad_q;
  assign out_fault = fault_out_q;

endmodule
