// Frame order and admission hold tests

  task run_order(string name, output bit found);
    found = 1;
    case (name)
      "ct_behind_stored": ct_behind_stored();
      "admit_hold": admit_hold();
      "free_race": free_race();
      default: found = 0;
    endcase
  endtask

  // Protected cut-through frames behind a stored frame of the same ingress and egress, one round
  // per offset from the stored frame's tail, so that the rounds cross the wait for its booking
  task ct_behind_stored();
    int ingress = 0;
    int egress = PON_PORT;
    int offsets[$];
    int round_cycles = 500;
    tb_frame booking = env.catalog.get(0, 0, 128, 0);
    tb_frame refused = env.catalog.get(1, 0, 128, 0);
    tb_frame plain = other_da(booking, 8'h21);
    tb_frame guarded = other_da(booking, 8'h22);
    tb_frame behind = env.catalog.get(0, 0, 64, 1);
    tb_frame earlier[$];
    tb_frame later[$];
    int pairing[$];
    int never = 0;
    int cut = 0;
    int refused_heads = 0;
    longint base;
    for (int d = 1; d <= 40; d++) offsets.push_back(d);
    offsets.push_back(50);
    offsets.push_back(60);
    setup();

    // Class 7 protected, classes 0 and 7 cut-through
    foreach (env.cfg.class_protect[c]) begin
      env.cfg.class_protect[c] = (c == 7);
      env.cfg.class_cut_through[c] = (c == 0 || c == 7);
    end
    env.regs.write_classes();
    flow_for(ingress, booking, egress, 7, FWD_CUT_THROUGH, 700);
    flow_for(ingress, refused, egress, 0, FWD_CUT_THROUGH, 700);
    flow_for(ingress, plain, egress, 0, FWD_STORE, 700);
    flow_for(ingress, behind, egress, 7, FWD_CUT_THROUGH, 87);
    if (NUM_FLOWS > 4) flow_for(ingress, guarded, egress, 7, FWD_STORE, 700);

    // Send one round of each pairing at every offset
    base = env.sys.cycle + 100;
    for (int kind = 0; kind < ((NUM_FLOWS > 4) ? 3 : 2); kind++)
      foreach (offsets[i]) begin
        tb_frame first;
        tb_frame second = behind.copy();
        longint start = base;
        base += round_cycles;
        case (kind)
          0: begin
            tb_frame head = booking.copy();
            head.resize(100);
            send_at(ingress, head, start);
            start += 64 + (7 * i) % 29;
            first = refused.copy();
          end
          1: first = plain.copy();
          default: first = guarded.copy();
        endcase
        first.resize(100);
        send_at(ingress, first, start);
        send_at(ingress, second, start + (first.length() + 7) / 8 - 1 + offsets[i]);
        earlier.push_back(first);
        later.push_back(second);
        pairing.push_back(kind);
      end
    report_progress("ct_behind_stored queued");
    env.drain();
    window_rounds(ingress, egress, plain, behind, earlier, later, pairing);

    // Check that every frame behind a waiting one was stored
    foreach (later[i]) begin
      tb_frame first = earlier[i];
      tb_frame second = later[i];
      if (pairing[i] == 0 && first.ct_expect == CT_NEVER) refused_heads++;
      if (second.ct_expect == CT_NEVER) never++;
      if (second.was_ct) cut++;
      tb_log::info($sformatf("ct_behind_stored: pairing %0d, %s tail %0d outcomes %08h, %s first beat %0d, %s%s",
                             pairing[i], first.describe(), first.last_cycle, first.may, second.describe(),
                             second.first_cycle, second.was_ct ? "cut through" : "stored",
                             (second.ct_reason != "") ? {", ", second.ct_reason} : ""));
      if (second.ct_expect == CT_NEVER && second.was_ct)
        tb_log::error($sformatf("ct_behind_stored: %s cut through while %s still waited for its booking",
                                second.describe(), first.describe()));
    end
    tb_log::info($sformatf("ct_behind_stored: %0d of %0d protected frames must be stored, %0d cut through",
                           never, later.size(), cut));
    if (refused_heads != offsets.size())
      tb_log::error($sformatf("ct_behind_stored: %0d of %0d best-effort frames certainly refused behind the protected booking",
                              refused_heads, offsets.size()));
    if (never != later.size())
      tb_log::error($sformatf("ct_behind_stored: the model stores %0d of %0d frames behind a waiting one",
                              never, later.size()));
  endtask

  // Short frames at line rate into slower egress ports while the frequency word moves, so that the
  // queues fill and the free list runs near empty. The large build needs frames of two cells to
  // empty its free list before its queues fill.
  task admit_hold();
    int traffic_cycles = 20_000;
    int shortest = 64;
    int signed band = ppm_word(200);
    bit [39:0] slow = 40'h51_EB85_1EB9 * 3 / 2;
    tb_frame templates[$];
    tb_admission admission = new(env.model, env.rx);
    int senders = (NUM_PORTS == 2) ? 1 : NUM_PORTS;
    int frames_per_port;
    int writes = 0;
    int missing = 0;
    longint no_cell = 0;
    bit [31:0] lowest;
    longint refused_seen;
    longint traffic_end;
    void'($value$plusargs("CYCLES=%d", traffic_cycles));
    void'($value$plusargs("MIN_BYTES=%d", shortest));
    setup();

    // Every class protected, classes 0 to 3 cut-through
    foreach (env.cfg.class_protect[c]) begin
      env.cfg.class_protect[c] = 1;
      env.cfg.class_cut_through[c] = (c < 4);
    end
    env.regs.write_classes();
    env.model.allow_resource_drops = 1;

    // Slow the egress ports to 1.5 times the byte time of 25GbE
    fork
      follow_passes();
    join_none
    for (int p = 0; p < senders; p++) begin
      int egress = (p + 1) % NUM_PORTS;
      write_byte_time(egress, slow);
      env.tx[egress].byte_time = slow;
    end
    repeat (4 * tb_model::PASS_CYCLES) @(posedge env.sys.clk);

    // Untagged, one-tag and Sync flows, classes 0 to 2
    templates.push_back(env.catalog.get(0, 0, 64, 0));
    templates.push_back(env.catalog.get(1, 0, 64, 0));
    foreach (env.catalog.templates[i]) begin
      tb_frame t = env.catalog.templates[i];
      if (templates.size() == 2 && t.ptp_type == 1 && t.tags == 0 && t.da_index == 0 &&
          !t.fcs_error)
        templates.push_back(t.copy());
    end
    for (int p = 0; p < senders; p++)
      foreach (templates[k]) flow_for(p, templates[k], (p + 1) % NUM_PORTS, k, FWD_STORE);

    // Queue frames of up to 300 bytes back to back for the length of the traffic
    frames_per_port = traffic_cycles / 26;
    for (int n = 0; n < frames_per_port; n++)
      for (int p = 0; p < senders; p++) begin
        tb_frame frame = templates[$urandom_range(templates.size() - 1)].copy();
        frame.resize($urandom_range(shortest, 300));
        env.send(p, frame);
      end
    report_progress("admit_hold queued");
    fork
      open_outcomes(drop_bit(DROP_ADMIT));
    join_none

    // Rewrite the frequency word within +-200 ppm while the traffic runs
    traffic_end = env.sys.cycle + traffic_cycles;
    while (env.sys.cycle < traffic_end) begin
      repeat ($urandom_range(40, 400)) @(posedge env.sys.clk);
      time_write(TIME_FREQ_ADDRESS, $urandom_range(0, 2 * band) - band);
      writes++;
    end
    time_write(TIME_FREQ_ADDRESS, 0);
    report_progress("admit_hold traffic done");
    env.drain();

    // Compare ADMIT_DROP with the admission replay
    admission.predict();
    for (int p = 0; p < senders; p++) begin
      env.regs.read_counter(p, COUNT_ADMIT_DROP, refused_seen);
      tb_log::info($sformatf("admit_hold: port %0d, ADMIT_DROP %0d, the admission table refuses %0d",
                             p, refused_seen, admission.refused_count[p]));
      if (refused_seen > admission.refused_count[p])
        tb_log::error($sformatf("admit_hold: port %0d refused %0d frames that the admission table admits",
                                p, refused_seen - admission.refused_count[p]));
      else if (refused_seen < admission.refused_count[p])
        tb_log::error($sformatf("admit_hold: port %0d admitted %0d frames that found eight in flight",
                                p, admission.refused_count[p] - refused_seen));
    end

    // Check that the traffic pressed the free list
    foreach (env.model.frames[i])
      if (!env.model.frames[i].captured && env.model.frames[i].done) missing++;
    for (int p = 0; p < senders; p++) begin
      longint count;
      env.regs.read_counter(p, COUNT_NO_CELL_DROP, count);
      no_cell += count;
    end
    check_sticky_errors((no_cell != 0) ? 32'h8 : 32'h0);
    env.apb.read(16'h0804, lowest);
    tb_log::info($sformatf("admit_hold: %0d frequency writes, %0d frames not sent, %0d of them for want of a cell, fewest free cells %0d of %0d",
                           writes, missing, no_cell, lowest, NUM_CELLS));
    if (lowest > NUM_CELLS / 8)
      tb_log::error($sformatf("admit_hold: the free list never fell below %0d cells", lowest));
  endtask

  // Gap in bytes before a queued frame, by tag, taken once the frame before it is on the line
  int gap_bytes[int unsigned];

  // Both ports of the formal build store two-cell frames in step at line rate into egress 1,
  // which runs at 1.5 times the byte time of 25GbE. The free list then sits at zero or one cell,
  // and both writers ask for the last cell at the slots of their second cells. The admission
  // checker asserts that every frame context is freed within its bound after the credit.
  task free_race();
    int traffic_cycles = 30_000;
    int egress = 1;
    bit [39:0] slow = 40'h51_EB85_1EB9 * 3 / 2;
    tb_frame templates[2];
    tb_admission admission = new(env.model, env.rx);
    longint budget;
    longint wire_bytes = 0;
    tb_time_t start;
    int pairs = 0;
    int gapped = 0;
    int captured[NUM_PORTS];
    int missing[NUM_PORTS];
    longint no_cell = 0;
    longint refused_seen;
    bit [31:0] lowest;
    void'($value$plusargs("CYCLES=%d", traffic_cycles));
    setup_plain();
    gap_bytes.delete();

    // Classes 0 to 3 protected, every other register at its reset value
    foreach (env.cfg.class_protect[c]) env.cfg.class_protect[c] = (c < 4);
    env.regs.write_classes();
    env.model.allow_resource_drops = 1;

    // Slow egress 1 to 1.5 times its reset byte time
    fork
      follow_passes();
    join_none
    write_byte_time(egress, slow);
    env.tx[egress].byte_time = slow;
    repeat (4 * tb_model::PASS_CYCLES) @(posedge env.sys.clk);

    // Two store-and-forward flows from each port, untagged and one-tag
    templates[0] = env.catalog.get(0, 0, 64, 0);
    templates[1] = env.catalog.get(1, 0, 64, 0);
    for (int p = 0; p < NUM_PORTS; p++)
      foreach (templates[k]) flow_for(p, templates[k], egress, 2 * p + k, FWD_STORE);

    // Queue frames of 257 to 300 bytes on both ports in step, a third of them behind a gap
    fork
      hold_gaps();
    join_none
    budget = longint'(traffic_cycles) * 147 / 20;
    start = env.time_model.lt(env.sys.cycle + 4);
    while (wire_bytes < budget) begin
      int length = $urandom_range(257, 300);
      int gap = ($urandom_range(2) == 0 && pairs != 0) ? $urandom_range(1, 40) : 0;
      for (int p = 0; p < NUM_PORTS; p++) begin
        tb_frame frame = templates[$urandom_range(1)].copy();
        frame.resize(length);
        env.send(p, frame, (pairs == 0) ? start : tb_time_t'(0));
        if (gap != 0) gap_bytes[frame.tag] = gap;
      end
      if (gap != 0) gapped++;
      wire_bytes += length + 20 + gap;
      pairs++;
    end
    tb_log::info($sformatf("free_race: %0d frames on each port, %0d behind a gap, %0d bytes on the wire",
                           pairs, gapped, wire_bytes));
    report_progress("free_race queued");
    fork
      open_outcomes(drop_bit(DROP_ADMIT));
    join_none
    env.drain();
    report_progress("free_race drained");

    // Compare ADMIT_DROP with the admission replay, which refuses only at eight in flight
    admission.predict();
    for (int p = 0; p < NUM_PORTS; p++) begin
      env.regs.read_counter(p, COUNT_ADMIT_DROP, refused_seen);
      tb_log::info($sformatf("free_race: port %0d, ADMIT_DROP %0d, the admission table refuses %0d",
                             p, refused_seen, admission.refused_count[p]));
      if (refused_seen != admission.refused_count[p])
        tb_log::error($sformatf("free_race: port %0d ADMIT_DROP %0d, expected %0d", p, refused_seen,
                                admission.refused_count[p]));
    end

    // Count what left and what ran out of cells
    foreach (env.model.frames[i]) begin
      tb_frame frame = env.model.frames[i];
      if (!frame.done) continue;
      if (frame.captured) captured[frame.ingress]++;
      else missing[frame.ingress]++;
    end
    for (int p = 0; p < NUM_PORTS; p++) begin
      longint count;
      env.regs.read_counter(p, COUNT_NO_CELL_DROP, count);
      no_cell += count;
      tb_log::info($sformatf("free_race: port %0d, %0d frames out, %0d not sent, %0d for want of a cell",
                             p, captured[p], missing[p], count));
    end
    if (no_cell == 0) tb_log::error("free_race: no frame ran out of cells");
    check_sticky_errors((no_cell != 0) ? 32'h8 : 32'h0);

    // Check that the free list ran down to its last cell
    env.apb.read(16'h0804, lowest);
    tb_log::info($sformatf("free_race: fewest free cells %0d of %0d", lowest, NUM_CELLS));
    if (lowest > 1)
      tb_log::error($sformatf("free_race: the free list never fell below %0d cells", lowest));
  endtask

  // Start a frame that has a gap once the frame before it has left the line
  task hold_gaps();
    forever begin
      @(posedge env.sys.clk);
      foreach (env.rx[p])
        if (env.rx[p].current == null && env.rx[p].queue.size() != 0 &&
            gap_bytes.exists(env.rx[p].queue[0].tag)) begin
          tb_frame next = env.rx[p].queue[0];
          next.start_at = ((env.rx[p].wire_next > env.time_model.lt(env.sys.cycle)) ?
                           env.rx[p].wire_next : env.time_model.lt(env.sys.cycle)) +
                          tb_time_t'(gap_bytes[next.tag]) * env.rx[p].byte_time;
          gap_bytes.delete(next.tag);
        end
    end
  endtask

  // Copy of a frame with another last DA byte, for a flow of its own
  function tb_frame other_da(tb_frame frame, byte unsigned last);
    tb_frame copy = frame.copy();
    copy.data[5] = last;
    copy.refresh_fcs();
    return copy;
  endfunction

  // A best-effort frame whose booking meets a protected window waits in the calendar until the
  // window ends, and protected frames behind it arrive all along the wait
  task window_rounds(int ingress, int egress, tb_frame plain, tb_frame behind,
                     ref tb_frame earlier[$], ref tb_frame later[$], ref int pairing[$]);
    longint cycle_ns = 10_000;
    longint gaps_ns[$] = '{3, 10, 25, 45, 70, 100, 160, 300, 600, 1000, 1600, 2500, 3600, 4600};
    tb_window_table admin = windows(cycle_ns, '{4000}, '{9000});
    tb_commit_e outcome;
    int rounds = 3;
    commit_windows(egress, admin, tod_ahead(20_000), outcome);
    if (outcome != COMMIT_TAKEN) tb_log::error("ct_behind_stored: window commit refused");
    for (int r = 0; r < rounds; r++) begin
      tb_time_t a = admin.base + ns(longint'(r + 1) * cycle_ns + 4000);
      tb_time_t tail = a - ns(100 + 17 * r);
      tb_frame first = plain.copy();
      first.resize(100);
      env.send(ingress, first, start_for_tail(first, tail, ingress));
      foreach (gaps_ns[i]) begin
        tb_frame second = behind.copy();
        env.send(ingress, second, tail + ns(gaps_ns[i] + 7 * r));
        earlier.push_back(first);
        later.push_back(second);
        pairing.push_back(3);
      end
    end
    report_progress("ct_behind_stored window rounds queued");
    env.drain();
  endtask
