// Cover point tests

  task run_cover(string name, output bit found);
    found = 1;
    case (name)
      "reserve": reserve();
      "time_range": time_range();
      "no_cell": no_cell();
      "header_queue": header_queue();
      "tod_rollover": tod_rollover();
      "staging_overflow": staging_overflow();
      "tap_fault": tap_fault();
      "drop_late": drop_late();
      "dropped_burst": dropped_burst();
      default: found = 0;
    endcase
  endtask

  // Best-effort frames dropped while the reserve exceeds every free cell, then passed again
  task reserve();
    tb_frame best_effort = env.catalog.get(0, 0, 128, 0);
    tb_frame protected_frame = env.catalog.get(1, 0, 128, 0);
    int reset_reserve;
    setup();
    reset_reserve = env.cfg.protected_reserve;
    flow_for(2, best_effort, 3, 0, FWD_STORE);
    flow_for(2, protected_frame, 3, 6, FWD_STORE);

    // Raise the reserve above the whole buffer
    env.cfg.protected_reserve = NUM_CELLS + 1;
    env.regs.write_latencies();
    env.model.cells_low = 1;
    for (int n = 0; n < 4; n++) begin
      env.send(2, best_effort.copy());
      env.send(2, protected_frame.copy());
    end
    report_progress("reserve above the buffer");
    env.drain();

    // Restore it, so every frame passes
    env.cfg.protected_reserve = reset_reserve;
    env.regs.write_latencies();
    env.model.cells_low = 0;
    for (int n = 0; n < 4; n++) begin
      env.send(2, best_effort.copy());
      env.send(2, protected_frame.copy());
    end
    report_progress("reserve restored");
    env.drain();
  endtask

  // Base times out of the conversion range, from software and from a PON commit
  task time_range();
    hfg_regs_pkg::address_t conv_lt_registers[3] = '{
        hfg_regs_pkg::ADDR_CONV_LT_FRAC, hfg_regs_pkg::ADDR_CONV_LT_NS_LO,
        hfg_regs_pkg::ADDR_CONV_LT_NS_HI};
    bit [31:0] value;
    int polls = 0;
    tb_frame frame = env.catalog.get(0, 0, 128, 0);
    setup();
    flow_for(0, frame, 1, 0, FWD_STORE);

    // Convert a ToD 2^47 s away from now
    env.apb.write(hfg_regs_pkg::ADDR_CONV_TOD_FRAC, 32'h0);
    env.apb.write(hfg_regs_pkg::ADDR_CONV_TOD_NS, 32'h0);
    env.apb.write(hfg_regs_pkg::ADDR_CONV_TOD_SEC_LO, 32'h0);
    env.apb.write(hfg_regs_pkg::ADDR_CONV_TOD_SEC_HI, 32'h8000);
    env.apb.write(hfg_regs_pkg::ADDR_TIME_COMMAND, 32'h8);
    do begin
      env.apb.read(hfg_regs_pkg::ADDR_TIME_STATUS, value);
      polls++;
    end while (!value[2] && polls < 100);
    tb_log::info($sformatf("time_range: TIME_STATUS %08h after %0d reads", value, polls));
    if (!value[2] || !value[3])
      tb_log::error($sformatf("time_range: TIME_STATUS %08h, expected conversion done and error",
                              value));
    foreach (conv_lt_registers[i]) begin
      env.apb.read(conv_lt_registers[i], value);
      if (value != 0)
        tb_log::error($sformatf("time_range: CONV_LT word %0d is %08h, expected 0", i, value));
    end
    check_sticky_errors(32'h20);

    // Commit an enabled PON pattern with the same base
    env.apb.write(hfg_regs_pkg::ADDR_PON_INDEX, 32'h0);
    env.apb.write(hfg_regs_pkg::ADDR_PON_CTRL, {16'h0042, 16'h1});
    env.apb.write(hfg_regs_pkg::ADDR_PON_PERIOD_FRAC, 32'h0);
    env.apb.write(hfg_regs_pkg::ADDR_PON_PERIOD_NS, 32'd10_000);
    env.apb.write(hfg_regs_pkg::ADDR_PON_OFFSET, 32'h0);
    env.apb.write(hfg_regs_pkg::ADDR_PON_BYTES, 32'd512);
    env.apb.write(hfg_regs_pkg::ADDR_PON_BASE_FRAC, 32'h0);
    env.apb.write(hfg_regs_pkg::ADDR_PON_BASE_NS, 32'h0);
    env.apb.write(hfg_regs_pkg::ADDR_PON_BASE_SEC_LO, 32'h0);
    env.apb.write(hfg_regs_pkg::ADDR_PON_BASE_SEC_HI, 32'h8000);
    env.apb.write(hfg_regs_pkg::ADDR_PON_COMMIT, 32'h1);
    env.regs.wait_pon_idle();
    check_sticky_errors(32'h40);

    // Check that traffic still passes and no grant request appears
    for (int n = 0; n < 4; n++) env.send(0, frame.copy());
    report_progress("time_range traffic");
    env.drain();
    if (env.olt.presented != 0)
      tb_log::error($sformatf("time_range: a refused pattern presented %0d grant requests",
                              env.olt.presented));
  endtask

  // Protected jumbo frames to one stalled egress until the buffer runs out of cells
  task no_cell();
    int stalled = 1;
    int senders[$] = '{0, 2, 3, 4};
    longint stall_length = longint'((tb_time_t'(60_000) * TB_NS + env.time_model.period() - 1) /
                                    env.time_model.period());
    longint stall_from;
    longint traffic_end;
    longint counted;
    longint no_cell_drops = 0;
    tb_frame jumbo = env.catalog.get(0, 0, 9600, 0);
    setup();
    foreach (senders[i]) flow_for(senders[i] % NUM_PORTS, jumbo, stalled, 6, FWD_STORE);

    // Allow resource drops and late launches on the stalled port
    stall_from = env.sys.cycle + 200;
    traffic_end = stall_from + stall_length;
    env.tx[stalled].stall(stall_from, stall_length);
    env.scoreboard.late_ok[stalled] = 1;
    env.model.queue_full_ok[stalled] = 1;
    env.model.allow_resource_drops = 1;
    tb_log::info($sformatf("no_cell: port %0d stalls in cycles %0d to %0d", stalled, stall_from,
                           traffic_end));

    // Keep every sender busy until the stall ends
    while (env.sys.cycle < traffic_end) begin
      @(posedge env.sys.clk);
      foreach (senders[i])
        if (env.rx[senders[i] % NUM_PORTS].queue.size() < 2) env.send(senders[i] % NUM_PORTS,
                                                                      jumbo.copy());
      if (env.sys.cycle % 20000 == 0) report_progress("no_cell");
    end
    report_progress("no_cell traffic ended");
    env.drain(4000, 2_000_000);

    // Require a frame that found no free cell
    foreach (senders[i]) begin
      env.regs.read_counter(senders[i] % NUM_PORTS, COUNT_NO_CELL_DROP, counted);
      no_cell_drops += counted;
    end
    tb_log::info($sformatf("no_cell: NO_CELL_DROP %0d over the senders", no_cell_drops));
    if (no_cell_drops == 0) tb_log::error("no_cell: the stall never ran the buffer out of cells");
    check_sticky_errors(32'h8, 32'h1);
  endtask

  // Short frames with a complete key back to back, so that the good frames behind them find the
  // header records full
  int header_ports_done;

  task header_queue();
    int rounds = 12;
    tb_admission admission = new(env.model, env.rx);
    tb_frame untagged = env.catalog.get(0, 0, 64, 0);
    tb_frame one_tag = env.catalog.get(1, 0, 128, 0);
    int overflow_good = 0;
    int overflow_short = 0;
    int misses_low[NUM_PORTS] = '{default: 0};
    int misses_high[NUM_PORTS] = '{default: 0};
    setup();

    // Frames that wait behind earlier frames of their port are decided late, so store them longer
    env.cfg.sf_latency = 32'h0200_0000;
    env.regs.write_latencies();
    for (int p = 0; p < NUM_PORTS; p++) begin
      flow_for(p, untagged, (p + 1) % NUM_PORTS, 6, FWD_STORE);
      flow_for(p, one_tag, (p + 2) % NUM_PORTS, 0, FWD_STORE);
    end
    fork
      open_outcomes(drop_bit(DROP_ADMIT) | drop_bit(DROP_LOOKUP_MISS));
    join_none

    // Run the rounds of every port at once
    header_ports_done = 0;
    for (int p = 0; p < NUM_PORTS; p++) begin
      automatic int port = p;
      fork
        header_rounds(port, rounds, untagged, one_tag);
      join_none
    end
    while (header_ports_done < NUM_PORTS) @(posedge env.sys.clk);
    report_progress("header_queue sent");
    env.drain();

    // Decide every frame by the replay of admission and the header records
    if ($test$plusargs("TRACE_ADMISSION")) admission.trace_until = env.sys.cycle;
    admission.predict();
    foreach (admission.frames[i]) begin
      tb_frame frame = admission.frames[i];
      if (admission.refused[i] || !frame.key_complete) continue;
      if (admission.overflow_low[i] || !frame.hit) misses_low[frame.ingress]++;
      if (admission.overflow_high[i] || !frame.hit) misses_high[frame.ingress]++;
      if (!admission.overflow_low[i]) continue;
      if (frame.length() >= MIN_FRAME_BYTES) overflow_good++;
      else overflow_short++;
    end

    // Overflow frames and frames without a matching entry are lookup misses
    for (int p = 0; p < NUM_PORTS; p++) begin
      longint missed;
      env.regs.read_counter(p, COUNT_LOOKUP_MISS, missed);
      tb_log::info($sformatf("header_queue: port %0d refuses %0d frames, overflows %0d to %0d, counted %0d LOOKUP_MISS",
                             p, admission.refused_count[p], admission.overflow_count[p][0],
                             admission.overflow_count[p][1], missed));
      if (missed < misses_low[p] || missed > misses_high[p])
        tb_log::error($sformatf("header_queue: LOOKUP_MISS of port %0d is %0d, expected %0d to %0d",
                                p, missed, misses_low[p], misses_high[p]));
    end
    tb_log::info($sformatf("header_queue: %0d good and %0d short frames certainly overflowed",
                           overflow_good, overflow_short));
    if (overflow_good == 0)
      tb_log::error("header_queue: no good frame certainly overflowed the header records");

    // Every good frame that neither found admission full nor overflowed leaves intact
    foreach (admission.frames[i]) begin
      tb_frame frame = admission.frames[i];
      if (frame.length() < MIN_FRAME_BYTES || admission.refused[i] || admission.overflow_high[i])
        continue;
      if (!frame.captured)
        tb_log::error($sformatf("header_queue: good %s was admitted, did not overflow and never left",
                                frame.describe()));
    end
  endtask

  // Rounds of one port: three to seven short frames, one or two good frames right behind them,
  // then a pause long enough for every frame to leave admission
  task header_rounds(int port, int rounds, tb_frame untagged, tb_frame one_tag);
    for (int r = 0; r < rounds; r++) begin
      int short_frames = 3 + (r + port) % 5;
      int good_frames = 1 + (r + port) % 2;

      // Untagged 16-byte and tagged 24-byte frames, two and three beats with a complete key. The
      // FCS of a 16-byte frame covers its EtherType, so it matches no entry.
      for (int n = 0; n < short_frames; n++) begin
        tb_frame frame = ((n + r) % 3 == 2) ? one_tag.copy() : untagged.copy();
        frame.tag_offset = -1;
        frame.resize((frame.tags == 0) ? 16 : 24);
        send_burst(port, frame);
      end
      for (int n = 0; n < good_frames; n++)
        send_burst(port, (n % 2 == 0) ? untagged.copy() : one_tag.copy());
      while (env.rx[port].busy()) @(posedge env.sys.clk);
      repeat (admission_hold + 16 + 3 * r) @(posedge env.sys.clk);
    end
    header_ports_done++;
  endtask

  // Read a snapshot and return its ToD seconds and nanoseconds
  task snapshot_tod(output longint unsigned sec, output int unsigned tod_ns);
    bit [31:0] words[4];
    env.apb.write(hfg_regs_pkg::ADDR_TIME_COMMAND, 32'h4);
    for (int i = 0; i < 4; i++)
      env.apb.read(hfg_regs_pkg::ADDR_SNAP_TOD_FRAC + 16'(4 * i), words[i]);
    sec = {words[3][15:0], words[2]};
    tod_ns = words[1];
  endtask

  // Traffic on every port booked while the ToD seconds roll over
  task tod_rollover();
    longint unsigned base_sec = 48'h0_7FFF_FFFF;
    longint unsigned sec;
    int unsigned tod_ns;
    tb_time_t rollover;
    tb_time_t traffic_end;
    tb_frame stored[$];
    tb_frame cut[$];
    int spanning = 0;
    setup();
    kinds(stored, 0);
    kinds(cut, 1);
    foreach (stored[i]) begin
      flow_for(0, stored[i], 1, 6, FWD_STORE);
      flow_for(2, stored[i], 3, 0, FWD_STORE);
    end
    foreach (cut[i]) flow_for(4, cut[i], 0, 7, FWD_CUT_THROUGH, 1518);

    // Put the next second 20 us ahead
    load_tod(tb_time::tod_value(base_sec, 999_980_000, 32'h0));
    rollover = env.time_model.lt(env.sys.cycle) +
               (tb_time::tod_value(base_sec + 1, 0, 0) - env.time_model.tod(env.sys.cycle));
    traffic_end = rollover + ns(6_000);
    tb_log::info($sformatf("tod_rollover: seconds roll over at LT %s", tb_time::show(rollover)));

    // Keep three ports at line rate from 8 us before the rollover to 6 us after it
    wait_lt(rollover - ns(8_000));
    while (env.time_model.lt(env.sys.cycle) < traffic_end) begin
      @(posedge env.sys.clk);
      if (env.rx[0].queue.size() < 2) env.send(0, pick_from(stored));
      if (env.rx[2].queue.size() < 2) env.send(2, pick_from(stored));
      if (env.rx[4].queue.size() < 2) begin
        tb_frame frame = pick_from(cut);
        while (frame.length() > 1518) frame = pick_from(cut);
        env.send(4, frame);
      end
    end
    report_progress("tod_rollover traffic ended");

    // The snapshot must show the next second, and the ToD must still follow LT
    snapshot_tod(sec, tod_ns);
    tb_log::info($sformatf("tod_rollover: snapshot ToD %0d s %0d ns", sec, tod_ns));
    if (sec != base_sec + 1 || tod_ns >= 1_000_000_000)
      tb_log::error($sformatf("tod_rollover: snapshot ToD %0d s %0d ns, expected %0d s and under 10^9 ns",
                              sec, tod_ns, base_sec + 1));
    check_snapshot();
    env.drain();

    // Require frames that were booked before the rollover and left after it
    foreach (env.model.frames[i]) begin
      tb_frame frame = env.model.frames[i];
      if (frame.captured && frame.tail_lt < rollover && frame.tx_present_lt > rollover) spanning++;
    end
    tb_log::info($sformatf("tod_rollover: %0d frames arrived before the rollover and left after it",
                           spanning));
    if (spanning == 0) tb_log::error("tod_rollover: no frame was booked across the rollover");
  endtask

  // Give frames more outcomes from their first beat on, by whether they go to one egress
  task open_by_egress(int egress, tb_outcomes_t to_egress, tb_outcomes_t to_others);
    int next = 0;
    forever begin
      @(posedge env.sys.clk);
      while (next < env.model.frames.size() && env.model.frames[next].started) begin
        tb_frame frame = env.model.frames[next];
        if (frame.hit && frame.egress == egress) frame.may |= to_egress;
        else if (frame.hit) frame.may |= to_others;
        next++;
      end
    end
  endtask

  // A stalled egress whose queues are full drops jumbo frames from every other port at once, with
  // short frames and fragments right behind them. Dropped lists never hold a tail record, so every
  // frame leaves flight on time and no frame may overflow staging.
  task staging_overflow();
    int stalled = 1;
    longint stall_length = longint'((tb_time_t'(80_000) * TB_NS + env.time_model.period() - 1) /
                                    env.time_model.period());
    longint stall_from;
    longint fill_end;
    longint traffic_end;
    longint counted;
    longint overflows = 0;
    int senders[$];
    tb_frame jumbo = env.catalog.get(0, 0, 9600, 0);
    tb_frame jumbo_other = env.catalog.get(0, 0, 9600, 1);
    tb_frame short_frame = env.catalog.get(1, 0, 64, 0);
    tb_frame short_other = env.catalog.get(0, 0, 64, 1);
    tb_admission admission = new(env.model, env.rx);
    setup();

    // Each sender also feeds its own other egress, the next port that is not stalled
    for (int p = 0; p < NUM_PORTS; p++)
      if (p != stalled) begin
        int other = (p + 1) % NUM_PORTS;
        if (other == stalled) other = (other + 1) % NUM_PORTS;
        senders.push_back(p);
        flow_for(p, jumbo, stalled, 6, FWD_STORE);
        flow_for(p, short_frame, stalled, 6, FWD_STORE);
        flow_for(p, jumbo_other, other, 0, FWD_STORE);
        flow_for(p, short_other, other, 0, FWD_STORE);
      end

    // Stall the egress, allow its queues to fill, and let any frame find no cell
    stall_from = env.sys.cycle + 100;
    traffic_end = stall_from + stall_length * 3 / 4;
    fill_end = stall_from + stall_length / 8;
    env.tx[stalled].stall(stall_from, stall_length);
    env.scoreboard.late_ok[stalled] = 1;
    env.model.queue_full_ok[stalled] = 1;
    tb_log::info($sformatf("staging_overflow: port %0d stalls in cycles %0d to %0d", stalled,
                           stall_from, stall_from + stall_length));
    fork
      open_by_egress(stalled, drop_bit(DROP_NO_CELL), drop_bit(DROP_NO_CELL));
      open_outcomes(drop_bit(DROP_ADMIT) | drop_bit(DROP_LOOKUP_MISS));
    join_none

    // Fill the stalled port's queues with short frames
    while (env.sys.cycle < fill_end) begin
      @(posedge env.sys.clk);
      foreach (senders[i])
        if (env.rx[senders[i]].queue.size() < 2) env.send(senders[i], short_frame.copy());
    end
    report_progress("staging_overflow queues filled");

    // Then a jumbo frame to the stalled port, aligned on every sender, and right behind it a short
    // frame to the same port, seven 24-byte fragments and, once the short frame has left
    // admission, a jumbo frame to another port
    while (env.sys.cycle < traffic_end) begin
      longint start;
      foreach (senders[i]) while (env.rx[senders[i]].busy()) @(posedge env.sys.clk);
      @(posedge env.sys.clk);
      foreach (senders[i]) begin
        env.send(senders[i], jumbo.copy());
        send_burst(senders[i], short_frame.copy());
        for (int n = 0; n < 7; n++) begin
          tb_frame fragment = short_other.copy();
          fragment.tag_offset = -1;
          fragment.resize(24);
          send_burst(senders[i], fragment);
        end
      end

      // Wait for the short frames to end, then start the jumbo frames after the hold
      foreach (senders[i]) while (env.rx[senders[i]].busy()) @(posedge env.sys.clk);
      start = env.sys.cycle + admission_hold - 16;
      foreach (senders[i]) send_at(senders[i], jumbo_other.copy(), start);
      report_progress("staging_overflow round queued");
    end
    report_progress("staging_overflow traffic ended");
    env.wait_cycle(stall_from + stall_length);
    env.drain(4000, 2_000_000);

    // Decide admission and the header records of the fragments by their replay
    admission.predict();

    // Require that no frame overflowed staging
    for (int p = 0; p < NUM_PORTS; p++) begin
      longint no_cell;
      longint queue_full;
      env.regs.read_counter(p, COUNT_OVERFLOW_DROP, counted);
      env.regs.read_counter(p, COUNT_NO_CELL_DROP, no_cell);
      env.regs.read_counter(p, COUNT_QUEUE_FULL_DROP, queue_full);
      tb_log::info($sformatf("staging_overflow: port %0d counts %0d OVERFLOW_DROP, %0d NO_CELL_DROP, %0d QUEUE_FULL_DROP",
                             p, counted, no_cell, queue_full));
      overflows += counted;
    end
    tb_log::info($sformatf("staging_overflow: OVERFLOW_DROP %0d over the senders", overflows));
    if (overflows != 0)
      tb_log::error($sformatf("staging_overflow: %0d frames overflowed staging, expected none",
                              overflows));
    check_sticky_errors(32'h0, 32'hD);
  endtask

  // Frames that one TX port sent while its scoreboard was detached
  tb_capture watched[$];

  // Collect every frame of one TX port, as its MAC takes the beats
  task watch_tx(int port);
    tb_capture capture = null;
    forever begin
      @(posedge env.sys.clk);
      if (env.tx[port].vif.tvalid === 1'b1 && env.tx[port].vif.tready === 1'b1) begin
        if (capture == null) begin
          capture = new();
          capture.egress = port;
          capture.accept_cycle = env.sys.cycle;
        end
        for (int i = 0; i < KEEP_W; i++)
          if (env.tx[port].vif.tkeep[i]) capture.data.push_back(env.tx[port].vif.tdata[8*i+:8]);
        if (env.tx[port].vif.tlast === 1'b1) begin
          watched.push_back(capture);
          capture = null;
        end
      end
    end
  endtask

  // A cut-through jumbo frame whose TX MAC stops a little after the launch while its ingress
  // keeps receiving. The scoreboard expects whole frames, so the stalled port is watched here.
  task tap_fault();
    int ingress = 0;
    int stalled = 1;
    int other = 2;
    longint stall_length = longint'((tb_time_t'(5_000) * TB_NS + env.time_model.period() - 1) /
                                    env.time_model.period());
    longint stall_from;
    longint counted;
    tb_frame jumbo = env.catalog.get(0, 0, 9600, 1);
    tb_frame follow = env.catalog.get(0, 0, 1518, 0);
    tb_frame followers[$];
    tb_frame dry;
    setup();
    flow_for(ingress, jumbo, stalled, 7, FWD_CUT_THROUGH);
    flow_for(ingress, follow, other, 6, FWD_STORE);
    env.scoreboard.allow_tap_faults = 1;
    env.tx[stalled].scoreboard = null;
    watched.delete();
    fork
      watch_tx(stalled);
    join_none

    // Send the jumbo frame, with stored frames to another port right behind it
    env.send(ingress, jumbo);
    for (int n = 0; n < 8; n++) begin
      followers.push_back(follow.copy());
      env.send(ingress, followers[n]);
    end

    // Stop the MAC 40 cycles after the first beat is presented
    while (env.tx[stalled].current == null) @(posedge env.sys.clk);
    stall_from = env.sys.cycle + 40;
    env.tx[stalled].stall(stall_from, stall_length);
    tb_log::info($sformatf("tap_fault: port %0d stalls in cycles %0d to %0d", stalled, stall_from,
                           stall_from + stall_length));
    env.wait_cycle(stall_from + stall_length);
    env.drain();
    report_progress("tap_fault drained");

    // Exactly one frame left the stalled port, cut short and stomped
    if (watched.size() != 1) begin
      tb_log::error($sformatf("tap_fault: %0d frames left port %0d, expected the stomped jumbo only",
                              watched.size(), stalled));
      return;
    end
    check_cut_short(watched[0], jumbo, "after the tap fault");

    // Every later frame of the ingress left as usual
    foreach (followers[i])
      if (!followers[i].captured)
        tb_log::error($sformatf("tap_fault: %s behind the jumbo frame never left",
                                followers[i].describe()));

    // One tap fault, on the ingress port only
    for (int p = 0; p < NUM_PORTS; p++) begin
      env.regs.read_counter(p, COUNT_TAP_FAULT, counted);
      tb_log::info($sformatf("tap_fault: TAP_FAULT of port %0d is %0d", p, counted));
      if (counted != ((p == ingress) ? 1 : 0))
        tb_log::error($sformatf("tap_fault: TAP_FAULT of port %0d is %0d, expected %0d", p, counted,
                                (p == ingress) ? 1 : 0));
    end
    check_sticky_errors(32'h4);

    // An ingress MAC that idles in most cycles of a cut-through frame, so the tap runs dry
    env.rx[ingress].idle_percent = 60;
    dry = env.catalog.get(0, 0, 1518, 1);
    send_spaced(ingress, dry);
    env.rx[ingress].idle_percent = 0;
    env.drain();
    report_progress("tap_fault dry tap drained");
    if (watched.size() != 2)
      tb_log::error($sformatf("tap_fault: %0d frames left port %0d, expected the stomped jumbo and a frame whose tap ran dry",
                              watched.size(), stalled));
    else check_cut_short(watched[1], dry, "after the tap ran dry");
    check_sticky_errors(32'h0);

    // Frames whose taps fault close to their late launch
    fault_at_launch(ingress, other, stalled);
  endtask

  // A cut-through frame longer than its flow's MAX_LEN keeps the launcher's tap until it has sent
  // MAX_LEN bytes, then lets go of it at once. The MAC holds it, so a long frame from another
  // ingress attaches late, is already due and launches with its first beat. Its ingress keeps
  // receiving, so its tap faults once it trails by 30 chunks. The stall grows by a cycle in each
  // round, which moves the attach across the fault: before it the long frame is dropped, after it
  // the frame leaves stomped with the beats taken, or whole when the tap no longer trails.
  task fault_at_launch(int ingress, int ahead_ingress, int stalled);
    int rounds = 12;
    longint first_stall = 130;
    int dropped = 0;
    int stomped = 0;
    int whole = 0;
    int empty_ends = 0;
    bit faulted = 0;
    bit late = 0;
    int ahead_max_len = 64;
    tb_frame ahead = env.catalog.get(0, 0, 128, 1);
    flow_for(ahead_ingress, ahead, stalled, 7, FWD_CUT_THROUGH, ahead_max_len);

    for (int round = 0; round < rounds; round++) begin
      tb_frame first = ahead.copy();
      tb_frame behind = env.catalog.get(0, 0, 1518, 1);
      int earlier = watched.size();
      longint stall_from;
      longint faults_before;
      longint faults_after;
      tb_time_t start;
      env.regs.read_counter(ingress, COUNT_TAP_FAULT, faults_before);

      // Hold the MAC a few beats into the first frame, and send the long one right behind it
      env.send(ahead_ingress, first);
      while (env.tx[stalled].current == null) @(posedge env.sys.clk);
      stall_from = env.sys.cycle + 3;
      env.tx[stalled].stall(stall_from, first_stall + round);
      repeat (10) @(posedge env.sys.clk);
      env.send(ingress, behind);
      env.drain();
      env.regs.read_counter(ingress, COUNT_TAP_FAULT, faults_after);

      // The first frame always leaves cut at its MAX_LEN and stomped
      if (watched.size() == earlier) begin
        tb_log::error($sformatf("fault_at_launch: round %0d, %s never left", round,
                                first.describe()));
        continue;
      end
      if (watched[earlier].data.size() != ahead_max_len)
        tb_log::error($sformatf("fault_at_launch: round %0d, %s left with %0d bytes, expected its MAX_LEN of %0d",
                                round, first.describe(), watched[earlier].data.size(),
                                ahead_max_len));
      check_cut_short(watched[earlier], first, "at its MAX_LEN");

      // The long frame is dropped on a fault, or leaves stomped after one, or whole without one
      if (watched.size() > earlier + 2)
        tb_log::error($sformatf("fault_at_launch: round %0d, %0d frames left port %0d, expected two at most",
                                round, watched.size() - earlier, stalled));
      if (watched.size() == earlier + 1) begin
        dropped++;
        if (faults_after != faults_before + 1)
          tb_log::error($sformatf("fault_at_launch: round %0d, %s was dropped and TAP_FAULT of port %0d rose by %0d, expected 1",
                                  round, behind.describe(), ingress, faults_after - faults_before));
      end else begin
        tb_capture capture = watched[earlier+1];
        start = env.model.departure(behind);
        if (capture.data.size() < behind.length()) begin
          stomped++;
          if (capture.data.size() % 8 == 4) empty_ends++;
          check_cut_short(capture, behind, "at a tap fault near its launch");
          if (faults_after != faults_before + 1)
            tb_log::error($sformatf("fault_at_launch: round %0d, %s was stomped and TAP_FAULT of port %0d rose by %0d, expected 1",
                                    round, behind.describe(), ingress, faults_after - faults_before));
        end else begin
          whole++;
          check_whole(capture, behind, "fault_at_launch");
          if (faults_after != faults_before)
            tb_log::error($sformatf("fault_at_launch: round %0d, %s left whole and TAP_FAULT of port %0d rose by %0d, expected 0",
                                    round, behind.describe(), ingress, faults_after - faults_before));
        end
        env.scoreboard.note_late(behind, capture, start, start);
        late |= behind.late;
      end
      faulted |= faults_after != faults_before;
      tb_log::info($sformatf("fault_at_launch: round %0d, stall of %0d cycles, %0d frames left, TAP_FAULT of port %0d rose by %0d",
                             round, first_stall + round, watched.size() - earlier, ingress,
                             faults_after - faults_before));
    end

    // Report the outcomes, and the late launches and faults in the sticky errors
    tb_log::info($sformatf("fault_at_launch: %0d dropped, %0d stomped (%0d ending in a beat of four bytes), %0d whole",
                           dropped, stomped, empty_ends, whole));
    check_sticky_errors((late ? 32'h1 : 32'h0) | (faulted ? 32'h4 : 32'h0),
                        (env.scoreboard.late_high[stalled] != env.scoreboard.late_low[stalled]) ?
                            32'h1 : 32'h0);
  endtask

  // Check a frame that left unchanged on a port that the scoreboard does not watch, and count it
  function void check_whole(tb_capture capture, tb_frame frame, string what);
    int stalled = capture.egress;
    if (capture.data.size() != frame.length()) begin
      tb_log::error($sformatf("%s: %s left with %0d bytes, expected %0d", what, frame.describe(),
                              capture.data.size(), frame.length()));
      return;
    end
    foreach (frame.data[i])
      if (capture.data[i] != frame.data[i]) begin
        tb_log::error($sformatf("%s: byte %0d of %s is %02h, expected %02h", what, i,
                                frame.describe(), capture.data[i], frame.data[i]));
        return;
      end

    // Count it for the counter check as a cut-through frame
    frame.captured = 1;
    frame.was_ct = 1;
    env.scoreboard.captured++;
    env.scoreboard.tx_frames[stalled]++;
    env.scoreboard.tx_frames_epoch[stalled]++;
    env.scoreboard.tx_bytes[stalled] += capture.data.size();
    env.scoreboard.tx_bytes_epoch[stalled] += capture.data.size();
  endfunction

  // Check a cut-through frame that left cut short and stomped, and count it as such
  function void check_cut_short(tb_capture stomped, tb_frame frame, string reason);
    int length = stomped.data.size();
    int stalled = stomped.egress;
    bit intact = 1;
    bit [31:0] fcs;
    tb_log::info($sformatf("tap_fault: %0d of %0d bytes left port %0d %s, the last beat holds %0d bytes",
                           length, frame.length(), stalled, reason,
                           (length % 8 == 0) ? 8 : length % 8));
    if (length >= frame.length() || length < 8 || (length % 8 != 0 && length % 8 != 4))
      tb_log::error($sformatf("tap_fault: the frame stomped %s has %0d bytes, expected whole beats, or whole beats and four bytes, short of %0d",
                              reason, length, frame.length()));
    for (int i = 0; i < length - 4 && i < frame.length(); i++)
      if (intact && stomped.data[i] != frame.data[i]) begin
        tb_log::error($sformatf("tap_fault: byte %0d of the frame stomped %s is %02h, expected %02h",
                                i, reason, stomped.data[i], frame.data[i]));
        intact = 0;
      end
    fcs = tb_crc::crc(stomped.data, 0, length - 4);
    for (int i = 0; i < 4; i++)
      if (stomped.data[length-4+i] != ~fcs[8*i+:8])
        tb_log::error($sformatf("tap_fault: FCS byte %0d of the frame stomped %s is %02h, expected the inverted %02h",
                                i, reason, stomped.data[length-4+i], ~fcs[8*i+:8]));

    // Count it for the counter check as a stomped cut-through frame
    frame.captured = 1;
    frame.was_ct = 1;
    env.scoreboard.captured++;
    env.scoreboard.tx_frames[stalled]++;
    env.scoreboard.tx_frames_epoch[stalled]++;
    env.scoreboard.tx_bytes[stalled] += length;
    env.scoreboard.tx_bytes_epoch[stalled] += length;
    env.scoreboard.stomps[stalled]++;
    env.scoreboard.stomps_epoch[stalled]++;
  endfunction

  // A best-effort frame waits behind a launch that the MAC holds until its guard limit before a
  // window has passed
  task drop_late();
    int egress = 1;
    tb_commit_e outcome;
    tb_window_table admin;
    tb_time_t first_window;
    tb_time_t now;
    longint stall_from;
    longint stall_until;
    longint counted;
    longint starts[$] = '{10_000};
    longint stops[$] = '{12_000};
    tb_frame held = env.catalog.get(0, 0, 128, 0);
    tb_frame late = env.catalog.get(1, 0, 1518, 0);
    window_setup(egress);

    // One 2 us window every 20 us, the first 30 us ahead
    admin = windows(20_000, starts, stops);
    commit_windows(egress, admin, tod_ahead(20_000), outcome);
    if (outcome != COMMIT_TAKEN)
      tb_log::error($sformatf("drop_late: the window commit is %s, expected taken", outcome.name()));
    first_window = admin.base + ns(10_000);

    // Hold TX from 12 us before the window until 200 ns before it
    env.scoreboard.late_ok[egress] = 1;
    env.model.queue_full_ok[egress] = 1;
    now = env.time_model.lt(env.sys.cycle);
    stall_from = env.sys.cycle + longint'((first_window - ns(12_000) - now) /
                                          env.time_model.period());
    stall_until = env.sys.cycle + longint'((first_window - ns(200) - now) /
                                           env.time_model.period());
    env.tx[egress].stall(stall_from, stall_until - stall_from);
    tb_log::info($sformatf("drop_late: port %0d stalls in cycles %0d to %0d, the window opens at %s",
                           egress, stall_from, stall_until, tb_time::show(first_window)));

    // A protected frame that the MAC holds, then a best-effort frame booked behind it
    env.send(0, held, first_window - ns(11_000));
    env.send(2, late, first_window - ns(10_000));
    wait_lt(first_window + ns(3_000));
    env.drain();
    report_progress("drop_late drained");

    // The protected frame leaves late, and the best-effort frame is dropped at its guard limit
    if (!held.captured) tb_log::error($sformatf("drop_late: %s never left", held.describe()));
    if (late.captured)
      tb_log::error($sformatf("drop_late: %s left after its guard limit", late.describe()));
    env.regs.read_counter(egress, COUNT_LATE_DROP, counted);
    tb_log::info($sformatf("drop_late: LATE_DROP of port %0d is %0d", egress, counted));
    if (counted != 1)
      tb_log::error($sformatf("drop_late: LATE_DROP of port %0d is %0d, expected 1", egress,
                              counted));
    check_sticky_errors(32'h1);
  endtask

  // A stalled egress whose best-effort queue is full drops a jumbo frame and short frames right
  // behind it from every other port, faster than the cell buffer takes their cell lists
  task dropped_burst();
    int stalled = 1;
    int rounds = 3;
    longint stall_length = longint'((tb_time_t'(40_000) * TB_NS + env.time_model.period() - 1) /
                                    env.time_model.period());
    longint stall_from;
    longint counted;
    int senders[$];
    int missing = 0;
    tb_frame fill = env.catalog.get(0, 0, 64, 0);
    tb_frame jumbo = env.catalog.get(0, 0, 9600, 1);
    tb_frame short_frame = env.catalog.get(0, 0, 128, 1);
    tb_frame burst[$];
    setup();
    for (int p = 0; p < NUM_PORTS; p++)
      if (p != stalled) begin
        senders.push_back(p);
        flow_for(p, fill, stalled, 0, FWD_STORE);
        flow_for(p, jumbo, stalled, 0, FWD_STORE);
      end

    // Stall the egress and fill its departure and best-effort queues
    stall_from = env.sys.cycle + 100;
    env.tx[stalled].stall(stall_from, stall_length);
    env.scoreboard.late_ok[stalled] = 1;
    env.model.queue_full_ok[stalled] = 1;
    tb_log::info($sformatf("dropped_burst: port %0d stalls in cycles %0d to %0d", stalled,
                           stall_from, stall_from + stall_length));
    env.wait_cycle(stall_from);
    foreach (senders[i]) for (int n = 0; n < 200 / senders.size() + 8; n++)
      env.send(senders[i], fill.copy());
    foreach (senders[i]) while (env.rx[senders[i]].busy()) @(posedge env.sys.clk);
    repeat (400) @(posedge env.sys.clk);

    // Top up the best-effort queue, which drained into the departure queue while it filled
    foreach (senders[i]) for (int n = 0; n < 32 / senders.size() + 2; n++)
      env.send(senders[i], fill.copy());
    foreach (senders[i]) while (env.rx[senders[i]].busy()) @(posedge env.sys.clk);
    repeat (400) @(posedge env.sys.clk);
    report_progress("dropped_burst queues filled");

    // Then rounds of a jumbo frame on every sender in the same cycle, six short frames behind it
    for (int r = 0; r < rounds; r++) begin
      longint start = env.sys.cycle + 20;
      foreach (senders[i]) begin
        tb_frame frame = jumbo.copy();
        send_at(senders[i], frame, start);
        burst.push_back(frame);
        for (int n = 0; n < 6; n++) begin
          frame = short_frame.copy();
          send_burst(senders[i], frame);
          burst.push_back(frame);
        end
      end
      foreach (senders[i]) while (env.rx[senders[i]].busy()) @(posedge env.sys.clk);
      repeat (2000) @(posedge env.sys.clk);
      report_progress("dropped_burst round sent");
    end
    if (env.sys.cycle >= stall_from + stall_length)
      tb_log::error("dropped_burst: the rounds outlasted the stall");
    env.wait_cycle(stall_from + stall_length);
    env.drain(4000, 2_000_000);

    // Every frame of the rounds found the queue full
    foreach (burst[i])
      if (burst[i].captured)
        tb_log::error($sformatf("dropped_burst: %s left, expected a drop on the full queue",
                                burst[i].describe()));

    // Every frame to the stalled port that never left is counted once in QUEUE_FULL_DROP
    foreach (env.model.frames[i])
      if (env.model.frames[i].egress == stalled && env.model.frames[i].hit &&
          !env.model.frames[i].captured)
        missing++;
    env.regs.read_counter(stalled, COUNT_QUEUE_FULL_DROP, counted);
    tb_log::info($sformatf("dropped_burst: %0d frames to port %0d never left, QUEUE_FULL_DROP %0d",
                           missing, stalled, counted));
    if (counted != missing)
      tb_log::error($sformatf("dropped_burst: QUEUE_FULL_DROP of port %0d is %0d, expected %0d",
                              stalled, counted, missing));
    check_sticky_errors(32'h1);
  endtask
