// Launcher unit testbench
module hfg_launcher_tb;
  import hfg_pkg::*;

  localparam int P = 0;
  localparam logic [79:0] INCR = {48'd2, 32'd1515870810};
  localparam longint unsigned BYTE_TIME = 64'd351843720889;  // 0.32 ns at 2^-40, rounded up
  localparam logic [31:0] EGRESS_LATENCY = 32'h0064_8000;  // 100.5 ns
  localparam logic [31:0] INGRESS_LATENCY_1 = 32'h00C8_4000;  // 200.25 ns
  localparam logic [31:0] INGRESS_LATENCY_2 = 32'h0032_0000;  // 50 ns

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #1 clk = ~clk;

  // DUT ports
  logic            [NUM_PORTS-1:0]             booker_launch_valid;
  departure_t      [NUM_PORTS-1:0]             booker_launch_departure;
  logic            [NUM_PORTS-1:0]             launch_booker_ready;
  logic            [NUM_PORTS-1:0]             launch_buffer_read_valid;
  read_req_t       [NUM_PORTS-1:0]             launch_buffer_read;
  logic            [NUM_PORTS-1:0]             buffer_launch_read_ready;
  logic            [NUM_PORTS-1:0]             buffer_launch_chunk_valid;
  read_chunk_t     [NUM_PORTS-1:0]             buffer_launch_chunk;
  logic            [NUM_PORTS-1:0]             launch_buffer_chunk_ready;
  logic            [NUM_PORTS-1:0]             launch_buffer_tap_attach;
  port_t           [NUM_PORTS-1:0]             launch_buffer_tap_ingress;
  seq_t            [NUM_PORTS-1:0]             launch_buffer_tap_seq;
  logic            [NUM_PORTS-1:0]             buffer_launch_tap_valid;
  beat_t           [NUM_PORTS-1:0]             buffer_launch_tap_beat;
  logic            [NUM_PORTS-1:0]             launch_buffer_tap_ready;
  logic            [NUM_PORTS-1:0]             buffer_launch_tap_tail_seen;
  logic            [NUM_PORTS-1:0]             buffer_launch_tap_tail_bad;
  logic            [NUM_PORTS-1:0]             launch_buffer_tap_discard;
  logic            [NUM_PORTS-1:0]             buffer_launch_tap_fault;
  lt_t                                         lt_q;
  lt_t                                         lt_next;
  byte_time_t      [NUM_PORTS-1:0]             byte_time;
  config_t                                     config_value;
  logic            [NUM_PORTS-1:0]             tx_tvalid;
  logic            [NUM_PORTS-1:0]             tx_tready;
  logic            [NUM_PORTS-1:0][BEAT_W-1:0] tx_tdata;
  logic            [NUM_PORTS-1:0][KEEP_W-1:0] tx_tkeep;
  logic            [NUM_PORTS-1:0]             tx_tlast;
  launcher_event_t [NUM_PORTS-1:0]             stats_event;

  hfg_launcher dut (
      .clk                        (clk),
      .rst_n                      (rst_n),
      .booker_launch_valid        (booker_launch_valid),
      .booker_launch_departure    (booker_launch_departure),
      .launch_booker_ready        (launch_booker_ready),
      .launch_buffer_read_valid   (launch_buffer_read_valid),
      .launch_buffer_read         (launch_buffer_read),
      .buffer_launch_read_ready   (buffer_launch_read_ready),
      .buffer_launch_chunk_valid  (buffer_launch_chunk_valid),
      .buffer_launch_chunk        (buffer_launch_chunk),
      .launch_buffer_chunk_ready  (launch_buffer_chunk_ready),
      .launch_buffer_tap_attach   (launch_buffer_tap_attach),
      .launch_buffer_tap_ingress  (launch_buffer_tap_ingress),
      .launch_buffer_tap_seq      (launch_buffer_tap_seq),
      .buffer_launch_tap_valid    (buffer_launch_tap_valid),
      .buffer_launch_tap_beat     (buffer_launch_tap_beat),
      .launch_buffer_tap_ready    (launch_buffer_tap_ready),
      .buffer_launch_tap_tail_seen(buffer_launch_tap_tail_seen),
      .buffer_launch_tap_tail_bad (buffer_launch_tap_tail_bad),
      .launch_buffer_tap_discard  (launch_buffer_tap_discard),
      .buffer_launch_tap_fault    (buffer_launch_tap_fault),
      .time_launch_lt             (lt_q),
      .time_launch_lt_next        (lt_next),
      .time_launch_bt_next        (lt_to_bt(lt_next)),
      .time_launch_byte_time      (byte_time),
      .regs_launch_config         (config_value),
      .launch_tx_tvalid           (tx_tvalid),
      .tx_launch_tready           (tx_tready),
      .launch_tx_tdata            (tx_tdata),
      .launch_tx_tkeep            (tx_tkeep),
      .launch_tx_tlast            (tx_tlast),
      .launch_stats_event         (stats_event)
  );

  // ---------------------------------------------------------------- cases
  class case_c;
    int                id;
    string             name;
    byte unsigned      data     [$];
    bit                fcs_error;
    departure_t        dep;
    int                corr_offset;
    bit                dropped;
    bit                stomp;
    int                out_len;  // -1 when the stomped length is not known beforehand
    bit                on_time;
    bit                discard_expected;
    bit                discard_seen;
    bit                late;
    longint            arrival;
    int                ingress_num;
    int                ingress_den;
    int                fault_after;
    int                hiccup_beat;
    int                hiccup_cycles;
    int                stall_beat;
    int                stall_cycles;
    bit                bad_tail_drop;
    logic       [71:0] start_wide;
    logic       [71:0] guard_wide;
    bit                guard_open;
    bit                may_drop;
    bit                may_stomp;
    bit                staging_fault;
  endclass

  case_c cases[$];
  case_c expect_q[$];
  case_c done_q[$];
  case_c by_cell[int];
  case_c by_key[int];
  int errors = 0;
  int checked = 0;

  // Time history
  longint cycle = 0;
  lt_t lt_at[longint];

  function automatic logic [31:0] crc32(byte unsigned bytes[$], int count);
    logic [31:0] c;
    c = 32'hFFFF_FFFF;
    for (int i = 0; i < count; i++) begin
      c ^= 32'(bytes[i]);
      for (int b = 0; b < 8; b++) c = c[0] ? ((c >> 1) ^ 32'hEDB8_8320) : (c >> 1);
    end
    return ~c;
  endfunction

  function automatic logic [127:0] fine_of(lt_t lt);
    return {8'd0, lt, 8'd0};
  endfunction

  // Booking time without wrap
  function automatic logic [71:0] wide_of(lt_t lt);
    return {lt.ns, lt.frac[31:8]};
  endfunction

  // ---------------------------------------------------------------- time model
  logic [79:0] lt_jump = '0;

  assign lt_next = lt_t'(80'(lt_q) + INCR + lt_jump);

  initial lt_q = '{ns: 48'h0000_FFFF_E000, frac: 32'h0};

  always @(negedge clk) lt_at[cycle] = lt_q;

  always @(posedge clk) begin
    lt_q <= lt_next;
    cycle <= cycle + 1;
  end

  // ---------------------------------------------------------------- booker model
  departure_t dep_q[$];

  always @(posedge clk) begin
    if (!rst_n) begin
      booker_launch_valid <= '0;
    end else begin
      if (booker_launch_valid[P] && launch_booker_ready[P]) void'(dep_q.pop_front());
      booker_launch_valid <= '0;
      booker_launch_valid[P] <= dep_q.size() > 0;
      if (dep_q.size() > 0) booker_launch_departure[P] <= dep_q[0];
    end
  end

  // ---------------------------------------------------------------- reader model
  read_chunk_t chunk_q[$];
  longint chunk_avail_q[$];
  int read_ready_percent = 80;
  int chunk_valid_percent = 80;

  always @(posedge clk) begin
    if (!rst_n) begin
      buffer_launch_read_ready <= '0;
      buffer_launch_chunk_valid <= '0;
    end else begin
      if (launch_buffer_read_valid[P] && buffer_launch_read_ready[P]) begin
        case_c c;
        int chunks;
        read_req_t r;
        r = launch_buffer_read[P];
        if (!by_cell.exists(int'(r.head_cell))) begin
          $error("read of unknown cell %0d", r.head_cell);
          errors++;
        end else begin
          c = by_cell[int'(r.head_cell)];
          if (r.length != c.dep.length || r.start_bank != c.dep.start_bank) begin
            $error("read request fields differ for case %0d", c.id);
            errors++;
          end
          chunks = (c.data.size() + 31) / 32;
          for (int i = 0; i < chunks; i++) begin
            read_chunk_t k;
            k.data = '0;
            for (int b = 0; b < 32; b++) begin
              if (32 * i + b < c.data.size()) k.data[8*b+:8] = c.data[32*i+b];
            end
            k.last = i == chunks - 1;
            chunk_q.push_back(k);
            chunk_avail_q.push_back(cycle + 8 + 2 * i);
          end
        end
      end
      buffer_launch_read_ready <= '0;
      buffer_launch_read_ready[P] <= ($urandom % 100) < read_ready_percent;
      if (buffer_launch_chunk_valid[P] && launch_buffer_chunk_ready[P]) begin
        void'(chunk_q.pop_front());
        void'(chunk_avail_q.pop_front());
        buffer_launch_chunk_valid[P] <= 1'b0;
      end
      if (!(buffer_launch_chunk_valid[P] && !launch_buffer_chunk_ready[P])) begin
        if (chunk_q.size() > 0 && chunk_avail_q[0] <= cycle &&
            ($urandom % 100) < chunk_valid_percent) begin
          buffer_launch_chunk_valid[P] <= 1'b1;
          buffer_launch_chunk[P] <= chunk_q[0];
        end else begin
          buffer_launch_chunk_valid[P] <= 1'b0;
        end
      end
    end
  end

  // ---------------------------------------------------------------- tap model
  localparam int STAGING_TRAIL = 960;
  int tap_faults = 0;
  case_c tap_case;
  bit tap_on = 0;
  int tap_index;
  longint tap_attach_cycle;

  function automatic longint beat_avail(case_c c, int index);
    return c.arrival + longint'(index) * c.ingress_num / c.ingress_den +
        (index >= c.hiccup_beat ? longint'(c.hiccup_cycles) : 0);
  endfunction

  function automatic beat_t tap_beat(case_c c, int index);
    beat_t b;
    int beats;
    beats = (c.data.size() + 7) / 8;
    b = '0;
    for (int k = 0; k < 8; k++) begin
      if (8 * index + k < c.data.size()) begin
        b.data[8*k+:8] = c.data[8*index+k];
        b.keep[k] = 1'b1;
      end
    end
    b.last = index == beats - 1;
    b.fcs_error = b.last && c.fcs_error;
    return b;
  endfunction

  always @(posedge clk) begin
    if (!rst_n) begin
      buffer_launch_tap_valid <= '0;
      buffer_launch_tap_tail_seen <= '0;
      buffer_launch_tap_tail_bad <= '0;
      buffer_launch_tap_fault <= '0;
    end else begin
      if (buffer_launch_tap_valid[P] && launch_buffer_tap_ready[P]) begin
        if (buffer_launch_tap_beat[P].last) tap_on = 0;
        tap_index++;
      end
      if (launch_buffer_tap_discard[P]) begin
        if (tap_on) tap_case.discard_seen = 1;
        else begin
          $error("discard with no frame on the tap");
          errors++;
        end
        tap_on = 0;
      end
      if (launch_buffer_tap_attach[P]) begin
        int key;
        if (tap_on) begin
          $error("attach while the tap still holds a frame");
          errors++;
        end
        key = int'(launch_buffer_tap_ingress[P]) * 64 + int'(launch_buffer_tap_seq[P]);
        if (!by_key.exists(key)) begin
          $error("attach to unknown frame %0d", key);
          errors++;
        end else begin
          tap_case = by_key[key];
          tap_on = 1;
          tap_index = 0;
          tap_attach_cycle = cycle;
        end
      end
      buffer_launch_tap_fault <= '0;
      if (tap_on && tap_case.fault_after >= 0 && cycle == tap_attach_cycle + tap_case.fault_after)
      begin
        buffer_launch_tap_fault[P] <= 1'b1;
        tap_on = 0;
      end

      // Fault when the frame trails its RX side by more than 30 staging chunks
      if (tap_on && tap_case.staging_fault) begin
        int arrived;
        arrived = 0;
        while (arrived < (tap_case.data.size() + 7) / 8 && beat_avail(tap_case, arrived) <= cycle)
          arrived++;
        if (8 * (arrived - tap_index) > STAGING_TRAIL) begin
          buffer_launch_tap_fault[P] <= 1'b1;
          tap_on = 0;
          tap_faults++;
        end
      end
      buffer_launch_tap_valid[P] <= 1'b0;
      buffer_launch_tap_tail_seen[P] <= 1'b0;
      buffer_launch_tap_tail_bad[P] <= 1'b0;
      if (tap_on) begin
        buffer_launch_tap_valid[P] <= beat_avail(tap_case, tap_index) <= cycle;
        buffer_launch_tap_beat[P] <= tap_beat(tap_case, tap_index);
        if (beat_avail(tap_case, (tap_case.data.size() - 1) / 8) <= cycle) begin
          buffer_launch_tap_tail_seen[P] <= 1'b1;
          buffer_launch_tap_tail_bad[P] <= tap_case.fcs_error;
        end
      end
    end
  end

  // ---------------------------------------------------------------- TX model and scoreboard
  int tx_ready_percent = 100;
  bit tx_hold = 0;
  bit tx_waiting = 0;
  byte unsigned rx_bytes[$];
  longint present_cycle[$];
  longint accept_cycle[$];
  longint accept_first;
  int tx_frames = 0, tx_stomps = 0, late_launches = 0, late_drops = 0, bad_tail_drops = 0;
  int exp_bad_tail_drops = 0;
  int stall_beat = -1;
  int stall_cycles = 0;
  int stall_left = 0;
  longint last_present = 0;
  bit previous_cut = 0;
  int back_to_back = 0, cut_after_cut = 0;
  int exp_stomps = 0, exp_late_launches = 0, exp_late_drops = 0;

  // A case that did not come out: expected, allowed, or a loss
  // A best-effort stored frame can only be missing through a drop at its guard limit, which
  // takes the oldest late drop event seen.
  longint late_drop_cycles[$];

  task automatic settle_missing(case_c c);
    longint drop_cycle;
    if (!c.dropped && !c.may_drop) begin
      $error("case %0d %s never came out", c.id, c.name);
      errors++;
    end else if (!c.dep.protect && !c.dep.cut_through) begin
      if (late_drop_cycles.size() == 0) begin
        $error("case %0d %s missing with no late drop", c.id, c.name);
        errors++;
      end else begin
        drop_cycle = late_drop_cycles.pop_front();
        if (c.may_drop) begin
          exp_late_drops++;
          if (c.start_wide < wide_of(lt_at[drop_cycle])) exp_late_launches++;
        end
        if (!(c.guard_wide < wide_of(lt_at[drop_cycle]))) begin
          $error("case %0d %s dropped before its guard limit", c.id, c.name);
          errors++;
        end
      end
    end else if (c.dep.protect && !c.dep.cut_through) begin
      $error("case %0d %s: protected stored frame missing", c.id, c.name);
      errors++;
    end
    done_q.push_back(c);
    $display("[%0d] case %0d %s: dropped%s", cycle, c.id, c.name, c.dropped ? " as expected" : "");
  endtask

  task automatic check_frame();
    case_c c;
    byte unsigned exp[$];
    int n;
    logic [31:0] fcs;
    logic [47:0] residence;
    logic [63:0] corr;
    lt_t la;
    int found;
    n = rx_bytes.size();

    // Find the case by the number in its source address, or else take the next one expected
    found = -1;
    if (n >= 12) begin
      foreach (expect_q[i]) begin
        if (found < 0 && expect_q[i].id == {rx_bytes[10], rx_bytes[11]}) found = i;
      end
    end
    if (found < 0) begin
      found = 0;
      while (found < expect_q.size() && expect_q[found].dropped) found++;
    end
    for (int i = 0; i < found && expect_q.size() > 0; i++) settle_missing(expect_q.pop_front());
    if (expect_q.size() == 0) begin
      $error("frame of %0d bytes with no case left", n);
      errors++;
      return;
    end
    c = expect_q.pop_front();
    checked++;
    exp = c.data;
    // length
    if (c.out_len >= 0 && n != c.out_len) begin
      $error("case %0d %s: %0d bytes out, expected %0d", c.id, c.name, n, c.out_len);
      errors++;
    end
    while (exp.size() > n) void'(exp.pop_back());
    while (exp.size() < n) exp.push_back(8'h00);
    // correction at the first-beat acceptance
    la = lt_at[accept_first];
    if (c.dep.status.ptp_event) begin
      residence = {la.ns[31:0], la.frac[31:16]} + 48'(EGRESS_LATENCY) +
          48'(c.dep.ingress == 1 ? INGRESS_LATENCY_1 : INGRESS_LATENCY_2) -
          {c.dep.sfd.ns, c.dep.sfd.frac};
      corr = c.dep.correction + 64'(residence);
      for (int i = 0; i < 8; i++) exp[c.corr_offset+i] = corr[63-8*i-:8];
    end
    // FCS over everything ahead of the last four bytes
    fcs = crc32(exp, n - 4);
    if (c.may_stomp && n >= 4 && {rx_bytes[n-1], rx_bytes[n-2], rx_bytes[n-3], rx_bytes[n-4]} == ~fcs)
    begin
      c.stomp = 1;
      exp_stomps++;
    end
    if (c.stomp) fcs = ~fcs;
    for (int i = 0; i < 4; i++) exp[n-4+i] = fcs[8*i+:8];
    for (int i = 0; i < n; i++) begin
      if (rx_bytes[i] !== exp[i]) begin
        $error("case %0d %s: byte %0d is %02x, expected %02x", c.id, c.name, i, rx_bytes[i],
               exp[i]);
        errors++;
        break;
      end
    end
    // late when the cycle before the MAC took the first beat was already past the start
    if (c.start_wide < wide_of(lt_at[accept_first-1])) exp_late_launches++;
    // A best-effort frame never starts after its guard limit
    if (!c.dep.protect && !c.guard_open && wide_of(lt_at[present_cycle[0]]) > c.guard_wide) begin
      $error("case %0d %s: first beat after its guard limit", c.id, c.name);
      errors++;
    end
    // timed start
    if (wide_of(lt_at[present_cycle[0]]) < c.start_wide) begin
      $error("case %0d %s: first beat before its start", c.id, c.name);
      errors++;
    end
    if (c.on_time && wide_of(lt_at[present_cycle[0]-1]) >= c.start_wide) begin
      $error("case %0d %s: first beat later than the first cycle at its start (%0d)", c.id,
             c.name, present_cycle[0]);
      errors++;
    end
    // pacing
    if (c.dep.cut_through) begin
      for (int b = 1; b < present_cycle.size(); b++) begin
        if (fine_of(lt_at[present_cycle[b]]) <
            fine_of(lt_at[present_cycle[0]]) + 128'(8 * b) * 128'(BYTE_TIME)) begin
          $error("case %0d %s: beat %0d ahead of its pacing", c.id, c.name, b);
          errors++;
        end
      end
    end
    // after a MAC stall the overdue beat behind the held one follows at once, and the rest keep
    // at least the line rate (a gap of two cycles at most), as the tap holds them all by then
    if (c.stall_cycles > 0) begin
      int held;
      held = c.stall_beat + 1;
      if (accept_cycle[held] - accept_cycle[held-1] < longint'(c.stall_cycles)) begin
        $error("case %0d %s: the MAC stall did not hold beat %0d", c.id, c.name, held);
        errors++;
      end
      for (int b = held + 1; b < present_cycle.size(); b++) begin
        if (present_cycle[b] - accept_cycle[b-1] > (b == held + 1 ? 1 : 2)) begin
          $error("case %0d %s: beat %0d presented %0d cycles after beat %0d was taken", c.id,
                 c.name, b, present_cycle[b] - accept_cycle[b-1], b - 1);
          errors++;
          break;
        end
      end
    end
    if (present_cycle[0] == last_present + 1) begin
      back_to_back++;
      if (c.dep.cut_through && previous_cut) cut_after_cut++;
    end
    last_present = present_cycle[present_cycle.size()-1];
    previous_cut = c.dep.cut_through;
    done_q.push_back(c);
    $display("[%0d] case %0d %s: %0d bytes, first beat in cycle %0d, %0d beats%s", cycle, c.id,
             c.name, n, present_cycle[0], present_cycle.size(), c.stomp ? ", stomped" : "");
    if (c.dep.status.ptp_event) $display("    correction %016x", corr);
  endtask

  always @(posedge clk) begin
    if (!rst_n) begin
      tx_tready <= '1;
    end else begin
      if (tx_tvalid[P]) begin
        if (!tx_waiting) present_cycle.push_back(cycle);
        if (tx_tready[P]) begin
          if (rx_bytes.size() == 0) accept_first = cycle;
          accept_cycle.push_back(cycle);
          for (int k = 0; k < 8; k++) if (tx_tkeep[P][k]) rx_bytes.push_back(tx_tdata[P][8*k+:8]);
          // stall the MAC once, after the armed beat of a frame
          if (accept_cycle.size() == stall_beat + 1 && !tx_tlast[P]) begin
            stall_left = stall_cycles;
            stall_beat = -1;
          end
          if (tx_tlast[P]) begin
            check_frame();
            rx_bytes.delete();
            present_cycle.delete();
            accept_cycle.delete();
          end
        end
      end
      tx_waiting = tx_tvalid[P] && !tx_tready[P];
      tx_tready <= '1;
      tx_tready[P] <= ($urandom % 100) < tx_ready_percent;
      if (stall_left > 0) begin
        tx_tready[P] <= 1'b0;
        stall_left--;
      end
      if (tx_hold) tx_tready[P] <= 1'b0;
      if (stats_event[P].tx_frame) tx_frames++;
      if (stats_event[P].stomp) tx_stomps++;
      if (stats_event[P].late_launch) late_launches++;
      if (stats_event[P].late_drop) begin
        late_drops++;
        late_drop_cycles.push_back(cycle);
      end
      foreach (stats_event[port]) if (stats_event[port].ct_bad_tail_drop) bad_tail_drops++;
    end
  end

  // ---------------------------------------------------------------- compare at a reduced width
  // The launch compares run here at 14 bits, so a wait of more than half or three quarters of
  // the time range takes a few thousand cycles instead of 134 ms.
  localparam int SMALL_W = 14;
  localparam int SMALL_NEAR_W = 6;
  localparam longint SMALL_RANGE = 64'd1 << SMALL_W;

  logic [SMALL_W-1:0] small_now_next;
  logic [SMALL_W-1:0] small_stay;
  logic [SMALL_W-1:0] small_move;
  logic [SMALL_W-1:0] small_target;
  logic               small_valid = 1'b0;
  logic               small_move_late = 1'b0;
  logic               small_retire = 1'b0;
  logic               small_start_reached;
  logic               small_start_past;
  logic               small_guard_reached;
  logic               small_guard_past;

  hfg_launch_compare #(
      .STRICT    (1'b0),
      .WIDTH     (SMALL_W),
      .NEAR_WIDTH(SMALL_NEAR_W)
  ) small_start (
      .clk                   (clk),
      .rst_n                 (rst_n),
      .time_compare_now_next (small_now_next),
      .port_compare_valid    (small_valid),
      .port_compare_stay     (small_stay),
      .port_compare_move     (small_move),
      .port_compare_move_late(small_move_late),
      .port_compare_retire   (small_retire),
      .port_compare_target   (small_target),
      .compare_port_reached  (small_start_reached),
      .compare_port_past     (small_start_past)
  );

  hfg_launch_compare #(
      .STRICT    (1'b1),
      .WIDTH     (SMALL_W),
      .NEAR_WIDTH(SMALL_NEAR_W)
  ) small_guard (
      .clk                   (clk),
      .rst_n                 (rst_n),
      .time_compare_now_next (small_now_next),
      .port_compare_valid    (small_valid),
      .port_compare_stay     (small_stay),
      .port_compare_move     (small_move),
      .port_compare_move_late(small_move_late),
      .port_compare_retire   (small_retire),
      .port_compare_target   (small_target),
      .compare_port_reached  (small_guard_reached),
      .compare_port_past     (small_guard_past)
  );

  // Unwrapped time and target of the reduced-width compares
  longint small_now_abs;
  longint small_target_abs;
  int small_errors = 0;

  string small_step_name = "";

  // Check both compares against the unwrapped times in every cycle of a named step
  always @(posedge clk) begin
    if (small_step_name != "" && (small_start_reached !== (small_now_abs >= small_target_abs) ||
                                  small_guard_reached !== (small_now_abs > small_target_abs)))
    begin
      if (small_errors < 100) begin
        $error("%s: time %0d after the target: start reached %b, guard passed %b",
               small_step_name, small_now_abs - small_target_abs, small_start_reached,
               small_guard_reached);
      end
      small_errors++;
      errors++;
    end
  end

  task automatic small_check(string step);
    small_step_name = step;
  endtask

  // Step the unwrapped time by one cycle and present it
  task automatic small_step(longint step_size);
    @(negedge clk);
    small_retire = 1'b0;
    small_now_abs += step_size;
    small_now_next = SMALL_W'(small_now_abs);
  endtask

  // Move the head to a new target through the retire path
  task automatic small_retire_to(longint target_abs, bit late);
    small_step_name = "";
    @(negedge clk);
    small_now_abs += 3;
    small_now_next = SMALL_W'(small_now_abs);
    small_move = SMALL_W'(target_abs);
    small_move_late = late;
    small_retire = 1'b1;
    @(negedge clk);
    small_retire = 1'b0;
    small_move_late = 1'b0;
    small_target_abs = target_abs;
    small_target = SMALL_W'(target_abs);
    small_stay = small_target;
    small_now_abs += 3;
    small_now_next = SMALL_W'(small_now_abs);
  endtask

  task automatic small_compare_test();
    small_step_name = "";
    $display("[%0d] launch compare at %0d bits: targets held past half and three quarters of the range",
             cycle, SMALL_W);

    // A head reached near its target stays reached for more than a whole range
    small_now_abs = 1000;
    small_target_abs = 1200;
    small_target = SMALL_W'(small_target_abs);
    small_stay = small_target;
    small_move = small_target;
    small_now_next = SMALL_W'(small_now_abs);
    small_step(3);
    small_valid = 1'b1;
    repeat (3) small_step(3);
    while (small_now_abs < small_target_abs + SMALL_RANGE + 2000) begin
      small_step(3);
      small_check("held head");
    end

    // A departure that waited three quarters of a range, flagged by the queue scan
    small_retire_to(small_now_abs - (SMALL_RANGE * 13) / 16, 1'b1);
    repeat (200) begin
      small_check("flagged next head");
      small_step(3);
    end

    // A departure that waited between half and three quarters of a range, not flagged
    small_retire_to(small_now_abs - (SMALL_RANGE * 10) / 16, 1'b0);
    repeat (200) begin
      small_check("unflagged next head");
      small_step(3);
    end

    // A departure ahead is reached exactly on time, and the old flag is gone
    small_retire_to(small_now_abs + 150, 1'b0);
    repeat (200) begin
      small_check("next head ahead");
      small_step(3);
    end

    // An empty queue clears the flag before the next head
    small_step_name = "";
    @(negedge clk);
    small_valid = 1'b0;
    small_now_abs += 3;
    small_now_next = SMALL_W'(small_now_abs);
    repeat (3) small_step(3);
    small_target_abs = small_now_abs + 90;
    small_target = SMALL_W'(small_target_abs);
    small_stay = small_target;
    small_step(3);
    small_valid = 1'b1;
    repeat (2) small_step(3);
    repeat (200) begin
      small_check("head after an empty queue");
      small_step(3);
    end
    small_step_name = "";
    small_valid = 1'b0;
    $display("[%0d] launch compare at %0d bits: %0d mismatches", cycle, SMALL_W, small_errors);
  endtask

  // ---------------------------------------------------------------- stimulus
  int jit_lead = 0;
  // MAC stalls in cycles: the lag passes 64 ns, 128 ns and several times 256 ns
  localparam int STALLS[4] = '{40, 80, 300, 1100};
  int random_frames = 60;
  int next_id = 0;
  int next_cell = 0;
  int next_seq[8];

  function automatic case_c make_frame(string name, int length, int ptp_tags);
    case_c c;
    logic [63:0] old;
    int offset;
    c = new;
    c.id = next_id++;
    c.name = name;
    c.fault_after = -1;
    c.hiccup_beat = 1 << 20;
    c.stall_beat = -1;
    c.start_wide = '0;
    c.ingress_num = 2560;
    c.ingress_den = 2353;
    c.corr_offset = 0;
    // header
    for (int i = 0; i < 6; i++) c.data.push_back(ptp_tags >= 0 ? 8'h01 : 8'h02);
    for (int i = 0; i < 4; i++) c.data.push_back(8'h10 + 8'(i));
    c.data.push_back(8'(c.id >> 8));
    c.data.push_back(8'(c.id));
    if (ptp_tags >= 0) begin
      for (int t = 0; t < ptp_tags; t++) begin
        c.data.push_back(8'h81);
        c.data.push_back(8'h00);
        c.data.push_back(8'h00);
        c.data.push_back(8'h64);
      end
      c.data.push_back(8'h88);
      c.data.push_back(8'hF7);
      offset = c.data.size();
      c.data.push_back(8'h00);  // Sync
      c.data.push_back(8'h02);
      c.data.push_back(8'h00);
      c.data.push_back(8'd44);
      for (int i = 4; i < 8; i++) c.data.push_back(8'h00);
      old = 64'h0000_0123_4567_8000 + 64'(c.id);
      c.corr_offset = c.data.size();
      for (int i = 0; i < 8; i++) c.data.push_back(old[63-8*i-:8]);
      while (c.data.size() < offset + 44) c.data.push_back(8'(c.data.size()));
    end else begin
      c.data.push_back(8'h08);
      c.data.push_back(8'h00);
    end
    while (c.data.size() < length - 4) c.data.push_back(8'($urandom));
    begin
      logic [31:0] f;
      f = crc32(c.data, c.data.size());
      for (int i = 0; i < 4; i++) c.data.push_back(f[8*i+:8]);
    end
    c.dep = '0;
    c.dep.length = frame_len_t'(c.data.size());
    c.dep.ingress = port_t'(1 + c.id % 2);
    c.dep.seq = seq_t'(next_seq[c.dep.ingress]++);
    c.dep.status.ptp_event = ptp_tags >= 0;
    c.dep.status.corr_beat = 3'(c.corr_offset / 8);
    c.dep.status.corr_lane = 3'(c.corr_offset % 8);
    c.dep.status.tag_count = 2'(ptp_tags < 0 ? 0 : ptp_tags);
    c.dep.correction = old;
    c.dep.protect = 1'b1;
    c.dep.start_bank = bank_t'($urandom);
    c.dep.head_cell = cell_t'(next_cell++);
    c.dep.guard_limit = '0;
    c.out_len = c.data.size();
    c.on_time = 1;
    return c;
  endfunction

  function automatic bt_t bt_ahead(real ns);
    return lt_to_bt(lt_q) + bt_t'(longint'(ns * 16777216.0));
  endfunction

  function automatic ts_t sfd_before(real ns);
    lt_t t;
    t = lt_t'(80'(lt_q) - 80'(longint'(ns * 4294967296.0)));
    return lt_to_ts(t);
  endfunction

  task automatic push(case_c c);
    if (c.dep.guard_limit == '0) c.dep.guard_limit = c.dep.start + {1'b0, {(BT_W - 1) {1'b1}}};
    // Departures made here lie within a half range of LT unless the case placed its own start
    if (c.start_wide == '0) begin
      bt_t ahead;
      ahead = c.dep.start - lt_to_bt(lt_q);
      c.start_wide = wide_of(lt_q) + {{(72 - BT_W) {ahead[BT_W-1]}}, ahead};
    end
    c.guard_open = (c.dep.guard_limit - c.dep.start) >= (bt_t'(1) << (BT_W - 2));
    c.guard_wide = c.start_wide + 72'(bt_t'(c.dep.guard_limit - c.dep.start));
    cases.push_back(c);
    expect_q.push_back(c);
    if (c.dep.cut_through) by_key[int'(c.dep.ingress)*64+int'(c.dep.seq)] = c;
    else by_cell[int'(c.dep.head_cell)] = c;
    dep_q.push_back(c.dep);
  endtask

  task automatic push_stored(case_c c, real start_ns);
    c.dep.cut_through = 1'b0;
    c.dep.start = bt_ahead(start_ns);
    c.dep.sfd = sfd_before(start_ns < 0 ? 500.0 - start_ns : 700.0);
    push(c);
  endtask

  // Cut-through departure as the calendar would push it in this cycle: start three periods on
  task automatic push_cut(case_c c, int max_len);
    lt_t start_lt;
    c.dep.cut_through = 1'b1;
    start_lt = lt_t'(80'(lt_q) + 3 * INCR);
    c.dep.start = lt_to_bt(start_lt);
    c.dep.length = frame_len_t'(max_len);
    c.dep.sfd = sfd_before(54.0);
    if (c.arrival == 0) c.arrival = cycle - 20;
    push(c);
  endtask

  function automatic int pending();
    int count;
    count = 0;
    foreach (expect_q[i]) if (!expect_q[i].dropped) count++;
    return count;
  endfunction

  task automatic wait_idle();
    int guard;
    guard = 0;
    do begin
      @(negedge clk);
      guard++;
    end while ((pending() > 0 || tx_tvalid[P] || dep_q.size() > 0) && guard < 20000);
    repeat (200) @(negedge clk);
    // drops at the end of the list are settled here
    while (expect_q.size() > 0) settle_missing(expect_q.pop_front());
    // tap discards, which may follow the last beat by a cycle
    foreach (done_q[i]) begin
      if (done_q[i].discard_expected && !done_q[i].discard_seen) begin
        $error("case %0d %s: no tap discard", done_q[i].id, done_q[i].name);
        errors++;
      end
    end
    done_q.delete();
  endtask

  // One TX MAC holds tready low for 100 us in mid-traffic at 80 % load. Departures keep coming
  // as a calendar would make them, at most 128 waiting ahead of the launcher, so the ones
  // held through the stall are late. Protected windows of 3 us every 25 us shape the
  // best-effort bookings and their guard limits.
  localparam longint STALL_CYCLES = 42_500;
  localparam longint WINDOW_PERIOD_NS = 25_000;
  localparam longint WINDOW_OPEN_NS = 20_000;
  localparam longint WINDOW_CLOSE_NS = 23_000;
  localparam longint GUARD_NS = 100;
  localparam int CALENDAR_DEPTH = 128;

  // The frame now on TX, found by the number in its source address
  function automatic bit long_cut_sending();
    foreach (expect_q[i]) begin
      if (expect_q[i].id == {rx_bytes[10], rx_bytes[11]}) begin
        return expect_q[i].dep.cut_through && expect_q[i].data.size() >= 1500;
      end
    end
    return 0;
  endfunction

  // Cut-through frames of one ingress still waiting, each holding one of its two tap readers
  function automatic int cut_waiting(port_t ingress);
    int count;
    count = 0;
    foreach (expect_q[i]) begin
      if (expect_q[i].dep.cut_through && expect_q[i].dep.ingress == ingress) count++;
    end
    return count;
  endfunction

  task automatic tx_stall_test();
    localparam logic [71:0] NS = 72'd1 << 24;
    logic [71:0] window_base;
    logic [71:0] next_start;
    logic [71:0] byte_wide;
    logic [71:0] period_wide;
    logic [71:0] duration;
    logic [71:0] window_open;
    logic [71:0] window_close;
    longint stall_from;
    longint stall_until;
    longint end_cycle;
    int kind;
    int length;
    int made = 0;
    int skipped = 0;
    int faults_before;
    int late_before;
    int drops_before;
    int stomps_before;
    case_c c;
    bit have_frame;

    $display("[%0d] TX held for 100 us in mid-traffic at 80 %% load", cycle);
    faults_before = tap_faults;
    late_before = late_launches;
    drops_before = late_drops;
    stomps_before = tx_stomps;
    byte_wide = 72'((BYTE_TIME >> 16) + 1);
    period_wide = 72'(INCR >> 8) + 72'(INCR[7:0] != 0);
    window_base = wide_of(lt_q);
    next_start = wide_of(lt_q) + 1000 * NS;
    stall_from = cycle + 6000;
    stall_until = -1;
    end_cycle = cycle + 6000 + STALL_CYCLES + 15000;
    have_frame = 0;
    while (cycle < end_cycle) begin
      @(negedge clk);

      // Hold TX in the middle of the first long cut-through frame after the start of the stall
      if (stall_until < 0 && cycle >= stall_from && tx_tvalid[P] && rx_bytes.size() >= 200 &&
          long_cut_sending()) begin
        tx_hold = 1;
        stall_until = cycle + STALL_CYCLES;
        $display("[%0d] TX held", cycle);
      end
      if (tx_hold && cycle >= stall_until) begin
        tx_hold = 0;
        $display("[%0d] TX released", cycle);
      end

      // Plan the next frame
      if (!have_frame) begin
        kind = $urandom % 10;
        length = (kind >= 8) ? 1518 : 64 + $urandom % 700;
        c = make_frame($sformatf("stall traffic %0d", made), length,
                       (kind < 3 && $urandom % 2 == 0) ? int'($urandom % 3) : -1);
        c.on_time = 0;
        c.dep.protect = kind >= 3 && kind < 6 ? 1'b0 : 1'b1;
        duration = 72'(c.data.size() + 20) * byte_wide;

        // Keep a best-effort frame out of every window and its guard band
        if (!c.dep.protect) begin
          longint window_index;
          window_index = longint'((next_start - window_base) / (WINDOW_PERIOD_NS * NS));
          window_open = window_base + 72'(window_index * WINDOW_PERIOD_NS + WINDOW_OPEN_NS) * NS;
          window_close = window_base + 72'(window_index * WINDOW_PERIOD_NS + WINDOW_CLOSE_NS) * NS;
          if (next_start >= window_close) begin
            window_open += 72'(WINDOW_PERIOD_NS) * NS;
            window_close += 72'(WINDOW_PERIOD_NS) * NS;
          end
          if (next_start + duration + period_wide + 72'(GUARD_NS) * NS > window_open) begin
            next_start = window_close;
            window_open += 72'(WINDOW_PERIOD_NS) * NS;
          end
          c.dep.guard_limit = bt_t'(window_open - 72'(GUARD_NS) * NS - duration);
        end
        have_frame = 1;
        made++;
      end

      // Book it once its time comes near, unless the calendar's departure queue is full. Without
      // a free tap reader of its ingress a cut-through frame goes store-and-forward.
      if (have_frame && kind >= 6 && kind < 9 && cut_waiting(c.dep.ingress) >= 2) kind = 2;
      if (have_frame && kind >= 6 && kind < 9 &&
          wide_of(lt_t'(80'(lt_q) + 3 * INCR)) >= next_start) begin
        if (dep_q.size() >= CALENDAR_DEPTH) begin
          skipped++;
        end else begin
          c.may_drop = 1;
          c.may_stomp = 1;
          c.out_len = -1;
          c.staging_fault = 1;
          c.arrival = cycle - 20;
          push_cut(c, 1518);
          next_start = c.start_wide;
        end
        next_start += (duration * 5) / 4;
        have_frame = 0;
      end else if (have_frame && !(kind >= 6 && kind < 9) &&
                   wide_of(lt_q) + 600 * NS >= next_start) begin
        if (dep_q.size() >= CALENDAR_DEPTH) begin
          skipped++;
        end else begin
          c.may_drop = !c.dep.protect;
          c.dep.cut_through = 1'b0;
          c.dep.start = bt_t'(next_start);
          c.start_wide = next_start;
          c.dep.sfd = sfd_before(700.0);
          push(c);
        end
        next_start += (duration * 5) / 4;
        have_frame = 0;
      end
    end
    wait_idle();
    if (chunk_q.size() != 0) begin
      $error("%0d stored chunks never taken after the stall", chunk_q.size());
      errors++;
    end
    $display("[%0d] stall traffic: %0d frames made, %0d refused by the full calendar, %0d tap faults",
             cycle, made, skipped, tap_faults - faults_before);
    $display("[%0d] stall traffic: %0d late launches, %0d late drops, %0d stomps", cycle,
             late_launches - late_before, late_drops - drops_before, tx_stomps - stomps_before);
  endtask

  initial begin
    case_c c;
    config_value = '0;
    config_value.port[P].egress_latency = EGRESS_LATENCY;
    config_value.port[1].ingress_latency = INGRESS_LATENCY_1;
    config_value.port[2].ingress_latency = INGRESS_LATENCY_2;
    for (int p = 0; p < NUM_PORTS; p++) byte_time[p] = byte_time_t'(BYTE_TIME);
    void'($value$plusargs("lead=%d", jit_lead));
    void'($value$plusargs("frames=%d", random_frames));
    repeat (5) @(negedge clk);
    rst_n = 1'b1;
    repeat (5) @(negedge clk);

    small_compare_test();

    $display("[%0d] stored frames, timed start and FCS", cycle);
    push_stored(make_frame("stored 100 bytes", 100, -1), 300.0);
    wait_idle();
    push_stored(make_frame("stored Sync untagged", 64, 0), 200.0);
    wait_idle();
    push_stored(make_frame("stored Sync one tag", 66, 1), 200.0);
    wait_idle();
    push_stored(make_frame("stored Sync two tags", 70, 2), 200.0);
    wait_idle();

    $display("[%0d] stored frames back to back, every tail position", cycle);
    for (int length = 64; length <= 76; length++) begin
      push_stored(make_frame($sformatf("stored %0d bytes", length), length, -1),
                  300.0 + (length - 64) * 30.0);
    end
    wait_idle();

    $display("[%0d] cut-through frames", cycle);
    push_cut(make_frame("cut-through Sync one tag", 66, 1), 66);
    wait_idle();
    push_cut(make_frame("cut-through 300 bytes", 300, -1), 1518);
    wait_idle();
    c = make_frame("cut-through 1518 bytes", 1518, -1);
    push_cut(c, 1518);
    wait_idle();

    $display("[%0d] stomps and drops", cycle);
    c = make_frame("cut-through bad tail after launch", 200, -1);
    c.fcs_error = 1;
    c.stomp = 1;
    exp_stomps++;
    push_cut(c, 1518);
    wait_idle();
    c = make_frame("cut-through bad tail before launch", 72, -1);
    c.fcs_error = 1;
    c.dropped = 1;
    c.discard_expected = 1;
    c.bad_tail_drop = 1;
    exp_bad_tail_drops++;
    c.arrival = cycle - 80;
    c.dep.cut_through = 1'b1;
    c.dep.length = 1518;
    c.dep.start = bt_ahead(60.0);
    c.dep.sfd = sfd_before(200.0);
    push(c);
    wait_idle();
    c = make_frame("cut-through overlength", 200, -1);
    c.stomp = 1;
    c.out_len = 128;
    c.discard_expected = 1;
    exp_stomps++;
    push_cut(c, 128);
    wait_idle();
    c = make_frame("cut-through overlength by 3", 131, -1);
    c.stomp = 1;
    c.out_len = 128;
    exp_stomps++;
    push_cut(c, 128);
    wait_idle();
    c = make_frame("cut-through overlength in its last beat", 127, -1);
    c.stomp = 1;
    c.out_len = 125;
    exp_stomps++;
    push_cut(c, 125);
    wait_idle();
    c = make_frame("cut-through tap fault before launch", 300, -1);
    c.dropped = 1;
    c.arrival = cycle - 20;
    c.fault_after = 4;
    c.dep.cut_through = 1'b1;
    c.dep.length = 1518;
    c.dep.start = bt_ahead(60.0);
    c.dep.sfd = sfd_before(100.0);
    push(c);
    wait_idle();
    c = make_frame("cut-through tap fault", 600, -1);
    c.stomp = 1;
    c.out_len = -1;
    c.fault_after = 30;
    exp_stomps++;
    push_cut(c, 1518);
    wait_idle();
    c = make_frame("cut-through tap dry", 600, -1);
    c.stomp = 1;
    c.out_len = -1;
    c.ingress_num = 2;
    c.ingress_den = 1;
    c.arrival = cycle - 10;
    c.discard_expected = 1;
    exp_stomps++;
    push_cut(c, 1518);
    wait_idle();

    $display("[%0d] correction carries and a tap just in time", cycle);
    c = make_frame("stored Sync, carry into the upper half", 66, 1);
    c.dep.correction = 64'h0000_0007_FFFF_FFF0;
    for (int i = 0; i < 8; i++) c.data[c.corr_offset+i] = c.dep.correction[63-8*i-:8];
    push_stored(c, 200.0);
    wait_idle();
    c = make_frame("cut-through Sync, negative correction", 64, 0);
    c.dep.correction = -64'sd1000000;
    for (int i = 0; i < 8; i++) c.data[c.corr_offset+i] = c.dep.correction[63-8*i-:8];
    push_cut(c, 1518);
    wait_idle();
    for (int length = 400; length <= 403; length++) begin
      c = make_frame($sformatf("cut-through %0d bytes, tap just in time", length), length, -1);
      c.arrival = cycle + longint'(jit_lead) - longint'(length % 2);
      push_cut(c, 1518);
      wait_idle();
    end
    // one beat held back by a cycle, just ahead of the FCS and in mid-frame
    c = make_frame("cut-through 403 bytes, tail beat held back", 403, -1);
    c.arrival = cycle + longint'(jit_lead);
    c.hiccup_beat = 50;
    c.hiccup_cycles = 2;
    push_cut(c, 1518);
    wait_idle();
    c = make_frame("cut-through 400 bytes, mid-frame beat held back", 400, -1);
    c.arrival = cycle + longint'(jit_lead);
    c.hiccup_beat = 20;
    c.hiccup_cycles = 1;
    push_cut(c, 1518);
    wait_idle();

    $display("[%0d] late departures", cycle);
    c = make_frame("late best effort past its guard", 100, -1);
    c.dep.protect = 1'b0;
    c.dropped = 1;
    c.dep.guard_limit = bt_ahead(-100.0);
    exp_late_drops++;
    exp_late_launches++;
    push_stored(c, -400.0);
    wait_idle();
    c = make_frame("late protected", 100, -1);
    c.on_time = 0;
    push_stored(c, -400.0);
    wait_idle();
    c = make_frame("late best effort in its guard", 100, -1);
    c.dep.protect = 1'b0;
    c.on_time = 0;
    c.dep.guard_limit = bt_ahead(300.0);
    push_stored(c, -400.0);
    wait_idle();

    // The MAC holds the first frame while LT jumps by 250 ms in steps of 10 ms, which the
    // launcher sees as a stall of that length. Every held departure must then count as past.
    $display("[%0d] MAC held while LT moves on by 250 ms", cycle);
    tx_hold = 1;
    push_stored(make_frame("long stall, frame held on TX", 100, -1), 300.0);
    c = make_frame("long stall, protected Sync behind", 100, 0);
    c.on_time = 0;
    push_stored(c, 600.0);
    c = make_frame("long stall, best effort past its guard", 100, -1);
    c.dep.protect = 1'b0;
    c.dropped = 1;
    c.dep.guard_limit = bt_ahead(900.0);
    exp_late_drops++;
    exp_late_launches++;
    push_stored(c, 700.0);
    c = make_frame("long stall, best effort with no window", 100, -1);
    c.dep.protect = 1'b0;
    c.on_time = 0;
    push_stored(c, 1000.0);
    while (!tx_tvalid[P]) @(negedge clk);
    lt_jump = 80'({48'd10_000_000, 32'd0});
    repeat (25) @(negedge clk);
    lt_jump = '0;
    repeat (40) @(negedge clk);
    tx_hold = 0;
    wait_idle();

    // A departure that waited in the calendar's queue is taken as past at once
    $display("[%0d] departure 150 ms old when the launcher takes it", cycle);
    c = make_frame("departure 150 ms old", 100, -1);
    c.on_time = 0;
    c.start_wide = wide_of(lt_q) - 72'(longint'(150_000_000) << 24);
    push_stored(c, -150_000_000.0);
    wait_idle();

    $display("[%0d] MAC backpressure", cycle);
    tx_ready_percent = 60;
    for (int i = 0; i < 6; i++) begin
      c = make_frame($sformatf("backpressure %0d", i), 64 + 37 * i, (i % 3) - 1);
      c.on_time = 0;
      push_stored(c, 200.0 + 400.0 * i);
    end
    wait_idle();
    tx_ready_percent = 100;

    $display("[%0d] mixed queue", cycle);
    push_stored(make_frame("mixed stored", 128, 1), 150.0);
    c = make_frame("mixed cut-through behind", 80, -1);
    c.on_time = 0;
    c.arrival = cycle - 30;
    c.dep.cut_through = 1'b1;
    c.dep.length = 1518;
    c.dep.start = bt_ahead(400.0);
    c.dep.sfd = sfd_before(100.0);
    push(c);
    push_stored(make_frame("mixed stored after", 90, 0), 700.0);
    wait_idle();

    // The first frame holds the tap, so the later two queue up unattached and must attach
    // from the queue in order once the tap frees.
    $display("[%0d] cut-through frames queued behind an attached one", cycle);
    push_cut(make_frame("queued cut-through 1 of 3", 200, -1), 1518);
    for (int i = 2; i <= 3; i++) begin
      c = make_frame($sformatf("queued cut-through %0d of 3", i), 120 + 40 * i, -1);
      c.arrival = cycle - 40;
      c.dep.cut_through = 1'b1;
      c.dep.length = 1518;
      c.dep.start = bt_ahead(150.0 * (i - 1));
      c.dep.sfd = sfd_before(100.0);
      push(c);
    end
    wait_idle();

    // A due time that lags LT by 64 ns or more moves up by 64 ns in the pacer, so its compare
    // modulo 256 ns never takes an overdue beat for a future one.
    $display("[%0d] MAC stalls inside cut-through frames", cycle);
    foreach (STALLS[i]) begin
      c = make_frame($sformatf("cut-through 1518 bytes, MAC stall of %0d cycles", STALLS[i]), 1518,
                     (i % 2 == 0) ? 1 : -1);
      c.stall_beat = 20;
      c.stall_cycles = STALLS[i];
      stall_beat = c.stall_beat;
      stall_cycles = c.stall_cycles;
      push_cut(c, 1518);
      wait_idle();
    end

    tx_stall_test();

    $display("[%0d] random bookings back to back", cycle);
    begin
      bt_t next_free;
      bt_t byte_bt;
      int length;
      int tags;
      byte_bt = bt_t'((BYTE_TIME >> 16) + 1);
      next_free = lt_to_bt(lt_q);
      for (int i = 0; i < random_frames; i++) begin
        length = 64 + $urandom % 400;
        tags = ($urandom % 3 == 0) ? int'($urandom % 3) : -1;
        c = make_frame($sformatf("random %0d", i), length, tags);
        if ($urandom % 5 < 2) begin
          // cut-through, granted once the calendar's next-free time is within reach
          while (bt_before(lt_to_bt(lt_t'(80'(lt_q) + 3 * INCR)), next_free)) @(negedge clk);
          push_cut(c, 1518);
          next_free = c.dep.start + bt_t'(c.data.size() + 20) * byte_bt;
        end else begin
          c.dep.cut_through = 1'b0;
          c.dep.start = bt_max(bt_ahead(200.0), next_free);
          if (tags >= 0) c.dep.start = c.dep.start + bt_t'(INCR[47:8]);
          c.dep.sfd = sfd_before(700.0);
          push(c);
          next_free = c.dep.start + bt_t'(c.data.size() + 20) * byte_bt;
        end
        if ($urandom % 4 == 0) repeat ($urandom % 60) @(negedge clk);
      end
    end
    wait_idle();

    repeat (20) @(negedge clk);
    if (tx_stomps != exp_stomps) begin
      $error("%0d stomp events, expected %0d", tx_stomps, exp_stomps);
      errors++;
    end
    if (late_launches != exp_late_launches) begin
      $error("%0d late launch events, expected %0d", late_launches, exp_late_launches);
      errors++;
    end
    if (late_drops != exp_late_drops) begin
      $error("%0d late drop events, expected %0d", late_drops, exp_late_drops);
      errors++;
    end
    if (bad_tail_drops != exp_bad_tail_drops) begin
      $error("%0d bad-tail drop events, expected %0d", bad_tail_drops, exp_bad_tail_drops);
      errors++;
    end
    if (tx_frames != checked) begin
      $error("%0d frame events, %0d frames checked", tx_frames, checked);
      errors++;
    end
    $display("%0d frames started right after the frame before, %0d of them cut-through after cut-through",
             back_to_back, cut_after_cut);
    $display("%0d frames checked, %0d errors", checked, errors);
    if (errors == 0) $display("%0d passed, 0 failed", checked);
    else $display("%0d passed, %0d failed", checked - errors, errors);
    if (errors != 0) $fatal(1, "launcher unit test failed");
    $display("TEST PASSED");
    $finish;
  end

  initial begin
    #400000;
    $fatal(1, "time-out");
  end

endmodule
