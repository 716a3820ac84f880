// PON scheduler types
package hfg_pon_pkg;

  import hfg_build_pkg::*;
  import hfg_pkg::*;

  // Pattern field widths
  localparam int unsigned PERIOD_NS_W = 32;
  localparam int unsigned OFFSET_W = 32;
  localparam int unsigned LEAD_W = 30;

  // Commits with a shorter period are refused
  localparam int unsigned MIN_PERIOD_NS = 64;

  // Cycles from the arming compare to the earliest handshake
  localparam int unsigned ISSUE_LATENCY = 3;

  // Arming distance in clock periods
  localparam int unsigned ARM_CYCLES = NUM_PON_PATTERNS + ISSUE_LATENCY;

  // Clock period bits taken from the booking-time period, and the arming product
  localparam int unsigned PERIOD_BT_W = INCR_NS_W + BT_FRAC_W;
  localparam int unsigned ARM_PRODUCT_W = PERIOD_BT_W + $clog2(ARM_CYCLES + 1) + 1;
  localparam int unsigned ARM_NS_W = ARM_PRODUCT_W - BT_FRAC_W;

  // Advance adder split
  localparam int unsigned LOW_NS_W = PERIOD_NS_W;
  localparam int unsigned HIGH_NS_W = LT_NS_W - LOW_NS_W;

  typedef logic [PATTERN_W-1:0] pattern_index_t;
  typedef logic [LEAD_W-1:0] lead_t;
  typedef logic [LT_NS_W-1:0] lt_ns_t;

  // Period in nanoseconds with a 2^-32 ns fraction
  typedef struct packed {
    logic [PERIOD_NS_W-1:0] ns;
    logic [FRAC_W-1:0]      frac;
  } period_t;

  // Pattern as software commits it
  typedef struct packed {
    logic                     enable;
    logic [ALLOC_ID_W-1:0]    alloc_id;
    period_t                  period;
    logic [OFFSET_W-1:0]      offset;
    logic [BURST_BYTES_W-1:0] bytes;
    tod_t                     base;
  } pon_pattern_t;

  // Pattern as the table holds it, with its next burst start in LT
  typedef struct packed {
    logic                     enable;
    logic [ALLOC_ID_W-1:0]    alloc_id;
    period_t                  period;
    logic [BURST_BYTES_W-1:0] bytes;
    lt_t                      start;
  } pattern_entry_t;

  // Burst selected for a grant request
  typedef struct packed {
    pattern_index_t           index;
    logic [ALLOC_ID_W-1:0]    alloc_id;
    lt_t                      start;
    logic [BURST_BYTES_W-1:0] bytes;
  } burst_t;

  // Wrap-aware order of LT nanoseconds
  function automatic logic ns_before(lt_ns_t a, lt_ns_t b);
    lt_ns_t difference;
    difference = a - b;
    return difference[LT_NS_W-1];
  endfunction

endpackage
