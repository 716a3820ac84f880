// Testbench environment

class tb_env;
  virtual tb_sys_if sys;
  tb_time           time_model;
  tb_cfg            cfg;
  tb_model          model;
  tb_scoreboard     scoreboard;
  tb_rx_mac         rx[NUM_PORTS];
  tb_tx_mac         tx[NUM_PORTS];
  tb_apb            apb;
  tb_regs           regs;
  tb_library        catalog;
  string            run_dir = ".";
  longint           max_cycles = 2_000_000;
  bit               started = 0;
  bit               irq_allowed = 0;
  bit               check_counters = 1;

  function new(virtual tb_sys_if sys, virtual tb_apb_if apb_vif);
    this.sys = sys;
    cfg = new();
    time_model = new(sys, cfg.effective_incr());
    model = new(cfg, time_model);
    scoreboard = new(model, time_model);
    model.scoreboard = scoreboard;
    apb = new(apb_vif);
    regs = new(apb, cfg);
    catalog = new();
    if (!$value$plusargs("RUN_DIR=%s", run_dir)) run_dir = ".";
    void'($value$plusargs("ERROR_LIMIT=%d", tb_log::error_limit));
  endfunction

  function void attach_rx(int port, virtual tb_rx_if vif);
    rx[port] = new(port, vif, sys, time_model);
    rx[port].model = model;
    vif.ts_offset = '0;
  endfunction

  function void attach_tx(int port, virtual tb_tx_if vif);
    tx[port] = new(port, vif, sys, time_model);
    tx[port].scoreboard = scoreboard;
  endfunction

  // Start the models with reset asserted
  task start();
    sys.rst_n = 1'b0;
    time_model.armed = 1;
    apb.idle();
    scoreboard.open_record({run_dir, "/tx_frames.txt"});
    fork
      time_model.run();
    join_none
    foreach (rx[p]) begin
      automatic int port = p;
      fork
        rx[port].run();
        tx[port].run();
      join_none
    end
    fork
      watchdog();
    join_none
    started = 1;
  endtask

  task watchdog();
    forever begin
      @(posedge sys.clk);
      if (sys.cycle > max_cycles)
        $fatal(1, "%s: watchdog ended the test after %0d cycles", tb_log::test_name, sys.cycle);
    end
  endtask

  // Assert reset for some cycles, in the middle of a cycle, and release it
  task reset_block(int cycles_low = 8);
    assert_reset();
    repeat (cycles_low) @(posedge sys.clk);
    release_reset();
  endtask

  task assert_reset();
    @(posedge sys.clk);
    #1;
    sys.rst_n = 1'b0;
    time_model.armed = 1;
    time_model.stop(sys.cycle);
    model.reset();
    scoreboard.reset();
    regs.reset();
  endtask

  task release_reset();
    @(posedge sys.clk);
    #1;
    sys.rst_n = 1'b1;
    time_model.start(sys.cycle);
    tb_log::info($sformatf("reset released in cycle %0d, block active from cycle %0d", sys.cycle,
                           time_model.active_cycle));
  endtask

  // Wait until a cycle index has ended
  task wait_cycle(longint cycle);
    while (sys.cycle <= cycle) @(posedge sys.clk);
  endtask

  task wait_active();
    wait_cycle(time_model.active_cycle);
  endtask

  // Flow from the key of a template
  task add_flow(int index, int ingress, tb_frame frame, int egress, int traffic_class,
                fwd_mode_e mode, int max_len = MAX_FRAME_BYTES);
    tb_parse header = new(frame.data);
    tb_flow_cfg entry = cfg.flow[index];
    entry.valid = 1;
    entry.ingress = ingress;
    entry.da = frame.da();
    entry.vid = header.vid;
    entry.ethertype = header.ethertype;
    entry.egress = egress;
    entry.traffic_class = traffic_class;
    entry.mode = mode;
    entry.max_len = max_len;
    regs.write_flow(index);
  endtask

  // Common settings of a test
  task configure_defaults();
    cfg.class_protect[0] = 0;
    cfg.class_cut_through[0] = 0;
    cfg.class_protect[1] = 0;
    cfg.class_cut_through[1] = 1;
    cfg.class_protect[6] = 1;
    cfg.class_cut_through[6] = 0;
    cfg.class_protect[7] = 1;
    cfg.class_cut_through[7] = 1;
    foreach (cfg.port[p]) begin
      cfg.port[p].enable = 1;
      cfg.port[p].ingress_latency = latency_t'((p + 1) * 32'h0001_8000);
      cfg.port[p].egress_latency = latency_t'((p + 3) * 32'h0000_C000);
    end
    regs.write_classes();
    regs.write_latencies();
    foreach (cfg.port[p]) regs.write_port(p);
  endtask

  // Queue a frame on an RX port
  function void send(int port, tb_frame frame, tb_time_t start_at = 0);
    frame.ingress = port;
    frame.start_at = start_at;
    model.register(frame);
    rx[port].send(frame);
  endfunction

  // Wait for the RX queues to empty and the frames to leave
  task drain(int quiet_cycles = 3000, longint limit = 400_000);
    longint quiet = 0;
    longint waited = 0;
    int last_captured = -1;
    foreach (rx[p]) while (rx[p].busy()) @(posedge sys.clk);
    while (quiet < quiet_cycles && waited < limit) begin
      @(posedge sys.clk);
      waited++;
      if (scoreboard.captured != last_captured) begin
        last_captured = scoreboard.captured;
        quiet = 0;
      end else quiet++;
    end
  endtask

  // Checks at the end of a test
  task finish();
    scoreboard.check_missing();
    scoreboard.check_refusals();
    if (check_counters) regs.check_counters(model, scoreboard);
    scoreboard.report();
    foreach (tx[p])
      if (tx[p].underruns != 0)
        tb_log::info($sformatf("tx%0d: %0d beats came later than the line needed them", p,
                               tx[p].underruns));
    if (scoreboard.record_file != 0) $fclose(scoreboard.record_file);
    tb_log::info($sformatf("%s: %0d frames sent, %0d captured, %0d errors", tb_log::test_name,
                           model.frames.size(), scoreboard.captured, tb_log::errors));
    if (tb_log::errors != 0) $fatal(1, "TEST FAILED: %s with %0d errors", tb_log::test_name, tb_log::errors);
    $display("TEST PASSED");
    $finish;
  endtask
endclass
