// Traffic tests

  task run_traffic(string name, output bit found);
    found = 1;
    case (name)
      "tx_stall": tx_stall();
      "same_bank": same_bank();
      "full_load": full_load();
      "runts": runts();
      "resets": resets();
      "ct_second_tap": ct_second_tap();
      "admit_fill": admit_fill();
      "tx_stall_long": tx_stall_long();
      "drop_storm": drop_storm();
      default: found = 0;
    endcase
  endtask

  // Cycles of one turn of the bank rotation in one direction
  function int rotation_cycles();
    return 2 * ROTATION_POSITIONS;
  endfunction

  // Start time that puts the first beat of a frame on a port in a given cycle
  function tb_time_t first_beat_at(int port, longint cycle);
    return env.time_model.lt(cycle) - tb_time_t'(8) * env.rx[port].byte_time;
  endfunction

  // Cycles that a frame of this length takes on a 25GbE line, rounded up
  function int line_cycles(int port, int length);
    tb_time_t line = tb_time_t'(length + env.cfg.port[port].overhead) * env.cfg.port[port].byte_time;
    return int'((line + env.time_model.period() - 1) / env.time_model.period());
  endfunction

  // Stretch the gaps between frames so that each port runs at its own load
  task pace_ports(int load_percent[NUM_PORTS]);
    forever begin
      @(posedge env.sys.clk);
      foreach (env.rx[p])
        if (env.rx[p].current == null && env.rx[p].queue.size() != 0 &&
            env.rx[p].queue[0].start_at == 0 && load_percent[p] < 100) begin
          tb_frame next = env.rx[p].queue[0];
          tb_time_t line_time = tb_time_t'(next.length() + 20) * env.rx[p].byte_time;
          next.start_at = env.rx[p].wire_next + line_time * tb_time_t'(100 - load_percent[p]) /
                          tb_time_t'(load_percent[p]) * tb_time_t'($urandom_range(200)) / 100;
          if (next.start_at == 0) next.start_at = 1;
        end
    end
  endtask

  // Random template, jumbo frames a quarter as often as the rest
  function tb_frame pick_from(ref tb_frame list[$]);
    tb_frame frame = list[$urandom_range(list.size() - 1)].copy();
    if (frame.length() == MAX_FRAME_BYTES && $urandom_range(3) != 0)
      frame = list[$urandom_range(list.size() - 1)].copy();
    return frame;
  endfunction

  // Read and clear the sticky errors, whose bits other than the optional ones must be as expected
  task check_sticky_errors(bit [31:0] expected, bit [31:0] optional = 0);
    bit [31:0] value;
    env.apb.read(16'h0020, value);
    if ((value & ~optional) != (expected & ~optional))
      tb_log::error($sformatf("regs: ERROR_STATUS %08h, expected %08h", value, expected));
    if (value != 0) env.apb.write(16'h0020, value);
  endtask

  // One TX MAC stops taking beats for 100 us while every port carries traffic
  task tx_stall();
    longint stall_length = longint'((tb_time_t'(100_000) * TB_NS + env.time_model.period() - 1) /
                                    env.time_model.period());
    run_stall(stall_length, 2);
  endtask

  // Stall one TX MAC for a number of cycles, starting after a fifth of the stall's length of
  // traffic, and check every frame to it against the replay of its queues
  task run_stall(longint stall_length, int stalled);
    int feeder = stalled - 1;
    int after = (stalled + 1) % NUM_PORTS;
    int load[NUM_PORTS];
    tb_frame near[$];
    tb_frame far[$];
    tb_frame sent_to_stalled[$];
    tb_queue_replay queues = new();
    int settled = 0;
    longint last_late = 0;
    int dropped[2] = '{0, 0};
    int arrived[2] = '{0, 0};
    longint counted;
    longint stall_from;
    longint traffic_end;
    longint drops_until;
    setup();
    kinds(near, 0);
    kinds(far, 1);

    // Every ingress sends to the next port. The feeder sends half its frames (DA 0) to the
    // stalled port, store-and-forward in both classes, and the other half (DA 1) to the port after
    // it. That port's own ingress runs at 50 % so its egress stays near 80 %.
    for (int p = 0; p < NUM_PORTS; p++) begin
      load[p] = (p == stalled) ? 50 : 80;
      foreach (near[i])
        if (p == feeder) flow_for(p, near[i], stalled, (i % 2) ? 6 : 0, FWD_STORE);
        else stall_flow(p, near[i], (p + 1) % NUM_PORTS);
      foreach (far[i]) stall_flow(p, far[i], (p == feeder) ? after : (p + 1) % NUM_PORTS);
    end

    // Schedule the stall and allow queue drops on the stalled port until the replay decides them
    stall_from = env.sys.cycle + stall_length * 2 / 5;
    drops_until = stall_from + stall_length * 9 / 5;
    traffic_end = stall_from + stall_length * 11 / 5;
    env.tx[stalled].stall(stall_from, stall_length);
    env.scoreboard.late_ok[stalled] = 1;
    env.model.queue_full_ok[stalled] = 1;
    tb_log::info($sformatf("tx_stall: port %0d stalls in cycles %0d to %0d, fed by port %0d",
                           stalled, stall_from, stall_from + stall_length, feeder));
    fork
      pace_ports(load);
    join_none

    // Feed every port until the traffic ends
    while (env.sys.cycle < traffic_end) begin
      @(posedge env.sys.clk);
      for (int p = 0; p < NUM_PORTS; p++)
        if (env.rx[p].queue.size() < 2) begin
          tb_frame frame;
          if (p == feeder) frame = $urandom_range(1) ? pick_from(far) : pick_from(near);
          else frame = $urandom_range(1) ? pick_from(near) : pick_from(far);
          env.send(p, frame);
          if (p == feeder && frame.da_index == 0) sent_to_stalled.push_back(frame);
        end
      if (env.sys.cycle % 20000 == 0) report_progress("tx_stall");
    end
    report_progress("tx_stall traffic ended");
    env.drain(4000, 1_000_000);

    // Replay the queues of the stalled port from its arrivals and departures
    if ($test$plusargs("TRACE_QUEUES")) queues.trace_from = stall_from;
    queues.predict(env.model, env.scoreboard, stalled);
    foreach (sent_to_stalled[i])
      if (sent_to_stalled[i].done && !sent_to_stalled[i].aborted && !sent_to_stalled[i].captured)
        dropped[sent_to_stalled[i].protect]++;
    for (int protect = 0; protect < 2; protect++)
      tb_log::info($sformatf("tx_stall: %0d %s frames to port %0d, %0d dropped, replay predicts %0d to %0d",
                             queues.offered[protect], protect ? "protected" : "best-effort", stalled,
                             dropped[protect], queues.dropped_low[protect],
                             queues.dropped_high[protect]));
    tb_log::info($sformatf("tx_stall: the replay holds at most %0d bookings, %0d best-effort and %0d protected requests",
                           queues.peak_held, queues.peak_queued[0], queues.peak_queued[1]));
    foreach (sent_to_stalled[i]) begin
      tb_frame frame = sent_to_stalled[i];
      if (frame.done && !frame.aborted && frame.last_cycle >= stall_from &&
          frame.last_cycle < stall_from + stall_length)
        arrived[frame.protect]++;
      if (frame.done && !frame.aborted && !frame.captured)
        tb_log::info($sformatf("tx_stall: %s dropped, last beat %0d cycles after the stall began",
                               frame.describe(), frame.last_cycle - stall_from));
    end
    tb_log::info($sformatf("tx_stall: %0d best-effort and %0d protected frames to port %0d ended during the stall",
                           arrived[0], arrived[1], stalled));
    env.regs.read_counter(stalled, COUNT_QUEUE_FULL_DROP, counted);
    tb_log::info($sformatf("tx_stall: QUEUE_FULL_DROP of port %0d is %0d, replay predicts %0d to %0d",
                           stalled, counted, queues.dropped_low[0] + queues.dropped_low[1],
                           queues.dropped_high[0] + queues.dropped_high[1]));
    if (counted < queues.dropped_low[0] + queues.dropped_low[1] ||
        counted > queues.dropped_high[0] + queues.dropped_high[1])
      tb_log::error($sformatf("tx_stall: QUEUE_FULL_DROP of port %0d is %0d, expected %0d to %0d",
                              stalled, counted, queues.dropped_low[0] + queues.dropped_low[1],
                              queues.dropped_high[0] + queues.dropped_high[1]));
    if (queues.dropped_low[0] + queues.dropped_low[1] == 0)
      tb_log::error("tx_stall: the replay predicts no drop, so the stall never filled the queues");

    // Once its queues have drained the port is on time again, so every frame that arrives after
    // that leaves, and none of them late
    foreach (sent_to_stalled[i]) begin
      tb_frame frame = sent_to_stalled[i];
      if (!frame.done || frame.aborted || frame.first_cycle < drops_until) continue;
      settled++;
      if (!frame.captured || frame.late)
        tb_log::error($sformatf("tx_stall: %s %s after the port had caught up", frame.describe(),
                                frame.captured ? "launched late" : "dropped"));
    end
    foreach (sent_to_stalled[i])
      if (sent_to_stalled[i].captured && sent_to_stalled[i].late &&
          sent_to_stalled[i].tx_present_cycle > last_late)
        last_late = sent_to_stalled[i].tx_present_cycle;
    tb_log::info($sformatf("tx_stall: last late launch on port %0d in cycle %0d, %0d after the stall, %0d frames checked after it caught up",
                           stalled, last_late, last_late - stall_from - stall_length, settled));
    if (settled == 0) tb_log::error("tx_stall: no frame reached the stalled port after it caught up");
    tb_log::info($sformatf("tx_stall: %0d to %0d late launches on port %0d, %0d frames out there",
                           env.scoreboard.late_low[stalled], env.scoreboard.late_high[stalled],
                           stalled, env.scoreboard.tx_frames[stalled]));
    if (env.scoreboard.late_high[stalled] == 0)
      tb_log::error("tx_stall: no launch was late, so the stall did not reach the launcher");
    check_sticky_errors((env.scoreboard.late_low[stalled] != 0) ? 32'h1 : 32'h0,
                        (env.scoreboard.late_low[stalled] != env.scoreboard.late_high[stalled]) ?
                        32'h1 : 32'h0);
  endtask

  // Flow of the stall test away from the stalled port. PTP event frames cut through with a
  // MAX_LEN of 128, because a cut-through booking holds the calendar for MAX_LEN bytes and a
  // 9,600-byte reservation per short frame would overbook the egress.
  task stall_flow(int ingress, tb_frame frame, int egress);
    if (frame.ptp_type != 0)
      flow_for(ingress, frame, egress, $urandom_range(1) ? 7 : 1, FWD_CUT_THROUGH, 128);
    else flow_for(ingress, frame, egress, $urandom_range(1) ? 6 : 0, FWD_STORE);
  endtask

  // Eight ingress ports send short frames to one egress, every frame starting in the same bank
  task same_bank();
    int egress = 0;
    int senders = NUM_PORTS - 1;
    int rounds = 40;
    int lengths[2] = '{64, 65};
    int banks[2] = '{0, 7};
    setup();
    for (int p = 1; p < NUM_PORTS; p++)
      flow_for(p, env.catalog.get(0, 0, 64, 0), egress, 6, FWD_STORE);

    // Send a round of one frame per sender every whole number of rotations, at about 80 % of the
    // egress line, each timed by the start bank rule to begin in the chosen bank
    foreach (banks[b])
      foreach (lengths[l]) begin
        int round = rotation_cycles();
        int late = env.scoreboard.late_launches;
        int prior = env.scoreboard.captured;
        longint first;
        while (senders * line_cycles(egress, lengths[l]) * 10 > round * 8) round += rotation_cycles();
        first = env.sys.cycle + 100 - env.time_model.active_cycle;
        first += rotation_cycles() - first % rotation_cycles();
        for (int r = 0; r < rounds; r++)
          for (int p = 1; p < NUM_PORTS; p++)
            env.send(p, env.catalog.get(0, 0, lengths[l], 0),
                     start_in_bank(p, banks[b], first + longint'(r) * round));
        env.drain(2000);
        tb_log::info($sformatf("same_bank %0d bytes in bank %0d: a round every %0d cycles, %0d of %0d frames out, %0d late launches",
                               lengths[l], banks[b], round, env.scoreboard.captured - prior,
                               rounds * senders, env.scoreboard.late_launches - late));
      end
  endtask

  // Start time of a frame whose first chunk is written in a bank, from the first odd cycle t at
  // or after from (counted from the first cycle after reset) with (port + (t + 1) / 2) mod P equal
  // to the bank. The fourth beat is then accepted in cycle t - 2.
  function tb_time_t start_in_bank(int port, int bank, longint from);
    longint t = from | 1;
    while ((port + (t + 1) / 2) % ROTATION_POSITIONS != bank) t += 2;
    return env.time_model.lt(env.time_model.active_cycle + t - 2) -
           tb_time_t'(32) * env.rx[port].byte_time;
  endfunction

  // Every port at full load with 64-byte frames to its own egress, arrival phases at random
  task full_load();
    int frames_per_port = 300;
    int egress[NUM_PORTS];
    longint first;
    bit fixed;
    setup();

    // Shuffle the egress ports until no port sends to itself
    do begin
      foreach (egress[p]) egress[p] = p;
      egress.shuffle();
      fixed = 0;
      foreach (egress[p]) if (egress[p] == p) fixed = 1;
    end while (fixed);
    for (int p = 0; p < NUM_PORTS; p++) begin
      flow_for(p, env.catalog.get(0, 0, 64, 0), egress[p], (p % 2) ? 6 : 0, FWD_STORE);
      tb_log::info($sformatf("full_load: port %0d sends to port %0d", p, egress[p]));
    end

    first = env.sys.cycle + 100;
    for (int p = 0; p < NUM_PORTS; p++) begin
      tb_time_t start = first_beat_at(p, first + $urandom_range(rotation_cycles() - 1)) +
                        tb_time_t'($urandom_range(1023)) * env.time_model.period() / 1024;
      for (int n = 0; n < frames_per_port; n++)
        env.send(p, env.catalog.get(0, 0, 64, 0), (n == 0) ? start : tb_time_t'(0));
    end
    report_progress("full_load queued");
    env.drain(2000);
    tb_log::info($sformatf("full_load: %0d of %0d frames out, %0d late launches",
                           env.scoreboard.captured, frames_per_port * NUM_PORTS,
                           env.scoreboard.late_launches));
    if (env.scoreboard.captured != frames_per_port * NUM_PORTS)
      tb_log::error($sformatf("full_load: %0d frames out, expected %0d", env.scoreboard.captured,
                              frames_per_port * NUM_PORTS));
  endtask

  // Cycles that a frame with a complete key stays in flight after its last beat
  int      admission_hold = 8 * NUM_PORTS + 8;

  // Bursts of runts at one beat per cycle between good frames on every port
  tb_frame runt_templates[$];
  int      runts_sent[NUM_PORTS];
  int      runt_ports_done;

  task runts();
    int rounds = 12;
    longint admitted_before[3];
    tb_admission admission = new(env.model, env.rx);
    tb_counts counts = new();
    setup();
    fork
      open_outcomes(drop_bit(DROP_ADMIT) | drop_bit(DROP_LOOKUP_MISS));
    join_none
    foreach (sizes[s])
      if (sizes[s] <= 1518) begin
        runt_templates.push_back(env.catalog.get(0, 0, sizes[s], 0));
        runt_templates.push_back(env.catalog.get(1, 0, sizes[s], 0));
      end
    for (int p = 0; p < NUM_PORTS; p++)
      foreach (runt_templates[i])
        flow_for(p, runt_templates[i], (p + 1) % NUM_PORTS, (i % 2) ? 6 : 0, FWD_STORE);

    runt_ports_done = 0;
    for (int p = 0; p < NUM_PORTS; p++) begin
      automatic int port = p;
      fork
        runt_rounds(port, rounds);
      join_none
    end
    while (runt_ports_done < NUM_PORTS) @(posedge env.sys.clk);
    report_progress("runts sent");

    // Thirty short runts back to back on three ports must fill their places in flight
    for (int p = 0; p < 3; p++) env.regs.read_counter(p, 24, admitted_before[p]);
    runt_ports_done = 0;
    for (int p = 0; p < 3; p++) begin
      automatic int port = p;
      fork
        long_runt_burst(port);
      join_none
    end
    while (runt_ports_done < 3) @(posedge env.sys.clk);
    report_progress("long runt bursts sent");

    env.drain();
    for (int p = 0; p < 3; p++) begin
      longint admit;
      env.regs.read_counter(p, 24, admit);
      if (admit == admitted_before[p])
        tb_log::error($sformatf("runts: 30 runts back to back on port %0d met no full admission", p));
    end

    // Decide every frame by the replay of admission and the header records
    admission.predict();
    counts.collect(env.model, env.scoreboard);

    // Every good frame out, every runt dropped
    foreach (env.model.frames[i]) begin
      tb_frame frame = env.model.frames[i];
      if (frame.length() >= MIN_FRAME_BYTES && !frame.captured)
        tb_log::error($sformatf("runts: good %s was not forwarded", frame.describe()));
      if (frame.length() < MIN_FRAME_BYTES && frame.captured)
        tb_log::error($sformatf("runts: runt %s was forwarded", frame.describe()));
    end

    // Every runt in the drop counter that the replay gives it
    for (int p = 0; p < NUM_PORTS; p++) begin
      tb_counter_e checked[3] = '{COUNT_RUNT_DROP, COUNT_ADMIT_DROP, COUNT_LOOKUP_MISS};
      longint value[3];
      int decided = 0;
      foreach (env.model.frames[i]) begin
        tb_frame frame = env.model.frames[i];
        if (frame.ingress == p && frame.length() < MIN_FRAME_BYTES && $countones(frame.may) == 1)
          decided++;
      end
      foreach (checked[c]) env.regs.read_counter(p, checked[c], value[c]);
      tb_log::info($sformatf("runts: port %0d sent %0d runts, %0d with one outcome, counted %0d RUNT_DROP (%0d to %0d), %0d ADMIT_DROP (%0d to %0d), %0d LOOKUP_MISS (%0d to %0d)",
                             p, runts_sent[p], decided, value[0], counts.low[checked[0]][p],
                             counts.high[checked[0]][p], value[1], counts.low[checked[1]][p],
                             counts.high[checked[1]][p], value[2], counts.low[checked[2]][p],
                             counts.high[checked[2]][p]));
      foreach (checked[c]) counts.check(checked[c], p, value[c]);
    end
  endtask

  // Rounds of one port: a good frame, one-beat and 16-byte runts, a pause long enough for every
  // frame to leave admission, 40-byte runts, a good frame and another pause
  task runt_rounds(int port, int rounds);
    for (int r = 0; r < rounds; r++) begin
      int one_beat = $urandom_range(16, 1);
      int sixteen = $urandom_range(12, 4);
      int forty = $urandom_range(4, 1);
      env.send(port, runt_templates[$urandom_range(runt_templates.size() - 1)].copy());

      // One-beat runts end before their key is complete
      for (int n = 0; n < one_beat; n++) begin
        tb_frame frame = runt_templates[$urandom_range(runt_templates.size() - 1)].copy();
        frame.tag_offset = -1;
        frame.resize($urandom_range(8, 1));
        send_burst(port, frame);
      end

      // 16-byte runts every other cycle fill the port's places in flight and its header records
      for (int n = 0; n < sixteen; n++) begin
        tb_frame frame = runt_templates[$urandom_range(runt_templates.size() - 1)].copy();
        frame.tag_offset = -1;
        frame.resize(16);
        send_burst(port, frame);
      end
      while (env.rx[port].busy()) @(posedge env.sys.clk);
      repeat (admission_hold + 16) @(posedge env.sys.clk);

      // 40-byte runts have a complete key and reach a lookup
      for (int n = 0; n < forty; n++) begin
        tb_frame frame = runt_templates[$urandom_range(runt_templates.size() - 1)].copy();
        frame.resize(40);
        send_burst(port, frame);
      end
      runts_sent[port] += one_beat + sixteen + forty;

      // A good frame right behind the runts finds at most five frames in flight
      send_burst(port, runt_templates[$urandom_range(runt_templates.size() - 1)].copy());
      while (env.rx[port].busy()) @(posedge env.sys.clk);
      repeat (admission_hold + 16) @(posedge env.sys.clk);
    end
    runt_ports_done++;
  endtask

  // Thirty untagged 16-byte runts back to back, a pause, then a good frame. Two beats with a
  // complete key are faster than one lookup slot in every build.
  task long_runt_burst(int port);
    for (int n = 0; n < 30; n++) begin
      tb_frame frame = env.catalog.get(0, 0, 64, 0);
      frame.tag_offset = -1;
      frame.resize(16);
      send_burst(port, frame);
    end
    runts_sent[port] += 30;
    while (env.rx[port].busy()) @(posedge env.sys.clk);
    repeat (admission_hold + 16) @(posedge env.sys.clk);
    env.send(port, runt_templates[$urandom_range(runt_templates.size() - 1)].copy());
    while (env.rx[port].busy()) @(posedge env.sys.clk);
    runt_ports_done++;
  endtask

  // Queue a frame that the RX MAC sends one beat per cycle, right after the frame before it
  function void send_burst(int port, tb_frame frame);
    frame.ingress = port;
    frame.start_at = 0;
    env.model.register(frame);
    env.rx[port].send_burst(frame);
  endfunction

  // Resets in mid-traffic, each followed by an access on APB and every RX port in the first
  // cycle out of reset
  task resets();
    tb_frame list[$];
    setup();
    kinds(list, 0);
    for (int round = 0; round < 3; round++) begin
      bit scratch_written = 0;
      traffic_for_reset(list, round);
      wait_mid_flight();
      report_progress($sformatf("resets: round %0d before the reset", round));
      case (round)
        0: reset_during_counter_read(list);
        1: reset_pulse_then_write(list);
        default: begin
          reset_during_write(list);
          scratch_written = 1;
        end
      endcase
      first_beats_after_reset();
      foreach (env.rx[p]) begin
        env.rx[p].hold_for_ready = 0;
        env.rx[p].continue_through_reset = 0;
      end

      // Reset values, an empty buffer and an empty flow table
      foreach (env.rx[p]) while (env.rx[p].busy()) @(posedge env.sys.clk);
      repeat (300) @(posedge env.sys.clk);
      check_reg(16'h0040, 32'h0036_1B58, "CT_LATENCY after reset");
      check_reg(16'h0010, scratch_written ? 32'h1234_5678 : 32'h0, "SCRATCH after reset");
      check_reg(16'h0800, NUM_CELLS, "FREE_CELLS after reset");
      check_reg(16'h0020, 32'h0, "ERROR_STATUS after reset");
      env.apb.write(16'h0010, 32'h0);
      env.drain(500);
      env.regs.check_counters(env.model, env.scoreboard);

      // Program again and run ordinary traffic
      flow_index.delete();
      next_flow = 0;
      env.configure_defaults();
      traffic_flows(list, round);
      for (int p = 0; p < NUM_PORTS; p++)
        for (int n = 0; n < 6; n++) env.send(p, pick_from(list));
      env.drain();
      report_progress($sformatf("resets: round %0d traffic after the reset", round));
      if (round < 2) env.regs.check_counters(env.model, env.scoreboard);
    end
  endtask

  // Flows of the reset rounds: cut-through and store-and-forward in both classes
  task traffic_flows(ref tb_frame list[$], input int round);
    for (int p = 0; p < NUM_PORTS; p++)
      foreach (list[i])
        flow_for(p, list[i], (p + 2 + round) % NUM_PORTS == p ? (p + 1) % NUM_PORTS :
                 (p + 2 + round) % NUM_PORTS, ((p + i) % 2) ? 7 : 6,
                 ((p + i + round) % 3 == 0) ? FWD_STORE : FWD_CUT_THROUGH);
  endtask

  // Traffic ahead of a reset
  task traffic_for_reset(ref tb_frame list[$], input int round);
    if (round == 0) traffic_flows(list, round);
    env.apb.write(16'h0010, 32'hC0DE_0000 + round);
    for (int p = 0; p < NUM_PORTS; p++)
      for (int n = 0; n < 12; n++) env.send(p, pick_from(list));
  endtask

  // Wait until frames are on the way in and out on several ports at once
  task wait_mid_flight();
    int limit = 40_000;
    repeat ($urandom_range(200, 50)) @(posedge env.sys.clk);
    while (limit > 0) begin
      int tx_busy = 0;
      int rx_busy = 0;
      foreach (env.tx[p]) if (env.tx[p].current != null && env.tx[p].beats > 0) tx_busy++;
      foreach (env.rx[p]) if (env.rx[p].current != null && env.rx[p].beat > 0) rx_busy++;
      if (tx_busy >= 2 && rx_busy >= 2) break;
      @(posedge env.sys.clk);
      limit--;
    end
    if (limit == 0) tb_log::error("resets: traffic never had two frames in and out at once");
  endtask

  // Let ports in the middle of a frame go on sending it through the reset when asked to, and have
  // every other port offer a frame in the first cycle out of reset
  task prepare_rx(ref tb_frame list[$], input bit continue_even, input bit continue_odd);
    int cut = 0;
    foreach (env.rx[p]) begin
      bit go_on = (p % 2) ? continue_odd : continue_even;
      if (go_on && env.rx[p].current != null && env.rx[p].beat > 0) begin
        env.rx[p].continue_through_reset = 1;
        cut++;
      end else begin
        if (env.rx[p].queue.size() == 0) env.send(p, pick_from(list));
        env.rx[p].hold_for_ready = 1;
      end
    end
    tb_log::info($sformatf("resets: %0d ports go on with a frame cut by the reset, %0d start a new one",
                           cut, NUM_PORTS - cut));
  endtask

  // Every port took a first beat in the first cycle out of reset. A remainder cut by the reset
  // is registered after the frames queued before it, so look for the earliest start.
  task first_beats_after_reset();
    repeat (2) @(posedge env.sys.clk);
    for (int p = 0; p < NUM_PORTS; p++) begin
      longint first = -1;
      foreach (env.model.frames[i]) begin
        tb_frame frame = env.model.frames[i];
        if (frame.ingress == p && frame.epoch == env.model.epoch && frame.started &&
            (first < 0 || frame.first_cycle < first))
          first = frame.first_cycle;
      end
      if (first != env.time_model.active_cycle)
        tb_log::error($sformatf("rx%0d: first beat after reset taken in cycle %0d, expected %0d", p,
                                first, env.time_model.active_cycle));
    end
  endtask

  // Wait until the cycle before the first cycle out of reset has begun
  task wait_before_active();
    while (env.sys.cycle + 1 < env.time_model.active_cycle) @(posedge env.sys.clk);
  endtask

  // Assert reset while a counter read is in progress. The master keeps the transfer up, so the
  // slave starts it again in the first cycle and returns the counter's reset value.
  task reset_during_counter_read(ref tb_frame list[$]);
    bit [31:0] value = 32'hFFFF_FFFF;
    longint done_cycle = -1;
    longint reset_cycle;
    int egress = 2 % NUM_PORTS;
    bit [15:0] address = 16'h1000 + 16'(egress) * 16'h100 + 16'(19 * 8);
    fork
      begin
        env.apb.read(address, value);
        done_cycle = env.sys.cycle;
      end
    join_none
    repeat (2) @(posedge env.sys.clk);
    env.assert_reset();
    reset_cycle = env.sys.cycle;
    prepare_rx(list, 1, 0);
    repeat (8) @(posedge env.sys.clk);
    env.release_reset();
    while (done_cycle < 0) @(posedge env.sys.clk);
    if (done_cycle < reset_cycle)
      tb_log::error("resets: the counter read ended before the reset, so it did not cross it");
    else if (done_cycle < env.time_model.active_cycle)
      tb_log::error($sformatf("resets: the counter read ended in cycle %0d, in reset", done_cycle));
    if (value != 0)
      tb_log::error($sformatf("resets: TX_FRAMES of port %0d read %08h across the reset, expected 0",
                              egress, value));
  endtask

  // Pulse reset briefly, then start a register write in the first cycle out of reset
  task reset_pulse_then_write(ref tb_frame list[$]);
    env.assert_reset();
    prepare_rx(list, 0, 0);
    @(posedge env.sys.clk);
    env.release_reset();
    wait_before_active();
    env.apb.write(16'h0010, 32'h0BAD_F00D);
    check_reg(16'h0010, 32'h0BAD_F00D, "SCRATCH written in the first cycle after reset");
    env.apb.write(16'h0010, 32'h0);
  endtask

  // Assert reset while a write is in progress, which the slave then starts again after reset
  task reset_during_write(ref tb_frame list[$]);
    longint done_cycle = -1;
    fork
      begin
        env.apb.write(16'h0010, 32'h1234_5678);
        done_cycle = env.sys.cycle;
      end
    join_none
    env.assert_reset();
    prepare_rx(list, 1, 1);
    repeat (3) @(posedge env.sys.clk);
    env.release_reset();
    while (done_cycle < 0) @(posedge env.sys.clk);
    if (done_cycle < env.time_model.active_cycle)
      tb_log::error($sformatf("resets: the write held across reset ended in cycle %0d, in reset",
                              done_cycle));
  endtask

  // A cut-through jumbo frame to a slower egress, then at once a cut-through frame of the same
  // ingress to another port, which needs the second tap reader
  task ct_second_tap();
    int ingress = 0;
    int slow = 1;
    int other = 2;
    int rounds = 0;
    tb_frame second[$];
    tb_frame jumbos[$];
    tb_frame followers[$];
    setup();

    // Port 1 runs at 0.34 ns a byte, slow enough to trail a 9,600-byte frame and fast enough
    // for its rate bit
    env.cfg.port[slow].byte_time = 40'h57_0A3D_70A4;
    env.rx[slow].byte_time = env.cfg.port[slow].byte_time;
    env.tx[slow].byte_time = env.cfg.port[slow].byte_time;
    env.regs.write_port(slow);
    flow_for(ingress, env.catalog.get(0, 0, 9600, 0), slow, 7, FWD_CUT_THROUGH);
    kinds(second, 1);
    foreach (second[i]) flow_for(ingress, second[i], other, (i % 2) ? 7 : 1, FWD_CUT_THROUGH);
    if (!env.cfg.rate_ok(0)) tb_log::error("ct_second_tap: the jumbo flow has no rate bit");

    foreach (second[i]) begin
      tb_frame jumbo = env.catalog.get(0, 0, 9600, 0);
      tb_frame follower = second[i].copy();
      if (second[i].length() > 1518 && i % 3 != 0) continue;
      env.send(ingress, jumbo);
      send_spaced(ingress, follower, 600);
      jumbos.push_back(jumbo);
      followers.push_back(follower);
      rounds++;
    end
    report_progress("ct_second_tap sent");
    env.drain();

    // Each follower must start while its jumbo is still leaving, or the test missed its case
    foreach (jumbos[i])
      if (followers[i].captured && jumbos[i].captured && followers[i].tx_present_cycle >=
          jumbos[i].tx_present_cycle + line_cycles(slow, jumbos[i].length()) - 8)
        tb_log::error($sformatf("ct_second_tap: %s started after its jumbo had left",
                                followers[i].describe()));

    // Both frames of every pair cut through, none stomped
    foreach (env.model.frames[i])
      if (!env.model.frames[i].was_ct)
        tb_log::error($sformatf("ct_second_tap: %s did not cut through",
                                env.model.frames[i].describe()));
    if (env.scoreboard.cut_through[slow] != rounds || env.scoreboard.cut_through[other] != rounds)
      tb_log::error($sformatf("ct_second_tap: %0d and %0d frames cut through, expected %0d each",
                              env.scoreboard.cut_through[slow], env.scoreboard.cut_through[other],
                              rounds));
    if (env.scoreboard.stomps[slow] + env.scoreboard.stomps[other] != 0)
      tb_log::error("ct_second_tap: frames were stomped");
    tb_log::info($sformatf("ct_second_tap: %0d pairs", rounds));
  endtask

  // Short runts fill the eight places of each port, then good frames follow after a gap that
  // differs from round to round, so that some find the places full and some find one just freed
  task admit_fill();
    int rounds = 24;
    int round_cycles = 600;
    longint base;
    tb_admission admission = new(env.model, env.rx);
    tb_frame good[$];
    int refused_good = 0;
    int admitted_after_refusal = 0;
    int good_sent = 0;
    setup();
    for (int p = 0; p < NUM_PORTS; p++)
      flow_for(p, env.catalog.get(0, 0, 64, 0), (p + 1) % NUM_PORTS, (p % 2) ? 6 : 0, FWD_STORE);

    // Queue every round of every port, each port on its own gaps
    base = env.sys.cycle + 50;
    for (int r = 0; r < rounds; r++)
      for (int p = 0; p < NUM_PORTS; p++) begin
        longint start = base + longint'(r) * round_cycles + 5 * p;
        int fill = 8 + (r + p) % 3;
        int gap = (r * NUM_PORTS + p) % 80;
        for (int n = 0; n < fill; n++) begin
          tb_frame runt = env.catalog.get(0, 0, 64, 0);
          runt.resize(24);
          send_at(p, runt, (n == 0) ? start : -1);
        end
        for (int n = 0; n < 4; n++) begin
          tb_frame frame = env.catalog.get(0, 0, 64, 0);
          longint at = -1;
          if (n == 0) at = start + 3 * fill + gap;
          if (n == 3) at = start + 3 * fill + gap + 24 + 40;
          send_at(p, frame, at);
          good.push_back(frame);
          good_sent++;
        end
      end
    report_progress("admit_fill queued");
    fork
      open_outcomes(drop_bit(DROP_ADMIT) | drop_bit(DROP_LOOKUP_MISS));
    join_none
    env.drain();

    // Decide every frame by the replay of admission and the header records
    if ($test$plusargs("TRACE_ADMISSION")) admission.trace_until = base + round_cycles;
    admission.predict();
    for (int p = 0; p < NUM_PORTS; p++)
      tb_log::info($sformatf("admit_fill: port %0d refuses %0d frames, overflows %0d to %0d, %0d undecided",
                             p, admission.refused_count[p], admission.overflow_count[p][0],
                             admission.overflow_count[p][1], admission.either_count[p]));
    foreach (good[i]) begin
      if (!good[i].captured) refused_good++;
      else if (i > 0 && good[i - 1].ingress == good[i].ingress && !good[i - 1].captured)
        admitted_after_refusal++;
    end
    tb_log::info($sformatf("admit_fill: %0d good frames, %0d missing from TX, %0d admitted right behind a refused one",
                           good_sent, refused_good, admitted_after_refusal));
    tb_log::info($sformatf("admit_fill: %0d frames refused one cycle before a place freed, %0d admitted in the first cycle of a free place",
                           admission.refused_at_edge, admission.admitted_at_edge));
    if (admission.refused_at_edge == 0 || admission.admitted_at_edge == 0)
      tb_log::error("admit_fill: the gaps missed the cycle in which a place frees");
    if (refused_good == 0) tb_log::error("admit_fill: no good frame found the places full");
    if (admitted_after_refusal == 0)
      tb_log::error("admit_fill: no good frame was admitted right behind a refused one");
  endtask

  // Queue a frame that the RX MAC sends one beat per cycle, from a given cycle or right after
  // the frame before it
  function void send_at(int port, tb_frame frame, longint cycle);
    frame.ingress = port;
    frame.start_at = (cycle < 0) ? tb_time_t'(0) : env.time_model.lt(cycle);
    env.model.register(frame);
    env.rx[port].send_burst(frame);
  endfunction

  // Allow more outcomes to every frame from its first beat on, until a replay decides them after
  // the traffic. The flow order check at TX would otherwise take an earlier frame that the replay
  // drops for one that overtook it.
  task open_outcomes(tb_outcomes_t outcomes);
    int next = 0;
    forever begin
      @(posedge env.sys.clk);
      while (next < env.model.frames.size() && env.model.frames[next].started) begin
        env.model.frames[next].may |= outcomes;
        next++;
      end
    end
  endtask

  // Width of the booking time's nanoseconds in this build
`ifdef TB_BOOK_NS_W
  int booking_ns_width = `TB_BOOK_NS_W;
`else
  int booking_ns_width = 28;
`endif

  // A TX MAC stops for five sixths of the booking range with every queue of its port full, so that
  // the oldest departures wait past three quarters of the range. Once it takes beats again, every
  // held frame is due at once and must follow the one before it within the read lead.
  task tx_stall_long();
    int stalled = 2;
    int feeder = 1;
    int frames = 132 + 32 + 32 + 16;
    tb_frame templates[2];
    tb_frame sent[$];
    tb_queue_replay queues = new();
    tb_time_t range = tb_time_t'(1) << (booking_ns_width + TB_TIME_FRAC);
    longint stall_length = longint'(range * 5 / 6 / env.time_model.period());
    longint stall_from;
    longint read_lead = longint'((tb_time::from_latency(env.cfg.min_latency) +
                                  env.time_model.period() - 1) / env.time_model.period());
    longint counted;
    longint widest = 0;
    int after_stall = 0;
    setup();
    if (booking_ns_width > 22) begin
      tb_log::error($sformatf("tx_stall_long: the booking time is %0d bits wide, so the stall would take too long; run it in the narrow build",
                              booking_ns_width));
      return;
    end
    templates[0] = env.catalog.get(0, 0, 64, 0);
    templates[1] = env.catalog.get(1, 0, 64, 0);
    flow_for(feeder, templates[0], stalled, 0, FWD_STORE);
    flow_for(feeder, templates[1], stalled, 6, FWD_STORE);

    // Start the stall a few frames into a line-rate run of both classes
    stall_from = env.sys.cycle + 200;
    env.max_cycles = stall_from + stall_length + 200_000;
    env.tx[stalled].stall(stall_from, stall_length);
    env.scoreboard.late_ok[stalled] = 1;
    env.model.queue_full_ok[stalled] = 1;
    tb_log::info($sformatf("tx_stall_long: booking time of %0d bits, port %0d stalls in cycles %0d to %0d",
                           booking_ns_width, stalled, stall_from, stall_from + stall_length));
    for (int n = 0; n < frames; n++) begin
      tb_frame frame = templates[n % 2].copy();
      env.send(feeder, frame, (n == 0) ? env.time_model.lt(stall_from - 150) : tb_time_t'(0));
      sent.push_back(frame);
    end
    while (env.rx[feeder].busy()) @(posedge env.sys.clk);
    report_progress("tx_stall_long queued");
    while (env.sys.cycle < stall_from + stall_length) begin
      repeat (100_000) @(posedge env.sys.clk);
      report_progress("tx_stall_long stalled");
    end
    env.drain(4000, 1_000_000);

    // Drops against the replay of the port's queues
    queues.predict(env.model, env.scoreboard, stalled);
    env.regs.read_counter(stalled, COUNT_QUEUE_FULL_DROP, counted);
    tb_log::info($sformatf("tx_stall_long: %0d frames, QUEUE_FULL_DROP %0d, replay predicts %0d to %0d",
                           frames, counted, queues.dropped_low[0] + queues.dropped_low[1],
                           queues.dropped_high[0] + queues.dropped_high[1]));
    if (counted < queues.dropped_low[0] + queues.dropped_low[1] ||
        counted > queues.dropped_high[0] + queues.dropped_high[1])
      tb_log::error($sformatf("tx_stall_long: QUEUE_FULL_DROP of port %0d is %0d, expected %0d to %0d",
                              stalled, counted, queues.dropped_low[0] + queues.dropped_low[1],
                              queues.dropped_high[0] + queues.dropped_high[1]));

    // Every held frame follows the last beat of the one before it within the read lead
    for (int i = 1; i < env.scoreboard.departed[stalled].size(); i++) begin
      tb_frame frame = env.scoreboard.departed[stalled][i];
      longint gap = frame.tx_present_cycle - env.scoreboard.departed_cycle[stalled][i - 1];
      if (frame.tx_present_cycle < stall_from + stall_length) continue;
      after_stall++;
      if (gap > widest) widest = gap;
      if (gap > read_lead)
        tb_log::error($sformatf("tx_stall_long: %s presented %0d cycles after the frame before it ended, at most %0d allowed",
                                frame.describe(), gap, read_lead));
    end
    tb_log::info($sformatf("tx_stall_long: %0d frames left after the stall, widest gap %0d cycles (at most %0d)",
                           after_stall, widest, read_lead));
    if (after_stall < 132)
      tb_log::error($sformatf("tx_stall_long: only %0d frames left after the stall", after_stall));
    check_sticky_errors(32'h1, 32'h0);
  endtask

  // Cells that a frame of a given length takes in the buffer
  function int frame_cells(int length);
    return (length + 255) / 256;
  endfunction

  // Cells of the frames registered from an index on whose first beat came by a cycle
  function int cells_started(int first, longint cycle);
    int cells = 0;
    for (int i = first; i < env.model.frames.size(); i++)
      if (env.model.frames[i].started && env.model.frames[i].first_cycle <= cycle)
        cells += frame_cells(env.model.frames[i].length());
    return cells;
  endfunction

  // Read a free-cell register and check it against its bounds
  task check_cells(bit [15:0] address, string what, longint low_bound, longint high_bound,
                   output longint value);
    bit [31:0] data;
    string name = "FREE_CELLS";
    if (address == 16'h0804) name = "FREE_CELLS_LOW";
    env.apb.read(address, data);
    value = data;
    tb_log::info($sformatf("drop_storm: %s %s is %0d in cycle %0d, expected %0d to %0d", what, name,
                           value, env.sys.cycle, low_bound, high_bound));
    if (value < low_bound || value > high_bound)
      tb_log::error($sformatf("drop_storm: %s %s is %0d, expected %0d to %0d", what, name, value,
                              low_bound, high_bound));
  endtask

  // Allow more outcomes to every frame from its first beat on, in whatever order the ports start
  // their frames, until a replay decides them after the traffic
  task open_started(tb_outcomes_t outcomes);
    int first = 0;
    bit opened[$];
    forever begin
      @(posedge env.sys.clk);
      while (opened.size() < env.model.frames.size()) opened.push_back(0);
      for (int i = first; i < env.model.frames.size(); i++)
        if (env.model.frames[i].started && !opened[i]) begin
          env.model.frames[i].may |= outcomes;
          opened[i] = 1;
        end
      while (first < opened.size() && opened[first]) first++;
    end
  endtask

  // Every port sends a jumbo frame to a stalled egress whose best-effort queue is full, all of
  // them ending in the same cycle, so that the calendar drops them at once and waits for their
  // cells. From the second round on, each jumbo frame is followed by more and more 64-byte frames
  // to the same egress, which are dropped too. Each port sends 64-byte frames to another egress
  // at line rate before its jumbo frame and one beat per cycle after the frames to the stalled
  // egress, so that admission refuses some of them.
  task drop_storm();
    int stalled = 1;
    int feeder = 0;
    int rounds = 4;
    int lead_frames = 16;
    int burst_frames = 24;
    int other[NUM_PORTS];
    tb_frame fill = env.catalog.get(0, 0, 64, 0);
    tb_frame jumbo = env.catalog.get(0, 0, MAX_FRAME_BYTES, 1);
    tb_frame short_frame = env.catalog.get(1, 0, 64, 0);
    tb_frame short_dropped = env.catalog.get(0, 0, 64, 1);
    tb_frame to_stalled[$];
    tb_frame shorts[$];
    tb_admission admission = new(env.model, env.rx);
    tb_queue_replay queues = new();
    int fill_frames;
    int held_fill;
    int jumbo_cells;
    int expected_drops;
    int refused_total = 0;
    int burst_refused = 0;
    int stalled_out = 0;
    longint held_level;
    longint held_high;
    longint release_wait;
    longint stall_from;
    longint counted;
    longint lowest = NUM_CELLS;
    setup();

    // The stalled port holds its launcher, departure queue and best-effort queue, and four more
    // frames are dropped
    held_fill = queues.bookings + queues.waiting;
    fill_frames = held_fill + 4;
    held_level = NUM_CELLS - held_fill;

    // The specification does not say when a frame that the launcher holds gives back its cells,
    // so the four frames in the stalled launcher may have done so already
    held_high = held_level + 4;
    jumbo_cells = NUM_PORTS * frame_cells(MAX_FRAME_BYTES);
    expected_drops = fill_frames - held_fill;

    // Flows: the feeder fills the stalled port, every port sends jumbo frames there and 64-byte
    // frames to the next port that is not stalled
    flow_for(feeder, fill, stalled, 0, FWD_STORE);
    for (int p = 0; p < NUM_PORTS; p++) begin
      other[p] = (p + 1) % NUM_PORTS;
      if (other[p] == stalled) other[p] = (other[p] + 1) % NUM_PORTS;
      flow_for(p, jumbo, stalled, 0, FWD_STORE);
      flow_for(p, short_frame, other[p], (p % 2) ? 6 : 0, FWD_STORE);
    end

    // Stall the egress until the rounds are over, and let the replays decide the drops
    stall_from = env.sys.cycle + 100;
    env.tx[stalled].stall(stall_from, 1_000_000);
    env.scoreboard.late_ok[stalled] = 1;
    env.model.queue_full_ok[stalled] = 1;
    fork
      open_started(drop_bit(DROP_ADMIT) | drop_bit(DROP_LOOKUP_MISS));
    join_none
    tb_log::info($sformatf("drop_storm: port %0d stalls from cycle %0d, port %0d fills it with %0d frames",
                           stalled, stall_from, feeder, fill_frames));

    // Fill the stalled port
    env.wait_cycle(stall_from);
    for (int n = 0; n < fill_frames; n++) env.send(feeder, fill.copy());
    while (env.rx[feeder].busy()) @(posedge env.sys.clk);
    repeat (400) @(posedge env.sys.clk);
    env.regs.read_counter(stalled, COUNT_QUEUE_FULL_DROP, counted);
    report_progress($sformatf("drop_storm queues filled by cycle %0d with %0d frames dropped",
                              env.sys.cycle, counted));

    for (int r = 0; r < rounds; r++) begin
      int round_first = env.model.frames.size();
      int trailing = 2 * r;
      int round_shorts = shorts.size();
      int round_stalled = to_stalled.size();
      longint longest_hold = 0;
      longint start;
      longint last_beat;
      longint value;

      // Restart the watermark with only the held frames in the buffer. A port may keep a spare
      // cell, which the specification does not place, so each port is allowed one.
      env.apb.write(16'h0808, 32'h1);
      check_cells(16'h0804, $sformatf("round %0d restart", r), held_level - NUM_PORTS, held_high,
                  value);

      // Line-rate 64-byte frames on every port, then a jumbo frame on every port in one cycle,
      // then 64-byte frames back to back
      for (int p = 0; p < NUM_PORTS; p++)
        for (int n = 0; n < lead_frames; n++) begin
          tb_frame frame = short_frame.copy();
          env.send(p, frame);
          shorts.push_back(frame);
        end
      // Poll the level for as long as the dropped cells may wait: (N + 1) x C + 64 cycles after
      // the frames leave flight, which is at most the hold after the last beat of the last one
      release_wait = 8 * NUM_PORTS + 8 + 8 * trailing + 64 +
                     (NUM_PORTS + 1) * (jumbo_cells + NUM_PORTS * trailing);
      start = env.sys.cycle + 13 * lead_frames + 60;
      last_beat = start + MAX_FRAME_BYTES / 8 - 1;
      for (int p = 0; p < NUM_PORTS; p++) begin
        tb_frame frame = jumbo.copy();
        send_at(p, frame, start);
        to_stalled.push_back(frame);
        for (int n = 0; n < trailing; n++) begin
          frame = short_dropped.copy();
          send_burst(p, frame);
          to_stalled.push_back(frame);
        end

        // Start each port's burst up to seven cycles late, so that some port meets the cycle in
        // which a place frees
        for (int n = 0; n < burst_frames; n++) begin
          frame = short_frame.copy();
          if (n == 0) send_at(p, frame, last_beat + 8 * trailing + 1 + p % 8);
          else send_burst(p, frame);
          shorts.push_back(frame);
        end
      end
      expected_drops += NUM_PORTS * (1 + trailing);
      env.wait_cycle(start + 2);
      for (int j = round_stalled; j < to_stalled.size(); j++)
        if (to_stalled[j].length() == MAX_FRAME_BYTES &&
            (!to_stalled[j].started || to_stalled[j].first_cycle != start))
          tb_log::error($sformatf("drop_storm: %s started in cycle %0d, expected %0d",
                                  to_stalled[j].describe(), to_stalled[j].first_cycle, start));
      report_progress($sformatf("drop_storm round %0d: jumbo frames from cycle %0d to %0d, %0d more frames dropped behind each",
                                r, start, last_beat, trailing));

      // While the calendar waits for the cells, the level holds every jumbo frame less at most
      // one release per cycle since the last beats, and never less than every cell taken since
      // the restart
      env.wait_cycle(last_beat + 4);
      while (env.sys.cycle < last_beat + release_wait) begin
        longint cycle = env.sys.cycle;
        check_cells(16'h0800, $sformatf("round %0d storm", r),
                    held_level - cells_started(round_first, cycle + 8) - NUM_PORTS,
                    held_high - jumbo_cells + 2 * NUM_PORTS + (cycle + 8 - last_beat), value);
        if (value < lowest) lowest = value;
        repeat (120) @(posedge env.sys.clk);
      end

      // Once the 64-byte frames have left, every jumbo frame's cells are back
      foreach (env.rx[p]) while (env.rx[p].busy()) @(posedge env.sys.clk);
      env.drain(1500);
      check_cells(16'h0800, $sformatf("round %0d after", r), held_level - NUM_PORTS, held_high,
                  value);
      check_cells(16'h0804, $sformatf("round %0d after", r),
                  held_level - cells_started(round_first, env.sys.cycle) - NUM_PORTS,
                  held_high - jumbo_cells + 2 * NUM_PORTS, value);
      if (value < lowest) lowest = value;

      // How long the tail requests of the 64-byte frames waited behind the dropped frames
      for (int i = round_shorts; i < shorts.size(); i++)
        if (shorts[i].captured && shorts[i].tx_present_cycle - shorts[i].last_cycle > longest_hold)
          longest_hold = shorts[i].tx_present_cycle - shorts[i].last_cycle;
      tb_log::info($sformatf("drop_storm: round %0d, 64-byte frames left at most %0d cycles after their last beat",
                             r, longest_hold));
      report_progress($sformatf("drop_storm round %0d over in cycle %0d", r, env.sys.cycle));
    end

    // Let the stalled port go and drain it
    env.tx[stalled].stall(stall_from, env.sys.cycle + 50 - stall_from);
    tb_log::info($sformatf("drop_storm: port %0d stalled for %0d cycles", stalled,
                           env.sys.cycle + 50 - stall_from));
    env.drain(4000, 1_000_000);
    report_progress("drop_storm drained");

    // Decide admission exactly, then the queues of the stalled port, which has no departure
    // during the stall and so has exact verdicts
    admission.predict();
    queues.predict(env.model, env.scoreboard, stalled);
    for (int p = 0; p < NUM_PORTS; p++) begin
      env.regs.read_counter(p, COUNT_ADMIT_DROP, counted);
      tb_log::info($sformatf("drop_storm: port %0d ADMIT_DROP %0d, replay predicts %0d",
                             p, counted, admission.refused_count[p]));
      refused_total += admission.refused_count[p];
    end

    // Back-to-back 64-byte frames fill the eight places only where eight of them fit in the hold,
    // which is so in the large build and not in the small one
    foreach (shorts[i]) if (shorts[i].may == drop_bit(DROP_ADMIT)) burst_refused++;
    if (admission.hold + 6 >= 8 * 8 && burst_refused == 0)
      tb_log::error("drop_storm: admission refused no 64-byte frame, so the bursts missed the limit");
    tb_log::info($sformatf("drop_storm: %0d frames refused one cycle before a place freed, %0d admitted in the first cycle of a free place",
                           admission.refused_at_edge, admission.admitted_at_edge));
    if (admission.hold + 6 >= 8 * 8 && (admission.refused_at_edge == 0 ||
                                        admission.admitted_at_edge == 0))
      tb_log::error("drop_storm: the bursts missed the cycle in which a place frees");
    foreach (to_stalled[j]) begin
      if (to_stalled[j].may == drop_bit(DROP_ADMIT))
        tb_log::error($sformatf("drop_storm: %s was refused at admission, so it missed the storm",
                                to_stalled[j].describe()));
      if (to_stalled[j].captured) stalled_out++;
    end
    if (stalled_out != 0)
      tb_log::error($sformatf("drop_storm: %0d frames of the storm left the stalled port",
                              stalled_out));
    if (queues.dropped_low[0] != queues.dropped_high[0] || queues.dropped_low[1] != 0)
      tb_log::error($sformatf("drop_storm: the replay leaves %0d to %0d drops open",
                              queues.dropped_low[0], queues.dropped_high[0]));
    if (queues.dropped_low[0] != expected_drops)
      tb_log::error($sformatf("drop_storm: the replay drops %0d frames, expected %0d",
                              queues.dropped_low[0], expected_drops));
    env.regs.read_counter(stalled, COUNT_QUEUE_FULL_DROP, counted);
    tb_log::info($sformatf("drop_storm: QUEUE_FULL_DROP of port %0d is %0d, replay predicts %0d",
                           stalled, counted, queues.dropped_low[0]));
    if (counted != queues.dropped_low[0])
      tb_log::error($sformatf("drop_storm: QUEUE_FULL_DROP of port %0d is %0d, expected %0d",
                              stalled, counted, queues.dropped_low[0]));

    // No frame went without a cell, and the free list stayed above the reserve
    for (int p = 0; p < NUM_PORTS; p++) begin
      tb_counter_e checked[3] = '{COUNT_NO_CELL_DROP, COUNT_RESERVE_DROP, COUNT_OVERFLOW_DROP};
      foreach (checked[c]) begin
        env.regs.read_counter(p, checked[c], counted);
        if (counted != 0)
          tb_log::error($sformatf("drop_storm: %s of port %0d is %0d, expected 0",
                                  checked[c].name(), p, counted));
      end
    end
    tb_log::info($sformatf("drop_storm: %0d rounds, %0d frames to the stalled port, %0d 64-byte frames to the others, %0d refused, lowest free-cell level read %0d of %0d",
                           rounds, to_stalled.size(), shorts.size(), refused_total, lowest, NUM_CELLS));
    check_sticky_errors((env.scoreboard.late_low[stalled] != 0) ? 32'h1 : 32'h0,
                        (env.scoreboard.late_low[stalled] != env.scoreboard.late_high[stalled]) ?
                        32'h1 : 32'h0);
  endtask
