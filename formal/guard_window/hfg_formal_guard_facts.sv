// Guard-window facts of a best-effort booking
module hfg_formal_guard_facts
  import hfg_pkg::*;
  import hfg_booker_pkg::*;
#(
    // Facts to assert, one bit each
    parameter logic [9:0] CHECKED = '1,
    // Assume the facts instead, to join them
    parameter bit         ASSUME  = 1'b0
) (
    input logic                                check,
    input window_count_t                       count,
    input window_ns_t                          cycle_time,
    input window_entry_t [WINDOW_ENTRIES-1:0] entries,
    input bt_t                                 table_base,
    input bt_t                                 cursor,
    input logic                                stepped,
    input bt_t                                 place_base,
    input window_index_t                       place_index,
    input bt_t                                 previous_base,
    input window_index_t                       previous_index,
    input window_t                             current_seen,
    input window_t                             next_seen,
    input window_t                             current_expected,
    input window_t                             next_expected,
    input bt_t                                 guard,
    input bt_t                                 period,
    input bt_t                                 guard_period,
    input bt_t                                 start,
    input fine_t                               finish
);

  localparam int unsigned TERMS = 10;
  localparam bt_t NS = bt_t'(1) << BT_FRAC_W;

  bt_t                cycle;
  bt_t                next_base;
  window_index_t      next_index;
  bt_t                place_start;
  bt_t                place_stop;
  bt_t                previous_stop;
  bt_t                next_start;
  bt_t                next_stop;
  logic          [TERMS-1:0] holds;

  assign cycle = ns_to_bt(cycle_time);

  // Window after the one the calendar was at
  always_comb begin
    next_base  = place_base;
    next_index = place_index + 1'b1;
    if ((32'(place_index) + 1) >= 32'(count)) begin
      next_base  = place_base + cycle;
      next_index = '0;
    end
  end

  assign place_start = place_base + ns_to_bt(entries[place_index].start);
  assign place_stop = place_base + ns_to_bt(entries[place_index].stop);
  assign previous_stop = previous_base + ns_to_bt(entries[previous_index].stop);
  assign next_start = next_base + ns_to_bt(entries[next_index].start);
  assign next_stop = next_base + ns_to_bt(entries[next_index].stop);

  always_comb begin
    holds = '1;

    // Windows the calendar tested are those the tracker offered when the step started
    holds[0] = current_seen.valid && next_seen.valid && (current_seen == current_expected) &&
        (next_seen == next_expected);

    // Windows offered are the window the tracker was at and the next one of the table
    holds[7] = (32'(place_index) < 32'(count)) && (current_expected.stop == place_stop) &&
        (current_expected.limit == place_start - guard_period) &&
        (next_expected.stop == next_stop) && (next_expected.limit == next_start - guard_period);
    holds[1] = guard_period == guard + period;

    // Window passed last is the one before in the table, unless none was passed
    holds[2] = !stepped || ((32'(previous_index) < 32'(count)) &&
        ((32'(previous_index) + 1) < 32'(count) ?
        ((previous_base == place_base) && (previous_index + 1'b1 == place_index)) :
        ((place_base == previous_base + cycle) && (place_index == '0))));

    // Booking ends by the current window's limit, or follows it and ends by the next one's
    holds[3] = !fine_before(BT_W, bt_to_fine(current_seen.limit), finish) ||
        (!bt_before(start, current_seen.stop) &&
         !fine_before(BT_W, bt_to_fine(next_seen.limit), finish));

    // Booking starts at or after the end of the window passed last
    holds[4] = !stepped || !bt_before(start, previous_stop);

    // Window the calendar was at lies in the cycle that now lies in or one on either side
    holds[5] = (place_base == cursor - cycle) || (place_base == cursor) ||
        (place_base == cursor + cycle);

    // Booking starts near the cycle that now lies in
    holds[6] = (start - cursor + (NS << 25)) < ((NS << 25) + (NS << 26));

    // Window the calendar was at is the first of the table, unless one was passed
    holds[8] = stepped || ((place_base == table_base) && (place_index == '0));

    // Booking lasts less than 2^16 ns
    holds[9] = (finish - bt_to_fine(start)) < bt_to_fine(NS << 16);
  end

  if (ASSUME) begin : g_assume
    always_comb begin
      if (check) begin
        for (int unsigned term = 0; term < TERMS; term++) begin
          if (CHECKED[term]) begin
            assume (holds[term]);
          end
        end
      end
    end
  end else begin : g_assert
    always_comb begin
      if (check) begin
        for (int unsigned term = 0; term < TERMS; term++) begin
          if (CHECKED[term]) begin
            assert (holds[term]);
          end
        end
      end
    end
  end

endmodule
