// Register map
package hfg_regs_pkg;

  import hfg_build_pkg::*;
  import hfg_pkg::*;
  import hfg_time_pkg::*;

  typedef logic [APB_ADDR_W-1:0] address_t;
  typedef logic [APB_DATA_W-1:0] word_t;

  // Identification
  localparam word_t BLOCK_ID = 32'h4846_4757;
  localparam word_t BLOCK_VERSION = 32'h0001_0000;

  // Global registers
  localparam address_t ADDR_ID = 16'h0000;
  localparam address_t ADDR_VERSION = 16'h0004;
  localparam address_t ADDR_BUILD = 16'h0008;
  localparam address_t ADDR_BUILD_CELLS = 16'h000C;
  localparam address_t ADDR_SCRATCH = 16'h0010;
  localparam address_t ADDR_ERROR_STATUS = 16'h0020;
  localparam address_t ADDR_ERROR_ENABLE = 16'h0024;
  localparam address_t ADDR_CT_LATENCY = 16'h0040;
  localparam address_t ADDR_SF_LATENCY = 16'h0044;
  localparam address_t ADDR_MIN_LATENCY = 16'h0048;
  localparam address_t ADDR_PTP_MARGIN = 16'h004C;
  localparam address_t ADDR_GUARD_BAND = 16'h0050;
  localparam address_t ADDR_PROTECTED_RESERVE = 16'h0054;
  localparam address_t ADDR_CLASS_TABLE = 16'h0058;

  // Time base
  localparam address_t ADDR_TIME_INCR_FRAC = 16'h0100;
  localparam address_t ADDR_TIME_INCR_NS = 16'h0104;
  localparam address_t ADDR_TIME_FREQ = 16'h0108;
  localparam address_t ADDR_TIME_STATUS = 16'h010C;
  localparam address_t ADDR_TIME_INCR_EFF_LO = 16'h0110;
  localparam address_t ADDR_TIME_INCR_EFF_HI = 16'h0114;
  localparam address_t ADDR_TIME_COMMAND = 16'h0118;
  localparam address_t ADDR_TOD_LOAD_FRAC = 16'h0120;
  localparam address_t ADDR_TOD_LOAD_NS = 16'h0124;
  localparam address_t ADDR_TOD_LOAD_SEC_LO = 16'h0128;
  localparam address_t ADDR_TOD_LOAD_SEC_HI = 16'h012C;
  localparam address_t ADDR_TOD_STEP_FRAC = 16'h0130;
  localparam address_t ADDR_TOD_STEP_NS = 16'h0134;
  localparam address_t ADDR_SNAP_TOD_FRAC = 16'h0140;
  localparam address_t ADDR_SNAP_TOD_NS = 16'h0144;
  localparam address_t ADDR_SNAP_TOD_SEC_LO = 16'h0148;
  localparam address_t ADDR_SNAP_TOD_SEC_HI = 16'h014C;
  localparam address_t ADDR_SNAP_LT_FRAC = 16'h0150;
  localparam address_t ADDR_SNAP_LT_NS_LO = 16'h0154;
  localparam address_t ADDR_SNAP_LT_NS_HI = 16'h0158;
  localparam address_t ADDR_CONV_TOD_FRAC = 16'h0160;
  localparam address_t ADDR_CONV_TOD_NS = 16'h0164;
  localparam address_t ADDR_CONV_TOD_SEC_LO = 16'h0168;
  localparam address_t ADDR_CONV_TOD_SEC_HI = 16'h016C;
  localparam address_t ADDR_CONV_LT_FRAC = 16'h0170;
  localparam address_t ADDR_CONV_LT_NS_LO = 16'h0174;
  localparam address_t ADDR_CONV_LT_NS_HI = 16'h0178;

  // Per-port configuration, one block of registers per port
  localparam address_t ADDR_PORT_BASE = 16'h0200;
  localparam int unsigned PORT_STRIDE_W = 5;
  localparam int unsigned PORT_SPACE_W = 4;
  localparam address_t PORT_CTRL_OFFSET = 16'h0000;
  localparam address_t PORT_BYTE_TIME_LO_OFFSET = 16'h0004;
  localparam address_t PORT_BYTE_TIME_HI_OFFSET = 16'h0008;
  localparam address_t PORT_INGRESS_LATENCY_OFFSET = 16'h000C;
  localparam address_t PORT_EGRESS_LATENCY_OFFSET = 16'h0010;
  localparam address_t PORT_SCALED_LO_OFFSET = 16'h0014;
  localparam address_t PORT_SCALED_HI_OFFSET = 16'h0018;

  // Flow table staging
  localparam address_t ADDR_FLOW_INDEX = 16'h0400;
  localparam address_t ADDR_FLOW_DA_LO = 16'h0404;
  localparam address_t ADDR_FLOW_DA_HI = 16'h0408;
  localparam address_t ADDR_FLOW_MATCH = 16'h040C;
  localparam address_t ADDR_FLOW_PORTS = 16'h0410;
  localparam address_t ADDR_FLOW_ACTION = 16'h0414;
  localparam address_t ADDR_FLOW_COMMIT = 16'h0418;

  // Global statistics
  localparam address_t ADDR_FREE_CELLS = 16'h0800;
  localparam address_t ADDR_FREE_CELLS_LOW = 16'h0804;
  localparam address_t ADDR_STATS_COMMAND = 16'h0808;
  localparam address_t ADDR_PON_LATE_LO = 16'h0810;
  localparam address_t ADDR_PON_LATE_HI = 16'h0814;
  localparam address_t ADDR_PON_SKIP_LO = 16'h0818;
  localparam address_t ADDR_PON_SKIP_HI = 16'h081C;

  // Per-port counters: port in bits 11:8, counter in bits 7:3, word in bit 2
  localparam address_t ADDR_COUNTER_BASE = 16'h1000;
  localparam int unsigned COUNTER_SPACE_W = 12;

  // PON pattern staging
  localparam address_t ADDR_PON_LEAD = 16'h8000;
  localparam address_t ADDR_PON_STATUS = 16'h8004;
  localparam address_t ADDR_PON_INDEX = 16'h8008;
  localparam address_t ADDR_PON_CTRL = 16'h800C;
  localparam address_t ADDR_PON_PERIOD_FRAC = 16'h8010;
  localparam address_t ADDR_PON_PERIOD_NS = 16'h8014;
  localparam address_t ADDR_PON_OFFSET = 16'h8018;
  localparam address_t ADDR_PON_BYTES = 16'h801C;
  localparam address_t ADDR_PON_BASE_FRAC = 16'h8020;
  localparam address_t ADDR_PON_BASE_NS = 16'h8024;
  localparam address_t ADDR_PON_BASE_SEC_LO = 16'h8028;
  localparam address_t ADDR_PON_BASE_SEC_HI = 16'h802C;
  localparam address_t ADDR_PON_COMMIT = 16'h8030;

  // Window table staging
  localparam address_t ADDR_WINDOW_PORT = 16'h4000;
  localparam address_t ADDR_WINDOW_INDEX = 16'h4004;
  localparam address_t ADDR_WINDOW_START = 16'h4008;
  localparam address_t ADDR_WINDOW_STOP = 16'h400C;
  localparam address_t ADDR_WINDOW_WRITE = 16'h4010;
  localparam address_t ADDR_WINDOW_STATUS = 16'h4014;
  localparam address_t ADDR_WINDOW_CYCLE_TIME = 16'h4020;
  localparam address_t ADDR_WINDOW_COUNT = 16'h4024;
  localparam address_t ADDR_WINDOW_BASE_FRAC = 16'h4028;
  localparam address_t ADDR_WINDOW_BASE_NS = 16'h402C;
  localparam address_t ADDR_WINDOW_BASE_SEC_LO = 16'h4030;
  localparam address_t ADDR_WINDOW_BASE_SEC_HI = 16'h4034;
  localparam address_t ADDR_WINDOW_COMMIT = 16'h4038;

  // Field positions
  localparam int unsigned PORT_CTRL_ENABLE_BIT = 0;
  localparam int unsigned PORT_CTRL_OVERHEAD_LSB = 8;
  localparam int unsigned FLOW_MATCH_ETHERTYPE_LSB = 16;
  localparam int unsigned FLOW_PORTS_EGRESS_LSB = 8;
  localparam int unsigned FLOW_PORT_FIELD_W = 4;
  localparam int unsigned FLOW_ACTION_MODE_LSB = 4;
  localparam int unsigned FLOW_ACTION_CLASS_LSB = 8;
  localparam int unsigned FLOW_ACTION_MAX_LEN_LSB = 16;
  localparam int unsigned CLASS_TABLE_CUT_THROUGH_LSB = 8;
  localparam int unsigned TIME_COMMAND_LOAD_BIT = 0;
  localparam int unsigned TIME_COMMAND_STEP_BIT = 1;
  localparam int unsigned TIME_COMMAND_SNAPSHOT_BIT = 2;
  localparam int unsigned TIME_COMMAND_CONVERT_BIT = 3;
  localparam int unsigned TIME_STATUS_UPDATE_BUSY_BIT = 0;
  localparam int unsigned TIME_STATUS_CONVERT_BUSY_BIT = 1;
  localparam int unsigned TIME_STATUS_CONVERT_DONE_BIT = 2;
  localparam int unsigned TIME_STATUS_CONVERT_ERROR_BIT = 3;
  localparam int unsigned PON_CTRL_ALLOC_ID_LSB = 16;
  localparam int unsigned PON_STATUS_BUSY_BIT = 0;
  localparam int unsigned PON_STATUS_ACTIVE_LSB = 16;

  // The classifier writes two result copies per flow entry and has no ready, so flow commits are
  // spaced by this many cycles
  localparam int unsigned FLOW_COMMIT_SPACING = 8;
  localparam int unsigned FLOW_GAP_W = $clog2(FLOW_COMMIT_SPACING);

  // Cut-through latency: 23 increments at -200 ppm, and 22 at +200 ppm as the least that a
  // decision in cycle 19 can still grant
  localparam latency_t DEFAULT_CT_LATENCY = latency_t'(32'h0036_1B58);
  localparam latency_t CT_LATENCY_MIN = latency_t'(32'h0033_C66B);

  // Reset values
  localparam logic [OVERHEAD_W-1:0] DEFAULT_OVERHEAD = OVERHEAD_W'(20);
  localparam latency_t DEFAULT_SF_LATENCY = latency_t'(32'h00C0_0000);
  localparam latency_t DEFAULT_MIN_LATENCY = latency_t'(32'h0060_0000);
  localparam latency_t DEFAULT_PTP_MARGIN = latency_t'(32'h0002_0000);
  localparam int unsigned PROTECTED_RESERVE_CELLS = (NUM_CELLS / 4 < 64) ? NUM_CELLS / 4 : 64;
  localparam cell_count_t DEFAULT_PROTECTED_RESERVE = cell_count_t'(PROTECTED_RESERVE_CELLS);

  // Counters of each port
  typedef enum logic [4:0] {
    COUNTER_RX_FRAMES        = 5'd0,
    COUNTER_RX_BYTES         = 5'd1,
    COUNTER_FCS_ERRORS       = 5'd2,
    COUNTER_LOOKUP_MISS      = 5'd3,
    COUNTER_FLOW_DROP        = 5'd4,
    COUNTER_NO_CELL_DROP     = 5'd5,
    COUNTER_OVERFLOW_DROP    = 5'd6,
    COUNTER_TAP_FAULT        = 5'd7,
    COUNTER_CUT_THROUGH      = 5'd8,
    COUNTER_STORE_FORWARD    = 5'd9,
    COUNTER_FCS_DROP         = 5'd10,
    COUNTER_RUNT_DROP        = 5'd11,
    COUNTER_OVERSIZE_DROP    = 5'd12,
    COUNTER_RESERVE_DROP     = 5'd13,
    COUNTER_DISABLED_DROP    = 5'd14,
    COUNTER_CT_BAD_TAIL_DROP = 5'd15,
    COUNTER_QUEUE_FULL_DROP  = 5'd16,
    COUNTER_NO_GAP_DROP      = 5'd17,
    COUNTER_COMMIT_REFUSED   = 5'd18,
    COUNTER_TX_FRAMES        = 5'd19,
    COUNTER_TX_BYTES         = 5'd20,
    COUNTER_STOMP            = 5'd21,
    COUNTER_LATE_LAUNCH      = 5'd22,
    COUNTER_LATE_DROP        = 5'd23,
    COUNTER_ADMIT_DROP       = 5'd24,
    COUNTER_PON_LATE         = 5'd25,
    COUNTER_PON_SKIP         = 5'd26
  } counter_e;

  // Counters of each port, then the global PON counters
  localparam int unsigned NUM_COUNTERS = 25;
  localparam int unsigned NUM_GLOBAL_COUNTERS = 2;
  localparam int unsigned COUNTER_INDEX_W = 5;

  // Counter widths and the split of their pipelined add
  localparam int unsigned EVENT_COUNT_W = 48;
  localparam int unsigned EVENT_SPLIT_W = 16;
  localparam int unsigned BYTE_COUNT_W = 64;
  localparam int unsigned BYTE_SPLIT_W = 24;

  function automatic logic counter_counts_bytes(logic [COUNTER_INDEX_W-1:0] counter);
    return (counter == COUNTER_RX_BYTES) || (counter == COUNTER_TX_BYTES);
  endfunction

  // Counter read from the registers
  typedef struct packed {
    port_t                      port;
    logic [COUNTER_INDEX_W-1:0] counter;
    logic                       high;
  } counter_read_t;

  // Error pulses from the statistics
  typedef struct packed {
    logic no_cell;
    logic tap_fault;
    logic commit_refused;
    logic late_launch;
  } stats_error_t;

  // Sticky error bits, bit 0 last
  typedef struct packed {
    logic pon_commit_refused;
    logic convert_range;
    logic apb_error;
    logic no_cell;
    logic tap_fault;
    logic commit_refused;
    logic late_launch;
  } error_bits_t;

  localparam int unsigned ERROR_W = $bits(error_bits_t);

  // Registers
  typedef enum logic [6:0] {
    REG_NONE,
    REG_ID,
    REG_VERSION,
    REG_BUILD,
    REG_BUILD_CELLS,
    REG_SCRATCH,
    REG_ERROR_STATUS,
    REG_ERROR_ENABLE,
    REG_CT_LATENCY,
    REG_SF_LATENCY,
    REG_MIN_LATENCY,
    REG_PTP_MARGIN,
    REG_GUARD_BAND,
    REG_PROTECTED_RESERVE,
    REG_CLASS_TABLE,
    REG_TIME_INCR_FRAC,
    REG_TIME_INCR_NS,
    REG_TIME_FREQ,
    REG_TIME_STATUS,
    REG_TIME_INCR_EFF_LO,
    REG_TIME_INCR_EFF_HI,
    REG_TIME_COMMAND,
    REG_TOD_LOAD_FRAC,
    REG_TOD_LOAD_NS,
    REG_TOD_LOAD_SEC_LO,
    REG_TOD_LOAD_SEC_HI,
    REG_TOD_STEP_FRAC,
    REG_TOD_STEP_NS,
    REG_SNAP_TOD_FRAC,
    REG_SNAP_TOD_NS,
    REG_SNAP_TOD_SEC_LO,
    REG_SNAP_TOD_SEC_HI,
    REG_SNAP_LT_FRAC,
    REG_SNAP_LT_NS_LO,
    REG_SNAP_LT_NS_HI,
    REG_CONV_TOD_FRAC,
    REG_CONV_TOD_NS,
    REG_CONV_TOD_SEC_LO,
    REG_CONV_TOD_SEC_HI,
    REG_CONV_LT_FRAC,
    REG_CONV_LT_NS_LO,
    REG_CONV_LT_NS_HI,
    REG_PORT_CTRL,
    REG_PORT_BYTE_TIME_LO,
    REG_PORT_BYTE_TIME_HI,
    REG_PORT_INGRESS_LATENCY,
    REG_PORT_EGRESS_LATENCY,
    REG_PORT_SCALED_LO,
    REG_PORT_SCALED_HI,
    REG_FLOW_INDEX,
    REG_FLOW_DA_LO,
    REG_FLOW_DA_HI,
    REG_FLOW_MATCH,
    REG_FLOW_PORTS,
    REG_FLOW_ACTION,
    REG_FLOW_COMMIT,
    REG_FREE_CELLS,
    REG_FREE_CELLS_LOW,
    REG_STATS_COMMAND,
    REG_COUNTER,
    REG_PON_LEAD,
    REG_PON_STATUS,
    REG_PON_INDEX,
    REG_PON_CTRL,
    REG_PON_PERIOD_FRAC,
    REG_PON_PERIOD_NS,
    REG_PON_OFFSET,
    REG_PON_BYTES,
    REG_PON_BASE_FRAC,
    REG_PON_BASE_NS,
    REG_PON_BASE_SEC_LO,
    REG_PON_BASE_SEC_HI,
    REG_PON_COMMIT,
    REG_WINDOW_PORT,
    REG_WINDOW_INDEX,
    REG_WINDOW_START,
    REG_WINDOW_STOP,
    REG_WINDOW_WRITE,
    REG_WINDOW_STATUS,
    REG_WINDOW_CYCLE_TIME,
    REG_WINDOW_COUNT,
    REG_WINDOW_BASE_FRAC,
    REG_WINDOW_BASE_NS,
    REG_WINDOW_BASE_SEC_LO,
    REG_WINDOW_BASE_SEC_HI,
    REG_WINDOW_COMMIT
  } reg_e;

  typedef enum logic [1:0] {
    ACCESS_RW,
    ACCESS_RO,
    ACCESS_WO,
    ACCESS_W1C
  } access_e;

  typedef struct packed {
    reg_e                       id;
    port_t                      port;
    logic [COUNTER_INDEX_W-1:0] counter;
    logic                       high;
    logic                       error;
  } decode_t;

  // Access type of each register
  function automatic access_e access_of(reg_e id);
    case (id)
      REG_ERROR_STATUS: return ACCESS_W1C;
      REG_TIME_COMMAND, REG_FLOW_COMMIT, REG_STATS_COMMAND, REG_PON_COMMIT, REG_WINDOW_WRITE,
          REG_WINDOW_COMMIT:
      return ACCESS_WO;
      REG_ID, REG_VERSION, REG_BUILD, REG_BUILD_CELLS, REG_TIME_STATUS, REG_TIME_INCR_EFF_LO,
      REG_TIME_INCR_EFF_HI, REG_SNAP_TOD_FRAC, REG_SNAP_TOD_NS, REG_SNAP_TOD_SEC_LO,
      REG_SNAP_TOD_SEC_HI, REG_SNAP_LT_FRAC, REG_SNAP_LT_NS_LO, REG_SNAP_LT_NS_HI,
      REG_CONV_LT_FRAC, REG_CONV_LT_NS_LO, REG_CONV_LT_NS_HI, REG_PORT_SCALED_LO,
      REG_PORT_SCALED_HI, REG_FREE_CELLS, REG_FREE_CELLS_LOW, REG_COUNTER, REG_PON_STATUS,
          REG_WINDOW_STATUS:
      return ACCESS_RO;
      default: return ACCESS_RW;
    endcase
  endfunction

  // Decode one word address
  function automatic decode_t decode_address(address_t address, logic write);
    decode_t decode;
    decode = '{id: REG_NONE, port: '0, counter: '0, high: 1'b0, error: 1'b0};
    case (address)
      ADDR_ID:                 decode.id = REG_ID;
      ADDR_VERSION:            decode.id = REG_VERSION;
      ADDR_BUILD:              decode.id = REG_BUILD;
      ADDR_BUILD_CELLS:        decode.id = REG_BUILD_CELLS;
      ADDR_SCRATCH:            decode.id = REG_SCRATCH;
      ADDR_ERROR_STATUS:       decode.id = REG_ERROR_STATUS;
      ADDR_ERROR_ENABLE:       decode.id = REG_ERROR_ENABLE;
      ADDR_CT_LATENCY:         decode.id = REG_CT_LATENCY;
      ADDR_SF_LATENCY:         decode.id = REG_SF_LATENCY;
      ADDR_MIN_LATENCY:        decode.id = REG_MIN_LATENCY;
      ADDR_PTP_MARGIN:         decode.id = REG_PTP_MARGIN;
      ADDR_GUARD_BAND:         decode.id = REG_GUARD_BAND;
      ADDR_PROTECTED_RESERVE:  decode.id = REG_PROTECTED_RESERVE;
      ADDR_CLASS_TABLE:        decode.id = REG_CLASS_TABLE;
      ADDR_TIME_INCR_FRAC:     decode.id = REG_TIME_INCR_FRAC;
      ADDR_TIME_INCR_NS:       decode.id = REG_TIME_INCR_NS;
      ADDR_TIME_FREQ:          decode.id = REG_TIME_FREQ;
      ADDR_TIME_STATUS:        decode.id = REG_TIME_STATUS;
      ADDR_TIME_INCR_EFF_LO:   decode.id = REG_TIME_INCR_EFF_LO;
      ADDR_TIME_INCR_EFF_HI:   decode.id = REG_TIME_INCR_EFF_HI;
      ADDR_TIME_COMMAND:       decode.id = REG_TIME_COMMAND;
      ADDR_TOD_LOAD_FRAC:      decode.id = REG_TOD_LOAD_FRAC;
      ADDR_TOD_LOAD_NS:        decode.id = REG_TOD_LOAD_NS;
      ADDR_TOD_LOAD_SEC_LO:    decode.id = REG_TOD_LOAD_SEC_LO;
      ADDR_TOD_LOAD_SEC_HI:    decode.id = REG_TOD_LOAD_SEC_HI;
      ADDR_TOD_STEP_FRAC:      decode.id = REG_TOD_STEP_FRAC;
      ADDR_TOD_STEP_NS:        decode.id = REG_TOD_STEP_NS;
      ADDR_SNAP_TOD_FRAC:      decode.id = REG_SNAP_TOD_FRAC;
      ADDR_SNAP_TOD_NS:        decode.id = REG_SNAP_TOD_NS;
      ADDR_SNAP_TOD_SEC_LO:    decode.id = REG_SNAP_TOD_SEC_LO;
      ADDR_SNAP_TOD_SEC_HI:    decode.id = REG_SNAP_TOD_SEC_HI;
      ADDR_SNAP_LT_FRAC:       decode.id = REG_SNAP_LT_FRAC;
      ADDR_SNAP_LT_NS_LO:      decode.id = REG_SNAP_LT_NS_LO;
      ADDR_SNAP_LT_NS_HI:      decode.id = REG_SNAP_LT_NS_HI;
      ADDR_CONV_TOD_FRAC:      decode.id = REG_CONV_TOD_FRAC;
      ADDR_CONV_TOD_NS:        decode.id = REG_CONV_TOD_NS;
      ADDR_CONV_TOD_SEC_LO:    decode.id = REG_CONV_TOD_SEC_LO;
      ADDR_CONV_TOD_SEC_HI:    decode.id = REG_CONV_TOD_SEC_HI;
      ADDR_CONV_LT_FRAC:       decode.id = REG_CONV_LT_FRAC;
      ADDR_CONV_LT_NS_LO:      decode.id = REG_CONV_LT_NS_LO;
      ADDR_CONV_LT_NS_HI:      decode.id = REG_CONV_LT_NS_HI;
      ADDR_FLOW_INDEX:         decode.id = REG_FLOW_INDEX;
      ADDR_FLOW_DA_LO:         decode.id = REG_FLOW_DA_LO;
      ADDR_FLOW_DA_HI:         decode.id = REG_FLOW_DA_HI;
      ADDR_FLOW_MATCH:         decode.id = REG_FLOW_MATCH;
      ADDR_FLOW_PORTS:         decode.id = REG_FLOW_PORTS;
      ADDR_FLOW_ACTION:        decode.id = REG_FLOW_ACTION;
      ADDR_FLOW_COMMIT:        decode.id = REG_FLOW_COMMIT;
      ADDR_FREE_CELLS:         decode.id = REG_FREE_CELLS;
      ADDR_FREE_CELLS_LOW:     decode.id = REG_FREE_CELLS_LOW;
      ADDR_STATS_COMMAND:      decode.id = REG_STATS_COMMAND;
      ADDR_PON_LEAD:           decode.id = REG_PON_LEAD;
      ADDR_PON_STATUS:         decode.id = REG_PON_STATUS;
      ADDR_PON_INDEX:          decode.id = REG_PON_INDEX;
      ADDR_PON_CTRL:           decode.id = REG_PON_CTRL;
      ADDR_PON_PERIOD_FRAC:    decode.id = REG_PON_PERIOD_FRAC;
      ADDR_PON_PERIOD_NS:      decode.id = REG_PON_PERIOD_NS;
      ADDR_PON_OFFSET:         decode.id = REG_PON_OFFSET;
      ADDR_PON_BYTES:          decode.id = REG_PON_BYTES;
      ADDR_PON_BASE_FRAC:      decode.id = REG_PON_BASE_FRAC;
      ADDR_PON_BASE_NS:        decode.id = REG_PON_BASE_NS;
      ADDR_PON_BASE_SEC_LO:    decode.id = REG_PON_BASE_SEC_LO;
      ADDR_PON_BASE_SEC_HI:    decode.id = REG_PON_BASE_SEC_HI;
      ADDR_PON_COMMIT:         decode.id = REG_PON_COMMIT;
      ADDR_WINDOW_PORT:        decode.id = REG_WINDOW_PORT;
      ADDR_WINDOW_INDEX:       decode.id = REG_WINDOW_INDEX;
      ADDR_WINDOW_START:       decode.id = REG_WINDOW_START;
      ADDR_WINDOW_STOP:        decode.id = REG_WINDOW_STOP;
      ADDR_WINDOW_WRITE:       decode.id = REG_WINDOW_WRITE;
      ADDR_WINDOW_STATUS:      decode.id = REG_WINDOW_STATUS;
      ADDR_WINDOW_CYCLE_TIME:  decode.id = REG_WINDOW_CYCLE_TIME;
      ADDR_WINDOW_COUNT:       decode.id = REG_WINDOW_COUNT;
      ADDR_WINDOW_BASE_FRAC:   decode.id = REG_WINDOW_BASE_FRAC;
      ADDR_WINDOW_BASE_NS:     decode.id = REG_WINDOW_BASE_NS;
      ADDR_WINDOW_BASE_SEC_LO: decode.id = REG_WINDOW_BASE_SEC_LO;
      ADDR_WINDOW_BASE_SEC_HI: decode.id = REG_WINDOW_BASE_SEC_HI;
      ADDR_WINDOW_COMMIT:      decode.id = REG_WINDOW_COMMIT;
      ADDR_PON_LATE_LO, ADDR_PON_LATE_HI: begin
        decode.id      = REG_COUNTER;
        decode.counter = COUNTER_PON_LATE;
        decode.high    = (address == ADDR_PON_LATE_HI);
      end
      ADDR_PON_SKIP_LO, ADDR_PON_SKIP_HI: begin
        decode.id      = REG_COUNTER;
        decode.counter = COUNTER_PON_SKIP;
        decode.high    = (address == ADDR_PON_SKIP_HI);
      end
      default:                 decode.id = REG_NONE;
    endcase

    // Per-port configuration blocks
    if ((address >> (PORT_STRIDE_W + PORT_SPACE_W)) == (ADDR_PORT_BASE >> (PORT_STRIDE_W + PORT_SPACE_W)) &&
        32'(address[PORT_STRIDE_W+:PORT_SPACE_W]) < NUM_PORTS) begin
      decode.port = port_t'(address[PORT_STRIDE_W+:PORT_SPACE_W]);
      case (APB_ADDR_W'(address[PORT_STRIDE_W-1:0]))
        PORT_CTRL_OFFSET: decode.id = REG_PORT_CTRL;
        PORT_BYTE_TIME_LO_OFFSET: decode.id = REG_PORT_BYTE_TIME_LO;
        PORT_BYTE_TIME_HI_OFFSET: decode.id = REG_PORT_BYTE_TIME_HI;
        PORT_INGRESS_LATENCY_OFFSET: decode.id = REG_PORT_INGRESS_LATENCY;
        PORT_EGRESS_LATENCY_OFFSET: decode.id = REG_PORT_EGRESS_LATENCY;
        PORT_SCALED_LO_OFFSET: decode.id = REG_PORT_SCALED_LO;
        PORT_SCALED_HI_OFFSET: decode.id = REG_PORT_SCALED_HI;
        default: decode.id = REG_NONE;
      endcase
    end

    // Per-port counters
    if ((address >> COUNTER_SPACE_W) == (ADDR_COUNTER_BASE >> COUNTER_SPACE_W) &&
        32'(address[11:8]) < NUM_PORTS && 32'(address[7:3]) < NUM_COUNTERS) begin
      decode.id      = REG_COUNTER;
      decode.port    = port_t'(address[11:8]);
      decode.counter = address[7:3];
      decode.high    = address[2];
    end

    // Unmapped addresses and writes to read-only registers
    decode.error = (decode.id == REG_NONE) || (write && access_of(decode.id) == ACCESS_RO);
    return decode;
  endfunction

endpackage
