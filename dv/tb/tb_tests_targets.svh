  // Measured targets and registers under traffic

  // One LSB of the correctionField (2^-16 ns) in model time units
  localparam tb_time_t CORRECTION_LSB = tb_time_t'(1) << (TB_TIME_FRAC - CORR_FRAC_W);

  // Frequency words of the sweep: 0, +200, -200, +100 and -100 ppm
  localparam int signed FREQ_200_PPM = 219_902_326;
  localparam int signed FREQ_100_PPM = 109_951_163;

  // LT samples taken while the increment changes
  bit       lt_sampling;
  longint   lt_sample_cycle[$];
  ts_t      lt_sample[$];

  task sample_lt();
    lt_sample_cycle.delete();
    lt_sample.delete();
    while (lt_sampling) begin
      @(posedge env.sys.clk);
      lt_sample_cycle.push_back(env.sys.cycle);
      lt_sample.push_back(env.sys.mac_lt);
    end
  endtask

  // Write the frequency word while the ports are idle, then find the cycle from which LT grows
  // by the new increment. The specification bounds that cycle but does not fix it, so the
  // exported LT tells the model where it lies.
  task set_frequency(int signed value);
    tb_time_t old_incr = env.time_model.period();
    tb_time_t new_incr;
    longint switch_cycle = -1;

    env.time_model.check_lt = 0;
    lt_sampling = 1;
    fork
      sample_lt();
    join_none
    env.regs.write_frequency(value);
    new_incr = tb_time_t'(env.cfg.effective_incr());
    repeat (24) @(posedge env.sys.clk);
    lt_sampling = 0;
    @(posedge env.sys.clk);

    // Find the first switch cycle that explains every sample
    if (new_incr != old_incr)
      for (longint s = lt_sample_cycle[0] - 1; s <= lt_sample_cycle[$]; s++) begin
        bit fits = 1;
        foreach (lt_sample[i]) begin
          longint c = lt_sample_cycle[i];
          tb_time_t predicted = (c <= s) ? env.time_model.lt(c) :
              env.time_model.lt(s) + tb_time_t'(c - s) * new_incr;
          if (tb_time::to_ts(predicted) != lt_sample[i]) begin
            fits = 0;
            break;
          end
        end
        if (fits) begin
          switch_cycle = s;
          break;
        end
      end
    if (new_incr != old_incr) begin
      if (switch_cycle < 0) begin
        tb_log::error($sformatf("time_base: LT never took the increment of frequency word %0d",
                                value));
        switch_cycle = lt_sample_cycle[$];
      end

      // Every job ends within 13 x (N + 2) + 2 cycles of the write, and LT takes the increment
      // within seven cycles of its result
      if (switch_cycle > env.regs.frequency_ready_cycle + 13 * (NUM_PORTS + 2) + 9)
        tb_log::error($sformatf("time_base: LT took the new increment %0d cycles after the TIME_FREQ write",
                                switch_cycle - env.regs.frequency_ready_cycle));
      env.time_model.set_incr(switch_cycle, new_incr);
    end
    env.time_model.check_lt = 1;

    // The MAC line clocks follow the block's reference
    foreach (env.rx[p]) begin
      env.rx[p].byte_time = env.cfg.scaled_byte_time(p);
      env.tx[p].byte_time = env.cfg.scaled_byte_time(p);
    end
    env.regs.check_time_results();
    tb_log::info($sformatf("frequency word %0d (%.1f ppm): increment %0h from cycle %0d, %0d cycles after the write",
                           value, real'(value) / 1_099_511.627776, new_incr, switch_cycle,
                           switch_cycle - env.regs.frequency_ready_cycle));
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

  // Correction accuracy: every event message at 95 % load on all ports, frequency word swept
  task correction();
    int signed sweep[5] = '{0, FREQ_200_PPM, -FREQ_200_PPM, FREQ_100_PPM, -FREQ_100_PPM};
    int step_ns = 12_000;
    int load_percent = 95;
    tb_frame choices[NUM_PORTS][$];
    tb_frame events[$];
    tb_frame stream[$];
    tb_time_t worst = 0;
    int messages = 0;
    real lowest_load = 100.0;

    void'($value$plusargs("STEP_NS=%d", step_ns));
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

    foreach (sweep[step]) begin
      int first_index = env.model.frames.size();
      int corrections_before = env.scoreboard.corrections;
      tb_time_t start;
      tb_time_t stop;
      real step_load = 100.0;

      // Change the frequency word with the ports idle
      if (step != 0 || sweep[step] != 0) set_frequency(sweep[step]);
      env.scoreboard.correction_error_max = 0;

      // Every port at the load, with its own phase
      start = env.time_model.lt(env.sys.cycle + 40);
      stop = start + tb_time_t'(step_ns) * TB_NS;
      for (int p = 0; p < NUM_PORTS; p++)
        void'(queue_at_load(p, choices[p], start + tb_time_t'($urandom_range(400)) * TB_NS, stop,
                            load_percent));
      report_progress($sformatf("correction step %0d queued", step));
      env.drain(1500);

      for (int p = 0; p < NUM_PORTS; p++) begin
        real load = measured_load(p, first_index);
        if (load < step_load) step_load = load;
      end
      if (step_load < lowest_load) lowest_load = step_load;
      if (tb_time_t'(env.scoreboard.correction_error_max) > worst)
        worst = tb_time_t'(env.scoreboard.correction_error_max);
      messages += env.scoreboard.corrections - corrections_before;
      tb_log::info($sformatf(
          "correction step %0d: frequency word %0d, %0d event messages, largest error %.4f LSB, lowest port load %.1f %%",
          step, sweep[step], env.scoreboard.corrections - corrections_before,
          real'(env.scoreboard.correction_error_max) / real'(CORRECTION_LSB), step_load));
    end

    // The requirement: within one LSB of 2^-16 ns of the model, at 95 % load on every port
    $display("FIGURE correction_accuracy_lsb=%.6f target=1 error_units=%0d lsb_units=%0d messages=%0d lowest_load_percent=%.1f",
             real'(worst) / real'(CORRECTION_LSB), worst, CORRECTION_LSB, messages, lowest_load);
    if (worst > CORRECTION_LSB)
      tb_log::error($sformatf("correction accuracy %.4f LSB of 2^-16 ns, the target is 1 LSB",
                              real'(worst) / real'(CORRECTION_LSB)));
    if (messages == 0) tb_log::error("no event message left the block");
    if (lowest_load < real'(load_percent) - 1.0)
      tb_log::error($sformatf("a port reached only %.1f %% load, the test asks for %0d %%",
                              lowest_load, load_percent));
  endtask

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
