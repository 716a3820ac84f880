// Testbench environment

// PON upstream frames and grant requests around the OLT model
class tb_olt;
  tb_model     model;
  tb_time      time_model;
  bit          enabled = 0;

  // Backpressure that the top applies to the OLT model
  int unsigned ready_percent = 100;
  bit          hold = 0;
  tb_time_t    hold_lt;

  // Frames for the OLT model, and frames it holds, per allocation ID in order
  tb_frame     outbox[$];
  int unsigned outbox_alloc[$];
  tb_frame     waiting[int unsigned][$];
  tb_frame     current;
  int          beat;
  int          frames_received = 0;

  // Grant requests accepted, with their cycle
  grant_req_t  accepted[$];
  longint      accepted_cycle[$];
  int          presented = 0;
  bit          prior_valid = 0;
  bit          prior_ready = 0;
  grant_req_t  prior_request;

  function new(tb_model model, tb_time time_model);
    this.model = model;
    this.time_model = time_model;
  endfunction

  // Queue an upstream frame for the next burst of its allocation ID
  function void send(int unsigned alloc_id, tb_frame frame);
    frame.ingress = PON_PORT;
    frame.start_at = 0;
    model.register(frame);
    outbox.push_back(frame);
    outbox_alloc.push_back(alloc_id);
    waiting[alloc_id].push_back(frame);
  endfunction

  function int frames_waiting();
    int count = outbox.size();
    foreach (waiting[id]) count += waiting[id].size();
    return count + (current != null);
  endfunction

  // A reset loses the frame on RX and the bursts the OLT model held
  function void reset();
    if (current != null) begin
      current.aborted = 1;
      model.rx_aborted(current);
      current = null;
    end
    prior_valid = 0;
  endfunction

  // One RX beat accepted on the PON port; the OLT model sends an ID's frames in order
  function void rx_beat(longint cycle, int unsigned alloc_id, bit [BEAT_W-1:0] data,
                        bit [KEEP_W-1:0] keep, bit last, ts_t sfd);
    if (current == null) begin
      if (!waiting.exists(alloc_id) || waiting[alloc_id].size() == 0) begin
        tb_log::error($sformatf("olt: frame of allocation ID %0d on PON RX in cycle %0d, none queued",
                                alloc_id, cycle));
        return;
      end
      current = waiting[alloc_id].pop_front();
      beat = 0;
      current.first_cycle = cycle;
      current.arrival_lt = time_model.lt(cycle);
      current.sfd = sfd;
      current.started = 1;
      model.rx_first(current);
    end

    // Compare the bytes with the frame queued
    for (int lane = 0; lane < KEEP_W; lane++)
      if (keep[lane] && (8 * beat + lane >= current.length() ||
                         data[8*lane+:8] != current.data[8*beat+lane])) begin
        tb_log::error($sformatf("olt: %s beat %0d lane %0d differs on PON RX", current.describe(),
                                beat, lane));
        break;
      end
    beat++;
    if (last) begin
      if (8 * beat < current.length() || 8 * (beat - 1) >= current.length())
        tb_log::error($sformatf("olt: %s ended after %0d beats", current.describe(), beat));
      current.last_cycle = cycle;
      current.tail_lt = time_model.lt(cycle);
      current.done = 1;
      frames_received++;
      model.rx_tail(current);
      current = null;
    end
  endfunction

  // Request interface rules, once per cycle out of reset
  function void request_cycle(longint cycle, bit valid, bit ready, grant_req_t request);
    bit [TS_NS_W-1:0] now_ns = TS_NS_W'(time_model.lt(cycle) >> TB_TIME_FRAC);
    bit [TS_NS_W-1:0] reached;
    if (prior_valid && !prior_ready) begin
      reached = now_ns - prior_request.start.ns;
      if (valid && request != prior_request)
        tb_log::error($sformatf("olt: grant request changed while stalled in cycle %0d", cycle));
      if (!valid && reached[TS_NS_W-1])
        tb_log::error($sformatf("olt: grant request withdrawn in cycle %0d before its start %0d ns",
                                cycle, prior_request.start.ns));
    end
    if (valid) begin
      reached = now_ns - request.start.ns;
      presented++;
      if (!reached[TS_NS_W-1])
        tb_log::error($sformatf("olt: grant request for %0d ns presented in cycle %0d at %0d ns",
                                request.start.ns, cycle, now_ns));
    end
    if (valid && ready) begin
      accepted.push_back(request);
      accepted_cycle.push_back(cycle);
    end
    prior_valid = valid;
    prior_ready = ready;
    prior_request = request;
  endfunction
endclass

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
  tb_olt            olt;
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
    apb.sys = sys;
    olt = new(model, time_model);
    olt.enabled = $test$plusargs("PON_OLT");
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
    olt.reset();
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
    while (olt.enabled && olt.frames_waiting() != 0 && waited < limit) begin
      @(posedge sys.clk);
      waited++;
    end
    if (olt.enabled && olt.frames_waiting() != 0)
      tb_log::error($sformatf("olt: %0d upstream frames never sent", olt.frames_waiting()));
    waited = 0;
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
