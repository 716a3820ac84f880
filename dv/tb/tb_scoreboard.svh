// Scoreboard: every captured frame against the model

class tb_scoreboard;
  tb_model   model;
  tb_cfg     cfg;
  tb_time    time_model;

  // Calendar per egress, as an interval of next-free times
  tb_time_t  next_free_low[NUM_PORTS];
  tb_time_t  next_free_high[NUM_PORTS];
  tb_frame   idle_candidates[NUM_PORTS][$];

  // Time and cycles from a last beat to its booking decision, at most
  tb_time_t  decision_window = tb_time_t'(96) << TB_TIME_FRAC;
  int        booking_slack = 41;

  // Refuse cut-through only where the model allows it
  bit        strict_cut_through = 1;
  bit        allow_tap_faults = 0;

  // Every cut-through beat on its due cycle, for an ingress at line rate and a ready MAC
  bit        strict_pacing = 1;

  // Results
  int        captured = 0;
  int        cut_through[NUM_PORTS];
  int        store_forward[NUM_PORTS];
  int        stomps[NUM_PORTS];
  int        tx_frames[NUM_PORTS];
  longint    tx_bytes[NUM_PORTS];
  int        tx_frames_epoch[NUM_PORTS];
  int        stomps_epoch[NUM_PORTS];
  longint    tx_bytes_epoch[NUM_PORTS];
  int        latency_min = 1 << 30;
  int        latency_max = -1;
  int        latency_count = 0;
  longint    correction_error_max = 0;
  int        corrections = 0;
  int        late_launches = 0;
  int        record_file = 0;

  // Frames of each ingress with a hit that have not left, in arrival order
  tb_frame   waiting[NUM_PORTS][$];

  // Frames that left each port, with the cycle in which the MAC took their last beat
  tb_frame   departed[NUM_PORTS][$];
  longint    departed_cycle[NUM_PORTS][$];

  // Protected departures on the exact cycle, best-effort frames held by a window, and frames
  // checked against the windows
  int        exact_departures = 0;

  // Last best-effort decision of each calendar, and the cycles to the next one at most
  tb_time_t  be_decided_low[NUM_PORTS];
  tb_time_t  be_decided_high[NUM_PORTS];
  int        be_step_slack = 12;

  // Ports where a test allows late launches, and the range of each LATE_LAUNCH counter
  bit        late_ok[NUM_PORTS];
  int        late_allowed[NUM_PORTS];
  int        late_low[NUM_PORTS];
  int        late_high[NUM_PORTS];
  int        held_frames = 0;
  int        window_checked = 0;

  // Loopback of the MAC models: frames come back unchanged
  bit        loopback = 0;
  int        loop_latency_min = 1 << 30;
  int        loop_latency_max = -1;

  function new(tb_model model, tb_time time_model);
    this.model = model;
    this.cfg = model.cfg;
    this.time_model = time_model;
    reset();
  endfunction

  function void reset();
    foreach (next_free_low[p]) begin
      next_free_low[p] = 0;
      next_free_high[p] = 0;
      idle_candidates[p].delete();
      tx_frames_epoch[p] = 0;
      stomps_epoch[p] = 0;
      tx_bytes_epoch[p] = 0;
      late_low[p] = 0;
      late_high[p] = 0;
      be_decided_low[p] = 0;
      be_decided_high[p] = 0;
      departed[p].delete();
      departed_cycle[p].delete();
      waiting[p].delete();
    end
  endfunction

  function void open_record(string path);
    record_file = $fopen(path, "w");
    if (record_file == 0) tb_log::error($sformatf("cannot write %s", path));
  endfunction

  // Tag position used by the frame generator
  function int tag_position(const ref byte unsigned data[$]);
    tb_parse header = new(data);
    if (!header.complete) return -1;
    return (header.ethertype == 16'h88F7) ? header.header_length + 36 : header.header_length;
  endfunction

  function tb_frame identify(tb_capture capture);
    int at = tag_position(capture.data);
    if (at >= 0 && at + 4 <= capture.data.size()) begin
      int unsigned tag;
      for (int i = 0; i < 4; i++) tag[8*(3-i)+:8] = capture.data[at+i];
      if (model.by_tag.exists(tag) && !model.by_tag[tag].captured) return model.by_tag[tag];
    end

    // Untagged frames are matched by their header bytes
    foreach (model.frames[i]) begin
      tb_frame frame = model.frames[i];
      bit same = 1;
      if (frame.captured || frame.tag_offset >= 0 || frame.epoch != model.epoch) continue;
      for (int b = 0; b < 14 && b < capture.data.size() && b < frame.length(); b++)
        if (capture.data[b] != frame.data[b]) same = 0;
      if (same) return frame;
    end
    return null;
  endfunction

  function string hex(const ref byte unsigned data[$]);
    string text = "";
    foreach (data[i]) text = {text, $sformatf("%02h", data[i])};
    return text;
  endfunction

  // Captured frame from a TX MAC
  function void tx_frame(tb_capture capture);
    tb_frame frame = identify(capture);
    int port = capture.egress;
    captured++;
    tx_frames[port]++;
    tx_bytes[port] += capture.data.size();
    tx_frames_epoch[port]++;
    tx_bytes_epoch[port] += capture.data.size();
    if (frame == null) begin
      tb_log::error($sformatf("tx%0d: unexpected frame of %0d bytes launched in cycle %0d", port,
                              capture.data.size(), capture.present_cycle));
      return;
    end
    frame.captured = 1;
    departed[port].push_back(frame);
    departed_cycle[port].push_back(time_model.sys.cycle);
    if (loopback) begin
      int latency = int'(capture.present_cycle - frame.first_cycle);
      if (latency < loop_latency_min) loop_latency_min = latency;
      if (latency > loop_latency_max) loop_latency_max = latency;
      if (capture.data != frame.data)
        tb_log::error($sformatf("tx%0d: %s came back changed", port, frame.describe()));
      return;
    end
    frame.tx_present_cycle = capture.present_cycle;
    frame.tx_accept_cycle = capture.accept_cycle;
    frame.tx_present_lt = capture.present_lt;

    if (frame.epoch != model.epoch) begin
      tb_log::error($sformatf("tx%0d: %s from before the last reset", port, frame.describe()));
      return;
    end
    if (!frame.done) begin
      // Only a cut-through frame leaves before its tail
      if (!frame.started)
        tb_log::error($sformatf("tx%0d: %s left before it arrived", port, frame.describe()));
    end
    if ((frame.may & ((tb_outcomes_t'(1) << MAY_DROP) - 1)) == 0) begin
      tb_log::error($sformatf("tx%0d: %s should have been dropped (outcomes %08h)", port,
                              frame.describe(), frame.may));
      return;
    end
    if (frame.egress != port) begin
      tb_log::error($sformatf("tx%0d: %s sent to the wrong port, expected %0d", port,
                              frame.describe(), frame.egress));
      return;
    end

    check_flow_order(frame);
    check_booking(frame, capture);
    check_port_order(frame);
    check_content(frame, capture);
    write_record(frame, capture);
  endfunction

  // Frames of one flow in their order: earlier frames still waiting were dropped or overtaken
  function void check_flow_order(tb_frame frame);
    int key = frame.ingress * NUM_FLOWS + frame.flow;
    tb_flow_queue queue;
    if (frame.flow < 0 || !model.flows.exists(key)) return;
    queue = model.flows[key];
    if (queue.frames.size() == 0 || frame.flow_position < queue.next) begin
      tb_log::error($sformatf("tx%0d: %s left after a later frame of its flow", frame.egress,
                              frame.describe()));
      return;
    end
    while (queue.frames.size() != 0) begin
      tb_frame earlier = queue.frames.pop_front();
      queue.next++;
      if (earlier == frame) break;
      if (earlier.captured || earlier.epoch != frame.epoch) continue;
      if ((earlier.may >> MAY_DROP) == 0)
        tb_log::error($sformatf("tx%0d: %s overtook %s of the same flow", frame.egress,
                                frame.describe(), earlier.describe()));
      else earlier.may &= ~((tb_outcomes_t'(1) << MAY_DROP) - 1);
    end
  endfunction

  // Frames of one ingress to one egress leave in arrival order, except that a protected frame
  // stored behind a best-effort one can be booked first. An earlier frame still waiting must be
  // dropped.
  function void check_port_order(tb_frame frame);
    tb_frame kept[$];
    int ingress = frame.ingress;
    foreach (waiting[ingress][i]) begin
      tb_frame earlier = waiting[ingress][i];
      if (earlier.captured || earlier.epoch != model.epoch) continue;
      if (earlier == frame || earlier.egress != frame.egress ||
          earlier.first_cycle >= frame.first_cycle ||
          (!frame.was_ct && frame.protect && !earlier.protect)) begin
        kept.push_back(earlier);
        continue;
      end
      if ((earlier.may >> MAY_DROP) == 0)
        tb_log::error($sformatf("tx%0d: %s%s left before %s, an earlier frame of its ingress",
                                frame.egress, frame.was_ct ? "cut-through " : "", frame.describe(),
                                earlier.describe()));
      else earlier.may &= ~((tb_outcomes_t'(1) << MAY_DROP) - 1);
    end
    waiting[ingress] = kept;
  endfunction

  // Whether the frame left by cut-through
  function bit left_cut_through(tb_frame frame, tb_capture capture);
    if (!frame.ct_offer) return 0;
    if (!frame.done || capture.present_cycle <= frame.last_cycle) return 1;
    return capture.present_cycle == model.departure_cycle(frame);
  endfunction

  function void check_booking(tb_frame frame, tb_capture capture);
    int port = frame.egress;
    tb_time_t ptp_extra = 0;
    tb_time_t start_low;
    tb_time_t start_high;
    tb_time_t launch = capture.present_lt;
    tb_time_t prior = time_model.lt(capture.present_cycle - 1);

    // Bookings of cut-through frames dropped before their launch leave no frame
    while (idle_candidates[port].size() != 0 &&
           model.departure(idle_candidates[port][0]) < launch) begin
      tb_frame idle = idle_candidates[port].pop_front();
      tb_time_t end_time = model.departure(idle) + cfg.duration(port, idle.max_len);
      if (!idle.captured && model.departure(idle) >= next_free_low[port] &&
          end_time > next_free_high[port])
        next_free_high[port] = end_time;
    end

    if (frame.ptp_event) ptp_extra = time_model.period_bt() + tb_time::from_latency(cfg.ptp_margin);
    frame.was_ct = left_cut_through(frame, capture);

    if (frame.was_ct) begin
      tb_time_t departure = model.departure(frame);
      longint expected = model.departure_cycle(frame);
      int latency = int'(capture.present_cycle - frame.first_cycle);
      cut_through[port]++;
      if ((frame.may & ((tb_outcomes_t'(1) << MAY_CT) | (tb_outcomes_t'(1) << MAY_CT_STOMP))) == 0)
        tb_log::error($sformatf("tx%0d: %s sent cut-through, which it may not be%s", port,
                                frame.describe(),
                                (frame.ct_reason != "") ? {" (", frame.ct_reason, ")"} : ""));
      if (capture.present_cycle > expected && late_ok[port]) late_allowed[port]++;
      else if (capture.present_cycle != expected) begin
        tb_log::error($sformatf("tx%0d: cut-through %s launched in cycle %0d, booked for %0d", port,
                                frame.describe(), capture.present_cycle, expected));
        if (capture.present_cycle > expected) late_launches++;
      end
      note_late(frame, capture, departure, departure);
      if (departure < next_free_low[port] + ptp_extra)
        tb_log::error($sformatf("tx%0d: cut-through %s at %s overlaps the booking before (%s)",
                                port, frame.describe(), tb_time::show(departure),
                                tb_time::show(next_free_low[port] + ptp_extra)));
      if (!frame.protect && model.has_windows(port, frame.first_cycle)) begin
        tb_time_t a;
        tb_time_t b;
        if (!model.window_pass(port, departure, departure + cfg.duration(port, frame.max_len),
                               capture.present_cycle, a, b))
          tb_log::error($sformatf("tx%0d: best-effort %s granted cut-through at %s into the window %s to %s",
                                  port, frame.describe(), tb_time::show(departure),
                                  tb_time::show(a), tb_time::show(b)));
      end
      check_pacing(frame, capture);
      check_guard(frame, capture);
      if (latency < latency_min) latency_min = latency;
      if (latency > latency_max) latency_max = latency;
      latency_count++;
      next_free_low[port] = departure + booked_low(frame, frame.max_len, capture.present_cycle);
      next_free_high[port] = departure + booked_high(frame, frame.max_len, capture.present_cycle);
      frame.booking_end = next_free_high[port];
      frame.booked = 1;
      return;
    end

    // Store-and-forward: max(earliest, next-free, now + min_latency)
    store_forward[port]++;
    if (!frame.done) begin
      tb_log::error($sformatf("tx%0d: store-and-forward %s left before its tail", port,
                              frame.describe()));
      return;
    end
    begin
      tb_time_t earliest = tb_time::floor_bt(frame.tail_lt) + tb_time::from_latency(cfg.sf_latency);
      tb_time_t min_latency = tb_time::from_latency(cfg.min_latency);
      tb_time_t now_low = time_model.lt(frame.last_cycle) + min_latency;
      tb_time_t now_high = tb_time::floor_bt(frame.tail_lt) + decision_window + min_latency;

      // A best-effort request is decided after the one ahead of it in the queue
      if (!frame.protect && model.has_windows(port, frame.last_cycle + booking_slack)) begin
        settle_dropped(frame);
        if (be_decided_low[port] + 3 * time_model.period() + min_latency > now_low)
          now_low = be_decided_low[port] + 3 * time_model.period() + min_latency;
        if (be_decided_high[port] > time_model.lt(frame.last_cycle) &&
            be_decided_high[port] + tb_time_t'(be_step_slack) * time_model.period() + min_latency >
            now_high)
          now_high = be_decided_high[port] + tb_time_t'(be_step_slack) * time_model.period() +
                     min_latency;
      end
      start_low = earliest;
      if (next_free_low[port] + ptp_extra > start_low) start_low = next_free_low[port] + ptp_extra;
      if (now_low > start_low) start_low = now_low;
      start_high = earliest;
      if (next_free_high[port] + ptp_extra > start_high)
        start_high = next_free_high[port] + ptp_extra;
      if (now_high > start_high) start_high = now_high;
    end
    if (!frame.protect && model.has_windows(port, frame.last_cycle + booking_slack)) begin
      tb_time_t decided_low;
      tb_time_t decided_high;
      bit gone_low;
      bit gone_high;
      hold_for_windows(frame, start_low, start_high, decided_low, decided_high, gone_low,
                       gone_high);
      be_decided_low[port] = decided_low;
      be_decided_high[port] = decided_high;
      if (gone_low && gone_high) begin
        tb_log::error($sformatf("tx%0d: best-effort %s left, but it fits no gap in a schedule cycle",
                                port, frame.describe()));
        return;
      end
    end
    check_guard(frame, capture);
    note_late(frame, capture, start_low, start_high);
    if (tb_time::floor_bt(launch) < tb_time::floor_bt(start_low))
      tb_log::error($sformatf("tx%0d: %s launched at %s, before its earliest start %s", port,
                              frame.describe(), tb_time::show(launch), tb_time::show(start_low)));
    else if (late_ok[port]) begin
      // A held MAC delays every later launch, so the launch tells only that the booked start has
      // passed
      if (tb_time::floor_bt(prior) >= tb_time::floor_bt(start_high)) late_allowed[port]++;
      if (tb_time::floor_bt(launch) > start_high) start_high = tb_time::floor_bt(launch);
      next_free_low[port] = start_low + booked_low(frame, frame.length(), capture.present_cycle);
      next_free_high[port] = start_high + booked_high(frame, frame.length(), capture.present_cycle);
      frame.booking_end = next_free_high[port];
      frame.booked = 1;
      return;
    end else if (tb_time::floor_bt(prior) >= tb_time::floor_bt(start_high)) begin
      late_launches++;
      tb_log::error($sformatf("tx%0d: %s launched at %s, after its latest start %s", port,
                              frame.describe(), tb_time::show(launch), tb_time::show(start_high)));
    end else if (frame.protect && start_low == start_high) begin
      longint expected = time_model.first_cycle_at(start_low, frame.last_cycle);
      exact_departures++;
      if (capture.present_cycle != expected)
        tb_log::error($sformatf("tx%0d: protected %s departed in cycle %0d, the model computes %0d (%s)",
                                port, frame.describe(), capture.present_cycle, expected,
                                tb_time::show(start_low)));
    end

    // What the launch tells about the booked start, which is kept below 2^-24 ns
    if (tb_time::floor_bt(prior) + tb_time::BT_UNIT > start_low)
      start_low = tb_time::floor_bt(prior) + tb_time::BT_UNIT;
    if (tb_time::floor_bt(launch) + tb_time::BT_UNIT - 1 < start_high)
      start_high = tb_time::floor_bt(launch) + tb_time::BT_UNIT - 1;
    if (start_low > start_high) begin
      start_low = launch;
      start_high = launch;
    end
    next_free_low[port] = start_low + booked_low(frame, frame.length(), capture.present_cycle);
    next_free_high[port] = start_high + booked_high(frame, frame.length(), capture.present_cycle);
    frame.booking_end = next_free_high[port];
      frame.booked = 1;
  endfunction

  // A launch is late when LT of the cycle before the MAC takes the first beat is past the booked
  // start, so a MAC that holds the first beat makes it late however long it holds it
  function void note_late(tb_frame frame, tb_capture capture, tb_time_t start_low,
                          tb_time_t start_high);
    tb_time_t accepted_after = tb_time::floor_bt(time_model.lt(capture.accept_cycle - 1));
    if (accepted_after >= tb_time::floor_bt(start_high)) begin
      late_low[frame.egress]++;
      frame.late = 1;
    end
    if (accepted_after >= tb_time::floor_bt(start_low)) late_high[frame.egress]++;
  endfunction

  // Follow a best-effort request through the windows. A booking that fails the test waits until
  // LT plus three increments reaches the window's end and is tried again, and a request that still
  // fails one schedule cycle after the first window that held it is dropped. Both ends of the start
  // range are followed, each to its own last decision and whether it ended in a drop.
  function void hold_for_windows(tb_frame frame, ref tb_time_t start_low, ref tb_time_t start_high,
                                 output tb_time_t decided_low, output tb_time_t decided_high,
                                 output bit gone_low, output bit gone_high);
    int port = frame.egress;
    longint as_of = frame.last_cycle + booking_slack;
    tb_time_t duration = cfg.duration(port, frame.length());
    tb_time_t cycle = model.schedule_cycle(port, as_of);
    tb_time_t min_latency = tb_time::from_latency(cfg.min_latency);
    tb_time_t first_end_low = 0;
    tb_time_t first_end_high = 0;
    bit held = 0;
    decided_low = time_model.lt(frame.last_cycle);
    decided_high = time_model.lt(frame.last_cycle + booking_slack);
    gone_low = 0;
    gone_high = 0;

    // Protected frames booked while a request waits leave ahead of it, so the next-free time seen
    // here can lie past a window that held the request's first candidate. Such a request starts
    // only after its retry at that window's end.
    begin
      tb_time_t first = tb_time::floor_bt(frame.tail_lt) + tb_time::from_latency(cfg.sf_latency);
      tb_time_t a;
      tb_time_t b;
      if (time_model.lt(frame.last_cycle) + min_latency > first)
        first = time_model.lt(frame.last_cycle) + min_latency;
      if (first < start_high && !model.window_pass(port, first, first + duration, as_of, a, b) &&
          b <= start_high) begin
        longint retry = model.retry_cycle(b, frame.last_cycle) + 3 + model.retry_slack;
        decided_high = time_model.lt(retry);
        if (decided_high + min_latency > start_high) start_high = decided_high + min_latency;
      end
    end

    for (int tries = 0; tries < 4 * NUM_WINDOWS + 8; tries++) begin
      tb_time_t a;
      tb_time_t b;
      bit pass_low = gone_low || model.window_pass(port, start_low, start_low + duration, as_of, a, b);
      bit pass_high;
      if (!pass_low && first_end_low != 0 && b >= first_end_low + cycle) gone_low = 1;
      else if (!pass_low) begin
        longint retry = model.retry_cycle(b, frame.last_cycle) + 3;
        decided_low = time_model.lt(retry);
        if (first_end_low == 0) first_end_low = b;
        if (decided_low + min_latency > start_low) start_low = decided_low + min_latency;
        if (b > start_low) start_low = b;
        held = 1;
      end
      pass_high = gone_high || model.window_pass(port, start_high, start_high + duration, as_of, a,
                                                 b);
      if (!pass_high && first_end_high != 0 && b >= first_end_high + cycle) gone_high = 1;
      else if (!pass_high) begin
        longint retry = model.retry_cycle(b, frame.last_cycle) + 3 + model.retry_slack;
        decided_high = time_model.lt(retry);
        if (first_end_high == 0) first_end_high = b;
        if (decided_high + min_latency > start_high) start_high = decided_high + min_latency;
        if (b > start_high) start_high = b;
        held = 1;
      end
      if ((pass_low || gone_low) && (pass_high || gone_high)) break;
    end
    if (held) held_frames++;
    if (start_low > start_high) start_high = start_low;
  endfunction

  // Place the decisions of best-effort frames that the model drops for want of a gap, which keep
  // the head of the queue until they go
  function void settle_dropped(tb_frame frame);
    int port = frame.egress;
    foreach (model.frames[i]) begin
      tb_frame dropped = model.frames[i];
      tb_time_t start_low;
      tb_time_t start_high;
      tb_time_t decided_low;
      tb_time_t decided_high;
      bit gone_low;
      bit gone_high;
      if (dropped.resolved || dropped.captured || dropped.epoch != frame.epoch || !dropped.done ||
          !dropped.hit || dropped.egress != port || dropped.protect ||
          dropped.may != drop_bit(DROP_NO_GAP) || dropped.last_cycle > frame.last_cycle)
        continue;
      dropped.resolved = 1;
      start_low = tb_time::floor_bt(dropped.tail_lt) + tb_time::from_latency(cfg.sf_latency);
      start_high = start_low;
      if (next_free_low[port] > start_low) start_low = next_free_low[port];
      if (next_free_high[port] > start_high) start_high = next_free_high[port];
      hold_for_windows(dropped, start_low, start_high, decided_low, decided_high, gone_low,
                       gone_high);
      if (decided_low > be_decided_low[port]) be_decided_low[port] = decided_low;
      if (decided_high > be_decided_high[port]) be_decided_high[port] = decided_high;
    end
  endfunction

  // A best-effort frame on the wire stays out of every window less its guard band
  function void check_guard(tb_frame frame, tb_capture capture);
    tb_time_t a;
    tb_time_t b;
    tb_time_t finish = capture.present_lt + cfg.duration(frame.egress, frame.length());
    if (frame.protect || !model.has_windows(frame.egress, capture.present_cycle)) return;
    window_checked++;
    if (!model.outside_windows(frame.egress, capture.present_lt, finish, capture.present_cycle, a,
                               b))
      tb_log::error($sformatf("tx%0d: best-effort %s on the wire from %s to %s meets the window %s to %s",
                              frame.egress, frame.describe(), tb_time::show(capture.present_lt),
                              tb_time::show(finish), tb_time::show(a), tb_time::show(b)));
  endfunction

  // Shortest and longest booking of a frame whose request is taken between its first RX beat
  // and its launch, with the scaled byte times and overheads in effect over that span
  function tb_time_t booked_low(tb_frame frame, int length, longint launch_cycle);
    int overhead = model.overhead_bound(frame.egress, frame.first_cycle, launch_cycle, 0);
    if (!model.time_tracked)
      return tb_time_t'(length + overhead) * tb_time_t'(cfg.scaled_byte_time(frame.egress));
    return tb_time_t'(length + overhead) *
        tb_time_t'(model.scaled_min(frame.egress, frame.first_cycle, launch_cycle));
  endfunction

  function tb_time_t booked_high(tb_frame frame, int length, longint launch_cycle);
    int overhead = model.overhead_bound(frame.egress, frame.first_cycle, launch_cycle, 1);
    if (!model.time_tracked)
      return tb_time_t'(length + overhead) * tb_time_t'(cfg.scaled_byte_time(frame.egress));
    return tb_time_t'(length + overhead) *
        tb_time_t'(model.scaled_max(frame.egress, frame.first_cycle, launch_cycle));
  endfunction

  // A follower presents beat n no earlier than the first cycle whose LT reaches launch + 8n byte
  // times rounded up to 2^-24 ns, and on that cycle when its ingress delivers at line rate
  function void check_pacing(tb_frame frame, tb_capture capture);
    tb_time_t byte_time = cfg.scaled_byte_time(frame.egress);
    bit on_time = cfg.scaled_byte_time(frame.ingress) == byte_time && strict_pacing;
    for (int n = 1; n < capture.beat_cycle.size(); n++) begin
      longint due = time_model.first_cycle_reaching(
          tb_time::ceil_bt(capture.present_lt + tb_time_t'(8 * n) * byte_time), capture.present_cycle);
      if (capture.beat_cycle[n] < due) begin
        tb_log::error($sformatf("tx%0d: cut-through %s beat %0d presented in cycle %0d, before %0d",
                                frame.egress, frame.describe(), n, capture.beat_cycle[n], due));
        break;
      end
      if (on_time && capture.beat_cycle[n] > due) begin
        tb_log::error($sformatf("tx%0d: cut-through %s beat %0d presented in cycle %0d, due in %0d",
                                frame.egress, frame.describe(), n, capture.beat_cycle[n], due));
        break;
      end
    end
  endfunction

  // Output bytes: correction, FCS and stomp
  function void check_content(tb_frame frame, tb_capture capture);
    byte unsigned expected[$] = frame.data;
    bit stomp = 0;
    bit inverted;
    bit [31:0] fcs;
    int n;

    if (frame.was_ct && frame.length() > frame.max_len) begin
      while (expected.size() > frame.max_len) void'(expected.pop_back());
      stomp = 1;
    end
    if (frame.was_ct && frame.fcs_error) stomp = 1;

    // correctionField: old + (stamp(LT_launch) + latencies - sfd) modulo 2^48, at 2^-16 ns
    if (frame.ptp_event && frame.corr_offset + 8 <= capture.data.size()) begin
      longint signed prior = model.field64(frame.data, frame.corr_offset);
      longint signed after = model.field64(capture.data, frame.corr_offset);
      tb_time_t exact = model.residence(frame, capture.accept_lt);
      bit [47:0] stamp = 48'(capture.accept_lt >> (TB_TIME_FRAC - CORR_FRAC_W));
      bit [47:0] residence = stamp + 48'(cfg.port[frame.egress].egress_latency) +
                             48'(cfg.port[frame.ingress].ingress_latency) -
                             {frame.sfd.ns, frame.sfd.frac};
      bit [63:0] wanted = 64'(prior) + 64'(residence);
      longint signed error_units;

      // Distance from the exact residence, in units of 2^-40 ns, for the accuracy figure
      error_units = ((after - prior) <<< (TB_TIME_FRAC - CORR_FRAC_W)) - longint'(exact);
      if (error_units < 0) error_units = -error_units;
      if (error_units > correction_error_max) correction_error_max = error_units;
      corrections++;
      if (after != longint'(wanted))
        tb_log::error($sformatf("tx%0d: %s correctionField %0d, expected %0d (%0d + residence %0d)",
                                frame.egress, frame.describe(), after, longint'(wanted), prior,
                                residence));
      for (int i = 0; i < 8; i++) expected[frame.corr_offset+i] = capture.data[frame.corr_offset+i];
    end

    n = expected.size();
    fcs = tb_crc::crc(expected, 0, n - 4);
    inverted = 1;
    for (int i = 0; i < 4; i++) begin
      if (i + n - 4 < capture.data.size() && capture.data[n-4+i] != ~fcs[8*i+:8]) inverted = 0;
    end
    if (inverted && frame.was_ct && allow_tap_faults) stomp = 1;
    if (stomp) fcs = ~fcs;
    for (int i = 0; i < 4; i++) expected[n-4+i] = fcs[8*i+:8];
    if (stomp) begin
      stomps[frame.egress]++;
      stomps_epoch[frame.egress]++;
    end

    if (capture.data.size() != expected.size()) begin
      tb_log::error($sformatf("tx%0d: %s left with %0d bytes, expected %0d", frame.egress,
                              frame.describe(), capture.data.size(), expected.size()));
      return;
    end
    foreach (expected[i])
      if (capture.data[i] != expected[i]) begin
        tb_log::error($sformatf("tx%0d: %s byte %0d is %02h, expected %02h%s", frame.egress,
                                frame.describe(), i, capture.data[i], expected[i],
                                (i >= n - 4) ? (stomp ? " (stomped FCS)" : " (FCS)") : ""));
        break;
      end

    // A PTP event frame must meet an idle MAC, or its correction is off by the wait
    if (frame.ptp_event && capture.met_busy_mac && !late_ok[frame.egress])
      tb_log::error($sformatf("tx%0d: PTP %s presented while the MAC was still busy",
                              frame.egress, frame.describe()));
  endfunction

  // One line per frame for the offline checker
  function void write_record(tb_frame frame, tb_capture capture);
    tb_time_t launch = capture.accept_lt;
    if (record_file == 0) return;
    $fwrite(record_file,
            "frame egress=%0d ingress=%0d tag=%08h cut_through=%0d fcs_error=%0d max_len=%0d ",
            frame.egress, frame.ingress, frame.tag, frame.was_ct, frame.fcs_error, frame.max_len);
    $fwrite(record_file, "launch_ns=%0d launch_frac=%0d sfd_ns=%0d sfd_frac=%0d ",
            launch >> TB_TIME_FRAC, (launch >> (TB_TIME_FRAC - 32)) & 64'hFFFF_FFFF,
            frame.sfd.ns, frame.sfd.frac);
    $fwrite(record_file, "ingress_latency=%0d egress_latency=%0d ",
            cfg.port[frame.ingress].ingress_latency, cfg.port[frame.egress].egress_latency);
    $fwrite(record_file, "in=%s out=%s\n", hex(frame.data), hex(capture.data));
  endfunction

  // Cut-through refused where the model says the calendar had to grant it
  function void check_refusals();
    foreach (model.frames[i]) begin
      tb_frame frame = model.frames[i];
      string reason;
      if (frame.epoch != model.epoch || !frame.ct_offer || frame.was_ct || !frame.captured) continue;
      if ((frame.may & (tb_outcomes_t'(1) << MAY_CT)) == 0) continue;
      reason = ambiguity(frame);
      if (reason != "") continue;
      if (strict_cut_through)
        tb_log::error($sformatf("tx%0d: %s refused cut-through with a free calendar",
                                frame.egress, frame.describe()));
    end
  endfunction

  // Why the calendar or the mode selector may have refused a cut-through frame
  function string ambiguity(tb_frame frame);
    longint arrival = frame.first_cycle;
    tb_time_t departure = model.departure(frame);
    int taps = 0;
    tb_time_t ptp_extra = 0;
    if (frame.ptp_event) ptp_extra = time_model.period_bt() + tb_time::from_latency(cfg.ptp_margin);

    // Best-effort cut-through against the windows and a commit being checked
    if (!frame.protect) begin
      tb_time_t a;
      tb_time_t b;
      if (model.has_windows(frame.egress, arrival + 2 * NUM_PORTS + 8) &&
          !model.window_pass(frame.egress, departure,
                             departure + cfg.duration(frame.egress, frame.max_len),
                             arrival + 2 * NUM_PORTS + 8, a, b))
        return "window test";
      foreach (model.commit_cycles[frame.egress][j])
        if (model.commit_cycles[frame.egress][j] + 8 >= arrival &&
            model.commit_cycles[frame.egress][j] <= arrival + 2 * NUM_PORTS + 8)
          return "window commit checked";
    end

    foreach (model.frames[i]) begin
      tb_frame other = model.frames[i];

      // Best-effort request of the calendar held by a window
      if (!frame.protect && model.has_windows(frame.egress, arrival) && other != frame &&
          other.epoch == frame.epoch && other.hit &&
          other.egress == frame.egress && !other.protect && other.done && !other.was_ct &&
          other.last_cycle < arrival &&
          (!other.captured ||
           (other.tx_present_lt > time_model.lt(arrival) + tb_time::from_latency(cfg.min_latency) &&
            other.tx_present_lt > tb_time::floor_bt(other.tail_lt) +
                                  tb_time::from_latency(cfg.sf_latency) + time_model.period())))
        return "best-effort request held";
      if (other == frame || other.epoch != frame.epoch || !other.started) continue;

      // Tap readers of the ingress in use
      if (other.ingress == frame.ingress && other.ct_offer && other.first_cycle <= arrival &&
          (!other.done || other.last_cycle + 40 + other.length() / 8 >= arrival))
        taps++;

      // Earlier cut-through request of the same ingress not yet answered
      if (other.ingress == frame.ingress && other.ct_offer && other.first_cycle < arrival &&
          other.first_cycle + 2 * NUM_PORTS + 8 >= arrival)
        return "earlier request unanswered";

      // Earlier frame of the same ingress and egress waiting for its booking
      if (other.ingress == frame.ingress && other.hit && other.egress == frame.egress &&
          other.first_cycle < arrival && !other.was_ct &&
          (!other.done || other.last_cycle + booking_slack >= arrival))
        return "earlier frame waiting";

      // Requests to the same calendar near the decision
      if (other.hit && other.egress == frame.egress) begin
        if (other.ct_offer && other.first_cycle + 2 * NUM_PORTS + 8 >= arrival &&
            other.first_cycle <= arrival + 2 * NUM_PORTS + 8)
          return "header request nearby";
        if (!other.was_ct && other.done && other.protect == frame.protect &&
            other.last_cycle + booking_slack >= arrival && other.last_cycle <= arrival + 24)
          return "tail request pending";
        if (other.booked && other.done && other.last_cycle <= arrival + 24 &&
            other.booking_end + ptp_extra > departure)
          return "calendar busy";
        if (other.booked && other.was_ct && other.first_cycle < arrival &&
            other.booking_end + ptp_extra > departure)
          return "calendar busy";
      end
    end
    if (taps >= cfg.tap_readers) return "tap readers busy";
    return "";
  endfunction

  // Frames that never left
  function void check_missing();
    foreach (model.frames[i]) begin
      tb_frame frame = model.frames[i];
      if (frame.captured || frame.aborted) continue;
      if ((frame.may >> MAY_DROP) == 0)
        tb_log::error($sformatf("%s never left on port %0d", frame.describe(), frame.egress));
    end
  endfunction

  function void report();
    if (latency_count > 0)
      tb_log::info($sformatf("measured cut-through first-byte latency: %0d cycles (min %0d over %0d frames)",
                             latency_max, latency_min, latency_count));
    if (corrections > 0)
      tb_log::info($sformatf("correction checked on %0d frames, largest error %0d x 2^-40 ns",
                             corrections, correction_error_max));
  endfunction
endclass
