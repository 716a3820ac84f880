// Protected window and time tests

  // Cycles from the horizon reaching a window end to WINDOW_STATUS reading 0, and between polls
  localparam longint PENDING_CLEAR_CYCLES = 8;
  localparam longint STATUS_POLL_CYCLES = 2;

  // Nanoseconds as model time
  function tb_time_t ns(longint value);
    return tb_time_t'(value) << TB_TIME_FRAC;
  endfunction

  // Window table of evenly repeated windows
  function tb_window_table windows(longint cycle_ns, longint starts[$], longint stops[$]);
    tb_window_table admin = new();
    admin.cycle_ns = cycle_ns;
    foreach (starts[i]) admin.add(starts[i], stops[i]);
    return admin;
  endfunction

  // Wait until no commit of the port is pending
  task wait_window_idle(int port, int limit = 200_000);
    bit [31:0] value;
    int waited = 0;
    do begin
      env.apb.read(hfg_regs_pkg::ADDR_WINDOW_STATUS, value);
      if (!value[port]) return;
      repeat (50) @(posedge env.sys.clk);
      waited += 50;
    end while (waited < limit);
    tb_log::error($sformatf("windows: commit of port %0d still pending after %0d cycles", port,
                            waited));
  endtask

  // Write an admin table and commit it with a base time in ToD
  task commit_windows(int port, tb_window_table admin, tb_time_t base_tod,
                      output tb_commit_e outcome);
    longint unsigned sec;
    int unsigned base_ns;
    int unsigned base_frac;
    longint ready;
    tb_time_t low;
    tb_time_t high;
    wait_window_idle(port);
    env.apb.write(hfg_regs_pkg::ADDR_WINDOW_PORT, port);
    foreach (admin.start_ns[i]) begin
      env.apb.write(hfg_regs_pkg::ADDR_WINDOW_INDEX, i);
      env.apb.write(hfg_regs_pkg::ADDR_WINDOW_START, 32'(admin.start_ns[i]));
      env.apb.write(hfg_regs_pkg::ADDR_WINDOW_STOP, 32'(admin.stop_ns[i]));
      env.apb.write(hfg_regs_pkg::ADDR_WINDOW_WRITE, 32'h1);
    end
    env.apb.write(hfg_regs_pkg::ADDR_WINDOW_CYCLE_TIME, 32'(admin.cycle_ns));
    env.apb.write(hfg_regs_pkg::ADDR_WINDOW_COUNT, admin.count);
    tb_time::tod_fields(base_tod, sec, base_ns, base_frac);
    env.apb.write(hfg_regs_pkg::ADDR_WINDOW_BASE_FRAC, base_frac);
    env.apb.write(hfg_regs_pkg::ADDR_WINDOW_BASE_NS, base_ns);
    env.apb.write(hfg_regs_pkg::ADDR_WINDOW_BASE_SEC_LO, sec[31:0]);
    env.apb.write(hfg_regs_pkg::ADDR_WINDOW_BASE_SEC_HI, {16'h0, sec[47:32]});

    // The calendar reads one entry every other cycle and answers by 2 x max(count, 1) + 2 cycles
    env.apb.write(hfg_regs_pkg::ADDR_WINDOW_COMMIT, 32'h1);
    ready = env.sys.cycle;
    admin.commit_cycle = ready + 2 * ((admin.count > 1) ? admin.count : 1) + 2;
    admin.base = env.time_model.tod_to_bt(base_tod);
    env.model.booked_until(port, admin.commit_cycle, env.scoreboard.booking_slack, low, high);
    outcome = env.model.commit(port, admin, low, high);
    tb_log::info($sformatf("windows: commit to port %0d in cycle %0d, base %s in LT, %0d entries, %s (next-free %s to %s)",
                           port, ready, tb_time::show(admin.base), admin.count, outcome.name(),
                           tb_time::show(low), tb_time::show(high)));
    if (outcome == COMMIT_EITHER)
      tb_log::error($sformatf("windows: the commit to port %0d is too close to call", port));
  endtask

  // Check the pending bit of a port's commit
  task expect_pending(int port, bit expected);
    bit [31:0] value;
    repeat (2 * NUM_WINDOWS + 8) @(posedge env.sys.clk);
    env.apb.read(hfg_regs_pkg::ADDR_WINDOW_STATUS, value);
    if (value[port] != expected)
      tb_log::error($sformatf("windows: WINDOW_STATUS of port %0d is %0d at LT %s, expected %0d",
                              port, value[port], tb_time::show(env.time_model.lt(env.sys.cycle)),
                              expected));
  endtask

  // Check and clear the sticky commit error
  task expect_commit_error(bit expected);
    bit [31:0] value;
    repeat (8) @(posedge env.sys.clk);
    env.apb.read(hfg_regs_pkg::ADDR_ERROR_STATUS, value);
    if (value[1] != expected)
      tb_log::error($sformatf("windows: sticky COMMIT_REFUSED is %0d, expected %0d", value[1],
                              expected));
    if (value[1]) env.apb.write(hfg_regs_pkg::ADDR_ERROR_STATUS, 32'h2);
  endtask

  // Load the ToD, in effect four cycles after the PREADY
  task load_tod(tb_time_t value);
    longint unsigned sec;
    int unsigned value_ns;
    int unsigned frac;
    tb_time::tod_fields(value, sec, value_ns, frac);
    env.apb.write(hfg_regs_pkg::ADDR_TOD_LOAD_FRAC, frac);
    env.apb.write(hfg_regs_pkg::ADDR_TOD_LOAD_NS, value_ns);
    env.apb.write(hfg_regs_pkg::ADDR_TOD_LOAD_SEC_LO, sec[31:0]);
    env.apb.write(hfg_regs_pkg::ADDR_TOD_LOAD_SEC_HI, {16'h0, sec[47:32]});
    env.apb.write(hfg_regs_pkg::ADDR_TIME_COMMAND, 32'h1);
    env.time_model.load_tod(env.sys.cycle, value);
    tb_log::info($sformatf("time: ToD loaded with %0d s %0d ns in cycle %0d", sec, value_ns,
                           env.sys.cycle + 4));
  endtask

  // Step the ToD by whole ns and an unsigned fraction of 2^-32 ns
  task step_tod(int step_ns, int unsigned frac);
    env.apb.write(hfg_regs_pkg::ADDR_TOD_STEP_FRAC, frac);
    env.apb.write(hfg_regs_pkg::ADDR_TOD_STEP_NS, step_ns);
    env.apb.write(hfg_regs_pkg::ADDR_TIME_COMMAND, 32'h2);
    env.time_model.step_tod((tb_offset_t'(step_ns) <<< TB_TIME_FRAC) +
                            (tb_offset_t'(frac) << (TB_TIME_FRAC - FRAC_W)));
    tb_log::info($sformatf("time: ToD stepped by %0d ns + %0d x 2^-32 in cycle %0d", step_ns, frac,
                           env.sys.cycle + 5));
  endtask

  // Compare a snapshot's ToD less LT with the model's offset
  task check_snapshot();
    bit [31:0] words[7];
    tb_time_t tod;
    tb_time_t lt;
    tb_offset_t seen;
    repeat (8) @(posedge env.sys.clk);
    env.apb.write(hfg_regs_pkg::ADDR_TIME_COMMAND, 32'h4);
    for (int i = 0; i < 7; i++) env.apb.read(hfg_regs_pkg::ADDR_SNAP_TOD_FRAC + 16'(4 * i), words[i]);
    tod = tb_time::tod_value({words[3][15:0], words[2]}, words[1][29:0], words[0]);
    lt = ({tb_time_t'(words[6][15:0]), tb_time_t'(words[5])} << TB_TIME_FRAC) |
         (tb_time_t'(words[4]) << (TB_TIME_FRAC - FRAC_W));
    seen = tb_offset_t'(tod) - tb_offset_t'(lt);
    if (seen != env.time_model.tod_offset)
      tb_log::error($sformatf("time: snapshot ToD %0d s %0d ns less LT %s is %0d x 2^-40 ns, the model has %0d",
                              {words[3][15:0], words[2]}, words[1][29:0], tb_time::show(lt), seen,
                              env.time_model.tod_offset));
    else
      tb_log::info($sformatf("time: snapshot at LT %s matches the ToD offset", tb_time::show(lt)));
  endtask

  // ToD that is a whole number of ns some time after now
  function tb_time_t tod_ahead(longint ahead_ns);
    tb_time_t now = env.time_model.tod(env.sys.cycle);
    return ((now >> TB_TIME_FRAC) + tb_time_t'(ahead_ns)) << TB_TIME_FRAC;
  endfunction

  // LT of the first beat of a frame on an ingress so that its tail is at a given LT
  function tb_time_t start_for_tail(tb_frame frame, tb_time_t tail, int port);
    return tail - tb_time_t'(frame.length()) * env.rx[port].byte_time;
  endfunction

  // Wait until LT reaches a time
  task wait_lt(tb_time_t t);
    while (env.time_model.lt(env.sys.cycle) < t) @(posedge env.sys.clk);
  endtask

  // Protected flows from port 0, best-effort stored flows from port 2 and a cut-through one from 3
  task window_flows(int egress);
    tb_frame frame;
    flow_for(0, env.catalog.get(0, 0, 128, 0), egress, 6, FWD_STORE);
    flow_for(0, env.catalog.get(0, 1, 64, 0), egress, 6, FWD_STORE);
    flow_for(0, env.catalog.get(0, 0, 128, 1), egress, 7, FWD_CUT_THROUGH, 128);
    flow_for(0, env.catalog.get(0, 1, 64, 1), egress, 7, FWD_CUT_THROUGH, 128);
    flow_for(2, env.catalog.get(0, 0, 9600, 0), egress, 0, FWD_STORE);
    flow_for(2, env.catalog.get(1, 0, 1518, 0), egress, 0, FWD_STORE);
    flow_for(3, env.catalog.get(0, 0, 9600, 1), egress, 1, FWD_CUT_THROUGH);
  endtask

  // Guard band and the flows of the window tests
  task window_setup(int egress);
    setup();
    env.cfg.guard_band = 32'h0064_0000;
    env.regs.write_latencies();
    window_flows(egress);
  endtask

  // Send protected frames and Syncs into a window starting at a
  task protected_in_window(tb_time_t a);
    env.send(0, env.catalog.get(0, 0, 128, 0), a + ns(100));
    env.send(0, env.catalog.get(0, 1, 64, 0), a + ns(300));
    env.send(0, env.catalog.get(0, 0, 128, 1), a + ns(700));
    env.send(0, env.catalog.get(0, 1, 64, 1), a + ns(1000));
  endtask

  // Jumbo best-effort frames arriving just before a protected window
  task window_jumbo();
    int egress = 1;
    int no_gap_port = NUM_PORTS - 1;
    tb_commit_e outcome;
    tb_window_table admin;
    tb_time_t first_window;
    tb_time_t sf_latency;
    tb_time_t jumbo_time;
    longint starts[$];
    longint stops[$];
    window_setup(egress);
    flow_for(2, env.catalog.get(0, 0, 9600, 1), no_gap_port, 0, FWD_STORE);
    flow_for(2, env.catalog.get(0, 0, 128, 1), no_gap_port, 0, FWD_STORE);
    sf_latency = tb_time::from_latency(env.cfg.sf_latency);
    jumbo_time = env.cfg.duration(egress, 9600);

    // One 2 us window every 20 us, the first 50 us ahead
    starts = '{12_000};
    stops = '{14_000};
    admin = windows(20_000, starts, stops);
    commit_windows(egress, admin, tod_ahead(50_000), outcome);
    first_window = admin.base + ns(12_000);

    // Gaps of 1 us only: a jumbo fits none of them
    starts = '{0, 2_000};
    stops = '{1_000, 3_000};
    admin = windows(4_000, starts, stops);
    commit_windows(no_gap_port, admin, tod_ahead(50_000), outcome);
    report_progress("windows committed");

    // Repeat 0: a jumbo that ends just before the guard, then one that would run into the window
    begin
      tb_frame fits = env.catalog.get(0, 0, 9600, 0);
      tb_time_t tail = first_window - env.model.guard() - jumbo_time - sf_latency - ns(60);
      env.send(2, fits, start_for_tail(fits, tail, 2));
    end
    protected_in_window(first_window);
    wait_lt(first_window + ns(3_000));

    // Repeat 1: a stored jumbo whose booking would cross into the window is held past it
    begin
      tb_time_t a = first_window + ns(20_000);
      tb_frame late = env.catalog.get(0, 0, 9600, 0);
      env.send(2, late, start_for_tail(late, a - ns(1_500) - sf_latency, 2));
      protected_in_window(a);
      wait_lt(a + ns(6_000));
    end

    // Repeat 2: a best-effort cut-through jumbo is refused and held as a stored frame
    begin
      tb_time_t a = first_window + ns(40_000);
      tb_frame ct = env.catalog.get(0, 0, 9600, 1);
      env.send(3, ct, a - ns(2_000));
      protected_in_window(a);
      wait_lt(a + ns(8_000));
    end

    // Repeat 3: a short best-effort frame fits before the window, the jumbo after it
    begin
      tb_time_t a = first_window + ns(60_000);
      tb_frame short_frame = env.catalog.get(1, 0, 1518, 0);
      tb_time_t short_time = env.cfg.duration(egress, 1518);
      tb_time_t tail = a - env.model.guard() - short_time - sf_latency - ns(30);
      env.send(2, short_frame, start_for_tail(short_frame, tail, 2));
      protected_in_window(a);
    end

    // No gap: the jumbo is dropped about one cycle time after it reaches the queue head
    env.send(2, env.catalog.get(0, 0, 9600, 1));
    env.send(2, env.catalog.get(0, 0, 128, 1));
    report_progress("window_jumbo queued");
    env.drain();
    tb_log::info($sformatf("windows: %0d protected departures on the model's cycle, %0d best-effort frames held, %0d checked against the windows",
                           env.scoreboard.exact_departures, env.scoreboard.held_frames,
                           env.scoreboard.window_checked));
    if (env.scoreboard.held_frames < 2)
      tb_log::error($sformatf("windows: %0d frames held by a window, expected at least 2",
                              env.scoreboard.held_frames));
  endtask

  // Admin-table switch while frames are booked, a jumbo across the switch and a short lead
  task window_switch();
    int egress = 1;
    int short_port = 4;
    tb_commit_e outcome;
    tb_window_table admin;
    tb_time_t old_window;
    tb_time_t switch_lt;
    tb_time_t new_window;
    tb_time_t switch_tod;
    tb_time_t sf_latency;
    tb_frame jumbos[3];
    longint starts[$];
    longint stops[$];
    window_setup(egress);
    flow_for(2, env.catalog.get(0, 0, 9600, 1), short_port, 0, FWD_STORE);
    sf_latency = tb_time::from_latency(env.cfg.sf_latency);

    // Old table: one window every 20 us
    starts = '{12_000};
    stops = '{14_000};
    admin = windows(20_000, starts, stops);
    commit_windows(egress, admin, tod_ahead(45_000), outcome);
    old_window = admin.base + ns(12_000);
    switch_tod = tod_ahead(45_000 + 80_000);
    protected_in_window(old_window);
    wait_lt(old_window + ns(2_500));

    // Book jumbos ahead, so that one leaves, one waits and one arrives during the commit
    for (int n = 0; n < 3; n++) jumbos[n] = env.catalog.get(0, 0, 9600, 0);
    foreach (jumbos[n]) env.send(2, jumbos[n]);
    protected_in_window(old_window + ns(20_000));
    while (!jumbos[1].done) @(posedge env.sys.clk);
    repeat (2 * env.scoreboard.booking_slack) @(posedge env.sys.clk);

    // New table from the switch time: a 3 us window at 5 us in a 16 us cycle
    starts = '{5_000};
    stops = '{8_000};
    admin = windows(16_000, starts, stops);
    commit_windows(egress, admin, switch_tod, outcome);
    switch_lt = admin.base;
    new_window = switch_lt + ns(5_000);
    if (outcome != COMMIT_TAKEN)
      tb_log::error("windows: the switch with a long lead must be taken");
    expect_pending(egress, 1);

    // A commit whose first window lies before the port's booked traffic is refused
    for (int n = 0; n < 4; n++) env.send(2, env.catalog.get(0, 0, 9600, 1));
    while (env.model.frames[$].done == 0) @(posedge env.sys.clk);
    repeat (60) @(posedge env.sys.clk);
    starts = '{1_000};
    stops = '{2_000};
    admin = windows(10_000, starts, stops);
    commit_windows(short_port, admin, tod_ahead(500), outcome);
    if (outcome != COMMIT_REFUSED) tb_log::error("windows: the short lead must be refused");
    expect_commit_error(1);

    // Frames around the switch: old windows before it, new ones after it
    protected_in_window(old_window + ns(40_000));
    protected_in_window(old_window + ns(60_000));
    wait_lt(switch_lt - ns(6_000));

    // A jumbo whose booking would span the switch into the first new window
    begin
      tb_frame jumbo = env.catalog.get(0, 0, 9600, 0);
      env.send(2, jumbo, start_for_tail(jumbo, new_window - ns(2_000) - sf_latency, 2));
    end
    protected_in_window(new_window);
    protected_in_window(new_window + ns(16_000));
    wait_lt(new_window + ns(4_000));

    // The switch is no longer pending once the horizon has reached its base time
    expect_pending(egress, 0);

    // Best-effort traffic through the new cycle
    for (int n = 0; n < 8; n++) env.send(2, env.catalog.get(1, 0, 1518, 0));
    report_progress("window_switch queued");
    env.drain();
    expect_commit_error(0);
    tb_log::info($sformatf("windows: %0d protected departures on the model's cycle, %0d best-effort frames held, %0d checked against the windows",
                           env.scoreboard.exact_departures, env.scoreboard.held_frames,
                           env.scoreboard.window_checked));
  endtask

  // A request held by a window ending at b is retried once LT plus three increments reaches b and
  // decided two or three cycles later, at now + MIN_LATENCY when nothing else is booked after b
  task expect_release(tb_frame frame, tb_time_t b);
    tb_time_t min_latency = tb_time::from_latency(env.cfg.min_latency);
    longint retry = env.model.retry_cycle(b, frame.last_cycle);
    longint low = env.time_model.first_cycle_at(
        tb_time::floor_bt(env.time_model.lt(retry + 3) + min_latency), retry);
    longint high = env.time_model.first_cycle_at(
        tb_time::floor_bt(env.time_model.lt(retry + 4) + min_latency), retry);
    if (!frame.captured || frame.tx_present_cycle < low || frame.tx_present_cycle > high)
      tb_log::error($sformatf("windows: held %s departed in cycle %0d, the model computes %0d to %0d",
                              frame.describe(), frame.tx_present_cycle, low, high));
    else
      tb_log::info($sformatf("windows: held %s departed in cycle %0d, released at %s", frame.describe(),
                             frame.tx_present_cycle, tb_time::show(b)));
  endtask

  // Departures booked across an admin-table switch, a jumbo that spans it and bookings after it
  task window_switch_booked();
    int egress = 1;
    int jumbo_port = 4;
    tb_commit_e outcome;
    tb_window_table admin;
    tb_time_t old_tod;
    tb_time_t early_end;
    tb_time_t old_window;
    tb_time_t switch_lt;
    tb_time_t new_window;
    tb_time_t new_window_end;
    tb_time_t sf_latency;
    tb_time_t jumbo_time;
    tb_frame closing[2];
    tb_frame early;
    tb_frame held[2];
    tb_frame jumbo;
    tb_frame reopened;
    tb_frame ct_jumbo;
    tb_frame freed;
    longint starts[$];
    longint stops[$];
    window_setup(egress);
    flow_for(jumbo_port, env.catalog.get(0, 0, 9600, 0), egress, 0, FWD_STORE);
    sf_latency = tb_time::from_latency(env.cfg.sf_latency);
    jumbo_time = env.cfg.duration(egress, 9600);

    // Old table: a 2 us window at 12 us in a 20 us cycle, in force before the new one is written
    starts = '{12_000};
    stops = '{14_000};
    admin = windows(20_000, starts, stops);
    old_tod = tod_ahead(10_000);
    commit_windows(egress, admin, old_tod, outcome);
    if (outcome != COMMIT_TAKEN) tb_log::error("windows: the old table must be taken");
    wait_lt(admin.base + ns(14_500));

    // New table from T, 76 us after the old base. The old windows at T - 44, T - 24 and T - 4 us
    // are kept and the one at T + 16 us is not, and the first new window is [T + 3 us, T + 5 us).
    starts = '{3_000};
    stops = '{5_000};
    admin = windows(16_000, starts, stops);
    commit_windows(egress, admin, old_tod + ns(76_000), outcome);
    if (outcome != COMMIT_TAKEN) tb_log::error("windows: the new table must be taken");
    switch_lt = admin.base;
    early_end = switch_lt - ns(42_000);
    old_window = switch_lt - ns(4_000);
    new_window = switch_lt + ns(3_000);
    new_window_end = switch_lt + ns(5_000);

    // Protected departures at the end of the window at T - 44 us, booked before the horizon
    // passes it, and a best-effort frame that this window holds until its end
    foreach (closing[n]) begin
      closing[n] = env.catalog.get(0, 0, 128, 0);
      env.send(0, closing[n], start_for_tail(closing[n], early_end - ns(150 - 110 * n) - sf_latency,
                                             0));
    end
    env.send(0, env.catalog.get(0, 1, 64, 0));
    early = env.catalog.get(1, 0, 1518, 0);
    env.send(2, early, start_for_tail(early, early_end - ns(1_500), 2));

    // Two best-effort frames held by the window at T - 4 us, then a jumbo that follows them
    // across T
    foreach (held[n]) held[n] = env.catalog.get(1, 0, 1518, 0);
    env.send(2, held[0], start_for_tail(held[0], old_window - ns(300), 2));
    env.send(2, held[1]);
    jumbo = env.catalog.get(0, 0, 9600, 0);
    env.send(jumbo_port, jumbo, start_for_tail(jumbo, old_window + ns(1_000), jumbo_port));

    // Frames after the switch: protected ones in the first new window, a best-effort frame held
    // by it, a best-effort cut-through jumbo after it, and a frame that only the dropped old window
    // at T + 16 us would hold
    protected_in_window(new_window);
    reopened = env.catalog.get(1, 0, 1518, 0);
    env.send(2, reopened, start_for_tail(reopened, new_window + ns(500), 2));
    ct_jumbo = env.catalog.get(0, 0, 9600, 1);
    env.send(3, ct_jumbo, new_window + ns(3_500));
    freed = env.catalog.get(1, 0, 1518, 0);
    env.send(2, freed, start_for_tail(freed, switch_lt + ns(15_500) - sf_latency, 2));
    report_progress("window_switch_booked queued");

    // The switch is done once the jumbo has carried the next-free time past T
    wait_lt(switch_lt - ns(1_200));
    expect_pending(egress, 0);
    env.drain();

    // Frames held by an old window leave after their retry at its end, and the jumbo behind them
    // spans T
    expect_release(early, early_end);
    expect_release(held[0], old_window + ns(2_000));
    if (held[1].captured && held[1].tx_present_lt < old_window + ns(2_000))
      tb_log::error($sformatf("windows: held %s left at %s, inside the window at T - 4 us",
                              held[1].describe(), tb_time::show(held[1].tx_present_lt)));
    if (!jumbo.captured || jumbo.tx_present_lt >= switch_lt ||
        jumbo.tx_present_lt + jumbo_time <= switch_lt)
      tb_log::error($sformatf("windows: %s at %s does not span the switch at %s", jumbo.describe(),
                              tb_time::show(jumbo.tx_present_lt), tb_time::show(switch_lt)));

    // The frame held by the first new window leaves after its retry at the window's end
    expect_release(reopened, new_window_end);

    // The frame that the dropped old window would have held leaves at its earliest start
    begin
      tb_time_t earliest = tb_time::floor_bt(freed.tail_lt) + sf_latency;
      longint expected = env.time_model.first_cycle_at(earliest, freed.last_cycle);
      if (!freed.captured || freed.tx_present_cycle != expected)
        tb_log::error($sformatf("windows: %s departed in cycle %0d, the model computes %0d (%s)",
                                freed.describe(), freed.tx_present_cycle, expected,
                                tb_time::show(earliest)));
    end
    if (!ct_jumbo.was_ct)
      tb_log::error($sformatf("windows: %s was refused cut-through", ct_jumbo.describe()));
    expect_commit_error(0);
    tb_log::info($sformatf("windows: %0d protected departures on the model's cycle, %0d best-effort frames held, %0d checked against the windows",
                           env.scoreboard.exact_departures, env.scoreboard.held_frames,
                           env.scoreboard.window_checked));
    if (env.scoreboard.held_frames < 2)
      tb_log::error($sformatf("windows: %0d frames held by a window, expected at least 2",
                              env.scoreboard.held_frames));
  endtask

  // A commit ends once the calendar reads the first old window at or after its base time, which it
  // does when the horizon reaches the end of the third window before that one
  task window_switch_pending();
    int egress = 1;
    tb_commit_e outcome;
    tb_window_table admin;
    tb_window_table third;
    tb_time_t old_tod;
    tb_time_t switch_lt;
    tb_time_t passed_end;
    tb_time_t min_latency;
    longint reached;
    longint cleared;
    bit [31:0] value;
    bit refused;
    longint starts[$];
    longint stops[$];
    window_setup(egress);
    min_latency = tb_time::from_latency(env.cfg.min_latency);

    // Old table 45 us ahead, then the new one 36 us after its base
    starts = '{12_000};
    stops = '{14_000};
    admin = windows(20_000, starts, stops);
    old_tod = tod_ahead(45_000);
    commit_windows(egress, admin, old_tod, outcome);
    if (outcome != COMMIT_TAKEN) tb_log::error("windows: the old table must be taken");
    starts = '{3_000};
    stops = '{5_000};
    admin = windows(16_000, starts, stops);
    commit_windows(egress, admin, old_tod + ns(36_000), outcome);
    if (outcome != COMMIT_TAKEN) tb_log::error("windows: the new table must be taken");
    switch_lt = admin.base;

    // The old windows at T - 24 and T - 4 us come before the one at T + 16 us, so the commit ends
    // when it is answered and the admin half takes entries again
    while (env.sys.cycle < admin.commit_cycle + PENDING_CLEAR_CYCLES) @(posedge env.sys.clk);
    env.apb.read(hfg_regs_pkg::ADDR_WINDOW_STATUS, value);
    if (value[egress])
      tb_log::error($sformatf("windows: WINDOW_STATUS of port %0d still set in cycle %0d, %0d cycles after the answer",
                              egress, env.apb.ready_cycle, env.apb.ready_cycle - admin.commit_cycle));
    starts = '{1_000};
    stops = '{2_000};
    third = windows(10_000, starts, stops);
    env.apb.write(hfg_regs_pkg::ADDR_WINDOW_PORT, egress);
    env.apb.write(hfg_regs_pkg::ADDR_WINDOW_INDEX, 0);
    env.apb.transfer(1, hfg_regs_pkg::ADDR_WINDOW_WRITE, 32'h1, 4'hF, value, refused);
    if (refused) tb_log::error("windows: WINDOW_WRITE refused after the switch");
    report_progress("window_switch_pending switched at the answer");

    // Third table from T + 64 us. The windows at T - 24, T - 4, T + 3, T + 19, T + 35 and
    // T + 51 us come before the first one at or after it (T + 67 us), and the third of them
    // before that one ends at T + 21 us.
    commit_windows(egress, third, switch_lt + ns(64_000), outcome);
    if (outcome != COMMIT_TAKEN) tb_log::error("windows: the third table must be taken");
    passed_end = switch_lt + ns(21_000);
    expect_pending(egress, 1);

    // Refuse an entry write and a commit while the commit is pending
    env.apb.transfer(1, hfg_regs_pkg::ADDR_WINDOW_WRITE, 32'h1, 4'hF, value, refused);
    if (!refused) tb_log::error("windows: WINDOW_WRITE taken while the switch is pending");
    env.apb.read(hfg_regs_pkg::ADDR_ERROR_STATUS, value);
    if (refused && !value[4]) tb_log::error("windows: sticky APB error not set by the refused write");
    if (value[4]) env.apb.write(hfg_regs_pkg::ADDR_ERROR_STATUS, 32'h10);
    env.apb.transfer(1, hfg_regs_pkg::ADDR_WINDOW_COMMIT, 32'h1, 4'hF, value, refused);
    if (!refused) tb_log::error("windows: WINDOW_COMMIT taken while the switch is pending");
    env.apb.read(hfg_regs_pkg::ADDR_ERROR_STATUS, value);
    if (refused && !value[4]) tb_log::error("windows: sticky APB error not set by the refused commit");
    if (value[4]) env.apb.write(hfg_regs_pkg::ADDR_ERROR_STATUS, 32'h10);
    report_progress("window_switch_pending refused writes while pending");

    // Poll the bit from 1 us before now + MIN_LATENCY reaches the end of that window
    wait_lt(passed_end - min_latency - ns(1_000));
    reached = env.time_model.first_cycle_reaching(passed_end - min_latency, env.sys.cycle);
    cleared = -1;
    while (cleared < 0 && env.sys.cycle < reached + 200) begin
      env.apb.read(hfg_regs_pkg::ADDR_WINDOW_STATUS, value);
      if (!value[egress]) cleared = env.apb.ready_cycle;
    end
    if (cleared < 0)
      tb_log::error($sformatf("windows: WINDOW_STATUS of port %0d still set 200 cycles after cycle %0d, where the horizon reaches %s",
                              egress, reached, tb_time::show(passed_end)));
    else if (cleared < reached || cleared > reached + PENDING_CLEAR_CYCLES + STATUS_POLL_CYCLES)
      tb_log::error($sformatf("windows: WINDOW_STATUS of port %0d read 0 in cycle %0d, expected in cycles %0d to %0d",
                              egress, cleared, reached,
                              reached + PENDING_CLEAR_CYCLES + STATUS_POLL_CYCLES));
    else
      tb_log::info($sformatf("windows: WINDOW_STATUS of port %0d cleared by cycle %0d, %0d cycles after the horizon reached %s",
                             egress, cleared, cleared - reached, tb_time::show(passed_end)));
    report_progress("window_switch_pending checked");
    env.drain();
  endtask

  // Tables out of order, overlapping or past the cycle time are refused
  task window_faults();
    int egress = 1;
    tb_commit_e outcome;
    tb_window_table admin;
    tb_time_t window_at;
    longint starts[$];
    longint stops[$];
    string names[4] = '{"out of order", "overlapping", "past the cycle time", "zero cycle time"};
    window_setup(egress);

    // Good table first
    starts = '{4_000, 9_000};
    stops = '{6_000, 10_000};
    admin = windows(12_000, starts, stops);
    commit_windows(egress, admin, tod_ahead(45_000), outcome);
    window_at = admin.base + ns(4_000);

    // Each bad table is refused and leaves the good one in force
    for (int k = 0; k < 4; k++) begin
      case (k)
        0: begin
          starts = '{9_000, 4_000};
          stops = '{10_000, 6_000};
        end
        1: begin
          starts = '{4_000, 5_500};
          stops = '{6_000, 7_000};
        end
        2: begin
          starts = '{4_000, 11_000};
          stops = '{6_000, 12_500};
        end
        default: begin
          starts = '{4_000};
          stops = '{6_000};
        end
      endcase
      admin = windows((k == 3) ? 0 : 12_000, starts, stops);
      if (admin.fault() == "") tb_log::error($sformatf("windows: table %s is not faulty", names[k]));
      commit_windows(egress, admin, tod_ahead(200_000), outcome);
      if (outcome != COMMIT_REFUSED)
        tb_log::error($sformatf("windows: the model takes the table %s", names[k]));
      expect_commit_error(1);
      tb_log::info($sformatf("windows: table %s refused", names[k]));
    end

    // Traffic against the good table
    for (int r = 0; r < 3; r++) begin
      tb_time_t a = window_at + ns(12_000 * r);
      tb_frame jumbo = env.catalog.get(0, 0, 9600, 0);
      env.send(2, jumbo, start_for_tail(jumbo, a - ns(2_500) -
                                        tb_time::from_latency(env.cfg.sf_latency), 2));
      protected_in_window(a);
      wait_lt(a + ns(7_000));
    end
    report_progress("window_faults queued");
    env.drain();
    expect_commit_error(0);

    // An entry at the count is neither read nor checked
    wait_window_idle(egress);
    env.apb.write(hfg_regs_pkg::ADDR_WINDOW_INDEX, 1);
    env.apb.write(hfg_regs_pkg::ADDR_WINDOW_START, 32'd7_000);
    env.apb.write(hfg_regs_pkg::ADDR_WINDOW_STOP, 32'd5_000);
    env.apb.write(hfg_regs_pkg::ADDR_WINDOW_WRITE, 32'h1);
    starts = '{2_000};
    stops = '{3_000};
    admin = windows(12_000, starts, stops);
    commit_windows(egress, admin, tod_ahead(45_000), outcome);
    if (outcome != COMMIT_TAKEN)
      tb_log::error("windows: the table with a faulty entry above its count must be taken");
    expect_commit_error(0);
    env.send(2, env.catalog.get(0, 0, 9600, 0));
    env.drain();
  endtask

  // Bookings across a seconds rollover of the ToD, and windows whose base is past it
  task window_rollover();
    int egress = 1;
    tb_commit_e outcome;
    tb_window_table admin;
    tb_time_t rollover;
    tb_time_t window_at;
    longint starts[$];
    longint stops[$];
    window_setup(egress);

    // The next second begins 60 us after the load
    load_tod(tb_time::tod_value(48'h1_0000_0029, 999_940_000, 32'h0));
    check_snapshot();
    rollover = env.time_model.lt(env.sys.cycle) +
               (tb_time::tod_value(48'h1_0000_002A, 0, 0) - env.time_model.tod(env.sys.cycle));

    // Windows with a base 3 us past the rollover
    starts = '{2_000};
    stops = '{4_000};
    admin = windows(10_000, starts, stops);
    commit_windows(egress, admin, tb_time::tod_value(48'h1_0000_002A, 3_000, 32'h0), outcome);
    window_at = admin.base + ns(2_000);
    if (window_at != tb_time::floor_bt(rollover + ns(5_000)))
      tb_log::error($sformatf("windows: first window at %s, expected 5 us after the rollover at %s",
                              tb_time::show(window_at), tb_time::show(rollover)));

    // Protected frames and Syncs that arrive before the rollover and leave after it
    wait_lt(rollover - ns(2_000));
    env.send(0, env.catalog.get(0, 1, 64, 0), rollover - ns(150));
    env.send(0, env.catalog.get(0, 1, 64, 1), rollover - ns(20));
    env.send(0, env.catalog.get(0, 0, 128, 0), rollover - ns(100));

    // A jumbo that would run from before the rollover into the first window
    begin
      tb_frame jumbo = env.catalog.get(0, 0, 9600, 0);
      env.send(2, jumbo, start_for_tail(jumbo, window_at - ns(2_000) -
                                        tb_time::from_latency(env.cfg.sf_latency), 2));
    end
    protected_in_window(window_at);
    wait_lt(window_at + ns(5_000));
    check_snapshot();
    report_progress("window_rollover queued");
    env.drain();
  endtask

  // Bookings across a phase step, with windows committed before the step
  task window_step();
    int egress = 1;
    tb_commit_e outcome;
    tb_window_table admin;
    tb_time_t window_at;
    tb_time_t sf_latency;
    longint starts[$];
    longint stops[$];
    window_setup(egress);
    sf_latency = tb_time::from_latency(env.cfg.sf_latency);
    load_tod(tb_time::tod_value(48'h0_0000_1000, 500_000_000, 32'h0));
    starts = '{3_000};
    stops = '{5_000};
    admin = windows(10_000, starts, stops);
    commit_windows(egress, admin, tod_ahead(45_000), outcome);
    window_at = admin.base + ns(3_000);
    wait_lt(window_at - ns(1_500));

    // Frames booked in the window, then a step while they wait
    begin
      tb_frame jumbo = env.catalog.get(0, 0, 9600, 0);
      env.send(2, jumbo, start_for_tail(jumbo, window_at + ns(12_000) - sf_latency, 2));
    end
    protected_in_window(window_at);
    wait_lt(window_at + ns(150));
    step_tod(-123_456_789, 32'h8000_0000);
    check_snapshot();

    // The committed windows keep their LT after the step
    begin
      tb_time_t a = window_at + ns(20_000);
      tb_frame jumbo = env.catalog.get(0, 0, 9600, 0);
      wait_lt(a - ns(8_000));
      env.send(2, jumbo, start_for_tail(jumbo, a - ns(1_000) - sf_latency, 2));
      protected_in_window(a);
      wait_lt(a + ns(200));
      step_tod(2_000_000, 32'h0);
      wait_lt(a + ns(6_000));
    end

    // A new table with its base in the stepped ToD
    starts = '{1_000};
    stops = '{2_500};
    admin = windows(8_000, starts, stops);
    commit_windows(egress, admin, tod_ahead(60_000), outcome);
    if (outcome != COMMIT_TAKEN) tb_log::error("windows: the table after the step must be taken");
    begin
      tb_time_t a = admin.base + ns(1_000);
      tb_frame jumbo = env.catalog.get(0, 0, 9600, 0);
      wait_lt(a - ns(8_000));
      env.send(2, jumbo, start_for_tail(jumbo, a - ns(1_000) - sf_latency, 2));
      protected_in_window(a);
    end
    check_snapshot();
    report_progress("window_step queued");
    env.drain();
  endtask

  // Back-to-back 64-byte frames each followed by a Sync, at 95 % load on every port
  task sync_load();
    int pairs = 120;
    tb_time_t pair_time;
    tb_time_t start;
    setup();
    for (int p = 0; p < NUM_PORTS; p++) begin
      int egress = (p + 1) % NUM_PORTS;
      bit ct = p % 2;
      flow_for(p, env.catalog.get(0, 0, 64, 0), egress, ct ? 7 : 6,
               ct ? FWD_CUT_THROUGH : FWD_STORE, 64);
      flow_for(p, env.catalog.get(0, 1, 64, 0), egress, ct ? 7 : 6,
               ct ? FWD_CUT_THROUGH : FWD_STORE, 64);
    end

    // A pair takes 168 bytes of line time, stretched to 95 %
    pair_time = tb_time_t'(2 * (64 + 20)) * env.rx[0].byte_time * 100 / 95;
    start = env.time_model.lt(env.sys.cycle + 40);
    for (int n = 0; n < pairs; n++)
      for (int p = 0; p < NUM_PORTS; p++) begin
        env.send(p, env.catalog.get(0, 0, 64, 0), start + tb_time_t'(n) * pair_time);
        env.send(p, env.catalog.get(0, 1, 64, 0));
      end
    report_progress("sync_load queued");
    env.drain();
    if (env.scoreboard.corrections < pairs * NUM_PORTS)
      tb_log::error($sformatf("%0d corrections checked, expected %0d", env.scoreboard.corrections,
                              pairs * NUM_PORTS));
    tb_log::info($sformatf("sync_load: %0d protected departures on the model's cycle",
                           env.scoreboard.exact_departures));
  endtask
