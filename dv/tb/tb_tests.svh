// Top-level tests

class tb_tests;
  tb_env env;
  int    flow_index[string];
  int    next_flow = 0;

  // Sizes every test covers
  int    sizes[5] = '{64, 65, 128, 1518, 9600};

  function new(tb_env env);
    this.env = env;
  endfunction

  virtual task run(string name);
    tb_log::test_name = name;
    tb_log::info($sformatf("test %s on %0d ports", name, NUM_PORTS));
    case (name)
      "sf_pair": sf_pair();
      "ct_pair": ct_pair(0);
      "latency": ct_pair(1);
      "random": random_traffic();
      "drops": drops();
      "stomp": stomp();
      "line_rate": line_rate();
      "five_to_one": five_to_one();
      "ct_jumbo": ct_jumbo();
      "ct_abandon": ct_abandon();
      "ct_rates": ct_rates();
      "reset": reset_traffic();
      "random_init": random_init();
      "regs": registers();
      "correction": correction();
      "latency_variation": latency_variation();
      "latency_windows": latency_windows();
      "flow_commit": flow_commit(0);
      "flow_key_commit": flow_commit(1);
      "pon": pon();
      "window_jumbo": window_jumbo();
      "window_switch": window_switch();
      "window_switch_booked": window_switch_booked();
      "window_switch_pending": window_switch_pending();
      "window_faults": window_faults();
      "window_rollover": window_rollover();
      "window_step": window_step();
      "sync_load": sync_load();
      default: begin
        bit found;
        run_traffic(name, found);
        if (!found) run_cover(name, found);
        if (!found) run_order(name, found);
        if (!found) run_edges(name, found);
        if (!found) run_bounds(name, found);
        if (!found) $fatal(1, "unknown test %s", name);
      end
    endcase
    env.finish();
  endtask

  // Reset, then program the common settings; ct_latency keeps its reset value
  task setup();
    latency_t reset_value;
    flow_index.delete();
    next_flow = 0;
    env.reset_block();
    env.wait_active();
    env.regs.read_ct_latency(reset_value);
    if (reset_value != env.cfg.ct_latency)
      tb_log::error($sformatf("regs: CT_LATENCY %08h after reset, expected %08h", reset_value,
                              env.cfg.ct_latency));
    env.configure_defaults();
  endtask

  // Flow for the key of a frame on an ingress, created once
  task flow_for(int ingress, tb_frame frame, int egress, int traffic_class, fwd_mode_e mode,
                int max_len = MAX_FRAME_BYTES);
    tb_parse header = new(frame.data);
    string key = $sformatf("%0d/%012h/%0d/%04h", ingress, frame.da(), header.vid,
                           header.ethertype);
    if (flow_index.exists(key)) return;
    if (next_flow >= NUM_FLOWS) $fatal(1, "flow table full");
    flow_index[key] = next_flow;
    env.add_flow(next_flow, ingress, frame, egress, traffic_class, mode, max_len);
    next_flow++;
  endtask

  // Frame kinds: untagged, one tag of each TPID, two tags, and the four PTP event messages
  function void kinds(ref tb_frame list[$], input int da_index = 0);
    foreach (sizes[s]) begin
      list.push_back(env.catalog.get(0, 0, sizes[s], da_index));
      list.push_back(env.catalog.get(1, 0, sizes[s], da_index));
      list.push_back(env.catalog.get(2, 0, sizes[s], da_index));
      if (env.catalog.has(1, 0, sizes[s], da_index, 1))
        list.push_back(env.catalog.get(1, 0, sizes[s], da_index, 1));
    end
    for (int ptp = 1; ptp <= 4; ptp++)
      for (int tags = 0; tags <= 2; tags++)
        foreach (env.catalog.templates[i]) begin
          tb_frame t = env.catalog.templates[i];
          if (t.ptp_type == ptp && t.tags == tags && t.da_index == da_index && !t.fcs_error)
            list.push_back(t.copy());
        end
  endfunction

  // Send one frame and wait until the calendar of its egress is idle again
  task send_spaced(int port, tb_frame frame, int gap_cycles = 1400);
    env.send(port, frame);
    while (!frame.done && !frame.aborted) @(posedge env.sys.clk);
    repeat (gap_cycles + (frame.length() + 20) / 4) @(posedge env.sys.clk);
  endtask

  task report_progress(string what);
    tb_log::info($sformatf("%s: %0d sent, %0d captured, %0d errors", what, env.model.frames.size(),
                           env.scoreboard.captured, tb_log::errors));
  endtask

  // Port 0 to port 1 and back, store-and-forward, every kind and size
  task sf_pair();
    tb_frame list[$];
    setup();
    kinds(list);
    foreach (list[i]) begin
      flow_for(0, list[i], 1, 0, FWD_STORE);
      flow_for(1, list[i], 0, 6, FWD_STORE);
    end
    foreach (list[i]) env.send(0, list[i].copy());
    foreach (list[i]) env.send(1, list[i].copy());
    report_progress("sf_pair queued");
    env.drain();
    report_progress("sf_pair drained");
  endtask

  // Port 0 to port 1 cut-through, one frame at a time so the calendar is free
  task ct_pair(bit latency_only);
    tb_frame list[$];
    setup();
    kinds(list, 1);
    foreach (list[i]) begin
      flow_for(0, list[i], 1, 7, FWD_CUT_THROUGH);
      flow_for(2, list[i], 3, 1, FWD_CUT_THROUGH);
    end
    foreach (list[i]) begin
      if (latency_only && list[i].length() > 128) continue;
      send_spaced(0, list[i].copy());
      if (!latency_only) send_spaced(2, list[i].copy());
    end
    report_progress("ct_pair sent");
    env.drain();

    // The calendar was idle for every frame, so every one must have cut through
    foreach (env.model.frames[i])
      if (!env.model.frames[i].was_ct)
        tb_log::error($sformatf("%s did not cut through", env.model.frames[i].describe()));
    if (env.scoreboard.latency_count == 0) tb_log::error("no frame left cut-through");
    else if (env.scoreboard.latency_max > 24)
      tb_log::error($sformatf("cut-through first-byte latency %0d cycles, the target is 24",
                              env.scoreboard.latency_max));
  endtask

  // Every port sends random frames to random egress ports
  task random_traffic();
    int frames_per_port = 40;
    int load_percent = 40;
    tb_frame list[$];
    void'($value$plusargs("FRAMES=%d", frames_per_port));
    void'($value$plusargs("LOAD=%d", load_percent));
    setup();
    kinds(list, 0);
    kinds(list, 1);
    for (int p = 0; p < NUM_PORTS; p++)
      foreach (list[i]) begin
        int egress;
        int classes[4] = '{0, 1, 6, 7};
        do egress = $urandom_range(NUM_PORTS - 1); while (egress == p);
        flow_for(p, list[i], egress, classes[$urandom_range(3)],
                 $urandom_range(1) ? FWD_CUT_THROUGH : FWD_STORE);
      end
    for (int n = 0; n < frames_per_port; n++)
      for (int p = 0; p < NUM_PORTS; p++) begin
        tb_frame frame = list[$urandom_range(list.size() - 1)].copy();
        if (frame.length() == 9600 && $urandom_range(3) != 0)
          frame = list[$urandom_range(list.size() - 1)].copy();
        env.send(p, frame);
      end
    fork
      pace_random(load_percent);
    join_none
    report_progress("random queued");
    env.drain();
    report_progress("random drained");
  endtask

  // Stretch the gaps between frames to reach the load
  task pace_random(int load_percent);
    if (load_percent >= 100) return;
    forever begin
      @(posedge env.sys.clk);
      foreach (env.rx[p])
        if (env.rx[p].current == null && env.rx[p].queue.size() != 0 &&
            env.rx[p].queue[0].start_at == 0) begin
          tb_frame next = env.rx[p].queue[0];
          tb_time_t line_time = tb_time_t'(next.length() + 20) * env.rx[p].byte_time;
          next.start_at = env.rx[p].wire_next + line_time * tb_time_t'(100 - load_percent) /
                          tb_time_t'(load_percent) * tb_time_t'($urandom_range(200)) / 100;
          if (next.start_at == 0) next.start_at = 1;
        end
    end
  endtask

  // Frames that must be dropped, each followed by a good one
  task drops();
    tb_frame good = env.catalog.get(0, 0, 128, 0);
    tb_frame other = env.catalog.get(1, 0, 128, 0);
    tb_frame dropped = env.catalog.get(2, 0, 128, 0);
    tb_frame disabled = env.catalog.get(0, 0, 128, 1);
    tb_frame frame;
    setup();
    flow_for(2, good, 3, 0, FWD_STORE, 1518);
    flow_for(2, dropped, 3, 0, FWD_DROP);
    flow_for(2, disabled, 4, 0, FWD_STORE);
    env.cfg.port[4].enable = 0;
    env.regs.write_port(4);

    // Lookup miss and flow drop
    env.send(2, other.copy());
    env.send(2, good.copy());
    env.send(2, dropped.copy());
    env.send(2, good.copy());

    // Bad FCS, store-and-forward
    frame = env.catalog.get(0, 0, 1518, 0);
    frame.fcs_error = 1;
    frame.refresh_fcs();
    env.send(2, frame);
    frame = good.copy();
    frame.fcs_error = 1;
    frame.refresh_fcs();
    env.send(2, frame);
    env.send(2, good.copy());

    // Runts, one with a complete key and one too short for it
    frame = good.copy();
    frame.resize(60);
    env.send(2, frame);
    frame = good.copy();
    frame.tag_offset = -1;
    frame.resize(16);
    env.send(2, frame);
    env.send(2, good.copy());

    // Oversize for the flow
    env.send(2, env.catalog.get(0, 0, 9600, 0));
    env.send(2, good.copy());

    // Egress disabled
    env.send(2, disabled.copy());
    env.send(2, good.copy());
    report_progress("drops queued");
    env.drain();
  endtask

  // Cut-through frames whose FCS fails after their head has left
  task stomp();
    tb_frame frame;
    setup();
    frame = env.catalog.get(0, 0, 1518, 1);
    flow_for(0, frame, 1, 7, FWD_CUT_THROUGH);
    frame = env.catalog.get(1, 0, 1518, 1);
    flow_for(0, frame, 1, 1, FWD_CUT_THROUGH);
    foreach (sizes[s]) begin
      if (sizes[s] < 1518) continue;
      frame = env.catalog.get(0, 0, sizes[s], 1);
      frame.fcs_error = 1;
      frame.refresh_fcs();
      send_spaced(0, frame);
      send_spaced(0, env.catalog.get(0, 0, sizes[s], 1));
      frame = env.catalog.get(1, 0, sizes[s], 1);
      frame.fcs_error = 1;
      frame.refresh_fcs();
      send_spaced(0, frame);
      send_spaced(0, env.catalog.get(1, 0, sizes[s], 1));
    end
    report_progress("stomp sent");
    env.drain();
    if (env.scoreboard.stomps[1] != 4)
      tb_log::error($sformatf("%0d frames stomped on port 1, expected 4", env.scoreboard.stomps[1]));
  endtask

  // Line rate on every port in both directions, arrivals in phase
  task line_rate();
    int counts[5] = '{160, 160, 80, 12, 3};
    setup();
    for (int p = 0; p < NUM_PORTS; p++)
      foreach (sizes[s]) flow_for(p, env.catalog.get(0, 0, sizes[s], 0), (p + 1) % NUM_PORTS, 6,
                                  FWD_STORE);
    foreach (sizes[s]) begin
      tb_time_t start = env.time_model.lt(env.sys.cycle + 20);
      int prior = env.scoreboard.captured;
      int late = env.scoreboard.late_launches;
      for (int p = 0; p < NUM_PORTS; p++)
        for (int n = 0; n < counts[s]; n++) begin
          tb_frame frame = env.catalog.get(0, 0, sizes[s], 0);
          env.send(p, frame, (n == 0) ? start : tb_time_t'(0));
        end
      env.drain(2000);
      tb_log::info($sformatf("line rate %0d bytes: %0d of %0d frames out, %0d late launches",
                             sizes[s], env.scoreboard.captured - prior, counts[s] * NUM_PORTS,
                             env.scoreboard.late_launches - late));
    end
  endtask

  // Five ports cut through to one egress in the same cycle (four in the small build)
  task five_to_one();
    int rounds = 4;
    int senders = (NUM_PORTS > 5) ? 5 : NUM_PORTS - 1;
    int egress = senders;
    setup();
    for (int p = 0; p < senders; p++) flow_for(p, env.catalog.get(0, 0, 1518, 1), egress, 7,
                                               FWD_CUT_THROUGH, 1518);
    for (int r = 0; r < rounds; r++) begin
      tb_time_t start = env.time_model.lt(env.sys.cycle + 20);
      int cut_before = env.scoreboard.cut_through[egress];
      for (int p = 0; p < senders; p++) env.send(p, env.catalog.get(0, 0, 1518, 1), start);
      env.drain(1500);

      // Equal departures: the first request booked takes the calendar, the others fall back
      if (env.scoreboard.cut_through[egress] != cut_before + 1)
        tb_log::error($sformatf("round %0d: %0d of %0d frames left cut-through, expected one", r,
                                env.scoreboard.cut_through[egress] - cut_before, senders));
      tb_log::info($sformatf("round %0d: %0d of %0d cut through", r,
                             env.scoreboard.cut_through[egress] - cut_before, senders));
    end
  endtask

  // Protected 9,600-byte cut-through frame with each TX MAC variant
  task ct_jumbo();
    setup();
    flow_for(0, env.catalog.get(0, 0, 9600, 1), 1, 7, FWD_CUT_THROUGH);
    env.tx[1].every_cycle = 0;
    send_spaced(0, env.catalog.get(0, 0, 9600, 1));
    env.tx[1].every_cycle = 1;
    send_spaced(0, env.catalog.get(0, 0, 9600, 1));
    env.drain();
    if (env.scoreboard.cut_through[1] != 2)
      tb_log::error($sformatf("%0d of 2 jumbo frames left cut-through",
                              env.scoreboard.cut_through[1]));
    if (env.scoreboard.stomps[1] != 0)
      tb_log::error($sformatf("%0d jumbo frames stomped", env.scoreboard.stomps[1]));
  endtask

  // Abandoned cut-through frames, each followed by normal traffic on the same port
  task ct_abandon();
    tb_frame frame;
    setup();
    flow_for(2, env.catalog.get(0, 0, 1518, 1), 3, 7, FWD_CUT_THROUGH, 1518);

    // Overlength: cut at the flow's maximum and stomped
    send_spaced(2, env.catalog.get(0, 0, 9600, 1));
    for (int n = 0; n < 4; n++) env.send(2, env.catalog.get(0, 0, 64, 1));
    send_spaced(2, env.catalog.get(0, 0, 1518, 1));

    // Short frame with a bad FCS before its launch: dropped
    frame = env.catalog.get(0, 0, 64, 1);
    frame.fcs_error = 1;
    frame.refresh_fcs();
    send_spaced(2, frame);
    for (int n = 0; n < 4; n++) env.send(2, env.catalog.get(0, 0, 128, 1));
    send_spaced(2, env.catalog.get(0, 0, 1518, 1));
    env.drain();
  endtask

  // Cut-through flows between ports with different byte times: port 1 is slower (0.40 ns), port 3
  // faster (0.30 ns, still within what the stream interface carries)
  task ct_rates();
    setup();
    env.cfg.port[1].byte_time = 40'h66_6666_6667;
    env.cfg.port[3].byte_time = 40'h4C_CCCC_CCCD;
    foreach (env.rx[p]) begin
      env.rx[p].byte_time = env.cfg.port[p].byte_time;
      env.tx[p].byte_time = env.cfg.port[p].byte_time;
    end
    env.regs.write_port(1);
    env.regs.write_port(3);
    flow_for(0, env.catalog.get(0, 0, 1518, 1), 1, 7, FWD_CUT_THROUGH, 1518);
    flow_for(2, env.catalog.get(0, 0, 1518, 1), 3, 7, FWD_CUT_THROUGH, 1518);
    flow_for(1, env.catalog.get(0, 0, 1518, 1), 0, 7, FWD_CUT_THROUGH, 1518);
    flow_for(0, env.catalog.get(0, 0, 9600, 0), 1, 7, FWD_CUT_THROUGH, 9600);
    flow_for(2, env.catalog.get(0, 0, 9600, 0), 3, 7, FWD_CUT_THROUGH, 9600);
    foreach (sizes[s]) begin
      int da = (sizes[s] > 1518) ? 0 : 1;
      send_spaced(0, env.catalog.get(0, 0, sizes[s], da));
      send_spaced(2, env.catalog.get(0, 0, sizes[s], da));
      if (sizes[s] <= 1518) send_spaced(1, env.catalog.get(0, 0, sizes[s], da));
    end
    env.drain();
    foreach (env.cfg.flow[i])
      if (env.cfg.flow[i].valid)
        tb_log::info($sformatf("flow %0d: port %0d to %0d, max_len %0d, rate bit %0d", i,
                               env.cfg.flow[i].ingress, env.cfg.flow[i].egress,
                               env.cfg.flow[i].max_len, env.cfg.rate_ok(i)));
  endtask

  // Reset in mid-traffic, then an access on every interface in its first cycle
  task reset_traffic();
    tb_frame list[$];
    bit [31:0] value;
    setup();
    kinds(list, 0);
    for (int p = 0; p < NUM_PORTS; p++)
      foreach (list[i]) flow_for(p, list[i], (p + 2) % NUM_PORTS, (p % 2) ? 7 : 0,
                                 (p % 2) ? FWD_CUT_THROUGH : FWD_STORE);
    for (int n = 0; n < 12; n++)
      for (int p = 0; p < NUM_PORTS; p++) env.send(p, list[$urandom_range(list.size() - 1)].copy());
    repeat (3000) @(posedge env.sys.clk);
    report_progress("reset in mid-traffic");

    // Frames still queued, and one more on every port, are sent after the reset into an empty
    // flow table
    flow_index.delete();
    next_flow = 0;
    env.assert_reset();
    foreach (env.rx[p]) begin
      env.send(p, list[$urandom_range(list.size() - 1)].copy());
      env.rx[p].hold_for_ready = 1;
    end
    repeat (5) @(posedge env.sys.clk);
    env.release_reset();
    while (env.sys.cycle + 1 < env.time_model.active_cycle) @(posedge env.sys.clk);
    fork
      env.regs.first_access();
    join_none
    env.wait_active();
    foreach (env.rx[p]) env.rx[p].hold_for_ready = 0;
    first_after_reset();
    foreach (env.rx[p]) while (env.rx[p].busy()) @(posedge env.sys.clk);
    repeat (200) @(posedge env.sys.clk);

    // Normal traffic after the reset
    env.configure_defaults();
    for (int p = 0; p < NUM_PORTS; p++)
      foreach (list[i]) flow_for(p, list[i], (p + 2) % NUM_PORTS, 6, FWD_STORE);
    for (int p = 0; p < NUM_PORTS; p++)
      foreach (list[i]) if (list[i].length() <= 1518) env.send(p, list[i].copy());
    report_progress("traffic after reset");
    env.drain();
  endtask

  // Register reset values, strobes, errors and the interrupt
  task registers();
    bit [31:0] value;
    bit [15:0] port_last = 16'h0200 + 16'(NUM_PORTS) * 16'h20;
    setup_plain();
    check_reg(16'h0000, 32'h4846_4757, "ID");
    check_reg(16'h0004, 32'h0001_0000, "VERSION");
    check_reg(16'h0008, {16'(NUM_FLOWS), 8'(NUM_WINDOWS), 8'(NUM_PORTS)}, "BUILD");
    check_reg(16'h000C, {8'h0, 8'(NUM_PON_PATTERNS), 16'(NUM_CELLS)}, "BUILD_CELLS");
    check_reg(16'h0040, 32'h0036_1B58, "CT_LATENCY");
    check_reg(16'h0044, 32'h00C0_0000, "SF_LATENCY");
    check_reg(16'h0048, 32'h0060_0000, "MIN_LATENCY");
    check_reg(16'h004C, 32'h0002_0000, "PTP_MARGIN");
    check_reg(16'h0050, 32'h0, "GUARD_BAND");
    check_reg(16'h0054, 32'd64, "PROTECTED_RESERVE");
    check_reg(16'h0058, 32'h0, "CLASS_TABLE");
    check_reg(16'h0100, 32'h5A5A_5A5A, "TIME_INCR_FRAC");
    check_reg(16'h0104, 32'h2, "TIME_INCR_NS");
    check_reg(16'h0110, 32'h5A5A_5A00, "TIME_INCR_EFF_LO");
    check_reg(16'h0114, 32'h0000_025A, "TIME_INCR_EFF_HI");
    for (int p = 0; p < NUM_PORTS; p++) begin
      bit [15:0] base = 16'h0200 + 16'(p) * 16'h20;
      check_reg(base, 32'h0000_1401, $sformatf("PORT_CTRL(%0d)", p));
      check_reg(base + 16'h04, 32'hEB85_1EB9, $sformatf("PORT_BYTE_TIME_LO(%0d)", p));
      check_reg(base + 16'h08, 32'h0000_0051, $sformatf("PORT_BYTE_TIME_HI(%0d)", p));
      check_reg(base + 16'h14, 32'hF5C2_8F5D, $sformatf("PORT_SCALED_LO(%0d)", p));
      check_reg(base + 16'h18, 32'h0000_0051, $sformatf("PORT_SCALED_HI(%0d)", p));
    end
    check_reg(16'h0800, NUM_CELLS, "FREE_CELLS");
    check_reg(16'h0804, NUM_CELLS, "FREE_CELLS_LOW");

    // Byte strobes
    env.apb.write(16'h0010, 32'h1111_2222);
    env.apb.write(16'h0010, 32'hA5A5_5A5A, 4'b0101);
    check_reg(16'h0010, 32'h11A5_225A, "SCRATCH after a strobed write");

    // CT_LATENCY holds at least its minimum
    env.apb.write(16'h0040, 32'h0000_0100);
    check_reg(16'h0040, 32'h0033_C66B, "CT_LATENCY below its minimum");
    env.apb.write(16'h0040, env.cfg.ct_latency);

    // PSLVERR, the APB sticky error and the interrupt
    env.apb.write(16'h0024, 32'h10);
    env.irq_allowed = 1;
    env.apb.expect_error(0, 16'h0030);
    env.apb.expect_error(1, 16'h0000);
    env.apb.expect_error(0, port_last);
    env.apb.expect_error(0, 16'h1000 + 16'(25 * 8));
    env.apb.expect_error(0, 16'h7000);
    env.apb.quiet_errors = 1;
    env.apb.write(16'h0414, 32'h0000_0030, 4'hF);
    expect_last_error("FLOW_ACTION mode 3");
    env.apb.write(16'h0410, {20'h0, 4'(NUM_PORTS), 8'h00}, 4'hF);
    expect_last_error("FLOW_PORTS egress N");
    env.apb.quiet_errors = 0;
    check_reg(16'h0020, 32'h10, "ERROR_STATUS after PSLVERR");
    repeat (2) @(posedge env.sys.clk);
    if (env.apb.vif.irq !== 1'b1) tb_log::error("irq low with the APB error set and enabled");
    env.apb.write(16'h0020, 32'h10);
    check_reg(16'h0020, 32'h0, "ERROR_STATUS after its clear");
    repeat (2) @(posedge env.sys.clk);
    if (env.apb.vif.irq !== 1'b0) tb_log::error("irq high after the error was cleared");
    env.irq_allowed = 0;
    env.apb.write(16'h0024, 32'h0);
    tb_log::info($sformatf("registers: %0d accesses", env.apb.accesses));
  endtask

  // Reset without programming anything
  task setup_plain();
    env.reset_block();
    env.wait_active();
  endtask

  task check_reg(bit [15:0] address, bit [31:0] expected, string name);
    bit [31:0] value;
    env.apb.read(address, value);
    if (value !== expected)
      tb_log::error($sformatf("regs: %s at %04h is %08h, expected %08h", name, address, value,
                              expected));
  endtask

  // The write just made must have been refused
  task expect_last_error(string what);
    if (!env.apb.last_slverr) tb_log::error($sformatf("regs: no PSLVERR for %s", what));
  endtask

  // Every port took its first beat in the first cycle out of reset
  task first_after_reset();
    repeat (2) @(posedge env.sys.clk);
    for (int p = 0; p < NUM_PORTS; p++) begin
      tb_frame first = null;
      foreach (env.model.frames[i])
        if (env.model.frames[i].ingress == p && env.model.frames[i].epoch == env.model.epoch &&
            env.model.frames[i].started && first == null)
          first = env.model.frames[i];
      if (first == null || first.first_cycle != env.time_model.active_cycle)
        tb_log::error($sformatf("rx%0d: first beat after reset not taken in cycle %0d", p,
                                env.time_model.active_cycle));
    end
  endtask

  // From a random initial state: reset, then ordinary traffic
  task random_init();
    tb_frame list[$];
    setup();
    kinds(list, 1);
    for (int p = 0; p < NUM_PORTS; p++)
      foreach (list[i]) flow_for(p, list[i], NUM_PORTS - 1 - p == p ? 0 : NUM_PORTS - 1 - p,
                                 (p % 2) ? 7 : 6, (p % 2) ? FWD_CUT_THROUGH : FWD_STORE);
    for (int p = 0; p < NUM_PORTS; p++)
      foreach (list[i]) if (list[i].length() <= 1518) env.send(p, list[i].copy());
    report_progress("random_init queued");
    env.drain();
  endtask

  `include "tb_tests_traffic.svh"
  `include "tb_tests_cover.svh"
  `include "tb_tests_windows.svh"

  `include "tb_tests_targets.svh"
  `include "tb_tests_pon.svh"
  `include "tb_tests_order.svh"
  `include "tb_tests_edges.svh"
  `include "tb_tests_bounds.svh"
endclass
