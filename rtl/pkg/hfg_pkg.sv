// Shared definitions
package hfg_pkg;

  import hfg_build_pkg::*;

  // Ports
  localparam int unsigned NUM_PORTS = NUM_ETH_PORTS + 1;
  localparam int unsigned PON_PORT = NUM_ETH_PORTS;
  localparam int unsigned PORT_W = (NUM_PORTS > 1) ? $clog2(NUM_PORTS) : 1;

  // Stream beats
  localparam int unsigned BEAT_BYTES = 8;
  localparam int unsigned BEAT_W = 8 * BEAT_BYTES;
  localparam int unsigned KEEP_W = BEAT_BYTES;

  // Frame sizes
  localparam int unsigned MIN_FRAME_BYTES = 64;
  localparam int unsigned MAX_FRAME_BYTES = 9600;
  localparam int unsigned FRAME_LEN_W = 14;
  localparam int unsigned FCS_BYTES = 4;

  // Cells, chunks and banks
  localparam int unsigned NUM_BANKS = 8;
  localparam int unsigned BANK_W = 3;
  localparam int unsigned CHUNK_BYTES = 32;
  localparam int unsigned CHUNK_W = 8 * CHUNK_BYTES;
  localparam int unsigned BEATS_PER_CHUNK = CHUNK_BYTES / BEAT_BYTES;
  localparam int unsigned CHUNKS_PER_CELL = NUM_BANKS;
  localparam int unsigned CELL_BYTES = CHUNK_BYTES * CHUNKS_PER_CELL;
  localparam int unsigned CELL_W = $clog2(NUM_CELLS);
  localparam int unsigned CELL_COUNT_W = CELL_W + 1;
  localparam int unsigned MAX_FRAME_CHUNKS = (MAX_FRAME_BYTES + CHUNK_BYTES - 1) / CHUNK_BYTES;
  localparam int unsigned CHUNK_INDEX_W = $clog2(MAX_FRAME_CHUNKS + 1);
  localparam int unsigned MAX_FRAME_CELLS = (MAX_FRAME_CHUNKS + CHUNKS_PER_CELL - 1) /
      CHUNKS_PER_CELL;
  localparam int unsigned FRAME_CELLS_W = $clog2(MAX_FRAME_CELLS + 1);

  // Bank rotation
  localparam int unsigned ROTATION_POSITIONS = (NUM_PORTS > NUM_BANKS) ? NUM_PORTS : NUM_BANKS;
  localparam int unsigned STEP_W = $clog2(ROTATION_POSITIONS);

  // Ingress staging and cut-through taps
  localparam int unsigned STAGING_CHUNKS = 32;
  localparam int unsigned STAGING_W = $clog2(STAGING_CHUNKS);
  localparam int unsigned TAP_READERS = 2;
  localparam int unsigned TAP_W = $clog2(TAP_READERS);

  // Frames in flight per ingress port
  localparam int unsigned SEQ_W = 5;

  // Flows and classes
  localparam int unsigned FLOW_W = (NUM_FLOWS > 1) ? $clog2(NUM_FLOWS) : 1;
  localparam int unsigned NUM_CLASSES = 8;
  localparam int unsigned CLASS_W = 3;
  localparam int unsigned MAC_W = 48;
  localparam int unsigned VID_W = 12;
  localparam int unsigned ETHERTYPE_W = 16;

  // Window tables and PON patterns
  localparam int unsigned WINDOW_W = $clog2(NUM_WINDOWS);
  localparam int unsigned PATTERN_W = (NUM_PON_PATTERNS > 1) ? $clog2(NUM_PON_PATTERNS) : 1;

  // Time formats
  localparam int unsigned FRAC_W = 32;
  localparam int unsigned LT_NS_W = 48;
  localparam int unsigned TS_NS_W = 32;
  localparam int unsigned TS_FRAC_W = 16;
  localparam int unsigned TOD_SEC_W = 48;
  localparam int unsigned TOD_NS_W = 30;
  localparam int unsigned NS_PER_SECOND = 1_000_000_000;
  localparam int unsigned INCR_NS_W = 4;
  localparam int unsigned FREQ_W = 32;
  localparam int unsigned BT_NS_W = 28;
  localparam int unsigned BT_FRAC_W = 24;
  localparam int unsigned BT_W = BT_NS_W + BT_FRAC_W;
  localparam int unsigned BYTE_TIME_FRAC_W = 40;
  localparam int unsigned BYTE_TIME_W = BYTE_TIME_FRAC_W;
  localparam int unsigned DURATION_W = FRAME_LEN_W + 1 + BYTE_TIME_W;
  localparam int unsigned RESIDUE_W = BYTE_TIME_FRAC_W - BT_FRAC_W;
  localparam int unsigned LATENCY_W = 32;
  localparam int unsigned LATENCY_FRAC_W = 16;
  localparam int unsigned CORR_W = 64;
  localparam int unsigned CORR_FRAC_W = 16;
  localparam int unsigned OVERHEAD_W = 6;

  // Launcher set-up time counted by the calendar's deadline rule
  localparam int unsigned LAUNCH_SETUP_CYCLES = 3;

  // PON grant requests
  localparam int unsigned ALLOC_ID_W = 16;
  localparam int unsigned BURST_BYTES_W = 24;

  // APB
  localparam int unsigned APB_ADDR_W = 16;
  localparam int unsigned APB_DATA_W = 32;

  // Scalar types
  typedef logic [PORT_W-1:0] port_t;
  typedef logic [CELL_W-1:0] cell_t;
  typedef logic [CELL_COUNT_W-1:0] cell_count_t;
  typedef logic [BANK_W-1:0] bank_t;
  typedef logic [STEP_W-1:0] step_t;
  typedef logic [FLOW_W-1:0] flow_t;
  typedef logic [CLASS_W-1:0] class_t;
  typedef logic [SEQ_W-1:0] seq_t;
  typedef logic [FRAME_LEN_W-1:0] frame_len_t;
  typedef logic [CHUNK_INDEX_W-1:0] chunk_index_t;
  typedef logic [FRAME_CELLS_W-1:0] frame_cells_t;
  typedef logic [STAGING_W-1:0] staging_index_t;
  typedef logic [TAP_W-1:0] tap_t;
  typedef logic [CHUNK_W-1:0] chunk_data_t;

  // Local time: linear nanoseconds with a 32-bit fraction
  typedef struct packed {
    logic [LT_NS_W-1:0] ns;
    logic [FRAC_W-1:0]  frac;
  } lt_t;

  // Time exported to the MACs and SFD timestamps
  typedef struct packed {
    logic [TS_NS_W-1:0]   ns;
    logic [TS_FRAC_W-1:0] frac;
  } ts_t;

  // PTP time of day
  typedef struct packed {
    logic [TOD_SEC_W-1:0] sec;
    logic [TOD_NS_W-1:0]  ns;
    logic [FRAC_W-1:0]    frac;
  } tod_t;

  // Time base increment: nanoseconds with a 32-bit fraction
  typedef struct packed {
    logic [INCR_NS_W-1:0] ns;
    logic [FRAC_W-1:0]    frac;
  } incr_t;

  // Booking time: LT modulo 2^BT_NS_W ns at 2^-24 ns, compared wrap-aware
  typedef logic [BT_W-1:0] bt_t;

  // Sub-LSB remainder of a booking end at 2^-40 ns
  typedef logic [RESIDUE_W-1:0] residue_t;

  // Byte time at 2^-40 ns
  typedef logic [BYTE_TIME_W-1:0] byte_time_t;

  // Duration at 2^-40 ns
  typedef logic [DURATION_W-1:0] duration_t;

  // Latency registers: unsigned nanoseconds at 2^-16 ns
  typedef logic [LATENCY_W-1:0] latency_t;

  // correctionField value at 2^-16 ns
  typedef logic signed [CORR_W-1:0] corr_t;

  // Frequency word in parts of 2^40, two's complement
  typedef logic signed [FREQ_W-1:0] freq_t;

  // Stream beat as seen inside the block
  typedef struct packed {
    logic [BEAT_W-1:0] data;
    logic [KEEP_W-1:0] keep;
    logic              last;
    logic              fcs_error;
  } beat_t;

  // Flow forwarding mode
  typedef enum logic [1:0] {
    FWD_CUT_THROUGH = 2'd0,
    FWD_STORE       = 2'd1,
    FWD_DROP        = 2'd2,
    FWD_RESERVED    = 2'd3
  } fwd_mode_e;

  // Flow key
  typedef struct packed {
    port_t                  ingress;
    logic [MAC_W-1:0]       da;
    logic [VID_W-1:0]       vid;
    logic [ETHERTYPE_W-1:0] ethertype;
  } flow_key_t;

  // Flow table entry
  typedef struct packed {
    logic       valid;
    flow_key_t  key;
    port_t      egress;
    class_t     traffic_class;
    fwd_mode_e  mode;
    frame_len_t max_len;
  } flow_entry_t;

  // Class table entry
  typedef struct packed {
    logic protect;
    logic cut_through;
  } class_entry_t;

  // Status bits computed once by the classifier
  typedef struct packed {
    logic       protect;
    logic       ct_allowed;
    logic       ptp_event;
    logic [2:0] corr_beat;
    logic [2:0] corr_lane;
    logic [1:0] tag_count;
  } status_t;

  // Ingress descriptor from the classifier, one per frame
  typedef struct packed {
    port_t      ingress;
    seq_t       seq;
    logic       hit;
    flow_t      flow;
    port_t      egress;
    class_t     traffic_class;
    fwd_mode_e  mode;
    frame_len_t max_len;
    status_t    status;
    bt_t        arrival;
    ts_t        sfd;
    corr_t      correction;
  } ingress_desc_t;

  // Tail record from the cell writer, one per frame
  typedef struct packed {
    port_t        ingress;
    seq_t         seq;
    frame_len_t   length;
    logic         fcs_error;
    logic         no_cell;
    logic         overflow;
    logic         stored;
    cell_t        head_cell;
    frame_cells_t loose_cells;
    bank_t        start_bank;
    bt_t          tail;
  } tail_record_t;

  // Header decision sent to the cell buffer, one per frame
  typedef struct packed {
    seq_t seq;
    logic cut_through;
  } header_decision_t;

  // Booking request to a calendar
  typedef struct packed {
    logic       header;
    logic       protect;
    port_t      ingress;
    port_t      egress;
    seq_t       seq;
    status_t    status;
    cell_t      head_cell;
    bank_t      start_bank;
    frame_len_t length;
    bt_t        earliest;
    ts_t        sfd;
    corr_t      correction;
  } book_req_t;

  // Header request result
  typedef struct packed {
    port_t ingress;
    seq_t  seq;
    logic  granted;
  } header_result_t;

  // Departure queue entry from a calendar to its launcher
  typedef struct packed {
    logic       cut_through;
    logic       protect;
    port_t      ingress;
    seq_t       seq;
    status_t    status;
    cell_t      head_cell;
    bank_t      start_bank;
    frame_len_t length;
    bt_t        start;
    bt_t        guard_limit;
    ts_t        sfd;
    corr_t      correction;
  } departure_t;

  // Stored frame read request from a launcher to its cell reader
  typedef struct packed {
    cell_t      head_cell;
    bank_t      start_bank;
    frame_len_t length;
  } read_req_t;

  // Chunk delivered to a launcher in frame order
  typedef struct packed {
    chunk_data_t data;
    logic        last;
  } read_chunk_t;

  // Frame list released to the drop walker
  typedef struct packed {
    cell_t      head_cell;
    frame_len_t length;
  } release_req_t;

  // PON grant request
  typedef struct packed {
    logic [ALLOC_ID_W-1:0]    alloc_id;
    ts_t                      start;
    logic [BURST_BYTES_W-1:0] bytes;
  } grant_req_t;

  // Per-port configuration
  typedef struct packed {
    logic                  enable;
    byte_time_t            byte_time;
    logic [OVERHEAD_W-1:0] overhead;
    latency_t              ingress_latency;
    latency_t              egress_latency;
  } port_config_t;

  // Block configuration from the registers
  typedef struct packed {
    port_config_t [NUM_PORTS-1:0]   port;
    class_entry_t [NUM_CLASSES-1:0] class_table;
    latency_t                       ct_latency;
    latency_t                       sf_latency;
    latency_t                       min_latency;
    latency_t                       ptp_margin;
    latency_t                       guard_band;
    cell_count_t                    protected_reserve;
  } config_t;

  // Per-port event pulses for the statistics
  typedef struct packed {
    logic             rx_frame;
    frame_len_t       rx_bytes;
    logic             fcs_error;
    logic             lookup_miss;
    logic             flow_drop;
    logic             runt_drop;
    logic             admit_drop;
  } classifier_event_t;

  typedef struct packed {
    logic no_cell_drop;
    logic overflow_drop;
    logic tap_fault;
  } buffer_event_t;

  typedef struct packed {
    logic cut_through;
    logic store_forward;
    logic fcs_drop;
    logic runt_drop;
    logic oversize_drop;
    logic reserve_drop;
    logic disabled_drop;
  } mode_event_t;

  typedef struct packed {
    logic queue_full_drop;
    logic no_gap_drop;
    logic commit_refused;
  } booker_event_t;

  typedef struct packed {
    logic       tx_frame;
    frame_len_t tx_bytes;
    logic       stomp;
    logic       late_launch;
    logic       late_drop;
    logic       ct_bad_tail_drop;
  } launcher_event_t;

  // Latency register to booking time
  function automatic bt_t latency_to_bt(latency_t latency);
    return bt_t'(latency) << (BT_FRAC_W - LATENCY_FRAC_W);
  endfunction

  // Wrap-aware booking time order
  function automatic logic bt_before(bt_t a, bt_t b);
    bt_t difference;
    difference = a - b;
    return difference[BT_W-1];
  endfunction

  function automatic bt_t bt_max(bt_t a, bt_t b);
    return bt_before(a, b) ? b : a;
  endfunction

  // LT to booking time
  function automatic bt_t lt_to_bt(lt_t lt);
    return {lt.ns[BT_NS_W-1:0], lt.frac[FRAC_W-1-:BT_FRAC_W]};
  endfunction

  // LT to the exported timestamp format
  function automatic ts_t lt_to_ts(lt_t lt);
    return {lt.ns[TS_NS_W-1:0], lt.frac[FRAC_W-1-:TS_FRAC_W]};
  endfunction

endpackage
