  // PON burst scheduler at the top level

  // Bursts of one pattern as the test expects them, by allocation ID
  typedef struct {
    int        index;
    tb_time_t  first;
    tb_time_t  period;
    bit [23:0] bytes;
    longint    next;
    int        accepted;
    int        late;
    int        skipped;
    longint    stop_cycle;
    int        after_stop;
    longint    first_accept;
    longint    last_accept;
  } tb_burst_plan_t;

  tb_burst_plan_t plans[int unsigned];
  int          requests_checked = 0;
  longint      late_expected = 0;
  longint      skip_expected = 0;
  int unsigned lead_ns = 1500;
  tb_time_t    prior_start = 0;
  int          prior_index = -1;
  longint      prior_cycle = -1;

  // Start of burst m of a plan
  function tb_time_t burst_start(tb_burst_plan_t plan, longint m);
    return plan.first + tb_time_t'(m) * plan.period;
  endfunction

  function tb_time_t whole_ns(tb_time_t t);
    return (t >> TB_TIME_FRAC) << TB_TIME_FRAC;
  endfunction

  // Commit one pattern; the base time is a whole nanosecond of LT, which equals the ToD here
  task commit_pattern(int index, bit enable, int unsigned alloc_id, int unsigned period_ns,
                      bit [31:0] period_frac, int unsigned offset_ns, int unsigned bytes,
                      tb_time_t base);
    longint ready;
    bit [95:0] base_tod = {64'(base >> TB_TIME_FRAC), 32'h0};
    env.regs.write_pon_pattern(index, enable, 16'(alloc_id), {32'(period_ns), period_frac},
                               offset_ns, 24'(bytes), base_tod);
    ready = env.apb.ready_cycle;
    foreach (plans[id])
      if (plans[id].index == index && plans[id].stop_cycle < 0) plans[id].stop_cycle = ready;
    if (enable) begin
      tb_burst_plan_t plan;
      plan.index = index;
      plan.first = whole_ns(base) + tb_time_t'(offset_ns) * TB_NS;
      plan.period = (tb_time_t'(period_ns) << TB_TIME_FRAC) |
                    (tb_time_t'(period_frac) << (TB_TIME_FRAC - 32));
      plan.bytes = 24'(bytes);
      plan.next = 0;
      plan.accepted = 0;
      plan.late = 0;
      plan.skipped = 0;
      plan.stop_cycle = -1;
      plan.after_stop = 0;
      plan.first_accept = -1;
      plan.last_accept = -1;
      plans[alloc_id] = plan;
    end
  endtask

  // Stop every running pattern, with a base time far enough ahead that no stop is refused
  task stop_patterns();
    tb_time_t base = whole_ns(env.time_model.lt(env.sys.cycle)) + tb_time_t'(lead_ns + 6000) * TB_NS;
    for (int i = 0; i < NUM_PON_PATTERNS; i++) commit_pattern(i, 0, 16'hFFFF, 1000, 0, 0, 64, base);
    env.regs.wait_pon_idle();
  endtask

  // First cycle in which a burst is armed: floor(S) <= floor(LT) + PON_LEAD + A, where A is the
  // pattern count plus three clock periods at 2^-24 ns, rounded up to whole ns
  function longint arm_cycle(tb_time_t start, longint from);
    tb_time_t period_q = env.time_model.period_bt() >> (TB_TIME_FRAC - BT_FRAC_W);
    tb_time_t arm_ns = ((tb_time_t'(NUM_PON_PATTERNS + 3) * (period_q + 1)) >> BT_FRAC_W) + 1;
    longint c = from;
    while ((env.time_model.lt(c) >> TB_TIME_FRAC) + tb_time_t'(lead_ns) + arm_ns <
           (start >> TB_TIME_FRAC))
      c++;
    return c;
  endfunction

  // Match every accepted request with its burst, and count late requests and skipped bursts.
  // With exact set, every pattern is due together and the OLT is always ready, so pattern i
  // must leave i + 3 cycles after its burst is armed.
  int together_pairs = 0;
  int exact_checked = 0;

  function void check_requests(bit exact = 0);
    while (requests_checked < env.olt.accepted.size()) begin
      grant_req_t request = env.olt.accepted[requests_checked];
      longint cycle = env.olt.accepted_cycle[requests_checked];
      tb_burst_plan_t plan;
      longint m;
      bit found = 0;
      tb_time_t start;
      requests_checked++;
      if (!plans.exists(request.alloc_id)) begin
        tb_log::error($sformatf("pon: request of unknown allocation ID %0h in cycle %0d",
                                request.alloc_id, cycle));
        continue;
      end
      plan = plans[request.alloc_id];

      // The request names the next burst, or a later one when bursts were skipped
      for (m = plan.next; m < plan.next + 64; m++) begin
        start = burst_start(plan, m);
        if (tb_time::to_ts(start) == request.start) begin
          found = 1;
          break;
        end
      end
      if (!found) begin
        tb_log::error($sformatf("pon: allocation ID %0h request for %0d.%04h ns in cycle %0d is no burst after %0d",
                                request.alloc_id, request.start.ns, request.start.frac, cycle,
                                plan.next));
        continue;
      end
      if (request.bytes != plan.bytes)
        tb_log::error($sformatf("pon: allocation ID %0h request of %0d bytes, expected %0d",
                                request.alloc_id, request.bytes, plan.bytes));
      plan.skipped += int'(m - plan.next);
      skip_expected += m - plan.next;

      // Late: accepted after burst start less the lead time, in whole nanoseconds
      if ((env.time_model.lt(cycle) >> TB_TIME_FRAC) + tb_time_t'(lead_ns) >
          (start >> TB_TIME_FRAC)) begin
        plan.late++;
        late_expected++;
      end
      if (exact) begin
        longint expected = arm_cycle(start, cycle - 200) + 3 + plan.index;
        exact_checked++;
        if (cycle != expected)
          tb_log::error($sformatf("pon: pattern %0d due with every other pattern accepted in cycle %0d, expected %0d",
                                  plan.index, cycle, expected));
      end
      if (plan.stop_cycle >= 0 && cycle > plan.stop_cycle) plan.after_stop++;
      if (plan.first_accept < 0) plan.first_accept = cycle;
      plan.last_accept = cycle;
      plan.next = m + 1;
      plan.accepted++;

      // Bursts due together leave lowest index first, one per cycle
      if (start == prior_start && plan.index <= prior_index)
        tb_log::error($sformatf("pon: pattern %0d left after pattern %0d with the same start",
                                plan.index, prior_index));
      if (start == prior_start) together_pairs++;
      if (cycle == prior_cycle)
        tb_log::error($sformatf("pon: two requests accepted in cycle %0d", cycle));
      prior_start = start;
      prior_index = plan.index;
      prior_cycle = cycle;
      plans[request.alloc_id] = plan;
    end
  endfunction

  // Bursts whose start has passed without a request were skipped. Bursts of a stopped pattern
  // count only if they were armed well before the stop.
  function void settle_plans();
    tb_time_t now = env.time_model.lt(env.sys.cycle);
    foreach (plans[id]) begin
      tb_burst_plan_t plan = plans[id];
      tb_time_t limit = now - 100 * TB_NS;
      if (plan.stop_cycle >= 0) begin
        tb_time_t armed = env.time_model.lt(plan.stop_cycle) + tb_time_t'(lead_ns) * TB_NS -
                          200 * TB_NS;
        if (armed < limit) limit = armed;
        if (plan.after_stop > 3)
          tb_log::error($sformatf("pon: %0d requests of allocation ID %0h after its pattern was rewritten",
                                  plan.after_stop, id));
      end
      while (burst_start(plan, plan.next) < limit) begin
        plan.next++;
        plan.skipped++;
        skip_expected++;
      end
      plans[id] = plan;
    end
  endfunction

  // Check the model's counts against PON_LATE and PON_SKIP
  task check_pon_counts(string phase);
    longint late;
    longint skipped;
    check_requests();
    settle_plans();
    env.regs.read_pon_counts(late, skipped);
    tb_log::info($sformatf("pon %s: %0d requests, PON_LATE %0d (model %0d), PON_SKIP %0d (model %0d)",
                           phase, requests_checked, late, late_expected, skipped, skip_expected));
    if (late != late_expected)
      tb_log::error($sformatf("pon %s: PON_LATE %0d, expected %0d", phase, late, late_expected));
    if (skipped != skip_expected)
      tb_log::error($sformatf("pon %s: PON_SKIP %0d, expected %0d", phase, skipped, skip_expected));
  endtask

  task run_for(int duration_ns);
    env.wait_cycle(env.time_model.first_cycle_reaching(
        env.time_model.lt(env.sys.cycle) + tb_time_t'(duration_ns) * TB_NS, env.sys.cycle));
  endtask

  // Upstream frames for the next bursts of an allocation ID
  function void queue_upstream(int unsigned alloc_id, int count, ref tb_frame choices[$]);
    repeat (count) env.olt.send(alloc_id, choices[$urandom_range(choices.size() - 1)].copy());
  endfunction

  // The ToD and LT of one cycle are equal while nobody loads or steps the ToD
  task check_tod_is_lt();
    bit [31:0] value[7];
    env.apb.write(tb_regs::TIME_COMMAND, 32'h4);
    foreach (value[i]) env.apb.read(tb_regs::SNAP_TOD_FRAC + 16'(4 * i), value[i]);
    if (64'(value[2]) * 64'd1_000_000_000 + 64'(value[1]) != {value[6][15:0], value[5]} ||
        value[0] != value[4])
      tb_log::error($sformatf("pon: snapshot ToD %0d s %0d ns, LT %0d ns, base times would be off",
                              value[2], value[1], {value[6][15:0], value[5]}));
  endtask

  // Patterns at several periods, a rewrite, all due together with and without backpressure
  task pon();
    tb_frame upstream[$];
    tb_time_t base;
    int rewritten = 1;
    int together_ns = 3000;

    if (!env.olt.enabled) $fatal(1, "the PON tests need +PON_OLT");
    setup();

    // The OLT model's line is 0.32 ns at 2^-16 ns, rounded up
    env.cfg.port[PON_PORT].byte_time = 40'h51_EC00_0000;
    env.regs.write_port(PON_PORT);
    for (int da = 0; da <= 1; da++) begin
      for (int tags = 0; tags <= 2; tags++) begin
        upstream.push_back(env.catalog.get(tags, 0, 64, da));
        upstream.push_back(env.catalog.get(tags, 0, 128, da));
      end
      foreach (env.catalog.templates[i]) begin
        tb_frame t = env.catalog.templates[i];
        if (t.da_index == da && !t.fcs_error && t.ptp_type >= 1 && t.ptp_type <= 4 &&
            t.length() <= 128)
          upstream.push_back(t.copy());
      end
    end
    foreach (upstream[i])
      if (upstream[i].da_index == 0) flow_for(PON_PORT, upstream[i], 0, 6, FWD_STORE);
      else flow_for(PON_PORT, upstream[i], 1, 7, FWD_CUT_THROUGH, 128);
    check_tod_is_lt();
    env.regs.write_pon_lead(lead_ns);

    // Every pattern with its own period and offset
    base = whole_ns(env.time_model.lt(env.sys.cycle)) + tb_time_t'(lead_ns + 5000) * TB_NS;
    for (int i = 0; i < NUM_PON_PATTERNS; i++) begin
      commit_pattern(i, 1, 'h100 + i, 1900 + 517 * i, 32'h2468_ACE1 * i, 40 * i, 400, base);
      queue_upstream('h100 + i, 4, upstream);
    end
    env.regs.wait_pon_idle();
    report_progress("pon patterns committed");
    run_for(20_000);
    check_pon_counts("several periods");

    // Rewrite one pattern while it runs
    base = whole_ns(env.time_model.lt(env.sys.cycle)) + tb_time_t'(lead_ns + 2000) * TB_NS;
    commit_pattern(rewritten, 1, 'h180, 2333, 32'h8000_0000, 70, 300, base);
    queue_upstream('h180, 2, upstream);
    env.regs.wait_pon_idle();
    run_for(12_000);
    stop_patterns();
    run_for(4000);
    check_pon_counts("rewrite");
    if (!plans.exists('h180) || plans['h180].accepted == 0)
      tb_log::error("pon: the rewritten pattern sent no request");
    else if (plans['h100 + rewritten].last_accept > plans['h180].first_accept)
      tb_log::error("pon: a request of the old pattern left after the first of the new one");

    // Every pattern due in the same cycle, first with the OLT always ready
    base = whole_ns(env.time_model.lt(env.sys.cycle)) + tb_time_t'(lead_ns + 5000) * TB_NS;
    for (int i = 0; i < NUM_PON_PATTERNS; i++) begin
      commit_pattern(i, 1, 'h200 + i, together_ns, 0, 0, 300, base);
      queue_upstream('h200 + i, 2, upstream);
    end
    env.regs.wait_pon_idle();
    env.wait_cycle(env.time_model.first_cycle_reaching(base + tb_time_t'(4 * together_ns) * TB_NS,
                                                       env.sys.cycle));
    check_requests(1);
    check_pon_counts("together");
    tb_log::info($sformatf("pon together: %0d requests checked against their arming cycle",
                           exact_checked));
    if (exact_checked < 3 * NUM_PON_PATTERNS)
      tb_log::error("pon: too few requests due together were checked");
    if (together_pairs < 3 * (NUM_PON_PATTERNS - 1))
      tb_log::error($sformatf("pon: %0d requests followed one with the same start, expected %0d",
                              together_pairs, 3 * (NUM_PON_PATTERNS - 1)));
    if (late_expected != 0 || skip_expected != 0)
      tb_log::error("pon: late or skipped bursts with the OLT always ready");

    // Then with backpressure: a hold past the lead time, a hold past the start, random ready
    begin
      tb_time_t round = base + tb_time_t'(5 * together_ns) * TB_NS;
      longint late_before = late_expected;
      longint skip_before = skip_expected;
      env.olt.hold_lt = round - tb_time_t'(lead_ns - 300) * TB_NS;
      env.olt.hold = 1;
      env.wait_cycle(env.time_model.first_cycle_reaching(env.olt.hold_lt, env.sys.cycle));
      env.olt.hold = 0;
      env.olt.hold_lt = round + tb_time_t'(2 * together_ns + 100) * TB_NS;
      env.wait_cycle(env.time_model.first_cycle_reaching(round + tb_time_t'(together_ns) * TB_NS,
                                                         env.sys.cycle));
      env.olt.hold = 1;
      env.wait_cycle(env.time_model.first_cycle_reaching(env.olt.hold_lt, env.sys.cycle));
      env.olt.hold = 0;
      env.olt.ready_percent = 35;
      run_for(2 * together_ns);
      env.olt.ready_percent = 100;
      run_for(3 * together_ns);
      stop_patterns();
      run_for(4000);
      check_pon_counts("together with backpressure");
      if (late_expected == late_before || skip_expected == skip_before)
        tb_log::error("pon: backpressure made no request late or no burst skipped");
    end

    report_progress("pon done");
    env.drain(1500);
    tb_log::info($sformatf("pon: %0d requests presented, %0d accepted, %0d upstream frames",
                           env.olt.presented, env.olt.accepted.size(), env.olt.frames_received));
  endtask
