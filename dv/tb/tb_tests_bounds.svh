// Booking bound tests

  task run_bounds(string name, output bit found);
    found = 1;
    case (name)
      "booking_freq_change": booking_freq_change();
      "booking_overhead_change": booking_overhead_change();
      "guard_band_change": guard_band_change();
      default: found = 0;
    endcase
  endtask

  // Copy of a stored template cut to a length
  function tb_frame cut_frame(int da_index, int length);
    tb_frame frame = env.catalog.get(0, 0, 1518, da_index).copy();
    frame.resize(length);
    return frame;
  endfunction

  // Frames whose request was taken before a cycle and whose launch came at or after it
  function int booked_across(longint cycle, int first_index);
    int count = 0;
    for (int i = first_index; i < env.model.frames.size(); i++) begin
      tb_frame frame = env.model.frames[i];
      if (frame.captured && !frame.was_ct && frame.last_cycle < cycle &&
          frame.tx_present_cycle >= cycle)
        count++;
    end
    return count;
  endfunction

  // Stored frames at line rate on every port while TIME_FREQ is written, so that scaled byte
  // times switch in cycles in which calendars book requests taken at the previous ones
  task booking_freq_change();
    int lengths[5] = '{64, 71, 64, 71, 386};
    int signed words[6];
    int first_index;
    int across = 0;
    setup();
    words = '{ppm_word(40), ppm_word(-20), ppm_word(60), ppm_word(0), ppm_word(-40),
              ppm_word(20)};

    // Follow the time base registers once the byte time passes of the setup are over
    repeat (100) @(posedge env.sys.clk);
    env.model.reset_time(env.time_model.active_cycle);
    fork
      follow_passes();
    join_none

    // Queue back-to-back stored frames, every ingress to the next port
    for (int p = 0; p < NUM_PORTS; p++) flow_for(p, cut_frame(0, 64), (p + 1) % NUM_PORTS, 6, FWD_STORE);
    first_index = env.model.frames.size();
    for (int n = 0; n < 150; n++)
      for (int p = 0; p < NUM_PORTS; p++) env.send(p, cut_frame(0, lengths[(n + p) % 5]));
    report_progress("booking_freq_change queued");

    // Write the frequency word under the traffic, each time after the pass before has ended
    repeat (390) @(posedge env.sys.clk);
    foreach (words[step]) begin
      repeat ($urandom_range(120, 160)) @(posedge env.sys.clk);
      time_write(TIME_FREQ_ADDRESS, words[step]);
      tb_log::info($sformatf("booking_freq_change: TIME_FREQ %0d written, PREADY in cycle %0d",
                             words[step], env.apb.ready_cycle));
    end
    env.drain();
    check_time_registers();

    // Count the stored frames between tail and launch at each switch of the byte times
    foreach (env.model.pass_effect[k]) begin
      int count = booked_across(env.model.pass_effect[k], first_index);
      tb_log::info($sformatf("booking_freq_change: %0d stored frames between tail and launch at the switch in cycle %0d",
                             count, env.model.pass_effect[k]));
      across += count;
    end
    if (env.model.passes < $size(words))
      tb_log::error($sformatf("booking_freq_change: %0d byte time passes, expected %0d",
                              env.model.passes, $size(words)));
    if (across == 0) tb_log::error("booking_freq_change: no stored frame was in flight at a switch");
  endtask

  // Rewrite PORT_CTRL.overhead of a port, and tell the model from which cycle
  task write_overhead(int port, int value);
    bit [15:0] address = tb_regs::PORT_BASE + 16'(port) * tb_regs::PORT_STRIDE + tb_regs::PORT_CTRL;
    env.apb.write(address, {18'h0, 6'(value), 7'h0, env.cfg.port[port].enable});
    env.model.overhead_write(port, value, env.apb.ready_cycle);
    env.cfg.port[port].overhead = value;
  endtask

  // Half-load mixed stored traffic while every port's overhead moves between 20 and 24 bytes
  task booking_overhead_change();
    int lengths[6] = '{71, 64, 386, 128, 71, 1518};
    int rewrites = 0;
    int first_index;
    int across = 0;
    longint rewrite_cycles[$];
    setup();

    // Protected frames to the next port, best-effort frames to the one after
    for (int p = 0; p < NUM_PORTS; p++) begin
      flow_for(p, cut_frame(0, 64), (p + 1) % NUM_PORTS, 6, FWD_STORE);
      flow_for(p, cut_frame(1, 64), (p + 2) % NUM_PORTS, 0, FWD_STORE);
    end
    first_index = env.model.frames.size();
    for (int n = 0; n < 60; n++)
      for (int p = 0; p < NUM_PORTS; p++)
        env.send(p, cut_frame((n + p) % 2, lengths[(n + 2 * p) % 6]));
    fork
      pace_random(50);
    join_none
    report_progress("booking_overhead_change queued");

    // Rewrite the overheads under the traffic until the ingress queues have emptied
    repeat (300) @(posedge env.sys.clk);
    while (env.model.frames[$].done == 0 && rewrites < 400) begin
      for (int p = 0; p < NUM_PORTS; p++) begin
        write_overhead(p, (env.cfg.port[p].overhead == 20) ? 24 : 20);
        rewrite_cycles.push_back(env.apb.ready_cycle);
        repeat ($urandom_range(0, 12)) @(posedge env.sys.clk);
      end
      rewrites++;
      repeat ($urandom_range(20, 80)) @(posedge env.sys.clk);
    end
    for (int p = 0; p < NUM_PORTS; p++) write_overhead(p, 20);
    report_progress($sformatf("booking_overhead_change: %0d rounds of overhead rewrites", rewrites));
    env.drain();

    // Count the frames whose request and launch lie on either side of a rewrite
    foreach (rewrite_cycles[k]) across += booked_across(rewrite_cycles[k], first_index) != 0;
    tb_log::info($sformatf("booking_overhead_change: %0d of %0d rewrites fell between a tail and its launch",
                           across, rewrite_cycles.size()));
    if (rewrites < 10)
      tb_log::error($sformatf("booking_overhead_change: only %0d rounds of rewrites under traffic",
                              rewrites));
    if (across == 0) tb_log::error("booking_overhead_change: no rewrite fell between a tail and its launch");
  endtask

  // A raised GUARD_BAND holds from the fourth window on, and the windows read before it keep
  // the band they were read with
  task guard_band_change();
    int egress = NUM_PORTS - 1;
    latency_t raised = latency_t'(32'h012C_0000);
    tb_commit_e outcome;
    tb_window_table admin;
    tb_time_t first_window;
    tb_time_t fourth_window;
    tb_time_t sf_latency;
    tb_time_t duration;
    tb_frame early;
    tb_frame held;
    longint starts[$];
    longint stops[$];
    setup();
    flow_for(0, cut_frame(0, 200), egress, 0, FWD_STORE);
    sf_latency = tb_time::from_latency(env.cfg.sf_latency);
    duration = env.cfg.duration(egress, 200);

    // Three windows in an 8 us cycle, the first 15 us ahead, with no guard band
    starts = '{0, 2_000, 4_000};
    stops = '{1_000, 3_000, 5_000};
    admin = windows(8_000, starts, stops);
    commit_windows(egress, admin, tod_ahead(15_000), outcome);
    if (outcome != COMMIT_TAKEN) tb_log::error("guard_band_change: the commit must be taken");
    first_window = admin.base;
    fourth_window = admin.base + ns(8_000);

    // Raise the guard band to 300 ns while the egress is idle
    repeat (200) @(posedge env.sys.clk);
    env.apb.write(tb_regs::GUARD_BAND, raised);
    tb_log::info($sformatf("guard_band_change: GUARD_BAND 300 ns, PREADY in cycle %0d",
                           env.apb.ready_cycle));

    // A booking that ends 150 ns before the first window, which was read with no band
    early = cut_frame(0, 200);
    env.send(0, early, start_for_tail(early, first_window - ns(150) - duration - sf_latency, 0));
    while (!early.captured && !early.aborted) @(posedge env.sys.clk);

    // The model takes the raised band from here on, for the fourth window and later
    env.cfg.guard_band = raised;
    held = cut_frame(0, 200);
    env.send(0, held, start_for_tail(held, fourth_window - ns(150) - duration - sf_latency, 0));
    report_progress("guard_band_change queued");
    env.drain();

    // The first frame leaves at its earliest start, the second after the fourth window
    if (!early.captured || early.tx_present_lt >= first_window - ns(150))
      tb_log::error($sformatf("guard_band_change: %s left at %s, expected before %s",
                              early.describe(), tb_time::show(early.tx_present_lt),
                              tb_time::show(first_window - ns(150))));
    if (!held.captured || held.tx_present_lt < fourth_window + ns(1_000))
      tb_log::error($sformatf("guard_band_change: %s left at %s, expected after the window ending at %s",
                              held.describe(), tb_time::show(held.tx_present_lt),
                              tb_time::show(fourth_window + ns(1_000))));
    tb_log::info($sformatf("guard_band_change: %0d frames checked against the windows, %0d held",
                           env.scoreboard.window_checked, env.scoreboard.held_frames));
  endtask
