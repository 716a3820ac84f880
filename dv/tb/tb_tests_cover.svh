// Cover point tests

  task run_cover(string name, output bit found);
    found = 1;
    case (name)
      "reserve": reserve();
      "time_range": time_range();
      "no_cell": no_cell();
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
