// Local time model

// Signed difference of two model times
typedef bit signed [127:0] tb_offset_t;

class tb_time;
  virtual tb_sys_if sys;

  // First cycle out of reset, in which LT is zero
  longint      active_cycle = 0;
  bit          active = 0;
  longint      reset_cycle = 0;

  // Reset checks start with the first reset and skip cycle 0, in which a design that starts
  // from random values may not have seen an edge of rst_n yet
  bit          armed = 0;

  // Increment segments: from cycle seg_cycle[i] on, LT grows by seg_incr[i] (2^-40 ns) in every
  // cycle, and the MAC line clocks run at frequency word seg_freq[i]
  longint      seg_cycle[$];
  tb_time_t    seg_lt[$];
  bit [63:0]   seg_incr[$];
  int signed   seg_freq[$];
  bit [63:0]   nominal_incr;

  // LT checks
  int          lt_mismatches = 0;
  bit          check_lt = 1;

  // ToD less LT at 2^-40 ns, with the ToD counted as seconds x 10^9 + ns. Both start at zero.
  tb_offset_t  tod_offset = 0;

  function new(virtual tb_sys_if sys, bit [63:0] nominal_incr);
    this.sys = sys;
    this.nominal_incr = nominal_incr;
  endfunction

  // Reset was released: rst_n is first high in cycle rise_cycle
  function void start(longint rise_cycle);
    active_cycle = rise_cycle + 2;
    active = 1;
    tod_offset = 0;
    seg_cycle.delete();
    seg_lt.delete();
    seg_incr.delete();
    seg_freq.delete();
    seg_cycle.push_back(active_cycle);
    seg_lt.push_back(0);
    seg_incr.push_back(nominal_incr);
    seg_freq.push_back(0);
  endfunction

  function void stop(longint cycle);
    active = 0;
    reset_cycle = cycle;
  endfunction

  // Add the increment of frequency word freq from a given cycle on, so that LT of that cycle is
  // the LT before plus the new increment. A change may land before one already scheduled, so every
  // later segment start is recomputed.
  function void set_incr(longint from, bit [63:0] incr, int signed freq = 0);
    longint cycle = from - 1;
    int i = seg_cycle.size();
    while (i > 1 && seg_cycle[i-1] > cycle) i--;
    if (seg_cycle[i-1] == cycle) begin
      i--;
      seg_incr[i] = incr;
      seg_freq[i] = freq;
    end else begin
      seg_cycle.insert(i, cycle);
      seg_lt.insert(i, 0);
      seg_incr.insert(i, incr);
      seg_freq.insert(i, freq);
    end
    for (int k = (i > 0) ? i : 1; k < seg_cycle.size(); k++)
      seg_lt[k] = seg_lt[k-1] + tb_time_t'(seg_cycle[k] - seg_cycle[k-1]) * tb_time_t'(seg_incr[k-1]);
  endfunction

  // Segment in force in a cycle
  function int segment(longint cycle);
    int low = 0;
    int high = seg_cycle.size() - 1;
    while (low < high) begin
      int middle = (low + high + 1) / 2;
      if (seg_cycle[middle] <= cycle) low = middle;
      else high = middle - 1;
    end
    return low;
  endfunction

  // Segment in force at an LT
  function int segment_at(tb_time_t t);
    int low = 0;
    int high = seg_lt.size() - 1;
    while (low < high) begin
      int middle = (low + high + 1) / 2;
      if (seg_lt[middle] <= t) low = middle;
      else high = middle - 1;
    end
    return low;
  endfunction

  // Increment in effect in a cycle, the one that LT of the cycle adds
  function bit [63:0] incr_at(longint cycle);
    if (seg_cycle.size() == 0) return nominal_incr;
    return seg_incr[segment(cycle - 1)];
  endfunction

  // First cycle of every increment after the first
  function longint change_cycle(int i);
    return seg_cycle[i] + 1;
  endfunction

  // End of a span of a MAC line clock that starts at LT from, rounded up to 2^-40 ns. The span is
  // given at a frequency word of zero and lasts span x (1 + F x 2^-40) of LT at word F. Where the
  // word changes inside the span, the part already run is rounded down, so the end is late by at
  // most 2^-40 ns for each change.
  function tb_time_t wire_end(tb_time_t from, tb_time_t span);
    tb_time_t t = from;
    tb_time_t left = span;
    int i = segment_at(from);
    forever begin
      tb_time_t scale = (tb_time_t'(1) << TB_TIME_FRAC) + tb_time_t'(seg_freq[i]);
      tb_time_t length = (left * scale + (tb_time_t'(1) << TB_TIME_FRAC) - 1) >> TB_TIME_FRAC;
      tb_time_t run;
      if (i + 1 >= seg_cycle.size() || t + length <= seg_lt[i+1]) return t + length;
      run = ((seg_lt[i+1] - t) << TB_TIME_FRAC) / scale;
      left -= run;
      t = seg_lt[i+1];
      i++;
    end
  endfunction

  function bit in_reset(longint cycle);
    return !active || cycle < active_cycle;
  endfunction

  // In reset, and past the power-on cycles
  function bit checked_reset(longint cycle);
    return armed && cycle > 0 && in_reset(cycle);
  endfunction

  // LT of a cycle at 2^-40 ns
  function tb_time_t lt(longint cycle);
    int i;
    if (!active || cycle < active_cycle || seg_cycle.size() == 0) return 0;
    i = segment(cycle);
    return seg_lt[i] + tb_time_t'(cycle - seg_cycle[i]) * tb_time_t'(seg_incr[i]);
  endfunction

  // Increment of the current cycle
  function tb_time_t period();
    return tb_time_t'(incr_at(sys.cycle));
  endfunction

  // ToD of a cycle as linear time
  function tb_time_t tod(longint cycle);
    return tb_time_t'(tb_offset_t'(lt(cycle)) + tod_offset);
  endfunction

  // Linear ToD of seconds, ns and a 32-bit fraction
  static function tb_time_t tod_value(longint unsigned sec, int unsigned ns, int unsigned frac);
    return ((tb_time_t'(sec) * tb_time_t'(NS_PER_SECOND) + tb_time_t'(ns)) << TB_TIME_FRAC) |
           (tb_time_t'(frac) << (TB_TIME_FRAC - FRAC_W));
  endfunction

  // Split a linear ToD into seconds, ns and the 32-bit fraction
  static function void tod_fields(tb_time_t t, output longint unsigned sec, output int unsigned ns,
                                  output int unsigned frac);
    tb_time_t whole = t >> TB_TIME_FRAC;
    sec = longint'(whole / NS_PER_SECOND);
    ns = int'(whole % NS_PER_SECOND);
    frac = int'(t[TB_TIME_FRAC-1-:FRAC_W]);
  endfunction

  // A load whose TIME_COMMAND has its PREADY in cycle ready_cycle takes effect 4 cycles later
  function void load_tod(longint ready_cycle, tb_time_t value);
    tod_offset = tb_offset_t'(value) - tb_offset_t'(lt(ready_cycle + 4));
  endfunction

  // A step takes effect 5 cycles after the PREADY, and only moves ToD against LT
  function void step_tod(tb_offset_t amount);
    tod_offset += amount;
  endfunction

  // Base time in ToD to LT, as a window commit converts it, truncated to booking time
  function tb_time_t tod_to_bt(tb_time_t value);
    return floor_bt(tb_time_t'(tb_offset_t'(value) - tod_offset));
  endfunction

  // Time value in the exported format
  static function ts_t to_ts(tb_time_t t);
    ts_t value;
    value.ns = t[TB_TIME_FRAC+:TS_NS_W];
    value.frac = t[TB_TIME_FRAC-1-:TS_FRAC_W];
    return value;
  endfunction

  // Booking time resolution (2^-24 ns)
  static const tb_time_t BT_UNIT = tb_time_t'(1) << (TB_TIME_FRAC - BT_FRAC_W);

  // Truncate to booking time resolution
  static function tb_time_t floor_bt(tb_time_t t);
    return (t >> (TB_TIME_FRAC - BT_FRAC_W)) << (TB_TIME_FRAC - BT_FRAC_W);
  endfunction

  static function tb_time_t ceil_bt(tb_time_t t);
    tb_time_t f = floor_bt(t);
    return (f == t) ? t : f + (tb_time_t'(1) << (TB_TIME_FRAC - BT_FRAC_W));
  endfunction

  // Latency register (2^-16 ns) as model time
  static function tb_time_t from_latency(latency_t value);
    return tb_time_t'(value) << (TB_TIME_FRAC - LATENCY_FRAC_W);
  endfunction

  // First cycle at or after from whose LT, at booking resolution, is at or after t there
  function longint first_cycle_at(tb_time_t t, longint from);
    longint c = from;
    tb_time_t target = floor_bt(t);
    while (floor_bt(lt(c)) < target) c++;
    return c;
  endfunction

  // First cycle at or after from whose exact LT is at or after t
  function longint first_cycle_reaching(tb_time_t t, longint from);
    longint c = from;
    while (lt(c) < t) c++;
    return c;
  endfunction

  // One increment rounded up to booking resolution, as the PTP rule uses it
  function tb_time_t period_bt();
    return ceil_bt(period());
  endfunction

  static function string show(tb_time_t t);
    return $sformatf("%0d.%06d ns", t >> TB_TIME_FRAC,
                     ((t & (TB_NS - 1)) * 1000000) >> TB_TIME_FRAC);
  endfunction

  // Compare the exported LT with the model, once per cycle
  task run();
    forever begin
      @(posedge sys.clk);
      if (check_lt && active && sys.cycle >= active_cycle && sys.rst_n === 1'b1) begin
        ts_t expected = to_ts(lt(sys.cycle));
        if (sys.mac_lt !== expected) begin
          lt_mismatches++;
          if (lt_mismatches <= 5)
            tb_log::error($sformatf("time_base: mac_lt %0d.%04h in cycle %0d, expected %0d.%04h",
                                    sys.mac_lt.ns, sys.mac_lt.frac, sys.cycle - active_cycle,
                                    expected.ns, expected.frac));
        end
      end
    end
  endtask
endclass
