  // Measured targets and registers under traffic

  // One LSB of the correctionField (2^-16 ns) in model time units
  localparam tb_time_t CORRECTION_LSB = tb_time_t'(1) << (TB_TIME_FRAC - CORR_FRAC_W);

  // Register offsets of the time base and of port byte times
  localparam bit [15:0] TIME_INCR_FRAC_ADDRESS = 16'h0100;
  localparam bit [15:0] TIME_INCR_NS_ADDRESS = 16'h0104;
  localparam bit [15:0] TIME_FREQ_ADDRESS = 16'h0108;
  localparam bit [15:0] TIME_STATUS_ADDRESS = 16'h010C;
  localparam bit [15:0] TIME_INCR_EFF_ADDRESS = 16'h0110;

  function bit [15:0] port_address(int port, bit [15:0] offset);
    return 16'h0200 + 16'(port) * 16'h0020 + offset;
  endfunction

  // Frequency word of a whole number of ppm, +200 ppm being 219,902,326
  function int signed ppm_word(int ppm);
    longint scaled = longint'(ppm) * (longint'(1) << 40);
    return int'((scaled + ((ppm < 0) ? -500_000 : 500_000)) / 1_000_000);
  endfunction

  // Write a time base or byte time register, and give the model its PREADY
  int write_lag = 2;

  task time_write(bit [15:0] address, bit [31:0] data);
    longint called = env.sys.cycle;
    env.apb.write(address, data);
    write_lag = int'(env.apb.ready_cycle - called);
    env.model.time_write(address, data, env.apb.ready_cycle);
  endtask

  task write_byte_time(int port, bit [39:0] value);
    time_write(port_address(port, 16'h04), value[31:0]);
    time_write(port_address(port, 16'h08), {24'h0, value[39:32]});
  endtask

  // Keep the configuration that the scoreboard books with equal to the scaled byte times in
  // effect, and start a waiting byte time pass when its cycle comes
  task follow_passes();
    int next = 0;
    forever begin
      @(posedge env.sys.clk);
      env.model.settle_passes(env.sys.cycle);
      while (next < env.model.pass_effect.size() && env.model.pass_effect[next] <= env.sys.cycle) begin
        env.cfg.freq_word = env.model.pass_freq[next];
        foreach (env.cfg.port[p]) env.cfg.port[p].byte_time = env.model.pass_bytes[next][p];
        next++;
      end
    end
  endtask

  // Effective increment and scaled byte times against the model, once every change is through
  task check_time_registers();
    bit [31:0] low;
    bit [31:0] high;
    bit [63:0] incr;
    repeat (2 * tb_model::PASS_CYCLES + tb_model::INCR_DELAY) @(posedge env.sys.clk);
    incr = env.time_model.incr_at(env.sys.cycle);
    env.apb.read(TIME_INCR_EFF_ADDRESS, low);
    env.apb.read(TIME_INCR_EFF_ADDRESS + 16'h4, high);
    if ({high[11:0], low} != incr[43:0])
      tb_log::error($sformatf("time_base: TIME_INCR_EFF %03h_%08h, expected %011h", high[11:0], low,
                              incr[43:0]));
    for (int p = 0; p < NUM_PORTS; p++) begin
      bit [39:0] scaled = env.model.scaled_at(p, env.sys.cycle);
      env.apb.read(port_address(p, 16'h14), low);
      env.apb.read(port_address(p, 16'h18), high);
      if ({high[7:0], low} != scaled)
        tb_log::error($sformatf("time_base: PORT_SCALED(%0d) %02h_%08h, expected %010h", p,
                                high[7:0], low, scaled));
    end
  endtask

  // Read TIME_STATUS until the update is done, each read against the model
  int status_reads = 0;

  task poll_update_busy();
    bit [31:0] status;
    do begin
      env.apb.read(TIME_STATUS_ADDRESS, status);
      status_reads++;
      if (status[0] != env.model.update_busy(env.apb.ready_cycle - 1))
        tb_log::error($sformatf("time_base: TIME_STATUS.UPDATE_BUSY %0d in the read with PREADY in cycle %0d, expected %0d",
                                status[0], env.apb.ready_cycle, !status[0]));
    end while (status[0] && status_reads < 100_000);
  endtask

  // Cut-through event frames in the order of their send times, for aiming writes at launches
  tb_frame  aim_frames[$];
  int       aim_next = 0;

  // Wait a number of cycles, then up to a number more until a write can be aimed so that its
  // increment takes effect in the launch cycle of a cut-through event frame that has just started
  task wait_or_aim(int cycles, int more);
    repeat (cycles) @(posedge env.sys.clk);
    for (int c = 0; c < more; c++) begin
      @(posedge env.sys.clk);
      while (aim_next < aim_frames.size() && aim_frames[aim_next].started &&
             aim_frames[aim_next].first_cycle < env.sys.cycle - 4)
        aim_next++;
      for (int i = aim_next; i < aim_frames.size() && i < aim_next + 2 * NUM_PORTS; i++) begin
        tb_frame frame = aim_frames[i];
        longint launch;
        longint write_at;
        if (!frame.started || frame.first_cycle < env.sys.cycle - 4) continue;
        launch = env.model.departure_cycle(frame);
        write_at = launch - tb_model::INCR_DELAY - write_lag;
        if (write_at <= env.sys.cycle) continue;
        while (env.sys.cycle < write_at) @(posedge env.sys.clk);
        return;
      end
    end
  endtask

  // Correction accuracy: every event message at 95 % load on all ports while the frequency word
  // sweeps the whole range and the increment and byte times change under the traffic
  task correction();
    int traffic_ns = 24_000;
    int step_cycles;
    int load_percent = 95;
    int signed sweep[$];
    tb_frame choices[NUM_PORTS][$];
    tb_frame events[$];
    tb_frame stream[$];
    bit [39:0] mac_byte_time = 40'h51_EB85_1EB9;
    bit [39:0] long_byte_time;
    tb_time_t start;
    tb_time_t stop;
    tb_time_t worst;
    int messages = 0;
    int spanning = 0;
    int at_change = 0;
    int double_writes = 0;
    int busy_events = 0;
    int short_slots = 0;
    int slots = 0;
    int event_frames = 0;
    tb_time_t spare = '1;
    int chained = 0;
    int overlaps = 0;
    int chained_at_rise = 0;
    longint rise_cycle = -1;
    real lowest_load = 100.0;
    int first_index;
    longint change_cycles[longint];
    int changes_file;

    void'($value$plusargs("TRAFFIC_NS=%d", traffic_ns));
    setup();

    // Event messages of every type and tag count, and stream frames
    for (int da = 0; da <= 1; da++) begin
      foreach (env.catalog.templates[i]) begin
        tb_frame t = env.catalog.templates[i];
        if (t.da_index == da && !t.fcs_error && t.ptp_type >= 1 && t.ptp_type <= 4)
          events.push_back(t.copy());
      end
      for (int tags = 0; tags <= 2; tags++)
        foreach (sizes[s])
          if (sizes[s] <= ((da == 0) ? 1518 : 128)) stream.push_back(env.catalog.get(tags, 0, sizes[s], da));
      foreach (sizes[s])
        if (sizes[s] <= ((da == 0) ? 1518 : 128)) stream.push_back(env.catalog.get(1, 0, sizes[s], da, 1));
    end

    // Stored flows to the next port, cut-through flows of short frames beside them
    for (int p = 0; p < NUM_PORTS; p++) begin
      foreach (events[i]) begin
        if (events[i].da_index == 0) flow_for(p, events[i], (p + 1) % NUM_PORTS, 6, FWD_STORE);
        else flow_for(p, events[i], (p + 1) % NUM_PORTS, 7, FWD_CUT_THROUGH, 128);
      end
      foreach (stream[i]) begin
        if (stream[i].da_index == 0) flow_for(p, stream[i], (p + 1) % NUM_PORTS, 6, FWD_STORE);
        else flow_for(p, stream[i], (p + 1) % NUM_PORTS, 7, FWD_CUT_THROUGH, 128);
      end
    end
    tb_log::info($sformatf("correction: %0d event templates, %0d stream templates, %0d flows",
                           events.size(), stream.size(), next_flow));

    // Half the frames are event messages
    foreach (choices[p]) begin
      foreach (events[i]) choices[p].push_back(events[i]);
      repeat ((events.size() + stream.size() - 1) / stream.size())
        foreach (stream[i]) choices[p].push_back(stream[i]);
    end

    // Follow the time base registers once the byte time passes of the setup are over
    repeat (100) @(posedge env.sys.clk);
    env.model.reset_time(env.time_model.active_cycle);
    foreach (env.tx[p]) begin
      env.tx[p].model = env.model;
      env.tx[p].byte_time = mac_byte_time;
    end
    fork
      follow_passes();
    join_none

    // Byte times long by 100 ppm while the ports are idle, lowered again under traffic. The RX MACs
    // send at the slowest line rate of the sweep.
    long_byte_time = mac_byte_time + 40'((longint'(mac_byte_time) * 100 + 999_999) / 1_000_000);
    for (int p = 0; p < NUM_PORTS; p++) write_byte_time(p, long_byte_time);
    foreach (env.rx[p])
      env.rx[p].byte_time = mac_byte_time + 40'((longint'(mac_byte_time) * 200 + 999_999) / 1_000_000);
    repeat (2 * tb_model::PASS_CYCLES) @(posedge env.sys.clk);

    // Up to +200 ppm, down to -200 ppm in steps of 20 ppm, one jump back up and down to zero. The
    // whole range lies within the band of 2^29 that keeps every booking as long as its frame.
    for (int ppm = 20; ppm <= 200; ppm += 20) sweep.push_back(ppm_word(ppm));
    for (int ppm = 180; ppm >= -200; ppm -= 20) sweep.push_back(ppm_word(ppm));
    sweep.push_back(ppm_word(200));
    for (int ppm = 180; ppm >= 0; ppm -= 20) sweep.push_back(ppm_word(ppm));
    if (longint'(ppm_word(200)) - longint'(ppm_word(-200)) > tb_model::SCALE_HEADROOM)
      tb_log::error("correction: the sweep leaves the band of the scaled byte time headroom");

    // Traffic for the whole sweep, every port at the load with its own phase
    first_index = env.model.frames.size();
    start = env.time_model.lt(env.sys.cycle + 40);
    stop = start + tb_time_t'(traffic_ns) * TB_NS;
    step_cycles = int'(tb_time_t'(traffic_ns - 400) * TB_NS / env.time_model.period()) /
                  (sweep.size() + 1);
    for (int p = 0; p < NUM_PORTS; p++)
      void'(queue_at_load(p, choices[p], start + tb_time_t'($urandom_range(400)) * TB_NS, stop,
                          load_percent));
    for (int i = first_index; i < env.model.frames.size(); i++) begin
      tb_frame frame = env.model.frames[i];
      if (frame.da_index == 1 && frame.ptp_type >= 1 && frame.ptp_type <= 4) aim_frames.push_back(frame);
    end
    aim_frames.sort with (item.start_at);
    report_progress($sformatf("correction traffic queued, %0d frequency steps", sweep.size()));
    env.wait_cycle(env.time_model.first_cycle_reaching(start, env.sys.cycle) + step_cycles / 2);

    // Sweep under traffic. Some steps write twice within the increment pipeline and the byte time
    // pass, and some also change the nominal increment or lower byte times.
    foreach (sweep[step]) begin
      wait_or_aim(step_cycles / 2, $urandom_range(step_cycles / 2));
      if (step % 3 == 1) begin
        time_write(TIME_FREQ_ADDRESS, (sweep[step] + sweep[(step == 0) ? 0 : step - 1]) / 2);
        repeat ($urandom_range(1, 8)) @(posedge env.sys.clk);
        double_writes++;
      end
      if (step > 0 && sweep[step] > sweep[step-1] + ppm_word(300)) rise_cycle = env.sys.cycle;
      time_write(TIME_FREQ_ADDRESS, sweep[step]);
      case (step)
        6: begin
          time_write(TIME_INCR_FRAC_ADDRESS, 32'h5A5A_5A5B);
          time_write(TIME_INCR_NS_ADDRESS, 32'h2);
        end
        12: for (int p = 0; p < NUM_PORTS; p += 2) write_byte_time(p, mac_byte_time);
        22: begin
          time_write(TIME_INCR_FRAC_ADDRESS, 32'h5A5A_5A5A);
          time_write(TIME_INCR_NS_ADDRESS, 32'h2);
        end
        28: for (int p = 1; p < NUM_PORTS; p += 2) write_byte_time(p, mac_byte_time);
        default: ;
      endcase
      if (step % 4 == 2) poll_update_busy();
      if (step == sweep.size() / 2) check_time_registers();
      report_progress($sformatf("frequency step %0d of %0d, %0d ppm", step + 1, sweep.size(),
                                int'(real'(sweep[step]) / 1_099_511.627776)));
    end
    env.wait_cycle(env.time_model.first_cycle_reaching(stop, env.sys.cycle));
    env.drain(1500);
    check_time_registers();

    // Every event message that left, against the changes of the increment, which the offline
    // check also reads
    changes_file = $fopen({env.run_dir, "/time_changes.txt"}, "w");
    for (int i = 1; i < env.time_model.seg_cycle.size(); i++) begin
      longint cycle = env.time_model.change_cycle(i);
      tb_time_t at = env.time_model.lt(cycle);
      change_cycles[cycle] = i;
      if (changes_file != 0)
        $fwrite(changes_file, "change cycle=%0d lt_ns=%0d lt_frac=%0d\n", cycle, at >> TB_TIME_FRAC,
                (at >> (TB_TIME_FRAC - 32)) & 64'hFFFF_FFFF);
    end
    if (changes_file != 0) $fclose(changes_file);
    for (int i = first_index; i < env.model.frames.size(); i++) begin
      tb_frame frame = env.model.frames[i];
      if (!frame.ptp_event || !frame.captured) continue;
      messages++;
      if (env.model.changes_between(frame.first_cycle, frame.tx_accept_cycle) > 0) spanning++;
      if (change_cycles.exists(frame.tx_accept_cycle)) at_change++;
    end
    for (int p = 0; p < NUM_PORTS; p++) begin
      real load = measured_load(p, first_index);
      if (load < lowest_load) lowest_load = load;
      busy_events += env.tx[p].busy_events;
      short_slots += env.tx[p].short_slots;
      slots += env.tx[p].slots_checked;
      chained += env.tx[p].chained_starts;
      overlaps += env.tx[p].overlaps;
      event_frames += env.tx[p].events;
      if (env.tx[p].slot_spare_min < spare) spare = env.tx[p].slot_spare_min;
      foreach (env.tx[p].chained_cycle[i])
        if (env.tx[p].chained_cycle[i] >= rise_cycle + tb_model::INCR_DELAY &&
            env.tx[p].chained_cycle[i] < rise_cycle + 2000)
          chained_at_rise++;
    end
    worst = tb_time_t'(env.scoreboard.correction_error_max);
    tb_log::info($sformatf(
        "correction: %0d increment changes, %0d double writes, %0d byte time passes of which %0d waited for another, %0d back-to-back starts of which %0d after the rise",
        env.model.incr_changes, double_writes, env.model.passes, env.model.passes_waited, chained,
        chained_at_rise));
    tb_log::info($sformatf("correction: %0d reads of TIME_STATUS.UPDATE_BUSY checked", status_reads));
    tb_log::info($sformatf(
        "correction: %0d slots checked against the wire, %0d short, smallest spare %s, %0d frames presented on a busy wire, %0d of %0d event frames met a busy MAC",
        slots, short_slots, tb_time::show(spare), overlaps, busy_events, event_frames));

    // The requirement: within one LSB of 2^-16 ns of the model, at 95 % load on every port
    $display("FIGURE correction_accuracy_lsb=%.6f target=1 error_units=%0d lsb_units=%0d messages=%0d spanning=%0d at_change=%0d lowest_load_percent=%.1f",
             real'(worst) / real'(CORRECTION_LSB), worst, CORRECTION_LSB, messages, spanning,
             at_change, lowest_load);
    if (worst > CORRECTION_LSB)
      tb_log::error($sformatf("correction accuracy %.4f LSB of 2^-16 ns, the target is 1 LSB",
                              real'(worst) / real'(CORRECTION_LSB)));
    if (messages == 0 || env.scoreboard.corrections == 0) tb_log::error("no event message was checked");
    if (spanning == 0) tb_log::error("no residence time spans a change of the increment");
    if (at_change == 0) tb_log::error("no event message launched in the cycle of a change");
    if (slots == 0) tb_log::error("no booked slot was checked against the wire");
    if (chained_at_rise == 0) tb_log::error("no back-to-back start followed the rise of the frequency word");
    if (busy_events != 0)
      tb_log::error($sformatf("%0d event frames met a busy MAC", busy_events));
    if (lowest_load < real'(load_percent) - 1.0)
      tb_log::error($sformatf("a port reached only %.1f %% load, the test asks for %0d %%",
                              lowest_load, load_percent));
  endtask

  // Queue frames on a port from a start time at a load in per cent; return the end of the last
  function tb_time_t queue_at_load(int port, ref tb_frame choices[$], input tb_time_t start,
                                   input tb_time_t stop, input int load_percent);
    tb_time_t at = start;
    tb_time_t byte_time = env.cfg.scaled_byte_time(port);
    while (at < stop) begin
      tb_frame frame = choices[$urandom_range(choices.size() - 1)].copy();
      env.send(port, frame, at);
      at += tb_time_t'(frame.length() + 20) * byte_time * 100 / tb_time_t'(load_percent);
    end
    return at;
  endfunction

  // Offered load of the frames of one port sent since a given index, in per cent
  function real measured_load(int port, int first_index);
    tb_time_t busy = 0;
    tb_time_t first = 0;
    tb_time_t last = 0;
    bit any = 0;
    for (int i = first_index; i < env.model.frames.size(); i++) begin
      tb_frame frame = env.model.frames[i];
      if (frame.ingress != port || !frame.done) continue;
      if (!any) first = frame.arrival_lt;
      any = 1;
      busy += tb_time_t'(frame.length() + 20) * env.cfg.scaled_byte_time(port);
      last = frame.arrival_lt + tb_time_t'(frame.length() + 20) * env.cfg.scaled_byte_time(port);
    end
    if (!any || last <= first) return 0.0;
    return 100.0 * real'(busy >> 16) / real'((last - first) >> 16);
  endfunction

  // Latency variation: a protected cut-through flow while best-effort load on the other ports
  // goes from 0 to 100 %. The best-effort frames go to other egress ports, because the
  // protected flow's egress has no windows in this test.
  task latency_variation();
    int loads[5] = '{0, 25, 50, 75, 100};
    int level_ns = 15_000;
    int period_ns = 400;
    tb_frame protected_frame = env.catalog.get(0, 0, 128, 1);
    tb_frame best_effort[$];
    tb_frame sent[5][$];
    int lowest = 1 << 30;
    int highest = -1;
    int measured = 0;
    real lowest_load = 100.0;

    void'($value$plusargs("LEVEL_NS=%d", level_ns));
    setup();
    flow_for(0, protected_frame, 1, 7, FWD_CUT_THROUGH, 128);
    for (int tags = 0; tags <= 2; tags++)
      foreach (sizes[s])
        if (sizes[s] <= 1518) begin
          best_effort.push_back(env.catalog.get(tags, 0, sizes[s], 0));
          if (sizes[s] <= 128) best_effort.push_back(env.catalog.get(tags, 0, sizes[s], 1));
        end
    for (int p = 2; p < NUM_PORTS; p++)
      foreach (best_effort[i])
        flow_for(p, best_effort[i], (p == NUM_PORTS - 1) ? 2 : p + 1,
                 (best_effort[i].da_index == 0) ? 0 : 1,
                 (best_effort[i].da_index == 0) ? FWD_STORE : FWD_CUT_THROUGH,
                 (best_effort[i].da_index == 0) ? 1518 : 128);

    foreach (loads[level]) begin
      tb_time_t start = env.time_model.lt(env.sys.cycle + 40);
      tb_time_t stop = start + tb_time_t'(level_ns) * TB_NS;
      int first_index = env.model.frames.size();
      real level_load = 100.0;

      // Best-effort load, then the protected flow with a jittered period
      if (loads[level] > 0)
        for (int p = 2; p < NUM_PORTS; p++)
          void'(queue_at_load(p, best_effort, start + tb_time_t'($urandom_range(300)) * TB_NS,
                              stop, loads[level]));
      for (tb_time_t at = start + 200 * TB_NS; at < stop;
           at += tb_time_t'(period_ns + $urandom_range(97)) * TB_NS) begin
        tb_frame frame = protected_frame.copy();
        env.send(0, frame, at);
        sent[level].push_back(frame);
      end
      report_progress($sformatf("latency level %0d %% queued", loads[level]));
      env.drain(1500);

      // Latency of every protected frame, first beat in to first beat out
      begin
        int level_low = 1 << 30;
        int level_high = -1;
        foreach (sent[level][i]) begin
          tb_frame frame = sent[level][i];
          int latency;
          if (!frame.captured || !frame.was_ct) begin
            tb_log::error($sformatf("latency: protected %s did not leave cut-through",
                                    frame.describe()));
            continue;
          end
          latency = int'(frame.tx_present_cycle - frame.first_cycle);
          if (latency < level_low) level_low = latency;
          if (latency > level_high) level_high = latency;
          measured++;
        end
        if (level_low < lowest) lowest = level_low;
        if (level_high > highest) highest = level_high;
        for (int p = 2; p < NUM_PORTS && loads[level] > 0; p++) begin
          real load = measured_load(p, first_index);
          if (load < level_load) level_load = load;
        end
        if (loads[level] > 0 && level_load < lowest_load) lowest_load = level_load;
        tb_log::info($sformatf(
            "latency: best-effort load %0d %% (lowest port %.1f %%), %0d protected frames, %0d to %0d cycles",
            loads[level], (loads[level] > 0) ? level_load : 0.0, sent[level].size(), level_low,
            level_high));
      end
    end

    $display("FIGURE latency_variation_cycles=%0d target=1 frames=%0d min=%0d max=%0d",
             highest - lowest, measured, lowest, highest);
    if (measured == 0) tb_log::error("latency: no protected frame measured");
    else if (highest - lowest > 1)
      tb_log::error($sformatf("latency: protected latency varies by %0d cycles, the target is 1",
                              highest - lowest));
  endtask

  // Latency variation with best-effort load on the protected flow's own egress, which protected
  // windows keep clear. Port 2 loads that egress, the ports above it load each other.
  task latency_windows();
    int loads[5] = '{0, 25, 50, 75, 100};
    int level_ns = 12_000;
    longint cycle_ns = 2000;
    longint starts[$] = '{300, 1300};
    longint stops[$] = '{600, 1600};
    int egress = 1;
    tb_frame protected_frame = env.catalog.get(0, 0, 128, 1);
    tb_frame best_effort[$];
    tb_frame sent[5][$];
    tb_window_table admin;
    tb_commit_e outcome;
    tb_time_t base;
    tb_time_t ct_latency;
    longint repeat_index;
    int lowest = 1 << 30;
    int highest = -1;
    int measured = 0;

    void'($value$plusargs("LEVEL_NS=%d", level_ns));
    setup();
    env.cfg.guard_band = 32'h0064_0000;
    env.regs.write_latencies();
    ct_latency = tb_time::from_latency(env.cfg.ct_latency);
    flow_for(0, protected_frame, egress, 7, FWD_CUT_THROUGH, 128);
    for (int tags = 0; tags <= 2; tags++)
      foreach (sizes[s])
        if (sizes[s] <= 1518) begin
          best_effort.push_back(env.catalog.get(tags, 0, sizes[s], 0));
          if (sizes[s] <= 128) best_effort.push_back(env.catalog.get(tags, 0, sizes[s], 1));
        end
    for (int p = 2; p < NUM_PORTS; p++)
      foreach (best_effort[i])
        flow_for(p, best_effort[i], (p == 2) ? egress : ((p == NUM_PORTS - 1) ? 3 : p + 1),
                 (best_effort[i].da_index == 0) ? 0 : 1,
                 (best_effort[i].da_index == 0) ? FWD_STORE : FWD_CUT_THROUGH,
                 (best_effort[i].da_index == 0) ? 1518 : 128);

    // Two 300 ns windows every 2 us on the protected egress
    admin = windows(cycle_ns, starts, stops);
    commit_windows(egress, admin, tod_ahead(4000), outcome);
    base = admin.base;
    wait_lt(base);

    // A full egress drops best-effort frames on its queue, which the model must allow
    env.model.allow_resource_drops = 1;
    repeat_index = 2;
    foreach (loads[level]) begin
      tb_time_t start = env.time_model.lt(env.sys.cycle + 40);
      tb_time_t stop = start + ns(level_ns);

      if (loads[level] > 0)
        for (int p = 2; p < NUM_PORTS; p++)
          void'(queue_at_load(p, best_effort, start + ns($urandom_range(300)), stop, loads[level]));

      // One protected frame per window, departing 100 to 102 ns into it
      while (base + ns(repeat_index * cycle_ns) < start) repeat_index++;
      for (; base + ns((repeat_index + 1) * cycle_ns) < stop; repeat_index++)
        foreach (starts[e]) begin
          tb_frame frame = protected_frame.copy();
          tb_time_t a = base + ns(repeat_index * cycle_ns + starts[e]);
          env.send(0, frame, a + ns(100) - ct_latency +
                                 tb_time_t'($urandom_range(2000)) * TB_NS / 1000);
          sent[level].push_back(frame);
        end
      report_progress($sformatf("windowed latency level %0d %% queued", loads[level]));
      env.drain(1500);

      begin
        int level_low = 1 << 30;
        int level_high = -1;
        foreach (sent[level][i]) begin
          tb_frame frame = sent[level][i];
          int latency;
          if (!frame.captured || !frame.was_ct) begin
            tb_log::error($sformatf("latency: protected %s did not leave cut-through",
                                    frame.describe()));
            continue;
          end
          latency = int'(frame.tx_present_cycle - frame.first_cycle);
          if (latency < level_low) level_low = latency;
          if (latency > level_high) level_high = latency;
          measured++;
        end
        if (level_low < lowest) lowest = level_low;
        if (level_high > highest) highest = level_high;
        tb_log::info($sformatf(
            "latency: best-effort load %0d %% on every other port and on the protected egress, %0d protected frames, %0d to %0d cycles",
            loads[level], sent[level].size(), level_low, level_high));
      end
    end

    $display("FIGURE latency_variation_windows_cycles=%0d target=1 frames=%0d min=%0d max=%0d",
             highest - lowest, measured, lowest, highest);
    if (measured == 0) tb_log::error("latency: no protected frame measured");
    else if (highest - lowest > 1)
      tb_log::error($sformatf("latency: protected latency varies by %0d cycles, the target is 1",
                              highest - lowest));
  endtask

  // Flow table rewrites under traffic: each frame takes the entry of its lookup slot whole. With
  // change_key the rewrite also moves the entry to another key, so frames of the old key miss and
  // frames of the new key hit from the switch on. The rewrite back to the first version is made
  // with no frame in flight, because frames of the first version, which cut through, could
  // otherwise overtake stored frames of the second on another egress.
  task flow_commit(bit change_key);
    tb_frame templates[$];
    tb_flow_cfg entries[2];
    tb_frame port_frames[$];
    int commits = 60;
    int near[int];
    int index;

    void'($value$plusargs("COMMITS=%d", commits));
    setup();
    templates.push_back(env.catalog.get(0, 0, 64, 1));
    if (change_key) templates.push_back(env.catalog.get(0, 0, 64, 0));

    // Two versions of one entry that differ in every result field, and in the key with change_key
    flow_for(0, templates[0], 1, 7, FWD_CUT_THROUGH, 64);
    index = next_flow - 1;
    foreach (entries[v]) begin
      entries[v] = new();
      copy_entry(env.cfg.flow[index], entries[v]);
    end
    if (change_key) entries[1].da = templates[1].da();
    entries[1].egress = 2;
    entries[1].traffic_class = 6;
    entries[1].mode = FWD_STORE;
    entries[1].max_len = 1518;
    key_cycle.delete();
    fork
      watch_key_beats(0);
    join_none

    for (int c = 0; c < commits; c++) begin
      longint ready;
      int first = port_frames.size();
      tb_time_t at = env.time_model.lt(env.sys.cycle + 20);

      // Back-to-back frames, and the rewrite somewhere among them
      repeat (16) begin
        tb_frame copy = templates[$urandom_range(templates.size() - 1)].copy();
        env.send(0, copy, at);
        port_frames.push_back(copy);
        at += tb_time_t'(84) * env.cfg.scaled_byte_time(0);
      end
      repeat ($urandom_range(40, 120)) @(posedge env.sys.clk);
      env.regs.write_flow_entry(index, entries[1]);
      ready = env.apb.ready_cycle;

      // Classify again, after the last slot that can still see the old entry, every frame whose
      // lookup falls on the other side of the switch from where the model put it
      env.wait_cycle(ready + 8);
      copy_entry(entries[1], env.cfg.flow[index]);
      for (int i = first; i < port_frames.size(); i++) begin
        tb_frame queued = port_frames[i];
        longint slot;
        if (!queued.started || queued.captured) continue;

        // Beat 1 comes one cycle after the first beat at the earliest
        slot = lookup_slot((i < key_cycle.size()) ? key_cycle[i] : queued.first_cycle + 1, 0);
        if (slot - ready >= 0 && slot - ready <= 12) near[int'(slot - ready)]++;
        copy_entry(entries[(slot >= ready + 7) ? 1 : 0], env.cfg.flow[index]);
        reclassify(queued);
        copy_entry(entries[1], env.cfg.flow[index]);
      end

      // Back to the first version once every frame has left or missed
      foreach (port_frames[i])
        while (!port_frames[i].captured && !(port_frames[i].done && !port_frames[i].hit) &&
               env.sys.cycle < ready + 3000)
          @(posedge env.sys.clk);
      repeat (200) @(posedge env.sys.clk);
      env.regs.write_flow_entry(index, entries[0]);
      repeat (8) @(posedge env.sys.clk);
      copy_entry(entries[0], env.cfg.flow[index]);
    end
    report_progress("flow_commit done");
    env.drain(1500);
    tb_log::info($sformatf("flow_commit: %0d rewrites under traffic, lookups at p+6: %0d, at p+7: %0d",
                           commits, near.exists(6) ? near[6] : 0, near.exists(7) ? near[7] : 0));
    if (!near.exists(6) || !near.exists(7))
      tb_log::error("flow_commit: no lookup in the last slot of the old entry or the first of the new");
  endtask

  // Classify a frame again with the table as it is now, and move it between the model's flow
  // queues when it changes from a hit to a miss or back
  function void reclassify(tb_frame frame);
    int old_key = frame.hit ? frame.ingress * NUM_FLOWS + frame.flow : -1;
    int new_key;
    env.model.classify(frame);
    env.model.predict(frame);
    new_key = frame.hit ? frame.ingress * NUM_FLOWS + frame.flow : -1;
    if (old_key == new_key) return;
    if (old_key >= 0 && env.model.flows.exists(old_key)) begin
      tb_flow_queue queue = env.model.flows[old_key];
      foreach (queue.frames[k])
        if (queue.frames[k] == frame) begin
          queue.frames.delete(k);
          break;
        end
      renumber(queue);
    end
    if (new_key >= 0) begin
      tb_flow_queue queue;
      int at;
      if (!env.model.flows.exists(new_key)) env.model.flows[new_key] = new();
      queue = env.model.flows[new_key];
      at = queue.frames.size();
      while (at > 0 && queue.frames[at-1].first_cycle > frame.first_cycle) at--;
      queue.frames.insert(at, frame);
      renumber(queue);
    end
  endfunction

  // Positions follow the order of the frames still waiting
  function void renumber(tb_flow_queue queue);
    foreach (queue.frames[k]) queue.frames[k].flow_position = queue.next + k;
    queue.count = queue.next + queue.frames.size();
  endfunction

  function void copy_entry(tb_flow_cfg from, tb_flow_cfg to);
    to.valid = from.valid;
    to.ingress = from.ingress;
    to.da = from.da;
    to.vid = from.vid;
    to.ethertype = from.ethertype;
    to.egress = from.egress;
    to.traffic_class = from.traffic_class;
    to.mode = from.mode;
    to.max_len = from.max_len;
  endfunction

  // First lookup slot of a port after the cycle of the beat that completes the key
  function longint lookup_slot(longint key_cycle, int port);
    longint slot = key_cycle + 1;
    while ((slot - env.time_model.active_cycle) % NUM_PORTS != port) slot++;
    return slot;
  endfunction

  // Cycle of beat 1 of each frame on an untagged port, in frame order
  longint key_cycle[$];

  task watch_key_beats(int port);
    virtual tb_rx_if vif = env.rx[port].vif;
    int beat = 0;
    forever begin
      @(posedge env.sys.clk);
      if (vif.tvalid === 1'b1 && vif.tready === 1'b1) begin
        if (beat == 1) key_cycle.push_back(env.sys.cycle);
        beat = (vif.tlast === 1'b1) ? 0 : beat + 1;
      end
    end
  endtask
