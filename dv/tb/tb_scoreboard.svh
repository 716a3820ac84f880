// Scoreboard: every captured frame against the model

class tb_scoreboard;
  tb_model   model;
  tb_cfg     cfg;
  tb_time    time_model;

  // Calendar per egress, as an interval of next-free times
  tb_time_t  next_free_low[NUM_PORTS];
  tb_time_t  next_free_high[NUM_PORTS];
  tb_frame   idle_candidates[NUM_PORTS][$];

  // Cycles from a tail to its booking, at most
  int        booking_slack = 2 * NUM_PORTS + 8;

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
        tb_log::error($sformatf("tx%0d: %s sent cut-through, which it may not be", port,
                                frame.describe()));
      if (capture.present_cycle != expected) begin
        tb_log::error($sformatf("tx%0d: cut-through %s launched in cycle %0d, booked for %0d", port,
                                frame.describe(), capture.present_cycle, expected));
        if (capture.present_cycle > expected) late_launches++;
      end
      if (departure < next_free_low[port] + ptp_extra)
        tb_log::error($sformatf("tx%0d: cut-through %s at %s overlaps the booking before (%s)",
                                port, frame.describe(), tb_time::show(departure),
                                tb_time::show(next_free_low[port] + ptp_extra)));
      check_pacing(frame, capture);
      if (latency < latency_min) latency_min = latency;
      if (latency > latency_max) latency_max = latency;
      latency_count++;
      next_free_low[port] = departure + cfg.duration(port, frame.max_len);
      next_free_high[port] = next_free_low[port];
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
      tb_time_t now_high = time_model.lt(frame.last_cycle + booking_slack) + min_latency;
      start_low = earliest;
      if (next_free_low[port] + ptp_extra > start_low) start_low = next_free_low[port] + ptp_extra;
      if (now_low > start_low) start_low = now_low;
      start_high = earliest;
      if (next_free_high[port] + ptp_extra > start_high)
        start_high = next_free_high[port] + ptp_extra;
      if (now_high > start_high) start_high = now_high;
    end
    if (tb_time::floor_bt(launch) < tb_time::floor_bt(start_low))
      tb_log::error($sformatf("tx%0d: %s launched at %s, before its earliest start %s", port,
                              frame.describe(), tb_time::show(launch), tb_time::show(start_low)));
    else if (tb_time::floor_bt(prior) >= tb_time::floor_bt(start_high)) begin
      late_launches++;
      tb_log::error($sformatf("tx%0d: %s launched at %s, after its latest start %s", port,
                              frame.describe(), tb_time::show(launch), tb_time::show(start_high)));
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
    next_free_low[port] = start_low + cfg.duration(port, frame.length());
    next_free_high[port] = start_high + cfg.duration(port, frame.length());
    frame.booking_end = next_free_high[port];
      frame.booked = 1;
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
    if (frame.ptp_event && capture.met_busy_mac)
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

    foreach (model.frames[i]) begin
      tb_frame other = model.frames[i];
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
