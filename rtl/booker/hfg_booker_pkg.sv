// Booker types
package hfg_booker_pkg;

  import hfg_pkg::*;

  // Queue depths per calendar
  localparam int unsigned PROTECTED_DEPTH = 32;
  localparam int unsigned BEST_EFFORT_DEPTH = 32;
  localparam int unsigned DEPARTURE_DEPTH = 128;
  localparam int unsigned PROTECTED_COUNT_W = $clog2(PROTECTED_DEPTH) + 1;
  localparam int unsigned BEST_EFFORT_COUNT_W = $clog2(BEST_EFFORT_DEPTH) + 1;
  localparam int unsigned DEPARTURE_COUNT_W = $clog2(DEPARTURE_DEPTH) + 1;

  // Queue age tick at 2^16 ns, which no store-and-forward latency reaches
  localparam int unsigned AGE_TICK_BIT = BT_FRAC_W + 16;

  // Booking time with its residue, at 2^-40 ns
  localparam int unsigned FINE_W = BT_W + RESIDUE_W;
  typedef logic [FINE_W-1:0] fine_t;

  // Byte time slices for the duration multiply
  localparam int unsigned SLICE_W = 14;
  localparam int unsigned SLICES = 3;
  localparam int unsigned PRODUCT_W = FRAME_LEN_W + SLICE_W;
  typedef logic [PRODUCT_W-1:0] product_t;
  typedef product_t [SLICES-1:0] products_t;

  // Overhead bytes times byte time, held as a sum and a carry word whose total is the product
  localparam int unsigned OVERHEAD_TIME_W = OVERHEAD_W + BYTE_TIME_W;
  typedef logic [OVERHEAD_TIME_W-1:0] overhead_word_t;
  typedef struct packed {
    overhead_word_t sum;
    overhead_word_t carry;
  } overhead_time_t;

  // Queue age tick at a quarter of the booking range, for departures that may wait longer
  localparam int unsigned DEPARTURE_TICK_OFFSET = 3;
  localparam int unsigned DEPARTURE_AGE_W = 3;
  localparam int unsigned DEPARTURE_LATE = 5;

  // Window tables: offsets and cycle time in whole nanoseconds
  localparam int unsigned WINDOW_NS_W = 25;
  localparam int unsigned WINDOW_ENTRIES = hfg_build_pkg::NUM_WINDOWS;
  localparam int unsigned WINDOW_COUNT_W = WINDOW_W + 1;
  localparam int unsigned WINDOW_ADDRESS_W = WINDOW_W + 1;
  localparam int unsigned WINDOW_SLOTS = 3;
  typedef logic [WINDOW_NS_W-1:0] window_ns_t;
  typedef logic [WINDOW_W-1:0] window_index_t;
  typedef logic [WINDOW_COUNT_W-1:0] window_count_t;
  typedef logic [WINDOW_ADDRESS_W-1:0] window_address_t;

  // One protected window [start, stop) of a table
  typedef struct packed {
    window_ns_t start;
    window_ns_t stop;
  } window_entry_t;

  // Software write of one admin table entry
  typedef struct packed {
    port_t         port;
    window_index_t index;
    window_entry_t entry;
  } window_write_t;

  // Software commit of an admin table, base time already in LT
  typedef struct packed {
    port_t         port;
    window_ns_t    cycle_time;
    window_count_t count;
    bt_t           base;
  } window_commit_t;

  // Window in LT as the tracker presents it
  typedef struct packed {
    logic valid;
    bt_t  stop;
    bt_t  guard;
    bt_t  limit;
  } window_t;

  // Windows around the calendar horizon
  typedef struct packed {
    logic       ready;
    logic       passed_valid;
    bt_t        passed_stop;
    window_t    current;
    window_t    next;
    window_ns_t cycle_time;
  } window_view_t;

  // Window test outcome of a booking
  typedef struct packed {
    logic ok;
    logic guard_open;
    bt_t  guard_limit;
  } window_pass_t;

  // Header request offered to the calendars
  typedef struct packed {
    logic  valid;
    logic  protect;
    logic  ptp;
    port_t egress;
    bt_t   departure;
    bt_t   departure_adjusted;
  } header_offer_t;

  // Tail request held in a calendar queue
  typedef struct packed {
    bt_t        earliest;
    bt_t        earliest_adjusted;
    duration_t  duration;
    logic       protect;
    port_t      ingress;
    seq_t       seq;
    status_t    status;
    cell_t      head_cell;
    bank_t      start_bank;
    frame_len_t length;
    ts_t        sfd;
    corr_t      correction;
  } queued_t;

  // Length times byte time, one product per byte time slice
  function automatic products_t duration_products(frame_len_t length, byte_time_t byte_time);
    products_t products;
    logic [SLICES*SLICE_W-1:0] byte_time_wide;
    byte_time_wide = (SLICES * SLICE_W)'(byte_time);
    for (int unsigned slice = 0; slice < SLICES; slice++) begin
      products[slice] = product_t'(length) * product_t'(byte_time_wide[slice*SLICE_W+:SLICE_W]);
    end
    return products;
  endfunction

  // Fold three words into a sum and a carry word of the same total
  function automatic overhead_time_t carry_save(overhead_word_t a, overhead_word_t b,
                                                overhead_word_t c);
    overhead_time_t folded;
    folded.sum   = a ^ b ^ c;
    folded.carry = ((a & b) | (a & c) | (b & c)) << 1;
    return folded;
  endfunction

  // Multiply overhead by byte time up to the final add, which the duration sum absorbs
  // The product is below 2^OVERHEAD_TIME_W, so no carry leaves the words.
  function automatic overhead_time_t overhead_product(logic [OVERHEAD_W-1:0] overhead,
                                                      byte_time_t byte_time);
    overhead_time_t product;
    overhead_word_t row;
    product = '0;
    for (int unsigned bit_index = 0; bit_index < OVERHEAD_W; bit_index++) begin
      row = overhead[bit_index] ? overhead_word_t'(byte_time) << bit_index : '0;
      product = carry_save(product.sum, product.carry, row);
    end
    return product;
  endfunction

  // Booking time widened to 2^-40 ns
  function automatic fine_t bt_to_fine(bt_t value);
    return {value, RESIDUE_W'(0)};
  endfunction

  // Sum in carry-select segments, each formed for either carry and chosen by the one below
  // Synthesis builds a plain sum as one carry chain, which is too slow at these widths.
  localparam int unsigned SEGMENT_W = 17;
  localparam int unsigned SEGMENTS = (FINE_W + SEGMENT_W - 1) / SEGMENT_W;
  typedef logic [SEGMENTS*SEGMENT_W-1:0] segmented_t;

  function automatic fine_t fine_add(fine_t a, fine_t b, logic carry_in);
    segmented_t               a_wide;
    segmented_t               b_wide;
    segmented_t               total;
    logic                     carry;
    logic       [SEGMENT_W:0] plain;
    logic       [SEGMENT_W:0] raised;
    a_wide = segmented_t'(a);
    b_wide = segmented_t'(b);
    total  = '0;
    carry  = carry_in;
    for (int unsigned segment = 0; segment < SEGMENTS; segment++) begin
      plain = {1'b0, a_wide[segment*SEGMENT_W+:SEGMENT_W]} +
          {1'b0, b_wide[segment*SEGMENT_W+:SEGMENT_W]};
      raised = {1'b0, a_wide[segment*SEGMENT_W+:SEGMENT_W]} +
          {1'b0, b_wide[segment*SEGMENT_W+:SEGMENT_W]} + 1'b1;
      total[segment*SEGMENT_W+:SEGMENT_W] = carry ? raised[SEGMENT_W-1:0] : plain[SEGMENT_W-1:0];
      carry = carry ? raised[SEGMENT_W] : plain[SEGMENT_W];
    end
    return fine_t'(total);
  endfunction

  // Booking time sum and difference
  function automatic bt_t bt_sum(bt_t a, bt_t b);
    return bt_t'(fine_add(fine_t'(a), fine_t'(b), 1'b0));
  endfunction

  function automatic bt_t bt_difference(bt_t a, bt_t b);
    bt_t inverted;
    inverted = ~b;
    return bt_t'(fine_add(fine_t'(a), fine_t'(inverted), 1'b1));
  endfunction

  // Booking time less a duration at 2^-40 ns
  function automatic fine_t fine_time_difference(bt_t time_value, duration_t duration);
    return fine_add(bt_to_fine(time_value), ~fine_t'(duration), 1'b1);
  endfunction

  // Booking time plus a duration at 2^-40 ns, below which the time has no bits to carry into
  function automatic fine_t fine_time_sum(bt_t time_value, duration_t duration);
    bt_t duration_high;
    duration_high = bt_t'(duration >> RESIDUE_W);
    return {bt_sum(time_value, duration_high), duration[RESIDUE_W-1:0]};
  endfunction

  // Duration held as a sum and a carry word whose total is the duration
  // Every duration is below 2^DURATION_W, so no carry leaves the words.
  typedef struct packed {
    duration_t sum;
    duration_t carry;
  } duration_pair_t;

  // Fold the slice products and the overhead time to two words
  function automatic duration_pair_t duration_fold(products_t products,
                                                   overhead_time_t overhead_time);
    duration_pair_t words;
    duration_t      word;
    duration_t      folded_sum;
    words.sum   = duration_t'(overhead_time.sum);
    words.carry = duration_t'(overhead_time.carry);
    for (int unsigned slice = 0; slice < SLICES; slice++) begin
      word = duration_t'(products[slice]) << (slice * SLICE_W);
      folded_sum = words.sum ^ words.carry ^ word;
      words.carry = ((words.sum & words.carry) | (words.sum & word) | (words.carry & word)) << 1;
      words.sum = folded_sum;
    end
    return words;
  endfunction

  // Sum the slice products and the overhead time
  function automatic duration_t duration_sum(products_t products, overhead_time_t overhead_time);
    duration_pair_t words;
    words = duration_fold(products, overhead_time);
    return duration_t'(fine_add(fine_t'(words.sum), fine_t'(words.carry), 1'b0));
  endfunction

  // Booking time plus a duration in two words, with one final add
  function automatic fine_t fine_time_words_sum(bt_t time_value, duration_pair_t words);
    fine_t sum;
    fine_t carry;
    fine_t time_fine;
    time_fine = bt_to_fine(time_value);
    sum = time_fine ^ fine_t'(words.sum) ^ fine_t'(words.carry);
    carry = ((time_fine & fine_t'(words.sum)) | (time_fine & fine_t'(words.carry)) |
             (fine_t'(words.sum) & fine_t'(words.carry))) << 1;
    return fine_add(sum, carry, 1'b0);
  endfunction

  // Fine time rounded down to booking time
  function automatic bt_t fine_to_bt(fine_t value);
    return BT_W'(value >> RESIDUE_W);
  endfunction

  // Fine time in two halves, the upper one formed for either carry out of the lower
  localparam int unsigned FINE_LOW_W = FINE_W / 2;
  localparam int unsigned FINE_HIGH_W = FINE_W - FINE_LOW_W;
  typedef struct packed {
    logic [FINE_HIGH_W-1:0] high_carry;
    logic [FINE_HIGH_W-1:0] high;
    logic                   carry;
    logic [FINE_LOW_W-1:0]  low;
  } fine_split_t;

  typedef logic [FINE_LOW_W:0] fine_low_carry_t;
  typedef logic [FINE_HIGH_W-1:0] fine_high_t;

  // Add three fine times, and two more when asked, in carry-save form, then add each half apart
  // The carry word has a free lowest bit, which takes one of the two added, and the lower half
  // carries at most one.
  function automatic fine_split_t fine_split_add(fine_t a, fine_t b, fine_t c, logic add_two);
    fine_t       sum;
    fine_t       carry;
    fine_t       sum_low;
    fine_t       carry_low;
    fine_t       sum_high;
    fine_t       carry_high;
    fine_split_t split;
    sum = a ^ b ^ c;
    carry = (((a & b) | (a & c) | (b & c)) << 1) | fine_t'(add_two);
    sum_low = fine_t'(sum[FINE_LOW_W-1:0]);
    carry_low = fine_t'(carry[FINE_LOW_W-1:0]);
    sum_high = fine_t'(sum[FINE_W-1:FINE_LOW_W]);
    carry_high = fine_t'(carry[FINE_W-1:FINE_LOW_W]);
    {split.carry, split.low} = fine_low_carry_t'(fine_add(sum_low, carry_low, add_two));
    split.high = fine_high_t'(fine_add(sum_high, carry_high, 1'b0));
    split.high_carry = fine_high_t'(fine_add(sum_high, carry_high, 1'b1));
    return split;
  endfunction

  // Fine time plus a duration and an offset, split
  function automatic fine_split_t fine_split_sum(fine_t base, duration_t duration, bt_t offset);
    return fine_split_add(base, fine_t'(duration), bt_to_fine(offset), 1'b0);
  endfunction

  // Fine time less a duration and an offset, split
  function automatic fine_split_t fine_split_difference(fine_t base, duration_t duration,
                                                        bt_t offset);
    return fine_split_add(base, ~fine_t'(duration), ~bt_to_fine(offset), 1'b1);
  endfunction

  // Join the halves of a split sum
  function automatic fine_t fine_split_join(fine_split_t split);
    return {split.carry ? split.high_carry : split.high, split.low};
  endfunction

  // Wrap-aware order at 2^-40 ns over the booking width in use
  function automatic logic fine_before(int unsigned width, fine_t a, fine_t b);
    fine_t difference;
    difference = a - b;
    return 1'(difference >> (width + RESIDUE_W - 1));
  endfunction

  // Wrap-aware order of booking times over the booking width in use
  // Bits above the width may differ between two equal times, so no compare reads them.
  function automatic logic book_before(int unsigned width, bt_t a, bt_t b);
    bt_t difference;
    difference = a - b;
    return 1'(difference >> (width - 1));
  endfunction

  function automatic logic book_equal(int unsigned width, bt_t a, bt_t b);
    return ((a ^ b) << (BT_W - width)) == '0;
  endfunction

  function automatic bt_t book_max(int unsigned width, bt_t a, bt_t b);
    return book_before(width, a, b) ? b : a;
  endfunction

  // Guard limit offset while no window exists: the latest time still ahead of the start
  function automatic bt_t book_open(int unsigned width);
    return (bt_t'(1) << (width - 1)) - 1'b1;
  endfunction

  // Whole nanoseconds as booking time
  function automatic bt_t ns_to_bt(window_ns_t value);
    return bt_t'(value) << BT_FRAC_W;
  endfunction

  // First request at or after the pointer
  function automatic logic [NUM_PORTS-1:0] round_robin(logic [NUM_PORTS-1:0] request,
                                                       port_t pointer);
    logic [NUM_PORTS-1:0] pick;
    logic found;
    pick  = '0;
    found = 1'b0;
    for (int unsigned port = 0; port < NUM_PORTS; port++) begin
      if (!found && request[port] && port_t'(port) >= pointer) begin
        pick[port] = 1'b1;
        found = 1'b1;
      end
    end

    // Wrap around to the lowest port
    for (int unsigned port = 0; port < NUM_PORTS; port++) begin
      if (!found && request[port]) begin
        pick[port] = 1'b1;
        found = 1'b1;
      end
    end
    return pick;
  endfunction

  // Index of a one-hot vector
  function automatic port_t one_hot_index(logic [NUM_PORTS-1:0] one_hot);
    port_t index;
    index = '0;
    for (int unsigned port = 0; port < NUM_PORTS; port++) begin
      if (one_hot[port]) begin
        index = index | port_t'(port);
      end
    end
    return index;
  endfunction

  // Port after the given one
  function automatic port_t next_port(port_t port);
    return (int'(port) >= NUM_PORTS - 1) ? '0 : port + 1'b1;
  endfunction

endpackage
