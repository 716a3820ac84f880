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

endpackage
