// Launcher types
package hfg_launch_pkg;

  import hfg_pkg::*;

  // Per-port buffering
  localparam int unsigned QUEUE_DEPTH = 4;
  localparam int unsigned QUEUE_W = $clog2(QUEUE_DEPTH);
  localparam int unsigned QUEUE_COUNT_W = QUEUE_W + 1;
  localparam int unsigned CHUNK_SLOTS = 4;
  localparam int unsigned TAP_SLOTS = 4;

  // Beats and lanes
  localparam int unsigned LANE_W = $clog2(BEAT_BYTES);
  localparam int unsigned BEAT_INDEX_W = FRAME_LEN_W - LANE_W;
  localparam int unsigned BYTE_COUNT_W = LANE_W + 1;
  localparam int unsigned CHUNK_BEAT_W = $clog2(BEATS_PER_CHUNK);

  // Timestamps at 2^-16 ns over the low 32 bits of nanoseconds
  localparam int unsigned STAMP_W = TS_NS_W + TS_FRAC_W;

  // Pacing time at 2^-40 ns, modulo 256 ns
  localparam int unsigned PACE_NS_W = 8;
  localparam int unsigned PACE_W = PACE_NS_W + BYTE_TIME_FRAC_W;

  // Fine launch compare at 2^-24 ns, modulo 256 ns
  localparam int unsigned NEAR_W = 8 + BT_FRAC_W;

  typedef logic [QUEUE_W-1:0] slot_index_t;
  typedef logic [QUEUE_COUNT_W-1:0] queue_count_t;
  typedef logic [LANE_W-1:0] lane_t;
  typedef logic [BEAT_INDEX_W-1:0] beat_index_t;
  typedef logic [BYTE_COUNT_W-1:0] byte_count_t;
  typedef logic [STAMP_W-1:0] stamp_t;
  typedef logic [PACE_W-1:0] pace_t;

  // Departure held in a launcher queue slot
  typedef struct packed {
    logic        cut_through;
    logic        protect;
    port_t       ingress;
    seq_t        seq;
    logic        ptp_event;
    lane_t       corr_beat;
    lane_t       corr_lane;
    cell_t       head_cell;
    bank_t       start_bank;
    frame_len_t  length;
    beat_index_t last_beat;
    byte_count_t tail_bytes;
    bt_t         start;
    bt_t         guard_limit;
    logic        guard_open;
    stamp_t      offset;
    corr_t       correction;
  } slot_t;

  // Beat handed to the output stage
  typedef struct packed {
    logic [BEAT_W-1:0] data;
    logic [KEEP_W-1:0] keep;
    logic              first;
    logic              last;
    logic              fcs_start;
    lane_t             fcs_lane;
    logic [KEEP_W-1:0] crc_keep;
    logic [KEEP_W-1:0] fcs_mask;
    logic              stomp;
    logic              corr_here;
    logic [KEEP_W-1:0] corr_mask;
    lane_t             corr_lane;
    frame_len_t        bytes;
  } launch_beat_t;

  // Byte count of a contiguous keep
  function automatic byte_count_t keep_bytes(logic [KEEP_W-1:0] keep);
    byte_count_t bytes;
    bytes = '0;
    for (int unsigned lane = 0; lane < KEEP_W; lane++) begin
      if (keep[lane]) bytes = byte_count_t'(lane + 1);
    end
    return bytes;
  endfunction

  // Keep up to the highest kept lane, which is the keep itself when it is contiguous
  function automatic logic [KEEP_W-1:0] keep_fill(logic [KEEP_W-1:0] keep);
    logic [KEEP_W-1:0] fill;
    for (int unsigned lane = 0; lane < KEEP_W; lane++) begin
      fill[lane] = (keep >> lane) != '0;
    end
    return fill;
  endfunction

  // Keep of the first bytes of a beat
  function automatic logic [KEEP_W-1:0] keep_first(byte_count_t bytes);
    logic [KEEP_W-1:0] keep;
    for (int unsigned lane = 0; lane < KEEP_W; lane++) begin
      keep[lane] = lane < 32'(bytes);
    end
    return keep;
  endfunction

  // Stamp of a local time
  function automatic stamp_t lt_to_stamp(lt_t lt);
    return {lt.ns[TS_NS_W-1:0], lt.frac[FRAC_W-1-:TS_FRAC_W]};
  endfunction

  // CRC-32 of IEEE 802.3, reflected, least significant bit first
  localparam int unsigned CRC_W = 32;
  localparam logic [CRC_W-1:0] CRC_POLYNOMIAL = 32'hEDB8_8320;

  typedef logic [$clog2(CRC_W)-1:0] crc_index_t;

  // Advance the CRC register over the first bytes of a beat, one bit at a time
  function automatic logic [CRC_W-1:0] crc_advance(logic [CRC_W-1:0] state, logic [BEAT_W-1:0] data,
                                                   int unsigned bytes);
    logic [CRC_W-1:0] next;
    next = state;
    for (int unsigned index = 0; index < 8 * bytes; index++) begin
      next = (next >> 1) ^ ((next[0] ^ data[index]) ? CRC_POLYNOMIAL : '0);
    end
    return next;
  endfunction

  // Bits of {data, state} whose XOR is one CRC bit after so many bytes
  // The launcher computes its CRC from these constant masks, because synthesis turns the
  // bit-serial form into an XOR chain far deeper than a balanced tree.
  function automatic logic [BEAT_W+CRC_W-1:0] crc_terms(int unsigned bytes, crc_index_t out_bit);
    logic [BEAT_W+CRC_W-1:0] terms;
    logic [BEAT_W+CRC_W-1:0] unit;
    logic [CRC_W-1:0] next;
    for (int unsigned term = 0; term < BEAT_W + CRC_W; term++) begin
      unit = '0;
      unit[term] = 1'b1;
      next = crc_advance(unit[CRC_W-1:0], unit[BEAT_W+CRC_W-1:CRC_W], bytes);
      terms[term] = next[out_bit];
    end
    return terms;
  endfunction

  // Operand of the prefix adder, wide enough for every time sum here
  localparam int unsigned WORD_W = 64;
  typedef logic [WORD_W-1:0] word_t;

  // Carry into every bit of a sum, by a Kogge-Stone prefix
  // Sums behind the time ports and the launch decision are built this way, because the adder
  // that synthesis infers for them misses the clock.
  function automatic word_t prefix_carries(word_t augend, word_t addend, logic carry_in);
    word_t generate_bits;
    word_t propagate_bits;
    word_t generate_next;
    word_t propagate_next;
    generate_bits = augend & addend;
    propagate_bits = augend ^ addend;
    generate_bits[0] = generate_bits[0] | (propagate_bits[0] & carry_in);
    for (int unsigned span = 1; span < WORD_W; span = span * 2) begin
      generate_next  = generate_bits;
      propagate_next = propagate_bits;
      for (int unsigned bit_index = span; bit_index < WORD_W; bit_index++) begin
        generate_next[bit_index] = generate_bits[bit_index] |
            (propagate_bits[bit_index] & generate_bits[bit_index-span]);
        propagate_next[bit_index] = propagate_bits[bit_index] & propagate_bits[bit_index-span];
      end
      generate_bits  = generate_next;
      propagate_bits = propagate_next;
    end
    return {generate_bits[WORD_W-2:0], carry_in};
  endfunction

  // Sum by the prefix adder, modulo 2^WORD_W
  function automatic word_t prefix_sum(word_t augend, word_t addend, logic carry_in);
    return augend ^ addend ^ prefix_carries(augend, addend, carry_in);
  endfunction

  // Booking time strictly past, that is not less than a quarter of the range ahead of now
  function automatic logic bt_past(bt_t target, bt_t now);
    // Only the two top bits of the difference decide.
    /* verilator lint_off UNUSEDSIGNAL */
    bt_t difference;
    /* verilator lint_on UNUSEDSIGNAL */
    difference = target - now;
    return difference[BT_W-1:BT_W-2] != '0;
  endfunction

endpackage
