// Time base constants
package hfg_time_pkg;

  import hfg_pkg::*;

  // Internal time resolution of 2^-40 ns
  localparam int unsigned HIDDEN_W = 8;
  localparam int unsigned FINE_FRAC_W = FRAC_W + HIDDEN_W;
  localparam int unsigned FINE_INCR_W = INCR_NS_W + FINE_FRAC_W;

  // Counter split: low part holds the increment, high part takes one carry
  localparam int unsigned LOW_W = FINE_INCR_W;

  // The low part adds in two segments, the upper one a cycle after the lower one
  localparam int unsigned SEGMENT_LOW_W = LOW_W / 2;
  localparam int unsigned SEGMENT_HIGH_W = LOW_W - SEGMENT_LOW_W;
  localparam int unsigned LT_HIGH_W = LT_NS_W - INCR_NS_W;
  localparam int unsigned FINE_LT_W = LT_NS_W + FINE_FRAC_W;
  localparam int unsigned TOD_NS_HIGH_W = TOD_NS_W - INCR_NS_W;
  localparam int unsigned SECOND_HIGH = NS_PER_SECOND >> INCR_NS_W;

  // Signed sums of the ToD high part
  localparam int unsigned TOD_ADD_W = TOD_NS_HIGH_W + 3;
  localparam int unsigned TOD_SUM_W = TOD_NS_HIGH_W + 4;

  // Phase step in whole nanoseconds. With an increment of up to 16 ns added, the stepped time
  // then needs at most one second of correction.
  localparam int unsigned STEP_NS_W = 32;
  localparam int unsigned STEP_NS_LIMIT = NS_PER_SECOND - (1 << INCR_NS_W) - 1;

  // Increment and byte time pipelines: 16-bit digit products, a carry-save sum and two adds
  localparam int unsigned PRODUCT_DIGIT_W = 16;
  localparam int unsigned PRODUCT_LATENCY = 5;
  localparam int unsigned SCALE_BASE_SHIFT = BYTE_TIME_FRAC_W;

  // Byte times are scaled by F + 2^29, so a booking outlasts its frame when F rises after it
  localparam int unsigned SCALE_HEADROOM_SHIFT = 29;

  // Conversion multiplier: radix-16 digits of the multiplier summed in carry-save form, then the
  // product resolved in chunks with a registered carry
  localparam int unsigned SCALE_A_W = TOD_NS_W;
  localparam int unsigned SCALE_DIGIT_W = 4;
  localparam int unsigned SCALE_STEPS = FREQ_W / SCALE_DIGIT_W;
  localparam int unsigned SCALE_STEP_W = $clog2(SCALE_STEPS + 1);
  localparam int unsigned SCALE_CHUNK_W = 28;
  localparam int unsigned SCALE_CHUNKS = 3;
  localparam int unsigned SCALE_PRODUCT_W = SCALE_CHUNK_W * SCALE_CHUNKS;
  localparam int unsigned SCALE_MULTIPLICAND_W = SCALE_A_W + FREQ_W - SCALE_DIGIT_W;

  // Conversion range in whole seconds
  localparam int unsigned CONVERT_SECONDS_W = 32;

  // Effective increment at 2^-40 ns
  typedef logic [FINE_INCR_W-1:0] fine_incr_t;

  // Phase step: signed nanoseconds plus an unsigned 2^-32 ns fraction
  typedef struct packed {
    logic signed [STEP_NS_W-1:0] ns;
    logic [FRAC_W-1:0]           frac;
  } tod_step_t;

  // Reset values shared by the registers and the time base
  localparam incr_t DEFAULT_INCR = '{ns: INCR_NS_W'(2), frac: 32'h5A5A_5A5A};
  localparam fine_incr_t DEFAULT_FINE_INCR = {DEFAULT_INCR, HIDDEN_W'(0)};
  localparam byte_time_t DEFAULT_BYTE_TIME = 40'h51_EB85_1EB9;
  localparam byte_time_t DEFAULT_SCALED_BYTE_TIME = DEFAULT_BYTE_TIME +
      ((DEFAULT_BYTE_TIME + ((BYTE_TIME_W'(1) << (BYTE_TIME_FRAC_W - SCALE_HEADROOM_SHIFT)) - 1'b1))
      >> (BYTE_TIME_FRAC_W - SCALE_HEADROOM_SHIFT));

  // Fine LT that the lead counter holds a number of increments after reset
  function automatic logic [FINE_LT_W-1:0] fine_lt_after(int unsigned increments);
    return FINE_LT_W'(DEFAULT_FINE_INCR) * FINE_LT_W'(increments);
  endfunction

  // LT a number of increments after reset
  function automatic lt_t lt_after(int unsigned increments);
    return lt_t'((LT_NS_W + FRAC_W)'(DEFAULT_INCR) * (LT_NS_W + FRAC_W)'(increments));
  endfunction

endpackage
