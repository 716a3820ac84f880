// PON scheduler unit testbench
module hfg_pon_tb;

  import hfg_build_pkg::*;
  import hfg_pkg::*;
  import hfg_pon_pkg::*;

  localparam int unsigned N = NUM_PON_PATTERNS;

  // Rules of the specification
  localparam int unsigned ARM_CYCLES_SPEC = N + 3;
  localparam int unsigned MIN_PERIOD_SPEC = 64;
  localparam int unsigned IN_FLIGHT_SPEC = 3;
  localparam int unsigned ISSUE_LATENCY_SPEC = 3;

  // Nominal clock period at 2^-32 ns
  localparam longint unsigned INCREMENT = 64'h2_5A5A_5A5A;

  // Unwrapped LT and ToD: LT starts close to its 48-bit wrap, ToD runs a fixed distance ahead
  localparam longint unsigned LT_START_NS = (64'd1 << LT_NS_W) - 64'd300_000;
  localparam longint unsigned TOD_DELTA_NS = 64'd1_700_000_000_000_000_000 + 64'd123_456_789;
  localparam longint unsigned NS_PER_S = 64'd1_000_000_000;

  localparam int unsigned LEAD_NS = 1500;
  localparam int CYCLE_LIMIT = 600000;

  // Unwrapped time at 2^-32 ns
  typedef logic [95:0] fine_t;

  // One committed pattern as the testbench expects it
  typedef struct {
    bit          live;
    bit          retiring;
    bit          newer_seen;
    int unsigned slot;
    int unsigned alloc_id;
    int unsigned bytes;
    fine_t       period;
    fine_t       next;
    int unsigned issued;
    int unsigned after_retire;
  } generation_t;

  logic                        clk;
  logic                        rst_n;
  logic                        regs_pon_pattern_write;
  pattern_index_t              regs_pon_pattern_index;
  pon_pattern_t                regs_pon_pattern;
  logic                        pon_regs_pattern_ready;
  logic                        pon_regs_commit_refused;
  logic           [     N-1:0] pon_regs_active;
  lead_t                       regs_pon_lead;
  logic                        pon_time_convert_valid;
  tod_t                        pon_time_convert_tod;
  logic                        time_pon_convert_ready;
  logic                        time_pon_convert_valid;
  lt_t                         time_pon_convert_lt;
  logic                        time_pon_convert_error;
  lt_t                         time_pon_lt_next;
  bt_t                         time_pon_period;
  logic                        pon_req_valid;
  logic                        pon_req_ready;
  grant_req_t                  pon_req;
  logic                        pon_stats_late;
  logic                        pon_stats_skip;
  ts_t                         mac_lt;
  logic                        rx_tvalid;
  logic           [BEAT_W-1:0] rx_tdata;
  logic           [KEEP_W-1:0] rx_tkeep;
  logic                        rx_tlast;
  logic                        rx_fcs_error;
  ts_t                         rx_sfd_ts;

  hfg_pon_sched dut (
      .clk                    (clk),
      .rst_n                  (rst_n),
      .regs_pon_pattern_write (regs_pon_pattern_write),
      .regs_pon_pattern_index (regs_pon_pattern_index),
      .regs_pon_pattern       (regs_pon_pattern),
      .pon_regs_pattern_ready (pon_regs_pattern_ready),
      .pon_regs_commit_refused(pon_regs_commit_refused),
      .pon_regs_active        (pon_regs_active),
      .regs_pon_lead          (regs_pon_lead),
      .pon_time_convert_valid (pon_time_convert_valid),
      .pon_time_convert_tod   (pon_time_convert_tod),
      .time_pon_convert_ready (time_pon_convert_ready),
      .time_pon_convert_valid (time_pon_convert_valid),
      .time_pon_convert_lt    (time_pon_convert_lt),
      .time_pon_convert_error (time_pon_convert_error),
      .time_pon_lt_next       (time_pon_lt_next),
      .time_pon_period        (time_pon_period),
      .pon_req_valid          (pon_req_valid),
      .pon_req_ready          (pon_req_ready),
      .pon_req                (pon_req),
      .pon_stats_late         (pon_stats_late),
      .pon_stats_skip         (pon_stats_skip)
  );

  hfg_olt_model olt (
      .clk          (clk),
      .rst_n        (rst_n),
      .pon_req_valid(pon_req_valid),
      .pon_req_ready(pon_req_ready),
      .pon_req      (pon_req),
      .mac_lt       (mac_lt),
      .rx_tvalid    (rx_tvalid),
      .rx_tready    (1'b1),
      .rx_tdata     (rx_tdata),
      .rx_tkeep     (rx_tkeep),
      .rx_tlast     (rx_tlast),
      .rx_fcs_error (rx_fcs_error),
      .rx_sfd_ts    (rx_sfd_ts)
  );

  initial begin
    clk = 1'b0;
    forever #1ns clk = ~clk;
  end

  // Time base model
  fine_t lt_now;
  fine_t lt_next;
  int cycle;

  initial begin
    lt_next = {LT_START_NS, 32'd0};
    lt_now  = lt_next - fine_t'(INCREMENT);
    cycle   = 0;
  end

  always @(posedge clk) begin
    lt_now  <= lt_next;
    lt_next <= lt_next + fine_t'(INCREMENT);
    cycle   <= cycle + 1;
    if (cycle > CYCLE_LIMIT) begin
      $fatal(1, "watchdog: test did not finish in %0d cycles", CYCLE_LIMIT);
    end
  end

  assign time_pon_lt_next = lt_t'(lt_next[LT_NS_W+FRAC_W-1:0]);
  assign time_pon_period = bt_t'(INCREMENT >> (FRAC_W - BT_FRAC_W));
  assign mac_lt = lt_to_ts(lt_t'(lt_now[LT_NS_W+FRAC_W-1:0]));

  function automatic longint unsigned ns_of(fine_t value);
    return longint'(value[95:32]);
  endfunction

  // Arming distance as the specification computes it
  function automatic longint unsigned arm_ns();
    longint unsigned period_bt;
    period_bt = INCREMENT >> (FRAC_W - BT_FRAC_W);
    return ((longint'(ARM_CYCLES_SPEC) * (period_bt + 1)) >> BT_FRAC_W) + 1;
  endfunction

  // Whole cycles from the first cycle whose LT reached a time to this cycle, negative before it
  function automatic longint cycles_since(fine_t reached);
    if (lt_now < reached) begin
      return -1;
    end
    return longint'((lt_now - reached) / fine_t'(INCREMENT));
  endfunction

  // ToD of an unwrapped LT, and its conversion back
  function automatic tod_t tod_of(fine_t lt);
    longint unsigned total;
    tod_t tod;
    total = ns_of(lt) + TOD_DELTA_NS;
    tod.sec = TOD_SEC_W'(total / NS_PER_S);
    tod.ns = TOD_NS_W'(total % NS_PER_S);
    tod.frac = lt[31:0];
    return tod;
  endfunction

  function automatic fine_t lt_of(tod_t tod);
    longint unsigned total;
    total = longint'(tod.sec) * NS_PER_S + longint'(tod.ns);
    return {total - TOD_DELTA_NS, tod.frac};
  endfunction

  // ToD to LT conversion service with a few cycles of latency
  logic convert_busy;
  int unsigned convert_delay;
  tod_t convert_target;
  bit convert_fail_next;
  int unsigned conversions;

  assign time_pon_convert_ready = !convert_busy;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      convert_busy <= 1'b0;
      time_pon_convert_valid <= 1'b0;
      time_pon_convert_lt <= '0;
      time_pon_convert_error <= 1'b0;
    end else begin
      time_pon_convert_valid <= 1'b0;
      if (!convert_busy && pon_time_convert_valid) begin
        convert_busy <= 1'b1;
        convert_delay  = $urandom_range(2, 8);
        convert_target = pon_time_convert_tod;
      end else if (convert_busy) begin
        convert_delay--;
        if (convert_delay == 0) begin
          fine_t converted;
          converted = lt_of(convert_target);
          convert_busy <= 1'b0;
          time_pon_convert_valid <= 1'b1;
          time_pon_convert_lt <= lt_t'(converted[LT_NS_W+FRAC_W-1:0]);
          time_pon_convert_error <= convert_fail_next;
          convert_fail_next = 1'b0;
          conversions++;
        end
      end
    end
  end

  // Expected patterns
  generation_t generations[$];
  int slot_generation[N];

  int unsigned errors;
  int unsigned requests;
  int unsigned late_pulses;
  int unsigned late_expected;
  int unsigned skip_pulses;
  int unsigned skip_expected;
  int unsigned refused_pulses;
  int unsigned boundary_hits;
  bit pending_late;
  bit expect_on_time;
  bit check_round_order;
  bit check_latency;
  int unsigned round_position;
  longint unsigned last_start_ns;
  int unsigned last_slot;
  bit have_last;

  function automatic void fail(string message);
    $error("cycle %0d: %s", cycle, message);
    errors++;
  endfunction

  function automatic void forget_all();
    generations.delete();
    for (int slot = 0; slot < N; slot++) begin
      slot_generation[slot] = -1;
    end
    have_last = 1'b0;
  endfunction

  // Find the generation and burst that a request belongs to
  function automatic bit match_request(grant_req_t request, output int found, output int skipped,
                                       output fine_t start);
    longint unsigned horizon;
    horizon = ns_of(lt_now) + LEAD_NS + arm_ns() + 2;
    for (int index = 0; index < generations.size(); index++) begin
      fine_t candidate;
      int count;
      if (!generations[index].live || generations[index].alloc_id != request.alloc_id ||
          generations[index].bytes != request.bytes) begin
        continue;
      end
      candidate = generations[index].next;
      count = 0;
      while (ns_of(
          candidate
      ) <= horizon) begin
        if (lt_to_ts(lt_t'(candidate[LT_NS_W+FRAC_W-1:0])) == request.start) begin
          found   = index;
          skipped = count;
          start   = candidate;
          return 1'b1;
        end
        candidate = candidate + generations[index].period;
        count++;
      end
    end
    return 1'b0;
  endfunction

  // Score one accepted request against the rules
  function automatic bit score_request(grant_req_t request);
    int found;
    int skipped;
    fine_t start;
    longint unsigned now_ns;
    longint unsigned start_ns;
    bit late;
    longint armed_for;

    requests++;
    now_ns = ns_of(lt_now);
    if (!match_request(request, found, skipped, start)) begin
      fail($sformatf(
           "request alloc %0d start %0d.%04h bytes %0d matches no pattern",
           request.alloc_id,
           request.start.ns,
           request.start.frac,
           request.bytes
           ));
      return 1'b0;
    end
    start_ns = ns_of(start);

    // Old and new generations of a slot never interleave
    if (generations[found].retiring) begin
      generations[found].after_retire++;
      if (generations[found].newer_seen || generations[found].after_retire > IN_FLIGHT_SPEC) begin
        fail($sformatf(
             "old pattern of slot %0d still issued after its rewrite", generations[found].slot));
      end
    end else begin
      for (int index = 0; index < generations.size(); index++) begin
        if (generations[index].slot == generations[found].slot && index != found) begin
          generations[index].newer_seen = 1'b1;
        end
      end
    end

    // Bursts passed over were skipped, and their start had passed
    if (skipped > 0) begin
      fine_t passed;
      passed = start - generations[found].period;
      if (ns_of(passed) > now_ns) begin
        fail($sformatf(
             "slot %0d skipped a burst at %0d before its start (LT %0d)",
             generations[found].slot,
             ns_of(
                 passed
             ),
             now_ns
             ));
      end
      if (expect_on_time) begin
        fail($sformatf(
             "slot %0d skipped %0d bursts without backpressure", generations[found].slot, skipped));
      end
    end
    skip_expected += skipped;
    if (skip_pulses < skip_expected) begin
      fail($sformatf("%0d skips counted, %0d bursts passed over", skip_pulses, skip_expected));
    end
    generations[found].next = start + generations[found].period;
    generations[found].issued++;

    // Issued before the start, after arming, and late only past start minus lead
    if (now_ns >= start_ns) begin
      fail($sformatf("request for %0d issued at LT %0d", start_ns, now_ns));
    end

    // Cycles since arming: the first cycle whose LT reaches start minus lead minus arming
    armed_for = cycles_since({start_ns - LEAD_NS - arm_ns(), 32'd0});
    if (armed_for < ISSUE_LATENCY_SPEC) begin
      fail($sformatf("request for %0d issued %0d cycles after arming", start_ns, armed_for));
    end
    late = (now_ns + LEAD_NS > start_ns);
    if (now_ns + LEAD_NS == start_ns) begin
      boundary_hits++;
    end
    if (late) begin
      late_expected++;
    end
    if (late && expect_on_time) begin
      fail($sformatf(
           "slot %0d request for %0d issued late at LT %0d without backpressure",
           generations[found].slot,
           start_ns,
           now_ns
           ));
    end

    // Bursts of one round leave by start nanosecond, then index
    if (check_round_order && have_last && start_ns < last_start_ns + 500 &&
        last_start_ns < start_ns + 500) begin
      round_position++;
      if ((start_ns < last_start_ns ||
          (start_ns == last_start_ns && generations[found].slot <= last_slot))) begin
        fail($sformatf(
             "slot %0d start %0d issued after slot %0d start %0d",
             generations[found].slot,
             start_ns,
             last_slot,
             last_start_ns
             ));
      end
    end else begin
      round_position = 0;
    end

    // With the OLT ready, a round armed together leaves one request a cycle from arming plus
    // the issue latency
    if (check_latency && armed_for != ISSUE_LATENCY_SPEC + round_position) begin
      fail($sformatf(
           "slot %0d request %0d of its round issued %0d cycles after arming",
           generations[found].slot,
           round_position,
           armed_for
           ));
    end
    have_last = 1'b1;
    last_start_ns = start_ns;
    last_slot = generations[found].slot;
    return late;
  endfunction

  // Monitor the request interface and the statistics pulses
  always @(posedge clk) begin
    if (!rst_n) begin
      pending_late = 1'b0;
    end else begin
      if (pon_stats_late !== pending_late) begin
        fail($sformatf("late pulse %b, expected %b", pon_stats_late, pending_late));
      end
      if (pon_stats_late) begin
        late_pulses++;
      end
      if (pon_stats_skip) begin
        skip_pulses++;
      end
      if (pon_regs_commit_refused) begin
        refused_pulses++;
      end
      pending_late = 1'b0;
      if (pon_req_valid && pon_req_ready) begin
        pending_late = score_request(pon_req);
      end
    end
  end

  // Commit one pattern through the write port; return 1 when it was refused
  task automatic commit(int unsigned slot, pon_pattern_t pattern, output bit refused,
                        input bit immediate = 1'b0);
    int unsigned refused_before;
    if (!immediate) begin
      @(negedge clk);
    end
    while (!pon_regs_pattern_ready) begin
      @(negedge clk);
    end
    refused_before = refused_pulses;
    regs_pon_pattern_write = 1'b1;
    regs_pon_pattern_index = pattern_index_t'(slot);
    regs_pon_pattern = pattern;
    @(negedge clk);
    regs_pon_pattern_write = 1'b0;
    @(negedge clk);
    while (!pon_regs_pattern_ready) begin
      @(negedge clk);
    end
    @(negedge clk);
    @(negedge clk);
    refused = (refused_pulses != refused_before);
  endtask

  // Commit an enabled pattern whose first burst starts at a given LT
  task automatic start_pattern(int unsigned slot, int unsigned alloc_id, fine_t period,
                               longint unsigned offset, int unsigned bytes, fine_t first,
                               bit expect_refused = 1'b0, bit immediate = 1'b0);
    pon_pattern_t pattern;
    bit refused;
    fine_t base;
    base = first - {offset, 32'd0};
    pattern.enable = 1'b1;
    pattern.alloc_id = ALLOC_ID_W'(alloc_id);
    pattern.period = period_t'(period[63:0]);
    pattern.offset = OFFSET_W'(offset);
    pattern.bytes = BURST_BYTES_W'(bytes);
    pattern.base = tod_of(base);
    commit(slot, pattern, refused, immediate);
    if (refused != expect_refused) begin
      fail($sformatf("commit to slot %0d refused %b, expected %b", slot, refused, expect_refused));
    end
    if (!refused) begin
      generation_t generation;
      if (slot_generation[slot] >= 0) begin
        generations[slot_generation[slot]].retiring = 1'b1;
      end
      generation.live = 1'b1;
      generation.retiring = 1'b0;
      generation.newer_seen = 1'b0;
      generation.slot = slot;
      generation.alloc_id = alloc_id;
      generation.bytes = bytes;
      generation.period = period;
      generation.next = lt_of(pattern.base) + {offset, 32'd0};
      generation.issued = 0;
      generation.after_retire = 0;
      generations.push_back(generation);
      slot_generation[slot] = generations.size() - 1;
    end
  endtask

  task automatic stop_pattern(int unsigned slot);
    pon_pattern_t pattern;
    bit refused;
    pattern = '0;
    commit(slot, pattern, refused);
    if (refused) begin
      fail($sformatf("disable of slot %0d refused", slot));
    end
    if (slot_generation[slot] >= 0) begin
      generations[slot_generation[slot]].retiring = 1'b1;
    end
    slot_generation[slot] = -1;
  endtask

  task automatic stop_all();
    for (int unsigned slot = 0; slot < N; slot++) begin
      stop_pattern(slot);
    end
    repeat (20) @(negedge clk);
    if (pon_regs_active != '0) begin
      fail("patterns still active after disabling all");
    end
  endtask

  task automatic run_ns(longint unsigned nanoseconds);
    longint unsigned end_ns;
    end_ns = ns_of(lt_now) + nanoseconds;
    while (ns_of(
        lt_now
    ) < end_ns) begin
      @(negedge clk);
    end
  endtask

  // Every burst due before now minus lead has been issued when nothing holds requests back
  task automatic check_nothing_overdue(string phase);
    for (int slot = 0; slot < N; slot++) begin
      if (slot_generation[slot] >= 0) begin
        generation_t generation;
        generation = generations[slot_generation[slot]];
        if (ns_of(generation.next) + 1 < ns_of(lt_now) + LEAD_NS) begin
          fail($sformatf(
               "%s: slot %0d burst at %0d not issued by LT %0d",
               phase,
               slot,
               ns_of(
                   generation.next
               ),
               ns_of(
                   lt_now
               )
               ));
        end
        if (generation.issued == 0) begin
          fail($sformatf("%s: slot %0d issued nothing", phase, slot));
        end
      end
    end
  endtask

  // Late and skip counts match the rules exactly at the end of a phase
  task automatic reconcile(string phase);
    repeat (4) @(negedge clk);
    $display("%s: %0d requests, late %0d (expected %0d), skipped %0d (expected %0d)", phase,
             requests, late_pulses, late_expected, skip_pulses, skip_expected);
    if (late_pulses != late_expected) begin
      fail($sformatf("%s: %0d late pulses, expected %0d", phase, late_pulses, late_expected));
    end
    if (skip_pulses != skip_expected) begin
      fail($sformatf("%s: %0d skip pulses, expected %0d", phase, skip_pulses, skip_expected));
    end
  endtask

  function automatic fine_t ns_fine(longint unsigned nanoseconds, int unsigned fraction = 0);
    return {nanoseconds, fraction};
  endfunction

  // Start far enough ahead that the commit completes before arming
  function automatic fine_t ahead(longint unsigned nanoseconds);
    return {ns_of(lt_now) + LEAD_NS + arm_ns() + nanoseconds, 32'd0};
  endfunction

  // RX frames from the OLT model
  byte unsigned expected_even[$][$];
  byte unsigned expected_odd[$][$];
  byte unsigned rx_bytes[$];
  int unsigned rx_frames;

  always @(posedge clk) begin
    if (rst_n && rx_tvalid) begin
      for (int lane = 0; lane < KEEP_W; lane++) begin
        if (rx_tkeep[lane]) begin
          rx_bytes.push_back(rx_tdata[8*lane+:8]);
        end
      end
      if (rx_tlast) begin
        if (expected_even.size() > 0 && rx_bytes == expected_even[0]) begin
          void'(expected_even.pop_front());
        end else if (expected_odd.size() > 0 && rx_bytes == expected_odd[0]) begin
          void'(expected_odd.pop_front());
        end else begin
          fail($sformatf(
               "RX frame %0d of %0d bytes is not the next queued frame", rx_frames, rx_bytes.size()
               ));
        end
        rx_frames++;
        rx_bytes.delete();
      end
    end
  end

  // Phases
  initial begin
    fine_t common;

    rst_n = 1'b0;
    regs_pon_pattern_write = 1'b0;
    regs_pon_pattern_index = '0;
    regs_pon_pattern = '0;
    regs_pon_lead = lead_t'(LEAD_NS);
    convert_fail_next = 1'b0;
    conversions = 0;
    errors = 0;
    requests = 0;
    late_pulses = 0;
    late_expected = 0;
    skip_pulses = 0;
    skip_expected = 0;
    refused_pulses = 0;
    boundary_hits = 0;
    rx_frames = 0;
    expect_on_time = 1'b1;
    check_round_order = 1'b0;
    check_latency = 1'b0;
    round_position = 0;
    forget_all();
    $display("PON unit test: %0d patterns, lead %0d ns, arming %0d ns", N, LEAD_NS, arm_ns());

    repeat (4) @(negedge clk);
    rst_n = 1'b1;

    // Commit in the first cycle after reset, at several periods
    $display("phase 1: patterns at several periods");
    if (!pon_regs_pattern_ready) begin
      fail("commit port not ready in the first cycle after reset");
    end
    for (int unsigned slot = 0; slot < N; slot++) begin
      start_pattern(slot, 16'h100 + slot, ns_fine(1000 + 337 * slot, 32'h1234_5678 * slot),
                    $urandom_range(0, 5000), 100 + 17 * slot, ahead(500 + $urandom_range(0, 3000)
                    ) + fine_t'($urandom), 1'b0, slot == 0);
    end
    run_ns(40_000);
    check_nothing_overdue("phase 1");
    reconcile("phase 1");

    // Refused commits leave the running pattern alone
    $display("phase 2: refused commits");
    begin
      generation_t keep;
      int unsigned refused_before;
      refused_before = refused_pulses;
      start_pattern(0, 16'h900, ns_fine(2000), 0, 64, {ns_of(lt_now) + LEAD_NS / 2, 32'd0}, 1'b1);
      start_pattern(0, 16'h901, ns_fine(2000), 0, 64, {ns_of(lt_now) - 5000, 32'd0}, 1'b1);
      convert_fail_next = 1'b1;
      start_pattern(0, 16'h902, ns_fine(2000), 0, 64, ahead(1000), 1'b1);
      start_pattern(0, 16'h903, ns_fine(MIN_PERIOD_SPEC - 1), 0, 64, ahead(1000), 1'b1);
      if (N < (1 << PATTERN_W)) begin
        start_pattern(N, 16'h904, ns_fine(2000), 0, 64, ahead(1000), 1'b1);
      end
      if (refused_pulses - refused_before != ((N < (1 << PATTERN_W)) ? 5 : 4)) begin
        fail($sformatf("%0d refusals counted", refused_pulses - refused_before));
      end
      run_ns(10_000);
      check_nothing_overdue("phase 2");
      keep = generations[slot_generation[0]];
      $display("phase 2: slot 0 kept its pattern with %0d requests", keep.issued);
    end
    stop_all();
    reconcile("phase 2");

    // Every pattern due in the same cycle, without backpressure
    $display("phase 3: all patterns due together, OLT always ready");
    check_round_order = 1'b1;
    check_latency = 1'b1;
    common = ahead(4000) + fine_t'(32'h8000_0000);
    for (int unsigned slot = 0; slot < N; slot++) begin
      start_pattern(slot, 16'h200 + slot, ns_fine(2000), 1000, 200 + slot, common);
    end
    run_ns(40_000);
    check_nothing_overdue("phase 3");
    check_latency = 1'b0;
    stop_all();
    reconcile("phase 3");

    // Every pattern due in the same cycle, with backpressure long enough to skip bursts
    $display("phase 4: all patterns due together, OLT backpressure");
    expect_on_time = 1'b0;
    check_round_order = 1'b0;
    common = ahead(4000);
    for (int unsigned slot = 0; slot < N; slot++) begin
      start_pattern(slot, 16'h300 + slot, ns_fine(2000), 0, 300 + slot, common);
    end
    for (int round = 0; round < 12; round++) begin
      olt.set_ready_percent($urandom_range(20, 90));
      run_ns($urandom_range(1000, 4000));
      // Stall for longer than the lead, so waiting requests reach their start
      if (round % 3 == 1) begin
        olt.stall($urandom_range(1000, 2500));
      end
    end
    olt.set_ready_percent(100);
    olt.stall(0);
    run_ns(8000);
    expect_on_time = 1'b1;
    run_ns(6000);
    check_nothing_overdue("phase 4");
    stop_all();
    reconcile("phase 4");
    if (late_pulses == 0 || skip_pulses == 0) begin
      fail("backpressure produced no late or no skipped request");
    end

    // Handshakes swept across start minus lead judge lateness to the nanosecond
    $display("phase 4b: handshakes around start minus lead");
    expect_on_time = 1'b0;
    boundary_hits  = 0;
    start_pattern(0, 16'h380, ns_fine(1200, 32'h3C00_0000), 0, 380, ahead(1000));
    for (int burst = 0; burst < 60; burst++) begin
      fine_t release_at;
      int unsigned seen;
      seen = requests;
      release_at = generations[slot_generation[0]].next - {64'(LEAD_NS) + 5, 32'd0} +
          fine_t'(64'(burst % 12) * 64'h8000_0000);
      olt.hold_until(lt_to_ts(lt_t'(release_at[LT_NS_W+FRAC_W-1:0])));
      while (requests == seen) begin
        @(negedge clk);
      end
    end
    olt.release_hold();
    stop_all();
    expect_on_time = 1'b1;
    reconcile("phase 4b");
    $display("phase 4b: %0d handshakes exactly at start minus lead", boundary_hits);
    if (boundary_hits == 0) begin
      fail("no handshake landed exactly at start minus lead");
    end

    // Starts a fraction of a nanosecond apart leave by start nanosecond, then index
    $display("phase 5: staggered starts");
    check_round_order = 1'b1;
    common = ahead(4000);
    for (int unsigned slot = 0; slot < N; slot++) begin
      start_pattern(slot, 16'h400 + slot, ns_fine(3000), 0, 400 + slot,
                    common + fine_t'(64'd1932735283 * (N - 1 - slot)));
    end
    run_ns(30_000);
    check_nothing_overdue("phase 5");
    stop_all();
    reconcile("phase 5");
    check_round_order = 1'b0;

    // Rewrites while running: each request is wholly old or wholly new
    $display("phase 6: rewrites while running");
    for (int unsigned slot = 0; slot < N; slot++) begin
      start_pattern(slot, 16'h500 + slot, ns_fine(1100 + 97 * slot), 0, 500, ahead(1000 + 50 * slot
                    ));
    end
    for (int rewrite = 0; rewrite < 3 * N; rewrite++) begin
      int unsigned slot;
      slot = $urandom_range(0, N - 1);
      run_ns($urandom_range(200, 2500));
      start_pattern(slot, 16'h500 + slot, ns_fine(900 + $urandom_range(0, 900), 32'h4000_0000),
                    $urandom_range(0, 300), 600 + rewrite, ahead($urandom_range(100, 2000)
                    ) + fine_t'(32'h4000_0000));
    end
    run_ns(8000);
    check_nothing_overdue("phase 6");
    reconcile("phase 6");

    // Rewrites timed across the selection of the running burst
    $display("phase 6b: rewrites at selection");
    stop_all();
    start_pattern(0, 16'h600, ns_fine(1000), 0, 600, ahead(1000));
    check_latency = 1'b1;
    for (int rewrite = 0; rewrite < 64; rewrite++) begin
      longint unsigned arming;
      arming = ns_of(generations[slot_generation[0]].next) - LEAD_NS - arm_ns();
      while (ns_of(
          lt_now
      ) + 32 < arming + 3 * (rewrite % 12)) begin
        @(negedge clk);
      end
      start_pattern(0, 16'h600, ns_fine(1000 + 7 * rewrite), 0, 601 + rewrite, ahead(400), 1'b0,
                    1'b1);
    end
    run_ns(4000);
    check_latency = 1'b0;
    check_nothing_overdue("phase 6b");
    reconcile("phase 6b");
    for (int unsigned slot = 1; slot < N; slot++) begin
      start_pattern(slot, 16'h500 + slot, ns_fine(1100 + 97 * slot), 0, 500, ahead(1000));
    end

    // Reset in mid-run while a request waits on the interface
    $display("phase 7: reset in mid-run");
    olt.set_ready_percent(30);
    expect_on_time = 1'b0;
    @(negedge clk);
    while (!(pon_req_valid && !pon_req_ready)) begin
      @(negedge clk);
    end
    rst_n = 1'b0;
    repeat (3) begin
      @(negedge clk);
      if (pon_req_valid !== 1'b0) begin
        fail("request valid during reset");
      end
    end
    forget_all();
    olt.set_ready_percent(100);
    late_pulses = 0;
    late_expected = 0;
    skip_pulses = 0;
    skip_expected = 0;
    expect_on_time = 1'b1;
    rst_n = 1'b1;
    if (!pon_regs_pattern_ready || pon_regs_active != '0) begin
      fail("scheduler not idle in the first cycle after reset");
    end
    start_pattern(N - 1, 16'h7FF, ns_fine(1700), 0, 701, ahead(500), 1'b0, 1'b1);
    for (int unsigned slot = 0; slot < N - 1; slot += 2) begin
      start_pattern(slot, 16'h700 + slot, ns_fine(1500 + 11 * slot), 0, 700, ahead(500));
    end
    run_ns(15_000);
    check_nothing_overdue("phase 7");
    stop_all();
    reconcile("phase 7");

    // Upstream bursts from the OLT model
    $display("phase 8: upstream bursts");
    olt.enable_bursts(1'b1);
    for (int frame = 0; frame < 12; frame++) begin
      byte unsigned data[$];
      int unsigned alloc_id;
      alloc_id = (N > 1) ? 16'h800 + frame % 2 : 16'h800;
      data.delete();
      for (int position = 0; position < 64 + 37 * frame; position++) begin
        data.push_back(8'($urandom));
      end
      olt.push_frame(alloc_id, data, 1'b0);
      if (alloc_id == 16'h800) begin
        expected_even.push_back(data);
      end else begin
        expected_odd.push_back(data);
      end
    end
    start_pattern(0, 16'h800, ns_fine(4000), 0, 1500, ahead(500));
    if (N > 1) begin
      start_pattern(N - 1, 16'h801, ns_fine(4000), 2000, 1500, ahead(2500));
    end
    check_latency = 1'b1;
    run_ns(40_000);
    check_latency = 1'b0;
    olt.enable_bursts(1'b0);
    if (olt.frames_waiting() != 0 || expected_even.size() + expected_odd.size() != 0) begin
      fail($sformatf(
           "%0d frames not sent, %0d not received",
           olt.frames_waiting(),
           expected_even.size() + expected_odd.size()
           ));
    end
    // Every frame lies inside its burst, at the line rate
    foreach (olt.sent[index]) begin
      longint unsigned offset_ns;
      longint unsigned end_ns;
      offset_ns = longint'(olt.sent[index].sfd.ns - olt.sent[index].burst_start.ns);
      end_ns = offset_ns + ((olt.sent[index].length + 20) * 32 + 99) / 100;
      if (offset_ns > 1500 || end_ns > 1500 * 32 / 100 + 3) begin
        fail($sformatf(
             "frame %0d from %0d ns to %0d ns after its burst start", index, offset_ns, end_ns));
      end
    end
    $display("phase 8: %0d frames received in %0d grants", rx_frames, olt.grants.size());
    stop_all();
    reconcile("phase 8");

    $display("%0d requests, %0d conversions, %0d refusals, %0d errors", requests, conversions,
             refused_pulses, errors);
    if (requests < 40 * N + 40) begin
      fail("too few requests to mean anything");
    end
    if (errors != 0) begin
      $fatal(1, "TEST FAILED with %0d errors", errors);
    end
    $display("TEST PASSED");
    $finish;
  end

endmodule
