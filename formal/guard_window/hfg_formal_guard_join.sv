// Guard window join
module hfg_formal_guard_join
  import hfg_pkg::*;
  import hfg_booker_pkg::*;
(
    input logic                                clk,
    input window_count_t                       free_count,
    input window_ns_t                          free_cycle_time,
    input window_entry_t [WINDOW_ENTRIES-1:0] free_entries,
    input bt_t                                 free_table_base,
    input bt_t                                 free_cursor,
    input logic                                free_stepped,
    input bt_t                                 free_place_base,
    input window_index_t                       free_place_index,
    input bt_t                                 free_previous_base,
    input window_index_t                       free_previous_index,
    input window_t                             free_current_seen,
    input window_t                             free_next_seen,
    input window_t                             free_current_expected,
    input window_t                             free_next_expected,
    input bt_t                                 free_guard,
    input bt_t                                 free_period,
    input bt_t                                 free_guard_period,
    input bt_t                                 free_start,
    input fine_t                               free_finish,
    input logic                  [        2:0] free_cycle_shift,
    input window_index_t                       free_index,
    input logic                  [FINE_W+21:0] free_far
);

  // Times at 2^-40 ns without wrap, wide enough for every LT nanosecond
  localparam int unsigned LINEAR_W = FINE_W + 22;
  typedef logic signed [LINEAR_W-1:0] linear_t;

  localparam bt_t NS = bt_t'(1) << BT_FRAC_W;
  localparam int unsigned INPUTS_W = $bits(window_count_t) + $bits(window_ns_t) +
      WINDOW_ENTRIES * $bits(window_entry_t) + 8 * $bits(bt_t) + 1 + 2 * $bits(window_index_t) +
      4 * $bits(window_t) + $bits(fine_t) + 3 + $bits(window_index_t) + LINEAR_W;
  localparam int unsigned HALF_SHIFT = BT_W + RESIDUE_W - 1;

  // Cycles of the checked window from the one the calendar was at
  localparam logic [2:0] EARLIER = 3'd0;
  localparam logic [2:0] BEFORE = 3'd1;
  localparam logic [2:0] SAME = 3'd2;
  localparam logic [2:0] AFTER = 3'd3;
  localparam logic [2:0] LATER = 3'd4;

  linear_t cycle;
  linear_t far;
  linear_t guard_period;
  linear_t place_base;
  linear_t previous_base;
  linear_t next_base;
  window_index_t next_index;
  linear_t table_base;
  fine_t length;
  linear_t start;
  linear_t finish;
  linear_t window_base;
  linear_t window_start;
  linear_t window_stop;
  linear_t current_limit;
  linear_t current_stop;
  linear_t next_limit;
  linear_t next_stop;
  linear_t previous_stop;
  logic window_exists;
  logic window_later;
  logic window_earlier;
  logic clear;
  logic in_range;
  logic exact;
  logic facts_linear;
  logic sorted;
  logic ordered;
  logic held_q = 1'b0;
  logic [INPUTS_W-1:0] inputs;
  logic [INPUTS_W-1:0] inputs_q;
  logic [2:0] stage_q = '0;

  // Take a booking time at its value nearest the window the calendar was at
  function automatic linear_t near(bt_t value);
    return linear_t'($signed(bt_to_fine(value - free_place_base)));
  endfunction

  function automatic linear_t span(window_ns_t value);
    return linear_t'(bt_to_fine(ns_to_bt(value)));
  endfunction

  function automatic logic within_half(linear_t value);
    return (value >= -(linear_t'(1) << HALF_SHIFT)) && (value < (linear_t'(1) << HALF_SHIFT));
  endfunction

  // Assume the facts that the three booker proofs assert of every best-effort booking
  hfg_formal_guard_facts #(
      .CHECKED('1),
      .ASSUME (1'b1)
  ) facts (
      .check           (1'b1),
      .count           (free_count),
      .cycle_time      (free_cycle_time),
      .entries         (free_entries),
      .table_base      (free_table_base),
      .cursor          (free_cursor),
      .stepped         (free_stepped),
      .place_base      (free_place_base),
      .place_index     (free_place_index),
      .previous_base   (free_previous_base),
      .previous_index  (free_previous_index),
      .current_seen    (free_current_seen),
      .next_seen       (free_next_seen),
      .current_expected(free_current_expected),
      .next_expected   (free_next_expected),
      .guard           (free_guard),
      .period          (free_period),
      .guard_period    (free_guard_period),
      .start           (free_start),
      .finish          (free_finish)
  );

  // Hold every input from the first cycle on, so that each stage reads the same case
  // The proof goes in stages, one a cycle, and each stage is proved from the ones before it.
  always_ff @(posedge clk) begin
    held_q <= 1'b1;
    if (stage_q < 3'd5) begin
      stage_q <= stage_q + 1'b1;
    end
  end

  assign inputs = {
    free_count,
    free_cycle_time,
    free_entries,
    free_table_base,
    free_cursor,
    free_stepped,
    free_place_base,
    free_place_index,
    free_previous_base,
    free_previous_index,
    free_current_seen,
    free_next_seen,
    free_current_expected,
    free_next_expected,
    free_guard,
    free_period,
    free_guard_period,
    free_start,
    free_finish,
    free_cycle_shift,
    free_index,
    free_far
  };

  always_ff @(posedge clk) begin
    inputs_q <= inputs;
  end

  always_comb begin
    if (held_q) begin
      assume (inputs == inputs_q);
    end
  end

  // Keep the table as the calendar accepts it at commit, and the guard band and period to
  // their register widths
  always_comb begin
    assume (free_count != '0);
    assume (32'(free_count) <= WINDOW_ENTRIES);
    for (int unsigned index = 0; index < WINDOW_ENTRIES; index++) begin
      if (index < 32'(free_count)) begin
        assume (free_entries[index].start < free_entries[index].stop);
        assume (free_entries[index].stop <= free_cycle_time);
        if (index > 0) begin
          assume (free_entries[index-1].stop <= free_entries[index].start);
        end
      end
    end
    assume (free_guard < (NS << 16));
    assume (free_period < (NS << INCR_NS_W));
  end

  // Put the window the calendar was at on zero
  // The facts and the claims read times only by their differences, so this loses no case.
  always_comb begin
    assume (free_place_base == '0);
  end

  // Place the windows and the booking on a line that does not wrap
  assign cycle = span(free_cycle_time);
  assign guard_period = linear_t'(bt_to_fine(free_guard)) + linear_t'(bt_to_fine(free_period));
  assign place_base = near(free_place_base);
  assign table_base = near(free_table_base);
  assign start = near(free_start);
  assign length = free_finish - bt_to_fine(free_start);
  assign finish = start + linear_t'(length);

  always_comb begin
    previous_base = place_base;
    if (free_place_index == '0) begin
      previous_base = place_base - cycle;
    end
    next_base  = place_base;
    next_index = free_place_index + 1'b1;
    if ((32'(free_place_index) + 1) >= 32'(free_count)) begin
      next_base  = place_base + cycle;
      next_index = '0;
    end
  end

  // Pick any window of the table, in its cycle or up to the range of LT (2^48 ns) away
  // Windows two or more cycles away stand for every base that far out, which includes the
  // real ones, so no multiply by a cycle count is needed.
  assign far = $signed(free_far);

  always_comb begin
    assume (free_cycle_shift <= LATER);
    assume (32'(free_index) < 32'(free_count));
    assume (far >= -(linear_t'(1) << (FINE_W + 20)));
    assume (far < (linear_t'(1) << (FINE_W + 20)));
    if (free_cycle_shift == EARLIER) begin
      assume (far <= -(cycle + cycle));
    end
    if (free_cycle_shift == LATER) begin
      assume (far >= cycle + cycle);
    end
    case (free_cycle_shift)
      EARLIER: window_base = place_base + far;
      BEFORE:  window_base = place_base - cycle;
      SAME:    window_base = place_base;
      AFTER:   window_base = place_base + cycle;
      default: window_base = place_base + far;
    endcase
  end

  assign window_start = window_base + span(free_entries[free_index].start);
  assign window_stop = window_base + span(free_entries[free_index].stop);

  // Count a window before the table base only once a window has been passed
  assign window_exists = free_stepped || (window_base >= table_base);

  // Place the windows tested and passed on the same line
  assign current_limit = place_base + span(free_entries[free_place_index].start) - guard_period;
  assign current_stop = place_base + span(free_entries[free_place_index].stop);
  assign next_limit = next_base + span(free_entries[next_index].start) - guard_period;
  assign next_stop = next_base + span(free_entries[next_index].stop);
  assign previous_stop = previous_base + span(free_entries[free_previous_index].stop);

  // Stage 0: windows tested and passed, and the booking, lie inside half the booking range
  assign in_range = within_half(start) && within_half(finish) &&
      within_half(current_limit) && within_half(current_stop) && within_half(next_limit) &&
      within_half(next_stop) && (!free_stepped || within_half(previous_stop));

  // Stage 1: the windows the calendar tested are those times on the line
  assign exact = (near(free_current_seen.limit) == current_limit) &&
      (near(free_current_seen.stop) == current_stop) &&
      (near(free_next_seen.limit) == next_limit) && (near(free_next_seen.stop) == next_stop) &&
      (!free_stepped || (near(free_previous_base) == previous_base));

  // Stage 2: the booking keeps clear of the windows tested and passed on the line
  assign facts_linear = ((finish <= current_limit) ||
      ((start >= current_stop) && (finish <= next_limit))) &&
      (!free_stepped || (start >= previous_stop));

  // Stage 3: every window of the table ends no later than any later one starts
  always_comb begin
    sorted = 1'b1;
    for (int unsigned first = 0; first < WINDOW_ENTRIES; first++) begin
      for (int unsigned second = first + 1; second < WINDOW_ENTRIES; second++) begin
        if (second < 32'(free_count)) begin
          sorted = sorted && (free_entries[first].stop <= free_entries[second].start);
        end
      end
    end
  end

  // Stage 4: a window after the one the calendar was at starts no earlier than the next one,
  // and a window before it ends no later than the one passed last
  always_comb begin
    window_later = (free_cycle_shift > SAME) ||
        ((free_cycle_shift == SAME) && (free_index > free_place_index));
    window_earlier = (free_cycle_shift < SAME) ||
        ((free_cycle_shift == SAME) && (free_index < free_place_index));
  end

  assign ordered = (current_limit <= next_limit) &&
      (!window_later || (window_start - guard_period >= next_limit)) &&
      (!window_earlier || !window_exists || (free_stepped && (window_stop <= previous_stop)));

  // Stage 5: booking ends by the window's start less the guard band and one period, or starts
  // after it
  assign clear = (finish <= window_start - guard_period) || (start >= window_stop);

  always_comb begin
    assert (in_range);
    if (stage_q >= 3'd1) begin
      assert (exact);
    end
    if (stage_q >= 3'd2) begin
      assert (facts_linear);
    end
    if (stage_q >= 3'd3) begin
      assert (sorted);
    end
    if (stage_q >= 3'd4) begin
      assert (ordered);
    end
    if ((stage_q >= 3'd5) && window_exists) begin
      assert (clear);
    end
  end

  // Reach the last stage with a window on either side of a booking past the current window
  always_comb begin
    if (stage_q >= 3'd5) begin
      cover (window_exists && window_earlier && free_stepped && (start >= current_stop));
      cover (window_exists && window_later && (free_cycle_shift == LATER));
      cover (window_exists && window_later && !free_stepped && (finish > current_limit));
    end
  end

endmodule
