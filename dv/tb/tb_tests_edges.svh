// Legal inputs at checker limits

  task run_edges(string name, output bit found);
    found = 1;
    case (name)
      "ct_fast_egress": ct_fast_egress();
      "class_table_toggle": class_table_toggle();
      default: found = 0;
    endcase
  endtask

  // Cut-through at line rate into an egress whose eight byte times are shorter than a period,
  // so beat 1 can leave in the cycle after the first beat
  task ct_fast_egress();
    int lengths[4] = '{64, 128, 256, 512};
    int max_len = 1024;
    int back_to_back = 12;
    int cut = 0;
    int next_cycle = 0;

    setup();

    // Program the egress byte time as 0.884 x 0.32 ns
    env.cfg.port[1].byte_time = 40'h48_6AD2_DCB2;
    env.tx[1].byte_time = env.cfg.port[1].byte_time;
    env.regs.write_port(1);
    flow_for(0, env.catalog.get(0, 0, 64, 1), 1, 7, FWD_CUT_THROUGH, max_len);
    if (!env.cfg.rate_ok(next_flow - 1))
      tb_log::error($sformatf("ct_fast_egress: rate bit clear with MAX_LEN %0d", max_len));
    if (tb_time_t'(8) * env.cfg.scaled_byte_time(1) >= env.time_model.period())
      tb_log::error("ct_fast_egress: eight egress byte times do not fit in one period");

    second_beat.delete();
    fork
      watch_second_beats(1);
    join_none

    // Frames of MAX_LEN back to back, each departing after the booking of the one before ends
    for (int n = 0; n < back_to_back; n++) begin
      tb_frame frame = env.catalog.get(0, 0, 1518, 1);
      frame.resize(max_len);
      env.send(0, frame);
    end
    report_progress("ct_fast_egress queued");
    env.drain(500);

    // Shorter frames, one at a time
    foreach (lengths[i]) begin
      tb_frame frame = env.catalog.get(0, 0, 1518, 1);
      frame.resize(lengths[i]);
      send_spaced(0, frame, 200);
    end
    env.drain();

    // Every frame cut through, and beat 1 left in the cycle after the first beat
    foreach (env.model.frames[i]) begin
      tb_frame frame = env.model.frames[i];
      if (!frame.was_ct) begin
        tb_log::error($sformatf("ct_fast_egress: %s did not cut through", frame.describe()));
        continue;
      end
      cut++;
      if (second_beat.exists(frame.tx_accept_cycle) &&
          second_beat[frame.tx_accept_cycle] == frame.tx_accept_cycle + 1)
        next_cycle++;
    end
    tb_log::info($sformatf("ct_fast_egress: %0d of %0d frames cut through, %0d sent beat 1 next",
                           cut, env.model.frames.size(), next_cycle));
    if (next_cycle == 0)
      tb_log::error("ct_fast_egress: no frame sent beat 1 in the cycle after its first beat");
  endtask

  // Cycle of beat 1 of each frame on a TX port, by the cycle of its first beat
  longint second_beat[longint];

  task watch_second_beats(int port);
    virtual tb_tx_if vif = env.tx[port].vif;
    longint first = -1;
    int beat = 0;
    forever begin
      @(posedge env.sys.clk);
      if (vif.tvalid === 1'b1 && vif.tready === 1'b1) begin
        if (beat == 0) first = env.sys.cycle;
        if (beat == 1) second_beat[first] = env.sys.cycle;
        beat = (vif.tlast === 1'b1) ? 0 : beat + 1;
      end
    end
  endtask

  // Cut-through flow of class 3 at a third of line rate. Every other frame, the class's
  // cut-through bit is toggled by a CLASS_TABLE write whose PREADY falls two or three cycles after
  // the frame's lookup slot, so the frame takes the new bit or keeps the old one.
  task class_table_toggle();
    int traffic_class = 3;
    int frames = 120;
    int length = 512;
    int toggles = 0;
    int kept_old = 0;
    int took_new = 0;
    int ones = 0;
    bit current = 1;
    bit seen[$];
    bit toggle_due = 0;
    longint delay;
    longint issued;
    longint cut_counter;
    longint stored_counter;
    tb_frame template;
    tb_frame sent[$];
    tb_time_t at;
    tb_time_t spacing;

    void'($value$plusargs("FRAMES=%d", frames));
    setup();
    env.cfg.class_protect[traffic_class] = 0;
    env.cfg.class_cut_through[traffic_class] = current;
    template = env.catalog.get(0, 0, 1518, 1);
    template.resize(length);
    flow_for(0, template, 1, traffic_class, FWD_CUT_THROUGH, length);

    // Measure the cycles from the call of a write to its PREADY
    issued = env.sys.cycle;
    env.regs.write_classes();
    delay = env.apb.ready_cycle - issued;
    tb_log::info($sformatf("class_table_toggle: PREADY %0d cycles after the call", delay));

    // Space the frames so that a stored frame's booking ends before the next departure
    spacing = tb_time_t'(3 * (length + env.cfg.port[0].overhead)) * env.cfg.scaled_byte_time(0);
    at = env.time_model.lt(env.sys.cycle + 40);
    for (int k = 0; k < frames; k++) begin
      tb_frame frame = template.copy();
      longint slot;
      longint ready;

      env.send(0, frame, at);
      sent.push_back(frame);
      seen.push_back(current);
      at += spacing;
      if (k % 2 == 1) toggle_due = 1;

      // Find the lookup slot once the key beat is in
      while (!env.rx[0].early_beats.exists(frame.tag) ||
             env.rx[0].early_beats[frame.tag].size() < 2)
        @(posedge env.sys.clk);
      slot = lookup_slot(env.rx[0].early_beats[frame.tag][1], 0);

      // Aim the write at one side of the sampling cycle, or leave it to the next frame if too late
      ready = (((toggles >> 1) & 1) == 0) ? slot + 3 : slot + 2;
      if (!toggle_due || ready - delay < env.sys.cycle) continue;
      while (env.sys.cycle < ready - delay) @(posedge env.sys.clk);
      env.cfg.class_cut_through[traffic_class] = !current;
      env.regs.write_classes();
      if (env.apb.ready_cycle != ready)
        tb_log::error($sformatf("class_table_toggle: PREADY in cycle %0d, aimed at %0d",
                                env.apb.ready_cycle, ready));
      current = !current;
      toggle_due = 0;
      toggles++;

      // The frame takes the table as it stands two cycles after its slot
      if (env.apb.ready_cycle <= slot + 2) begin
        took_new++;
        seen[k] = current;
        env.model.predict(frame);
      end else if (env.apb.ready_cycle == slot + 3) begin
        kept_old++;
      end
    end
    report_progress("class_table_toggle sent");
    env.drain();

    // The calendar is free for every frame, so the bit a frame took decides its mode
    foreach (sent[k]) begin
      if (seen[k]) ones++;
      if (seen[k] != sent[k].was_ct)
        tb_log::error($sformatf("class_table_toggle: %s %s with the class bit %0d",
                                sent[k].describe(), sent[k].was_ct ? "cut through" : "was stored",
                                seen[k]));
    end

    // Check the mode counters of the ingress against the bits the frames took
    env.regs.read_counter(0, COUNT_CUT_THROUGH, cut_counter);
    env.regs.read_counter(0, COUNT_STORE_FORWARD, stored_counter);
    tb_log::info($sformatf(
                 "class_table_toggle: %0d toggles, %0d frames kept the old bit, %0d took the new",
                 toggles, kept_old, took_new));
    tb_log::info($sformatf("class_table_toggle: CUT_THROUGH %0d, STORE_FORWARD %0d", cut_counter,
                           stored_counter));
    if (cut_counter != ones || stored_counter != frames - ones)
      tb_log::error($sformatf(
                    "class_table_toggle: CUT_THROUGH %0d, STORE_FORWARD %0d, expected %0d and %0d",
                    cut_counter, stored_counter, ones, frames - ones));
    if (kept_old == 0 || took_new == 0)
      tb_log::error("class_table_toggle: a side of the sampling cycle was not reached");
  endtask
