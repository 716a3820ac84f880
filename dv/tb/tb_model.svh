// Transaction-level model of the frame path

// Frames of one flow not yet out
class tb_flow_queue;
  tb_frame frames[$];
  int      next = 0;
  int      count = 0;
endclass

// One window table as the calendar holds it after a commit
class tb_window_table;
  tb_time_t base;
  longint   cycle_ns;
  int       count;
  longint   start_ns[$];
  longint   stop_ns[$];

  // Cycle from which the calendar has the commit
  longint   commit_cycle;

  function void add(longint start_ns, longint stop_ns);
    this.start_ns.push_back(start_ns);
    this.stop_ns.push_back(stop_ns);
    count = this.start_ns.size();
  endfunction

  // Whether the entries keep the order, cycle time and spacing rules
  function string fault();
    if (count != 0 && cycle_ns == 0) return "zero cycle time";
    if (cycle_ns >= (longint'(1) << 25)) return "cycle time of 2^25 ns or more";
    for (int i = 0; i < count; i++) begin
      if (start_ns[i] >= stop_ns[i]) return $sformatf("entry %0d empty or reversed", i);
      if (stop_ns[i] > cycle_ns) return $sformatf("entry %0d past the cycle time", i);
      if (i > 0 && start_ns[i] < stop_ns[i-1])
        return $sformatf("entry %0d overlaps or precedes entry %0d", i, i - 1);
    end
    return "";
  endfunction

  // First window of this table that ends after t and starts before limit
  function bit first_after(tb_time_t t, tb_time_t limit, output tb_time_t a, output tb_time_t b);
    tb_time_t cycle = tb_time_t'(cycle_ns) << TB_TIME_FRAC;
    longint first_repeat = 0;
    a = 0;
    b = 0;
    if (count == 0 || cycle_ns == 0) return 0;
    if (t > base + cycle) first_repeat = longint'((t - base) / cycle) - 1;
    for (longint k = first_repeat; k <= first_repeat + 2; k++)
      for (int i = 0; i < count; i++) begin
        tb_time_t at = base + tb_time_t'(k) * cycle;
        a = at + (tb_time_t'(start_ns[i]) << TB_TIME_FRAC);
        b = at + (tb_time_t'(stop_ns[i]) << TB_TIME_FRAC);
        if (a >= limit) return 0;
        if (b > t) return 1;
      end
    return 0;
  endfunction
endclass

// Byte time words of every port
typedef bit [39:0] tb_byte_words_t[NUM_PORTS];

// Outcome of a window commit
typedef enum int {
  COMMIT_TAKEN,
  COMMIT_REFUSED,
  COMMIT_EITHER
} tb_commit_e;

class tb_model;
  tb_cfg        cfg;
  tb_scoreboard scoreboard;
  tb_time     time_model;
  tb_frame    frames[$];
  tb_frame    by_tag[int unsigned];
  int         epoch = 0;
  int unsigned next_tag = 1;

  // Frames of each flow not yet out, in arrival order, by ingress x flows + flow
  tb_flow_queue flows[int];

  // Conditions that a test declares, because the model does not track them
  bit         cells_low = 0;
  bit         allow_resource_drops = 0;

  // Egress ports whose queues may fill (a stalled MAC), protected frames included
  bit         queue_full_ok[NUM_PORTS];

  // Cycles from a last beat to the tail outcome that frees its admission slot, at most
  int         admit_slack = 2 * NUM_PORTS + 24;
  int         admit_limit = 8;

  // A bad tail this many cycles before the launch drops the frame, one at or after it stomps
  int         bad_tail_margin = 4;

  // Accepted window tables of each port in commit order, and refused commits
  tb_window_table schedule[NUM_PORTS][$];
  int         commits_refused[NUM_PORTS];

  // Cycles in which every commit reached a calendar, taken or not
  longint     commit_cycles[NUM_PORTS][$];

  // Cycles that protected requests and a step in progress can add to a held request's decision
  int         retry_slack = 8;

  function new(tb_cfg cfg, tb_time time_model);
    this.cfg = cfg;
    this.time_model = time_model;
  endfunction

  // Give a frame its identity and queue it in the model
  function void register(tb_frame frame);
    frame.set_tag({8'hA5, 24'(next_tag)});
    next_tag++;
    frame.epoch = epoch;
    frame.send_index = frames.size();
    frames.push_back(frame);
    if (frame.tag_offset >= 0) by_tag[frame.tag] = frame;
  endfunction

  // Cut-through departure of a frame
  function tb_time_t departure(tb_frame frame);
    return tb_time::floor_bt(frame.arrival_lt) + tb_time::from_latency(cfg.ct_latency);
  endfunction

  function longint departure_cycle(tb_frame frame);
    return time_model.first_cycle_at(departure(frame), frame.first_cycle);
  endfunction

  // Classify from the header, as the classifier must
  function void classify(tb_frame frame);
    tb_parse header = new(frame.data);
    tb_flow_cfg entry;
    int index;

    frame.key_complete = header.complete;
    frame.tag_count = header.tag_count;
    frame.vid = header.vid;
    frame.ethertype = header.ethertype;
    frame.corr_offset = header.header_length + 8;
    frame.ptp_event = header.complete && header.ethertype == 16'h88F7 &&
                      frame.length() > header.header_length &&
                      frame.data[header.header_length][3:0] <= 3;
    index = header.complete ? cfg.lookup(frame.ingress, frame.da(), header.vid, header.ethertype) :
        -1;
    frame.hit = index >= 0;
    frame.flow = index;
    if (!frame.hit) return;
    entry = cfg.flow[index];
    frame.egress = entry.egress;
    frame.traffic_class = entry.traffic_class;
    frame.mode = entry.mode;
    frame.max_len = entry.max_len;
    frame.protect = cfg.class_protect[entry.traffic_class];
  endfunction

  // Possible outcomes from the frame alone
  function void predict(tb_frame frame);
    int length = frame.length();
    frame.ct_offer = 0;
    frame.ct_expect = CT_NEVER;
    frame.sf_drop = DROP_NONE;
    if (!frame.key_complete) begin
      frame.may = drop_bit(DROP_RUNT);
      return;
    end
    if (!frame.hit) begin
      frame.may = drop_bit(DROP_LOOKUP_MISS);
      return;
    end
    if (frame.mode == FWD_DROP || frame.mode == FWD_RESERVED) begin
      frame.may = drop_bit(DROP_FLOW);
      return;
    end
    if (!cfg.port[frame.egress].enable) begin
      frame.may = drop_bit(DROP_DISABLED);
      return;
    end
    if (cells_low && !frame.protect) begin
      frame.may = drop_bit(DROP_RESERVE);
      return;
    end

    // Store-and-forward outcome
    if (frame.fcs_error) frame.sf_drop = DROP_FCS;
    else if (length < MIN_FRAME_BYTES) frame.sf_drop = DROP_RUNT;
    else if (length > frame.max_len || length > MAX_FRAME_BYTES) frame.sf_drop = DROP_OVERSIZE;
    frame.may = (frame.sf_drop == DROP_NONE) ? (tb_outcomes_t'(1) << MAY_SF) :
        drop_bit(frame.sf_drop);
    if (allow_resource_drops)
      frame.may |= drop_bit(DROP_NO_CELL) | drop_bit(DROP_OVERFLOW) | drop_bit(DROP_QUEUE_FULL);
    if (queue_full_ok[frame.egress]) frame.may |= drop_bit(DROP_QUEUE_FULL);

    // A stalled MAC can push a best-effort launch past its guard limit
    if (queue_full_ok[frame.egress] && !frame.protect && has_windows(frame.egress, frame.first_cycle))
      frame.may |= drop_bit(DROP_LATE);

    // Cut-through outcome, refined at the tail
    frame.ct_offer = frame.mode == FWD_CUT_THROUGH && cfg.class_cut_through[frame.traffic_class] &&
                     cfg.rate_ok(frame.flow);
    if (!frame.ct_offer) return;
    frame.ct_expect = CT_EITHER;
    if (frame.fcs_error) frame.may |= (tb_outcomes_t'(1) << MAY_CT_STOMP) | drop_bit(DROP_CT_BAD_TAIL);
    else if (length > frame.max_len) frame.may |= tb_outcomes_t'(1) << MAY_CT_STOMP;
    else frame.may |= tb_outcomes_t'(1) << MAY_CT;

    // A test that lets taps fault also lets a cut-through frame drop before its launch
    if (scoreboard != null && scoreboard.allow_tap_faults) frame.may |= drop_bit(DROP_TAP_FAULT);
  endfunction

  // Frames of an ingress that can still hold an admission slot when a frame starts, and its
  // stored frames whose bookings can still delay a later cut-through frame
  tb_frame    recent[NUM_PORTS][$];
  tb_frame    stored[NUM_PORTS][$];

  function int in_flight(tb_frame frame);
    int count = 0;
    tb_frame kept[$];
    foreach (recent[frame.ingress][i]) begin
      tb_frame other = recent[frame.ingress][i];
      if (other.epoch != epoch || other.aborted) continue;
      if (other.done && other.last_cycle + (other.key_complete ? admit_slack : 2) < frame.first_cycle)
        continue;
      kept.push_back(other);
      if (other.may != drop_bit(DROP_ADMIT)) count++;
    end
    recent[frame.ingress] = kept;
    return count;
  endfunction

  // Classify at the first beat, and allow an admission drop when eight frames may be in flight
  function void rx_first(tb_frame frame);
    frame.epoch = epoch;
    classify(frame);
    predict(frame);
    refuse_behind(frame);
    if (in_flight(frame) >= admit_limit) frame.may |= drop_bit(DROP_ADMIT);
    if (frame.hit && scoreboard != null) scoreboard.waiting[frame.ingress].push_back(frame);
    recent[frame.ingress].push_back(frame);
    if (frame.flow >= 0) begin
      int key = frame.ingress * NUM_FLOWS + frame.flow;
      if (!flows.exists(key)) flows[key] = new();
      frame.flow_position = flows[key].count;
      flows[key].count++;
      flows[key].frames.push_back(frame);
    end
  endfunction

  // Cut-through outcomes of a frame, and the time it adds to a PTP event frame's start
  localparam tb_outcomes_t CT_OUTCOMES = (tb_outcomes_t'(1) << MAY_CT) |
                                         (tb_outcomes_t'(1) << MAY_CT_STOMP) |
                                         (tb_outcomes_t'(1) << (MAY_DROP + int'(DROP_CT_BAD_TAIL))) |
                                         (tb_outcomes_t'(1) << (MAY_DROP + int'(DROP_TAP_FAULT)));

  function tb_time_t ptp_extra(tb_frame frame);
    if (!frame.ptp_event) return 0;
    return time_model.period_bt() + tb_time::from_latency(cfg.ptp_margin);
  endfunction

  // Earliest end of the store-and-forward booking of a frame that is certainly booked. A
  // best-effort booking that meets a window at its earliest start cannot start before the window
  // ends.
  function tb_time_t stored_end_low(tb_frame frame, longint as_of);
    tb_time_t start = tb_time::floor_bt(frame.tail_lt) + tb_time::from_latency(cfg.sf_latency);
    tb_time_t length = cfg.duration(frame.egress, frame.length());
    tb_time_t a;
    tb_time_t b;
    if (time_tracked)
      length = tb_time_t'(frame.length() + cfg.port[frame.egress].overhead) *
               tb_time_t'(scaled_min(frame.egress, frame.first_cycle, as_of));
    if (!frame.protect && has_windows(frame.egress, frame.last_cycle) &&
        !window_pass(frame.egress, start, start + length, frame.last_cycle, a, b) && b > start)
      start = b;
    return start + length;
  endfunction

  // Take the cut-through outcomes from a frame that can never be granted
  function void refuse(tb_frame frame, string reason);
    frame.may &= ~CT_OUTCOMES;
    if (frame.sf_drop == DROP_NONE) frame.may |= tb_outcomes_t'(1) << MAY_SF;
    frame.ct_expect = CT_NEVER;
    frame.ct_reason = reason;
  endfunction

  // Header requests that can never be granted. A departure before the known next-free time of
  // the egress is refused, and so is one while an earlier frame of the same ingress to the same
  // egress waits for its store-and-forward booking, which ends after the departure in any case.
  function void refuse_behind(tb_frame frame);
    tb_time_t departure_time;
    if (!frame.ct_offer || frame.ct_expect == CT_NEVER) return;
    departure_time = departure(frame);
    if (scoreboard != null &&
        departure_time < scoreboard.next_free_low[frame.egress] + ptp_extra(frame)) begin
      refuse(frame, "departure before the next-free time");
      return;
    end
    foreach (stored[frame.ingress][i]) begin
      tb_frame earlier = stored[frame.ingress][i];
      if (earlier.epoch != epoch || earlier.aborted || earlier.egress != frame.egress) continue;
      if (departure_time < stored_end_low(earlier, frame.first_cycle + 1000) + ptp_extra(frame)) begin
        refuse(frame, $sformatf("%s waits for its booking", earlier.describe()));
        return;
      end
    end
  endfunction

  // Keep the frames of an ingress that are certainly stored at their header and booked, until
  // their bookings end before the departure of a later frame
  function void note_stored(tb_frame frame);
    tb_frame kept[$];
    tb_time_t departure_time = departure(frame);
    foreach (stored[frame.ingress][i]) begin
      tb_frame earlier = stored[frame.ingress][i];
      if (earlier.epoch == epoch && !earlier.aborted &&
          stored_end_low(earlier, frame.first_cycle + 1000) + time_model.period_bt() +
              tb_time::from_latency(cfg.ptp_margin) > departure_time)
        kept.push_back(earlier);
    end
    stored[frame.ingress] = kept;
    if (frame.hit && (!frame.ct_offer || frame.ct_expect == CT_NEVER) &&
        frame.may == (tb_outcomes_t'(1) << MAY_SF))
      stored[frame.ingress].push_back(frame);
  endfunction

  // Refine the outcome at the last beat. A best-effort frame that fits no gap is dropped, and a
  // cut-through frame with a bad tail is dropped before its launch or stomped after it.
  function void rx_tail(tb_frame frame);
    longint launch;
    if (frame.hit && !frame.protect && frame.sf_drop == DROP_NONE && frame.may[MAY_SF] &&
        has_windows(frame.egress, frame.last_cycle)) begin
      int verdict = fits_some_gap(frame.egress, cfg.duration(frame.egress, frame.length()),
                                  frame.last_cycle, frame.tail_lt);
      if (verdict != 1) frame.may |= drop_bit(DROP_NO_GAP);
      if (verdict == 0) frame.may &= ~(tb_outcomes_t'(1) << MAY_SF);
    end
    note_stored(frame);
    if (!frame.ct_offer || !frame.fcs_error) return;
    launch = departure_cycle(frame);
    if (frame.last_cycle <= launch - bad_tail_margin)
      frame.may &= ~(tb_outcomes_t'(1) << MAY_CT_STOMP);
    else if (frame.last_cycle >= launch)
      frame.may &= ~drop_bit(DROP_CT_BAD_TAIL);
    if ((frame.may & drop_bit(DROP_CT_BAD_TAIL)) != 0 && scoreboard != null)
      scoreboard.idle_candidates[frame.egress].push_back(frame);
  endfunction

  function void rx_aborted(tb_frame frame);
    frame.may = drop_bit(DROP_RESET);
  endfunction

  // Windows of a port in force for a decision in cycle as_of
  function bit has_windows(int port, longint as_of);
    tb_window_table last = null;
    foreach (schedule[port][j]) if (schedule[port][j].commit_cycle <= as_of) last = schedule[port][j];
    return last != null && (last.count != 0 || schedule[port].size() > 1);
  endfunction

  // First window of the merged sequence that ends after t. Each table keeps only the windows that
  // start before the base of every later table.
  function bit first_window(int port, tb_time_t t, longint as_of, output tb_time_t a,
                           output tb_time_t b);
    tb_window_table pieces[$];
    a = 0;
    b = 0;
    foreach (schedule[port][j]) if (schedule[port][j].commit_cycle <= as_of) pieces.push_back(schedule[port][j]);
    foreach (pieces[j]) begin
      tb_time_t limit = '1;
      for (int m = j + 1; m < pieces.size(); m++) if (pieces[m].base < limit) limit = pieces[m].base;
      if (pieces[j].first_after(t, limit, a, b)) return 1;
    end
    return 0;
  endfunction

  // Longest cycle time of the last two tables, as a pending switch uses
  function tb_time_t schedule_cycle(int port, longint as_of);
    tb_time_t longest = 0;
    int seen = 0;
    for (int j = schedule[port].size() - 1; j >= 0 && seen < 2; j--)
      if (schedule[port][j].commit_cycle <= as_of) begin
        if ((tb_time_t'(schedule[port][j].cycle_ns) << TB_TIME_FRAC) > longest)
          longest = tb_time_t'(schedule[port][j].cycle_ns) << TB_TIME_FRAC;
        seen++;
      end
    return longest;
  endfunction

  // Guard band plus one period
  function tb_time_t guard();
    return tb_time::from_latency(cfg.guard_band) + time_model.period_bt();
  endfunction

  // Best-effort window test of a booking [start, finish)
  function bit window_pass(int port, tb_time_t start, tb_time_t finish, longint as_of,
                           output tb_time_t a, output tb_time_t b);
    if (!first_window(port, start, as_of, a, b)) return 1;
    return finish + guard() <= a;
  endfunction

  // Whether a frame on the wire over [from, to) stays out of every guarded window
  function bit outside_windows(int port, tb_time_t from, tb_time_t to, longint as_of,
                               output tb_time_t a, output tb_time_t b);
    if (!first_window(port, from, as_of, a, b)) return 1;
    return to + tb_time::from_latency(cfg.guard_band) <= a;
  endfunction

  // First cycle in which LT plus three increments reaches the end b of a holding window
  function longint retry_cycle(tb_time_t b, longint from);
    longint c = from;
    while (time_model.lt(c) + 3 * time_model.period() < b) c++;
    return c;
  endfunction

  // Whether a best-effort booking of a duration fits a gap in one schedule cycle. The result is 1
  // when it fits, 0 when it never does and -1 when the retry timing decides.
  function int fits_some_gap(int port, tb_time_t duration, longint as_of, tb_time_t from);
    tb_time_t cycle = schedule_cycle(port, as_of);
    tb_time_t t = from;
    tb_time_t a;
    tb_time_t b;
    tb_time_t min_latency = tb_time::from_latency(cfg.min_latency);
    tb_time_t early = min_latency;
    tb_time_t late = min_latency + tb_time_t'(retry_slack + 3) * time_model.period();
    int verdict = 0;
    if (!first_window(port, t, as_of, a, b)) return 1;

    // The gap ahead of the first window helps only if the frame gets there first
    if (from + tb_time::from_latency(cfg.sf_latency) + duration + guard() <= a) verdict = -1;
    while (t <= from + 2 * cycle + TB_NS) begin
      tb_time_t next_a;
      tb_time_t next_b;
      if (!first_window(port, b, as_of, next_a, next_b)) return 1;
      if (b + late + duration + guard() <= next_a) return 1;
      if (b + early + duration + guard() <= next_a) verdict = -1;
      t = b;
      a = next_a;
      b = next_b;
    end
    return verdict;
  endfunction

  // Bounds of a port's next-free time in a cycle, from the store-and-forward frames whose tails
  // have been seen. The low bound takes only frames certainly booked, each at its earliest start.
  function void booked_until(int port, longint cycle, int slack, output tb_time_t low,
                             output tb_time_t high);
    tb_time_t sf_latency = tb_time::from_latency(cfg.sf_latency);
    tb_time_t min_latency = tb_time::from_latency(cfg.min_latency);
    low = 0;
    high = 0;
    foreach (frames[i]) begin
      tb_frame frame = frames[i];
      tb_time_t earliest;
      tb_time_t now_high;
      if (frame.epoch != epoch || !frame.done || !frame.hit || frame.egress != port ||
          frame.last_cycle > cycle || !frame.may[MAY_SF])
        continue;
      earliest = tb_time::floor_bt(frame.tail_lt) + sf_latency;
      now_high = time_model.lt(frame.last_cycle + slack) + min_latency;
      if (frame.last_cycle + slack <= cycle) begin
        if (earliest > low) low = earliest;
        low += cfg.duration(port, frame.length());
      end
      if (earliest > high) high = earliest;
      if (now_high > high) high = now_high;
      high += cfg.duration(port, frame.length()) + time_model.period_bt() +
              tb_time::from_latency(cfg.ptp_margin);
    end
    if (time_model.lt(cycle) > low) low = time_model.lt(cycle);
    if (time_model.lt(cycle) > high) high = time_model.lt(cycle);
  endfunction

  // Decide a commit by the refusal rules and switch to the merged sequence
  function tb_commit_e commit(int port, tb_window_table admin, tb_time_t next_free_low,
                              tb_time_t next_free_high);
    tb_commit_e outcome = COMMIT_TAKEN;
    commit_cycles[port].push_back(admin.commit_cycle);
    if (admin.fault() != "") outcome = COMMIT_REFUSED;
    else if (admin.count != 0) begin
      tb_time_t first = admin.base + (tb_time_t'(admin.start_ns[0]) << TB_TIME_FRAC);
      if (first < next_free_low + guard()) outcome = COMMIT_REFUSED;
      else if (first < next_free_high + guard()) outcome = COMMIT_EITHER;
    end
    if (outcome == COMMIT_REFUSED) commits_refused[port]++;
    if (outcome == COMMIT_TAKEN) schedule[port].push_back(admin);
    return outcome;
  endfunction

  // Reset: every frame not yet out is lost
  function void reset();
    foreach (frames[i])
      if (frames[i].epoch == epoch && !frames[i].captured) begin
        frames[i].may = drop_bit(DROP_RESET);
        frames[i].ct_expect = CT_EITHER;
      end
    flows.delete();
    foreach (schedule[p]) begin
      schedule[p].delete();
      commit_cycles[p].delete();
      recent[p].delete();
      stored[p].delete();
      overhead_value[p].delete();
      overhead_from[p].delete();
      commits_refused[p] = 0;
    end
    epoch++;
  endfunction

  // Expected correctionField after the residence time is added, at 2^-40 ns
  function tb_time_t residence(tb_frame frame, tb_time_t launch_lt);
    // Work modulo 2^32 ns, as the SFD timestamp is
    bit [127:0] modulus = tb_time_t'(1) << (TB_TIME_FRAC + TS_NS_W);
    tb_time_t sfd = (tb_time_t'(frame.sfd.ns) << TB_TIME_FRAC) |
                    (tb_time_t'(frame.sfd.frac) << (TB_TIME_FRAC - TS_FRAC_W));
    tb_time_t launch = launch_lt % modulus;
    tb_time_t value = launch + tb_time::from_latency(cfg.port[frame.egress].egress_latency) +
                      tb_time::from_latency(cfg.port[frame.ingress].ingress_latency) + modulus -
                      sfd;
    return value % modulus;
  endfunction

  // Time base registers as written, and the increment and scaled byte times that follow from them
  bit [63:0]    incr_word = 64'h2_5A5A_5A5A;
  bit [31:0]    incr_frac_staged = 32'h5A5A_5A5A;
  int signed    freq_word = 0;
  bit [39:0]    byte_word[NUM_PORTS];
  bit [31:0]    byte_low_staged[NUM_PORTS];

  // Scaled byte times of each port, each from a cycle on
  bit [39:0]    scaled_value[NUM_PORTS][$];
  longint       scaled_from[NUM_PORTS][$];

  // Byte time passes: the cycle of each result with the words it took, the start of the last
  // pass, and whether another waits for it
  longint       pass_effect[$];
  int signed    pass_freq[$];
  tb_byte_words_t pass_bytes[$];
  longint       pass_start = -1;
  bit           pass_waiting = 0;
  int           passes = 0;
  int           passes_waited = 0;
  longint       incr_changes = 0;

  // Cycles from a PREADY to the increment it sets, and from a pass start to its result
  localparam int INCR_DELAY = 11;
  localparam int PASS_CYCLES = NUM_PORTS + 6;

  // Headroom of the scaled byte time (2^29 of the frequency word, 488 ppm)
  localparam longint SCALE_HEADROOM = longint'(1) << 29;

  // Effective increment at 2^-40 ns: M x 2^8 + floor((M x F + 2^31) / 2^32), saturated
  static function bit [63:0] effective_incr(bit [63:0] m, int signed f);
    logic signed [127:0] product = $signed({64'h0, m}) * 128'(f);
    logic signed [127:0] value = $signed({64'h0, m << 8}) + ((product + (128'sd1 <<< 31)) >>> 32);
    if (value > 128'sh0FFF_FFFF_FFFF) return 64'h0FFF_FFFF_FFFF;
    return 64'(value);
  endfunction

  // Scaled byte time: B + ceil(B x (F + 2^29) / 2^40), saturated
  static function bit [39:0] scaled_byte_time(bit [39:0] b, int signed f);
    logic signed [127:0] product = $signed({88'h0, b}) * (128'(f) + 128'(SCALE_HEADROOM));
    logic signed [127:0] value = $signed({88'h0, b}) + ((product + (128'sd1 <<< 40) - 1) >>> 40);
    if (value > 128'sh00FF_FFFF_FFFF) return 40'hFF_FFFF_FFFF;
    return 40'(value);
  endfunction

  // Registers at their reset values, from the first cycle out of reset
  function void reset_time(longint active_cycle);
    incr_word = 64'h2_5A5A_5A5A;
    incr_frac_staged = 32'h5A5A_5A5A;
    freq_word = 0;
    pass_start = -1;
    pass_waiting = 0;
    foreach (byte_word[p]) begin
      byte_word[p] = 40'h51_EB85_1EB9;
      byte_low_staged[p] = byte_word[p][31:0];
      scaled_value[p].delete();
      scaled_from[p].delete();
      scaled_value[p].push_back(scaled_byte_time(byte_word[p], 0));
      scaled_from[p].push_back(active_cycle);
    end
  endfunction

  // A pass takes the registers of its first cycle and gives every port its result at the end
  function void start_pass(longint cycle);
    pass_start = cycle;
    pass_waiting = 0;
    passes++;
    pass_effect.push_back(cycle + PASS_CYCLES);
    pass_freq.push_back(freq_word);
    pass_bytes.push_back(byte_word);
    foreach (byte_word[p]) begin
      scaled_value[p].push_back(scaled_byte_time(byte_word[p], freq_word));
      scaled_from[p].push_back(cycle + PASS_CYCLES);
    end
  endfunction

  // A waiting pass starts in the first cycle after the running one
  function void settle_passes(longint cycle);
    if (pass_waiting && pass_start + PASS_CYCLES <= cycle) start_pass(pass_start + PASS_CYCLES);
  endfunction

  // Set once a test reports its time base writes, so bookings follow the model's byte times
  bit time_tracked = 0;

  // A write to a time base or byte time register with its PREADY in cycle ready
  function void time_write(bit [15:0] address, bit [31:0] data, longint ready);
    bit needs_pass = 0;
    int port = -1;
    time_tracked = 1;
    if (address >= 16'h0200 && address < 16'h0200 + 16'(NUM_PORTS) * 16'h20) begin
      port = (address - 16'h0200) / 16'h20;
      address = 16'h0200 + ((address - 16'h0200) % 16'h20);
    end
    if (pass_waiting && pass_start + PASS_CYCLES < ready) start_pass(pass_start + PASS_CYCLES);
    case (address)
      16'h0100: incr_frac_staged = data;
      16'h0104: incr_word = {28'h0, data[3:0], incr_frac_staged};
      16'h0108: begin
        freq_word = data;
        needs_pass = 1;
      end
      16'h0204: byte_low_staged[port] = data;
      16'h0208: begin
        byte_word[port] = {data[7:0], byte_low_staged[port]};
        needs_pass = 1;
      end
      default: return;
    endcase
    if (address == 16'h0104 || address == 16'h0108) begin
      time_model.set_incr(ready + INCR_DELAY, effective_incr(incr_word, freq_word), freq_word);
      incr_changes++;
    end
    if (pass_waiting && pass_start + PASS_CYCLES == ready) start_pass(ready);
    else if (needs_pass) begin
      if (pass_start >= 0 && ready <= pass_start + PASS_CYCLES - 1) begin
        if (!pass_waiting) passes_waited++;
        pass_waiting = 1;
      end else start_pass(ready);
    end
  endfunction

  // Scaled byte time of a port in a cycle
  function bit [39:0] scaled_at(int port, longint cycle);
    int i = scaled_from[port].size() - 1;
    settle_passes(cycle);
    while (i > 0 && scaled_from[port][i] > cycle) i--;
    return scaled_value[port][i];
  endfunction

  // Shortest scaled byte time of a port over cycles [from, to]
  function bit [39:0] scaled_min(int port, longint from, longint to);
    bit [39:0] shortest = scaled_at(port, from);
    foreach (scaled_from[port][i])
      if (scaled_from[port][i] > from && scaled_from[port][i] <= to &&
          scaled_value[port][i] < shortest)
        shortest = scaled_value[port][i];
    return shortest;
  endfunction

  // Longest scaled byte time of a port over cycles [from, to]
  function bit [39:0] scaled_max(int port, longint from, longint to);
    bit [39:0] longest = scaled_at(port, from);
    foreach (scaled_from[port][i])
      if (scaled_from[port][i] > from && scaled_from[port][i] <= to &&
          scaled_value[port][i] > longest)
        longest = scaled_value[port][i];
    return longest;
  endfunction

  // PORT_CTRL.overhead values of each port rewritten under traffic, each from its PREADY
  int           overhead_value[NUM_PORTS][$];
  longint       overhead_from[NUM_PORTS][$];

  function void overhead_write(int port, int value, longint ready);
    if (overhead_from[port].size() == 0) begin
      overhead_value[port].push_back(cfg.port[port].overhead);
      overhead_from[port].push_back(0);
    end
    overhead_value[port].push_back(value);
    overhead_from[port].push_back(ready);
  endfunction

  // Shortest or longest overhead of a port over cycles [from, to]
  function int overhead_bound(int port, longint from, longint to, bit longest);
    int bound = cfg.port[port].overhead;
    foreach (overhead_from[port][i])
      if (overhead_from[port][i] <= to &&
          (i + 1 == overhead_from[port].size() || overhead_from[port][i+1] > from) &&
          (longest ? overhead_value[port][i] > bound : overhead_value[port][i] < bound))
        bound = overhead_value[port][i];
    return bound;
  endfunction

  // TIME_STATUS.UPDATE_BUSY of a cycle: an increment write in the last 11 cycles or a byte time
  // pass that starts or runs
  function bit update_busy(longint cycle);
    settle_passes(cycle);
    for (int i = 1; i < time_model.seg_cycle.size(); i++) begin
      longint ready = time_model.change_cycle(i) - INCR_DELAY;
      if (ready >= cycle - (INCR_DELAY - 1) && ready <= cycle) return 1;
    end
    foreach (pass_effect[k])
      if (cycle >= pass_effect[k] - PASS_CYCLES && cycle < pass_effect[k]) return 1;
    return 0;
  endfunction

  // Number of increment changes in cycles (from, to]
  function int changes_between(longint from, longint to);
    int count = 0;
    for (int i = 1; i < time_model.seg_cycle.size(); i++)
      if (time_model.change_cycle(i) > from && time_model.change_cycle(i) <= to) count++;
    return count;
  endfunction

  function longint signed field64(const ref byte unsigned data[$], input int offset);
    bit [63:0] value;
    for (int i = 0; i < 8; i++) value[8*(7-i)+:8] = data[offset+i];
    return longint'(value);
  endfunction
endclass
