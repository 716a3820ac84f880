// Checks of the testbench models against hand-computed cases

class tb_selftests;
  tb_env env;
  int    loop_delay;

  function new(tb_env env, int loop_delay);
    this.env = env;
    this.loop_delay = loop_delay;
  endfunction

  task run(string name);
    tb_log::test_name = name;
    tb_log::info($sformatf("test %s", name));
    case (name)
      "model_selftest": model_selftest();
      "mac_loopback": mac_loopback();
      default: $fatal(1, "unknown test %s", name);
    endcase
    if (tb_log::errors != 0) $fatal(1, "TEST FAILED: %s with %0d errors", name, tb_log::errors);
    $display("TEST PASSED");
    $finish;
  endtask

  function void expect_value(string what, tb_time_t seen, tb_time_t expected);
    if (seen !== expected)
      tb_log::error($sformatf("%s: %0d, expected %0d", what, seen, expected));
    else tb_log::info($sformatf("%s: %0d as expected", what, seen));
  endfunction

  // A check of the scoreboard that must report exactly the given number of errors
  function void expect_errors(string what, int prior, int count);
    int seen = tb_log::errors - prior;
    tb_log::errors = prior;
    if (seen != count) tb_log::error($sformatf("%s: %0d errors reported, expected %0d", what, seen, count));
    else tb_log::info($sformatf("%s: %0d errors reported as expected", what, seen));
  endfunction

  // Frame built by hand: DA, optional tags, EtherType, payload
  function tb_frame build(bit [47:0] da, int tags, int ethertype, int length, int ptp_type = -1);
    tb_frame frame = new("hand");
    for (int i = 0; i < 6; i++) frame.data.push_back(da[8*(5-i)+:8]);
    for (int i = 0; i < 6; i++) frame.data.push_back(8'h10 + i);
    if (tags >= 1) begin
      frame.data.push_back(8'h88);
      frame.data.push_back(8'hA8);
      frame.data.push_back(8'h00);
      frame.data.push_back(8'h64);
    end
    if (tags >= 2) begin
      frame.data.push_back(8'h81);
      frame.data.push_back(8'h00);
      frame.data.push_back(8'h00);
      frame.data.push_back(8'hC8);
    end
    frame.data.push_back(ethertype[15:8]);
    frame.data.push_back(ethertype[7:0]);
    if (ptp_type >= 0) frame.data.push_back(8'(ptp_type));
    while (frame.data.size() < length) frame.data.push_back(8'(frame.data.size()));
    frame.tag_offset = -1;
    frame.refresh_fcs();
    return frame;
  endfunction

  task model_selftest();
    byte unsigned text[$];
    string digits = "123456789";
    tb_frame frame;
    tb_parse header;
    tb_cfg cfg = env.cfg;
    tb_model model = env.model;
    tb_time time_model = env.time_model;
    int prior;

    // CRC check value of "123456789"
    for (int i = 0; i < digits.len(); i++) text.push_back(digits[i]);
    expect_value("crc32 of 123456789", tb_crc::crc(text, 0, 9), 32'hCBF4_3926);

    // Parser on two tags and on a frame too short for its key
    frame = build(48'h0248_4647_0001, 2, 16'h88F7, 64, 0);
    header = new(frame.data);
    expect_value("two tags: complete", header.complete, 1);
    expect_value("two tags: count", header.tag_count, 2);
    expect_value("two tags: outer VID", header.vid, 100);
    expect_value("two tags: EtherType", header.ethertype, 16'h88F7);
    expect_value("two tags: header length", header.header_length, 22);
    frame.keep_fcs = 1;
    frame.resize(20);
    header = new(frame.data);
    expect_value("20-byte frame with two tags: complete", header.complete, 0);

    // Durations and scaled byte times, with the headroom of 2^29 added to the frequency word
    expect_value("64 bytes plus 20 at 0.32 ns", cfg.duration(0, 64), 128'd29569303644804);
    cfg.freq_word = 32'sh4000_0000;
    expect_value("byte time at +2^-10", cfg.scaled_byte_time(0), 128'd352359116965);
    cfg.freq_word = -32'sh4000_0000;
    expect_value("byte time at -2^-10", cfg.scaled_byte_time(0), 128'd351671922198);
    cfg.freq_word = 0;

    // Residence: (200.25 + 10) - (100.5 - 5) = 114.75 ns, and across the 2^32 ns wrap
    frame = build(48'h0248_4647_0001, 0, 16'h88F7, 64, 0);
    frame.ingress = 0;
    frame.egress = 1;
    cfg.port[0].ingress_latency = 5 << 16;
    cfg.port[1].egress_latency = 10 << 16;
    frame.sfd.ns = 100;
    frame.sfd.frac = 16'h8000;
    expect_value("residence 114.75 ns", model.residence(frame, (tb_time_t'(200) << 40) |
                                                                  (tb_time_t'(1) << 38)),
                 tb_time_t'(459) << 38);
    frame.sfd.ns = 32'hFFFF_FFF6;
    frame.sfd.frac = 0;
    expect_value("residence across the wrap", model.residence(frame, tb_time_t'(64'h1_0000_0014) << 40),
                 tb_time_t'(45) << 40);

    // Classification and outcomes
    begin
      tb_frame good = build(48'h0248_4647_0001, 1, 16'hAEFE, 128);
      tb_frame other = build(48'h0248_4647_0002, 1, 16'hAEFE, 128);
      tb_frame drop = build(48'h0248_4647_0003, 0, 16'hAEFE, 128);
      tb_frame cut = build(48'h0248_4647_0004, 2, 16'h88F7, 128, 1);
      tb_frame off = build(48'h0248_4647_0005, 0, 16'hAEFE, 128);
      tb_frame probe;
      cfg.class_cut_through[7] = 1;
      cfg.class_protect[7] = 1;
      foreach (cfg.flow[i]) cfg.flow[i].valid = 0;
      set_flow(0, 3, good, 4, 0, FWD_STORE, 1518);
      set_flow(1, 3, drop, 4, 0, FWD_DROP, 1518);
      set_flow(2, 3, cut, 5, 7, FWD_CUT_THROUGH, 1518);
      set_flow(3, 3, off, 6, 0, FWD_STORE, 1518);
      cfg.port[6].enable = 0;

      probe = classify(good);
      expect_value("stored frame forwarded", probe.may, 1 << MAY_SF);
      expect_value("stored frame egress", probe.egress, 4);
      probe = classify(other);
      expect_value("unknown DA is a lookup miss", probe.may, drop_bit(DROP_LOOKUP_MISS));
      probe = classify(drop);
      expect_value("flow mode drop", probe.may, drop_bit(DROP_FLOW));
      probe = classify(off);
      expect_value("egress disabled", probe.may, drop_bit(DROP_DISABLED));
      good.fcs_error = 1;
      good.refresh_fcs();
      probe = classify(good);
      expect_value("bad FCS stored", probe.may, drop_bit(DROP_FCS));
      good.fcs_error = 0;
      good.resize(60);
      probe = classify(good);
      expect_value("runt", probe.may, drop_bit(DROP_RUNT));
      good.resize(1600);
      probe = classify(good);
      expect_value("oversize", probe.may, drop_bit(DROP_OVERSIZE));
      probe = classify(cut);
      expect_value("cut-through offered", probe.ct_offer, 1);
      expect_value("cut-through or refused", probe.may, (1 << MAY_SF) | (1 << MAY_CT));
      expect_value("PTP event Sync with two tags", probe.ptp_event, 1);
      expect_value("correctionField offset with two tags", probe.corr_offset, 30);
      cut.data[22] = 8'h08;
      probe = classify(cut);
      expect_value("Follow_Up is no event", probe.ptp_event, 0);
      cfg.port[6].enable = 1;
    end

    // LT, departures and the booking check of the scoreboard
    time_model.start(100);
    expect_value("LT in the first active cycle", time_model.lt(102), 0);
    expect_value("LT ten cycles later", time_model.lt(112), tb_time_t'(64'h2_5A5A_5A5A * 10) << 8);
    expect_value("increment at 2^-40 ns", cfg.effective_incr(), 64'h2_5A5A_5A5A << 8);
    cfg.freq_word = 219902326;
    expect_value("increment at +200 ppm", cfg.effective_incr(),
                 (64'h2_5A5A_5A5A << 8) + (64'h2_5A5A_5A5A * 219902326 + (64'd1 << 31)) / (64'd1 << 32));
    cfg.freq_word = 0;
    begin
      tb_frame sf = build(48'h0248_4647_0001, 1, 16'hAEFE, 128);
      tb_capture capture = new();
      tb_time_t start;
      longint launch;
      cfg.sf_latency = 150 << 16;
      cfg.min_latency = 20 << 16;
      sf.ingress = 3;
      sf.egress = 4;
      sf.hit = 1;
      sf.first_cycle = 200;
      sf.last_cycle = 216;
      sf.tail_lt = time_model.lt(216);
      sf.done = 1;
      sf.started = 1;
      sf.max_len = 1518;
      env.scoreboard.reset();
      start = tb_time::floor_bt(sf.tail_lt) + (tb_time_t'(150) << 40);
      launch = time_model.first_cycle_at(start, 216);
      expect_value("store-and-forward launch cycle", launch, 216 + 64);
      capture.egress = 4;
      capture.present_cycle = launch;
      capture.present_lt = time_model.lt(launch);
      prior = tb_log::errors;
      env.scoreboard.check_booking(sf, capture);
      expect_errors("booking on time", prior, 0);
      expect_value("next-free after the frame", env.scoreboard.next_free_low[4],
                   start + cfg.duration(4, 128));
      env.scoreboard.reset();
      capture.present_cycle = launch + 1;
      capture.present_lt = time_model.lt(launch + 1);
      prior = tb_log::errors;
      tb_log::expecting = 1;
      env.scoreboard.check_booking(sf, capture);
      tb_log::expecting = 0;
      expect_errors("booking one cycle late", prior, 1);
      env.scoreboard.reset();
      capture.present_cycle = launch - 1;
      capture.present_lt = time_model.lt(launch - 1);
      prior = tb_log::errors;
      tb_log::expecting = 1;
      env.scoreboard.check_booking(sf, capture);
      tb_log::expecting = 0;
      expect_errors("booking one cycle early", prior, 1);

      // A second frame right behind waits for the first one's end
      env.scoreboard.reset();
      capture.present_cycle = launch;
      capture.present_lt = time_model.lt(launch);
      env.scoreboard.check_booking(sf, capture);
      sf.ptp_event = 1;
      start = start + cfg.duration(4, 128) + time_model.period_bt() + (tb_time_t'(cfg.ptp_margin) << 24);
      launch = time_model.first_cycle_at(start, launch);
      capture.present_cycle = launch;
      capture.present_lt = time_model.lt(launch);
      prior = tb_log::errors;
      env.scoreboard.check_booking(sf, capture);
      expect_errors("PTP frame behind a booking", prior, 0);
    end

    // Content: correctionField within one LSB, FCS recomputed, inverted on a stomp
    begin
      tb_frame sync = env.catalog.get(2, 1, 128, 0);
      tb_capture capture = new();
      tb_time_t launch = (tb_time_t'(500) << 40) + (tb_time_t'(3) << 36);
      tb_time_t residence;
      longint signed field;
      bit [31:0] fcs;
      sync.ingress = 0;
      sync.egress = 1;
      env.model.classify(sync);
      expect_value("catalog Sync is an event", sync.ptp_event, 1);
      sync.sfd.ns = 300;
      sync.sfd.frac = 16'h4000;
      residence = env.model.residence(sync, launch);
      field = env.model.field64(sync.data, sync.corr_offset) + longint'(residence >> 24);
      capture.egress = 1;
      capture.present_lt = launch;
      capture.accept_lt = launch;
      capture.data = sync.data;
      for (int i = 0; i < 8; i++) capture.data[sync.corr_offset+i] = field[8*(7-i)+:8];
      fcs = tb_crc::crc(capture.data, 0, 124);
      for (int i = 0; i < 4; i++) capture.data[124+i] = fcs[8*i+:8];
      prior = tb_log::errors;
      env.scoreboard.check_content(sync, capture);
      expect_errors("Sync with its correction", prior, 0);

      field += 2;
      for (int i = 0; i < 8; i++) capture.data[sync.corr_offset+i] = field[8*(7-i)+:8];
      fcs = tb_crc::crc(capture.data, 0, 124);
      for (int i = 0; i < 4; i++) capture.data[124+i] = fcs[8*i+:8];
      prior = tb_log::errors;
      tb_log::expecting = 1;
      env.scoreboard.check_content(sync, capture);
      tb_log::expecting = 0;
      expect_errors("Sync two LSB off", prior, 1);

      // Stomped cut-through frame
      field -= 2;
      for (int i = 0; i < 8; i++) capture.data[sync.corr_offset+i] = field[8*(7-i)+:8];
      fcs = tb_crc::crc(capture.data, 0, 124);
      for (int i = 0; i < 4; i++) capture.data[124+i] = fcs[8*i+:8];
      sync.fcs_error = 1;
      sync.was_ct = 1;
      sync.max_len = 1518;
      prior = tb_log::errors;
      tb_log::expecting = 1;
      env.scoreboard.check_content(sync, capture);
      tb_log::expecting = 0;
      expect_errors("stomp with a good FCS", prior, 1);
      for (int i = 0; i < 4; i++) capture.data[124+i] = ~fcs[8*i+:8];
      prior = tb_log::errors;
      env.scoreboard.check_content(sync, capture);
      expect_errors("stomp with an inverted FCS", prior, 0);
    end
    time_model.stop(0);
  endtask

  task set_flow(int index, int ingress, tb_frame frame, int egress, int traffic_class,
                fwd_mode_e mode, int max_len);
    tb_parse header = new(frame.data);
    tb_flow_cfg entry = env.cfg.flow[index];
    entry.valid = 1;
    entry.ingress = ingress;
    entry.da = frame.da();
    entry.vid = header.vid;
    entry.ethertype = header.ethertype;
    entry.egress = egress;
    entry.traffic_class = traffic_class;
    entry.mode = mode;
    entry.max_len = max_len;
  endtask

  function tb_frame classify(tb_frame frame);
    tb_frame probe = frame.copy();
    probe.ingress = 3;
    env.model.classify(probe);
    env.model.predict(probe);
    return probe;
  endfunction

  // RX MAC to TX MAC through a delay line: content, timing and pacing
  task mac_loopback();
    tb_frame sent[$];
    int sizes[5] = '{64, 65, 128, 1518, 9600};
    env.scoreboard.loopback = 1;
    env.start();
    env.reset_block();
    env.wait_active();

    // Every port: each size back to back at line rate, paced TX on even ports
    foreach (env.tx[p]) env.tx[p].every_cycle = (p % 2) == 1;
    foreach (env.rx[p]) env.rx[p].idle_percent = (p == 2) ? 20 : 0;
    for (int p = 0; p < NUM_PORTS; p++)
      foreach (sizes[s])
        for (int n = 0; n < 6; n++) begin
          tb_frame frame = env.catalog.get(0, 0, sizes[s], 0);
          env.send(p, frame);
          sent.push_back(frame);
        end
    env.drain(500);

    // First beats are due 84 byte times apart for 64-byte frames
    for (int p = 0; p < NUM_PORTS; p++) begin
      tb_frame first = null;
      tb_frame last = null;
      int count = 0;
      foreach (sent[i])
        if (sent[i].ingress == p && sent[i].length() == 64) begin
          if (first == null) first = sent[i];
          last = sent[i];
          count++;
        end
      if (p != 2) begin
        tb_time_t span = last.arrival_lt - first.arrival_lt;
        tb_time_t expected = tb_time_t'(count - 1) * tb_time_t'(84) * env.rx[p].byte_time;
        if (span + env.time_model.period() < expected || span > expected + env.time_model.period())
          tb_log::error($sformatf("rx%0d: %0d frames of 64 bytes took %s, expected %s", p, count,
                                  tb_time::show(span), tb_time::show(expected)));
      end
    end
    foreach (sent[i])
      if (!sent[i].captured) tb_log::error($sformatf("%s did not come back", sent[i].describe()));
    if (env.scoreboard.loop_latency_min != loop_delay)
      tb_log::error($sformatf("loop latency %0d cycles, expected %0d", env.scoreboard.loop_latency_min,
                              loop_delay));
    tb_log::info($sformatf("loopback: %0d frames, latency %0d to %0d cycles, %0d paced starts delayed",
                           sent.size(), env.scoreboard.loop_latency_min,
                           env.scoreboard.loop_latency_max, env.tx[0].busy_starts));

    // Reset in the middle of a jumbo frame aborts it, and the next frame is whole
    begin
      tb_frame jumbo = env.catalog.get(0, 0, 9600, 0);
      tb_frame after = env.catalog.get(0, 0, 128, 0);
      env.send(0, jumbo);
      repeat (300) @(posedge env.sys.clk);
      env.reset_block(4);
      env.send(0, after);
      env.drain(500);
      if (!jumbo.aborted) tb_log::error("jumbo frame was not aborted by reset");
      if (!after.captured) tb_log::error("frame after reset did not come back");
    end
  endtask
endclass
