// Cell buffer unit testbench
module hfg_cell_buffer_tb;
  import hfg_pkg::*;
  import hfg_build_pkg::*;

  // Line and clock
  localparam longint PERIOD_PS = 2353;
  localparam longint BYTE_PS = 320;
  localparam int OVERHEAD_BYTES = 20;
  localparam longint BT_PER_CYCLE = 39476493;
  localparam int DECISION_DELAY = 17;
  localparam int STAGING_BYTES = STAGING_CHUNKS * CHUNK_BYTES;

  typedef enum int {
    PLAN_READ,
    PLAN_DROP_MODE,
    PLAN_DROP_BOOKER,
    PLAN_CUT_THROUGH
  } plan_e;

  typedef enum int {
    TAP_FOLLOW,
    TAP_PACED,
    TAP_DISCARD,
    TAP_STALL
  } tap_plan_e;

  // One frame and what is expected of it
  class tb_frame;
    int ingress;
    int seq;
    int length;
    byte unsigned data[$];
    bit fcs_error;
    bit runt;
    plan_e plan;
    tap_plan_e tap_plan;
    int discard_after;
    int attach_delay;
    int egress;
    int decision_delay;
    longint gap_ps;
    bit may_overflow;
    bit must_overflow;
    bit may_no_cell;
    bit cut_through;
    bit stored;
    bit recorded;
    bit tap_finished;
    bit overflowed;
    bit no_cell;
    bit done;
    longint start_cycle;
    longint tail_cycle;
    longint decision_cycle;
    longint record_cycle;
    longint request_cycle;
    longint done_cycle;
    bt_t tail_time;
    cell_t head_cell;
    bank_t start_bank;

    function new(int ingress, int length, plan_e plan, int egress);
      this.ingress = ingress;
      this.length = length;
      this.plan = plan;
      this.egress = egress;
      this.tap_plan = TAP_FOLLOW;
      this.decision_delay = DECISION_DELAY;
      for (int index = 0; index < length; index++) data.push_back(8'($urandom));
    endfunction

    function int beats();
      return (length + BEAT_BYTES - 1) / BEAT_BYTES;
    endfunction

    function int chunks();
      return (length + CHUNK_BYTES - 1) / CHUNK_BYTES;
    endfunction

    function int cells();
      return (length + CELL_BYTES - 1) / CELL_BYTES;
    endfunction
  endclass

  // Clock, reset and time
  logic clk;
  // Start in reset with no edge, as a reset held from power-up reaches the flops only at a clock
  logic rst_n = 1'b0;
  longint cycle;
  bt_t time_now;

  initial begin
    clk = 1'b0;
    forever #1ns clk = ~clk;
  end

  // DUT
  logic [NUM_PORTS-1:0] rx_buffer_valid;
  beat_t [NUM_PORTS-1:0] rx_buffer_beat;
  logic [NUM_PORTS-1:0] class_buffer_runt;
  logic [NUM_PORTS-1:0] mode_buffer_decision_valid;
  header_decision_t [NUM_PORTS-1:0] mode_buffer_decision;
  logic [NUM_PORTS-1:0] buffer_mode_tap_free;
  logic [NUM_PORTS-1:0] buffer_mode_tail_valid;
  tail_record_t [NUM_PORTS-1:0] buffer_mode_tail;
  logic [NUM_PORTS-1:0] mode_buffer_tail_ready;
  cell_count_t buffer_free_cells;
  logic mode_buffer_release_valid;
  release_req_t mode_buffer_release;
  logic buffer_mode_release_ready;
  logic booker_buffer_release_valid;
  release_req_t booker_buffer_release;
  logic buffer_booker_release_ready;
  logic [NUM_PORTS-1:0] launch_buffer_read_valid;
  read_req_t [NUM_PORTS-1:0] launch_buffer_read;
  logic [NUM_PORTS-1:0] buffer_launch_read_ready;
  logic [NUM_PORTS-1:0] buffer_launch_chunk_valid;
  read_chunk_t [NUM_PORTS-1:0] buffer_launch_chunk;
  logic [NUM_PORTS-1:0] launch_buffer_chunk_ready;
  logic [NUM_PORTS-1:0] launch_buffer_tap_attach;
  port_t [NUM_PORTS-1:0] launch_buffer_tap_ingress;
  seq_t [NUM_PORTS-1:0] launch_buffer_tap_seq;
  logic [NUM_PORTS-1:0] buffer_launch_tap_valid;
  beat_t [NUM_PORTS-1:0] buffer_launch_tap_beat;
  logic [NUM_PORTS-1:0] launch_buffer_tap_ready;
  logic [NUM_PORTS-1:0] buffer_launch_tap_tail_seen;
  logic [NUM_PORTS-1:0] buffer_launch_tap_tail_bad;
  logic [NUM_PORTS-1:0] launch_buffer_tap_discard;
  logic [NUM_PORTS-1:0] buffer_launch_tap_fault;
  buffer_event_t [NUM_PORTS-1:0] buffer_stats_event;

  hfg_cell_buffer dut (
      .clk                        (clk),
      .rst_n                      (rst_n),
      .rx_buffer_valid            (rx_buffer_valid),
      .rx_buffer_beat             (rx_buffer_beat),
      .time_buffer_now            (time_now),
      .class_buffer_runt          (class_buffer_runt),
      .mode_buffer_decision_valid (mode_buffer_decision_valid),
      .mode_buffer_decision       (mode_buffer_decision),
      .buffer_mode_tap_free       (buffer_mode_tap_free),
      .buffer_mode_tail_valid     (buffer_mode_tail_valid),
      .buffer_mode_tail           (buffer_mode_tail),
      .mode_buffer_tail_ready     (mode_buffer_tail_ready),
      .buffer_free_cells          (buffer_free_cells),
      .mode_buffer_release_valid  (mode_buffer_release_valid),
      .mode_buffer_release        (mode_buffer_release),
      .buffer_mode_release_ready  (buffer_mode_release_ready),
      .booker_buffer_release_valid(booker_buffer_release_valid),
      .booker_buffer_release      (booker_buffer_release),
      .buffer_booker_release_ready(buffer_booker_release_ready),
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
      .buffer_stats_event         (buffer_stats_event)
  );

  // Scoreboard state
  int errors;
  string scenario;
  tb_frame rx_pending[NUM_PORTS][$];
  tb_frame rx_current[NUM_PORTS];
  int rx_beat[NUM_PORTS];
  longint rx_frame_ps[NUM_PORTS];
  longint rx_ready_ps[NUM_PORTS];
  int rx_seq[NUM_PORTS];
  bit runt_next[NUM_PORTS];
  bit rx_burst;
  tb_frame undecided[NUM_PORTS][$];
  tb_frame unrecorded[NUM_PORTS][$];
  tb_frame read_queue[NUM_PORTS][$];
  tb_frame reading[NUM_PORTS][$];
  int read_chunk[NUM_PORTS];
  tb_frame mode_releases[$];
  tb_frame booker_releases[$];
  release_req_t loose_releases[$];
  bit mode_loose_q;
  tb_frame tap_queue[NUM_PORTS][$];
  tb_frame tap_frame[NUM_PORTS];
  int tap_beat[NUM_PORTS];
  longint tap_attach_cycle[NUM_PORTS];
  bit tap_attached[NUM_PORTS];
  bit tap_gone[NUM_PORTS];
  int tap_gone_age[NUM_PORTS];
  tb_frame late_decision[NUM_PORTS];
  bit reset_releasing;
  bit tap_busy[NUM_PORTS];
  bit hold_reads;
  bit bank_mapping;
  real bank_tokens[NUM_PORTS];
  longint bank_token_cycle[NUM_PORTS];
  int ready_percent;
  int tail_ready_percent;
  int frames_total;
  int frames_done;
  int records;
  int reads_done;
  int taps_done;
  int releases_done;
  int overflow_records;
  int no_cell_records;
  int overflow_events;
  int no_cell_events;
  int tap_fault_events;
  int tap_fault_pulses;
  int expected_tap_faults;
  int min_free;
  longint read_bytes[NUM_PORTS];
  longint first_request_cycle[NUM_PORTS];
  longint last_chunk_cycle[NUM_PORTS];
  longint record_latency_max;

  function automatic void fail(string message);
    errors++;
    $display("[%0d] ERROR %s", cycle, message);
    if (errors > 20) $fatal(1, "stopped after %0d errors", errors);
  endfunction

  function automatic bit chance(int percent);
    return ($urandom % 100) < percent;
  endfunction

  // Queue a frame on its ingress port
  function automatic tb_frame add_frame(int ingress, int length, plan_e plan, int egress);
    tb_frame frame;
    frame = new(ingress, length, plan, egress);
    rx_pending[ingress].push_back(frame);
    frames_total++;
    return frame;
  endfunction

  // Reset the environment and scoreboard
  task automatic clear_environment();
    for (int port = 0; port < NUM_PORTS; port++) begin
      rx_pending[port].delete();
      rx_current[port] = null;
      rx_beat[port] = 0;
      runt_next[port] = 0;
      rx_frame_ps[port] = (cycle + 2) * PERIOD_PS;
      rx_ready_ps[port] = rx_frame_ps[port];
      undecided[port].delete();
      unrecorded[port].delete();
      read_queue[port].delete();
      reading[port].delete();
      read_chunk[port] = 0;
      tap_queue[port].delete();
      tap_frame[port] = null;
      tap_attached[port] = 0;
      tap_gone[port] = 0;
      tap_gone_age[port] = 0;
      tap_busy[port] = 0;
      late_decision[port] = null;
      read_bytes[port] = 0;
      first_request_cycle[port] = -1;
      last_chunk_cycle[port] = 0;
    end
    mode_releases.delete();
    booker_releases.delete();
    loose_releases.delete();
    frames_total = 0;
    frames_done = 0;
    records = 0;
    reads_done = 0;
    taps_done = 0;
    releases_done = 0;
  endtask

  // Drive RX beats paced at the MAC rate
  task automatic drive_rx(longint now_ps);
    for (int port = 0; port < NUM_PORTS; port++) begin
      tb_frame frame;
      rx_buffer_valid[port] <= 1'b0;
      // Flag a runt in the cycle after its last beat, as the classifier does
      class_buffer_runt[port] <= runt_next[port];
      runt_next[port] = 0;
      if (rx_current[port] == null && rx_pending[port].size() > 0 &&
          now_ps >= rx_frame_ps[port] + rx_pending[port][0].gap_ps) begin
        rx_current[port] = rx_pending[port].pop_front();
        if (rx_frame_ps[port] + rx_current[port].gap_ps < now_ps - PERIOD_PS) begin
          rx_frame_ps[port] = now_ps - rx_current[port].gap_ps;
        end
        rx_frame_ps[port] += rx_current[port].gap_ps;
        rx_beat[port] = 0;
      end
      frame = rx_current[port];
      if (frame != null && (rx_burst || now_ps >= rx_frame_ps[port] +
                            longint'(rx_beat[port]) * BEAT_BYTES * BYTE_PS)) begin
        beat_t beat;
        int first;
        int count;
        first = rx_beat[port] * BEAT_BYTES;
        count = frame.length - first;
        if (count > BEAT_BYTES) count = BEAT_BYTES;
        beat = '0;
        for (int lane = 0; lane < count; lane++) begin
          beat.data[lane*8+:8] = frame.data[first+lane];
          beat.keep[lane] = 1'b1;
        end
        beat.last = first + count >= frame.length;
        beat.fcs_error = beat.last && frame.fcs_error;
        rx_buffer_valid[port] <= 1'b1;
        rx_buffer_beat[port]  <= beat;
        if (rx_beat[port] == 0 && !frame.runt) begin
          frame.seq = rx_seq[port];
          rx_seq[port] = (rx_seq[port] + 1) % (1 << SEQ_W);
          frame.start_cycle = cycle + 1;
          undecided[port].push_back(frame);
          unrecorded[port].push_back(frame);
        end
        rx_beat[port]++;
        if (beat.last && frame.runt) begin
          runt_next[port] = 1;
          frame.done = 1;
          frames_done++;
        end
        if (beat.last) begin
          frame.tail_cycle = cycle + 1;
          frame.tail_time  = time_now + bt_t'(BT_PER_CYCLE);
          rx_frame_ps[port] += longint'(frame.length + OVERHEAD_BYTES) * BYTE_PS;
          if (rx_burst) rx_frame_ps[port] = now_ps;
          rx_current[port] = null;
        end
      end
    end
  endtask

  // Header decisions in frame order, cut-through only on a free tap and an idle egress tap
  task automatic drive_decisions();
    for (int port = 0; port < NUM_PORTS; port++) begin
      mode_buffer_decision_valid[port] <= 1'b0;
      if (late_decision[port] != null) begin
        mode_buffer_decision_valid[port] <= 1'b1;
        mode_buffer_decision[port].seq <= seq_t'(late_decision[port].seq);
        mode_buffer_decision[port].cut_through <= 1'b1;
        late_decision[port] = null;
      end else if (undecided[port].size() > 0 &&
          cycle + 1 >= undecided[port][0].start_cycle + undecided[port][0].decision_delay) begin
        tb_frame frame;
        frame = undecided[port].pop_front();
        frame.cut_through = frame.plan == PLAN_CUT_THROUGH && buffer_mode_tap_free[port] &&
            !tap_busy[frame.egress];
        if (frame.plan == PLAN_CUT_THROUGH && !frame.cut_through) frame.plan = PLAN_READ;
        frame.decision_cycle = cycle + 1;
        if (frame.cut_through && frame.attach_delay < 0) begin
          // Hold the decision one cycle so the attach comes first
          frame.decision_cycle = cycle + 2;
          late_decision[port]  = frame;
        end else begin
          mode_buffer_decision_valid[port] <= 1'b1;
          mode_buffer_decision[port].seq <= seq_t'(frame.seq);
          mode_buffer_decision[port].cut_through <= frame.cut_through;
        end
        if (frame.cut_through) begin
          tap_busy[frame.egress] = 1;
          tap_queue[frame.egress].push_back(frame);
          if (frame.tap_plan == TAP_STALL) expected_tap_faults++;
        end
      end
    end
  endtask

  // Check each tail record against the frame it closes
  task automatic take_records();
    for (int port = 0; port < NUM_PORTS; port++) begin
      if (buffer_mode_tail_valid[port] && mode_buffer_tail_ready[port]) begin
        tail_record_t record;
        tb_frame frame;
        record = buffer_mode_tail[port];
        if (unrecorded[port].size() == 0) begin
          fail($sformatf("ingress %0d: tail record seq %0d for no frame", port, record.seq));
        end else begin
          bit expect_stored;
          frame = unrecorded[port].pop_front();
          records++;
          frame.record_cycle = cycle;
          if (cycle - frame.tail_cycle > record_latency_max) begin
            record_latency_max = cycle - frame.tail_cycle;
          end
          if (32'(record.seq) != frame.seq || 32'(record.ingress) != port ||
              32'(record.length) != frame.length || record.fcs_error != frame.fcs_error ||
              record.tail != frame.tail_time) begin
            fail($sformatf(
                 "ingress %0d: record seq %0d len %0d fcs %0b tail %h, expected seq %0d len %0d fcs %0b tail %h",
                 port,
                 record.seq,
                 record.length,
                 record.fcs_error,
                 record.tail,
                 frame.seq,
                 frame.length,
                 frame.fcs_error,
                 frame.tail_time
                 ));
          end
          if (record.overflow && !frame.may_overflow && !frame.must_overflow) begin
            fail($sformatf("ingress %0d seq %0d: unexpected overflow", port, frame.seq));
          end
          if (!record.overflow && frame.must_overflow) begin
            fail($sformatf("ingress %0d seq %0d: overflow expected", port, frame.seq));
          end
          if (record.no_cell && !frame.may_no_cell) begin
            fail($sformatf("ingress %0d seq %0d: unexpected no_cell", port, frame.seq));
          end
          overflow_records += int'(record.overflow);
          no_cell_records += int'(record.no_cell && !frame.cut_through);
          frame.overflowed = record.overflow;
          frame.no_cell = record.no_cell;
          expect_stored = !frame.cut_through && !record.overflow && !record.no_cell &&
              frame.length <= MAX_FRAME_BYTES;
          if (record.stored != expect_stored) begin
            fail($sformatf(
                 "ingress %0d seq %0d: stored %0b, expected %0b",
                 port,
                 frame.seq,
                 record.stored,
                 expect_stored
                 ));
          end
          if (record.stored && record.loose_cells != '0) begin
            fail($sformatf(
                 "ingress %0d seq %0d: stored frame with %0d loose cells",
                 port,
                 frame.seq,
                 record.loose_cells
                 ));
          end
          // Release the cells written for a frame that is not stored, as the mode selector does
          if (!record.stored && record.loose_cells != '0) begin
            release_req_t loose;
            loose.head_cell = record.head_cell;
            loose.length = frame_len_t'(32'(record.loose_cells) * CELL_BYTES);
            loose_releases.push_back(loose);
          end
          frame.stored = record.stored;
          frame.head_cell = record.head_cell;
          frame.start_bank = record.start_bank;
          // Send each reader only frames of one start bank, at most at its line rate
          if (record.stored && bank_mapping && frame.plan == PLAN_READ) begin
            int egress;
            egress = int'(record.start_bank) % NUM_PORTS;
            bank_tokens[egress] += real'(cycle - bank_token_cycle[egress]) / frame_cycles(
                frame.length
            );
            bank_token_cycle[egress] = cycle;
            if (bank_tokens[egress] > 2.0) bank_tokens[egress] = 2.0;
            if (bank_tokens[egress] >= 1.0) begin
              bank_tokens[egress] -= 1.0;
              frame.egress = egress;
            end else begin
              frame.plan = PLAN_DROP_MODE;
            end
          end
          if (record.stored) begin
            case (frame.plan)
              PLAN_DROP_MODE: mode_releases.push_back(frame);
              PLAN_DROP_BOOKER: booker_releases.push_back(frame);
              default: read_queue[frame.egress].push_back(frame);
            endcase
          end else if (!frame.cut_through) begin
            frame.done = 1;
            frames_done++;
          end
          frame.recorded = 1;
          if (frame.cut_through) finish_cut_through(frame);
        end
      end
      mode_buffer_tail_ready[port] <= chance(tail_ready_percent);
    end
  endtask

  // Read stored frames through each egress reader and compare every chunk
  task automatic drive_reads();
    for (int port = 0; port < NUM_PORTS; port++) begin
      if (launch_buffer_read_valid[port] && buffer_launch_read_ready[port]) begin
        tb_frame frame;
        frame = read_queue[port].pop_front();
        frame.request_cycle = cycle;
        reading[port].push_back(frame);
        if (first_request_cycle[port] < 0) first_request_cycle[port] = cycle;
      end
      if (buffer_launch_chunk_valid[port] && launch_buffer_chunk_ready[port]) begin
        read_chunk_t chunk;
        chunk = buffer_launch_chunk[port];
        if (reading[port].size() == 0) begin
          fail($sformatf("egress %0d: chunk with no read outstanding", port));
        end else begin
          tb_frame frame;
          int mismatches;
          bit expect_last;
          frame = reading[port][0];
          mismatches = 0;
          for (int lane = 0; lane < CHUNK_BYTES; lane++) begin
            int index;
            index = read_chunk[port] * CHUNK_BYTES + lane;
            if (index < frame.length && chunk.data[lane*8+:8] !== frame.data[index]) mismatches++;
          end
          expect_last = read_chunk[port] == frame.chunks() - 1;
          if (mismatches != 0 || chunk.last !== expect_last) begin
            fail($sformatf(
                 "egress %0d: ingress %0d seq %0d chunk %0d: %0d bytes differ, last %0b",
                 port,
                 frame.ingress,
                 frame.seq,
                 read_chunk[port],
                 mismatches,
                 chunk.last
                 ));
          end
          read_chunk[port]++;
          read_bytes[port] += CHUNK_BYTES;
          last_chunk_cycle[port] = cycle;
          if (expect_last || chunk.last) begin
            void'(reading[port].pop_front());
            read_chunk[port] = 0;
            frame.done = 1;
            frame.done_cycle = cycle;
            frames_done++;
            reads_done++;
          end
        end
      end
      launch_buffer_read_valid[port] <= 1'b0;
      if (!hold_reads && read_queue[port].size() > 0) begin
        launch_buffer_read_valid[port] <= 1'b1;
        launch_buffer_read[port].head_cell <= read_queue[port][0].head_cell;
        launch_buffer_read[port].start_bank <= read_queue[port][0].start_bank;
        launch_buffer_read[port].length <= frame_len_t'(read_queue[port][0].length);
      end
      launch_buffer_chunk_ready[port] <= chance(ready_percent);
    end
  endtask

  // Release dropped lists through the mode selector and booker ports
  task automatic drive_releases();
    if (mode_buffer_release_valid && buffer_mode_release_ready) begin
      if (mode_loose_q) begin
        void'(loose_releases.pop_front());
      end else begin
        tb_frame frame;
        frame = mode_releases.pop_front();
        frame.done = 1;
        frames_done++;
        releases_done++;
      end
    end
    if (booker_buffer_release_valid && buffer_booker_release_ready) begin
      tb_frame frame;
      frame = booker_releases.pop_front();
      frame.done = 1;
      frames_done++;
      releases_done++;
    end
    mode_buffer_release_valid   <= 1'b0;
    booker_buffer_release_valid <= 1'b0;
    if (loose_releases.size() > 0 && chance(70)) begin
      mode_buffer_release_valid <= 1'b1;
      mode_buffer_release <= loose_releases[0];
      mode_loose_q <= 1'b1;
    end else if (mode_releases.size() > 0 && chance(70)) begin
      mode_buffer_release_valid <= 1'b1;
      mode_buffer_release.head_cell <= mode_releases[0].head_cell;
      mode_buffer_release.length <= frame_len_t'(mode_releases[0].length);
      mode_loose_q <= 1'b0;
    end
    if (booker_releases.size() > 0 && chance(70)) begin
      booker_buffer_release_valid <= 1'b1;
      booker_buffer_release.head_cell <= booker_releases[0].head_cell;
      booker_buffer_release.length <= frame_len_t'(booker_releases[0].length);
    end
  endtask

  // Byte lanes of a keep vector as a bit mask
  function automatic logic [BEAT_W-1:0] keep_mask(logic [KEEP_W-1:0] keep);
    logic [BEAT_W-1:0] mask;
    for (int lane = 0; lane < KEEP_W; lane++) mask[lane*8+:8] = {8{keep[lane]}};
    return mask;
  endfunction

  // Expected tap beat of a cut-through frame
  function automatic beat_t expected_beat(tb_frame frame, int index);
    beat_t beat;
    int first;
    int count;
    first = index * BEAT_BYTES;
    count = frame.length - first;
    if (count > BEAT_BYTES) count = BEAT_BYTES;
    beat = '0;
    for (int lane = 0; lane < count; lane++) begin
      beat.data[lane*8+:8] = frame.data[first+lane];
      beat.keep[lane] = 1'b1;
    end
    beat.last = first + count >= frame.length;
    beat.fcs_error = beat.last && frame.fcs_error;
    return beat;
  endfunction

  // A cut-through frame is finished once its tap is done and its record is in
  function automatic void finish_cut_through(tb_frame frame);
    if (frame.recorded && frame.tap_finished && !frame.done) begin
      frame.done = 1;
      frame.done_cycle = cycle;
      frames_done++;
    end
  endfunction

  function automatic void finish_tap(int port);
    tap_frame[port].tap_finished = 1;
    finish_cut_through(tap_frame[port]);
    taps_done++;
    tap_frame[port] = null;
    tap_attached[port] = 0;
    tap_busy[port] = 0;
  endfunction

  // Follow cut-through frames through the taps
  task automatic drive_taps(longint now_ps);
    for (int port = 0; port < NUM_PORTS; port++) begin
      tb_frame frame;
      frame = tap_frame[port];
      if (buffer_launch_tap_fault[port]) begin
        tap_fault_pulses++;
        if (frame == null || frame.tap_plan != TAP_STALL) begin
          fail($sformatf("egress %0d: unexpected tap fault", port));
        end else begin
          finish_tap(port);
          frame = null;
        end
      end
      if (frame != null && buffer_launch_tap_valid[port] && launch_buffer_tap_ready[port]) begin
        beat_t beat;
        beat_t expected;
        beat = buffer_launch_tap_beat[port];
        expected = expected_beat(frame, tap_beat[port]);
        if (beat.last !== expected.last || beat.keep !== expected.keep ||
            beat.fcs_error !== expected.fcs_error ||
            ((beat.data ^ expected.data) & keep_mask(
                expected.keep
            )) != '0) begin
          fail($sformatf(
               "egress %0d: tap beat %0d of ingress %0d seq %0d is %h/%h/%0b, expected %h/%h/%0b",
               port,
               tap_beat[port],
               frame.ingress,
               frame.seq,
               beat.data,
               beat.keep,
               beat.last,
               expected.data,
               expected.keep,
               expected.last
               ));
        end
        if (beat.last && (!buffer_launch_tap_tail_seen[port] ||
                          buffer_launch_tap_tail_bad[port] != frame.fcs_error)) begin
          fail($sformatf(
               "egress %0d: tail flags %0b/%0b at the last beat",
               port,
               buffer_launch_tap_tail_seen[port],
               buffer_launch_tap_tail_bad[port]
               ));
        end
        tap_beat[port]++;
        if (beat.last) begin
          finish_tap(port);
          frame = null;
        end
      end
      if (frame != null && tap_gone[port]) begin
        tap_gone_age[port]++;
        if (tap_gone_age[port] >= 2) begin
          if (buffer_launch_tap_valid[port]) begin
            fail($sformatf("egress %0d: tap still valid after discard", port));
          end
          finish_tap(port);
          frame = null;
        end
      end
      launch_buffer_tap_attach[port]  <= 1'b0;
      launch_buffer_tap_discard[port] <= 1'b0;
      launch_buffer_tap_ready[port]   <= 1'b0;
      if (frame == null && tap_queue[port].size() > 0 &&
          cycle + 1 >= tap_queue[port][0].decision_cycle + tap_queue[port][0].attach_delay) begin
        frame = tap_queue[port].pop_front();
        tap_frame[port] = frame;
        tap_beat[port] = 0;
        tap_attach_cycle[port] = cycle + 1;
        tap_attached[port] = 1;
        tap_gone[port] = 0;
        tap_gone_age[port] = 0;
        launch_buffer_tap_attach[port] <= 1'b1;
        launch_buffer_tap_ingress[port] <= port_t'(frame.ingress);
        launch_buffer_tap_seq[port] <= seq_t'(frame.seq);
        if (frame.tap_plan == TAP_DISCARD && frame.discard_after == 0) begin
          launch_buffer_tap_discard[port] <= 1'b1;
          tap_gone[port] = 1;
        end
      end else if (frame != null && !tap_gone[port]) begin
        case (frame.tap_plan)
          TAP_FOLLOW: launch_buffer_tap_ready[port] <= 1'b1;
          TAP_PACED:
          launch_buffer_tap_ready[port] <= now_ps >= (tap_attach_cycle[port] + 2) * PERIOD_PS +
              longint'(tap_beat[port]) * BEAT_BYTES * BYTE_PS;
          TAP_DISCARD: begin
            if (tap_beat[port] >= frame.discard_after) begin
              launch_buffer_tap_discard[port] <= 1'b1;
              tap_gone[port] = 1;
            end else begin
              launch_buffer_tap_ready[port] <= 1'b1;
            end
          end
          default: ;
        endcase
      end
    end
  endtask

  // Count statistics pulses
  task automatic count_events();
    for (int port = 0; port < NUM_PORTS; port++) begin
      overflow_events += int'(buffer_stats_event[port].overflow_drop);
      no_cell_events += int'(buffer_stats_event[port].no_cell_drop);
      tap_fault_events += int'(buffer_stats_event[port].tap_fault);
    end
    if (int'(buffer_free_cells) < min_free) min_free = int'(buffer_free_cells);
  endtask

  // One environment step per clock edge
  always @(posedge clk) begin
    cycle <= cycle + 1;
    time_now <= time_now + bt_t'(BT_PER_CYCLE);
    if (rst_n || reset_releasing) begin
      longint now_ps;
      now_ps = (cycle + 1) * PERIOD_PS;
      count_events();
      take_records();
      drive_reads();
      drive_releases();
      drive_decisions();
      drive_taps(now_ps);
      drive_rx(now_ps);
    end else begin
      quiet_inputs();
    end
  end

  // Wait until every frame is finished, then for the free list to fill up again
  task automatic wait_drained(string label, longint limit);
    longint started;
    started = cycle;
    while (frames_done < frames_total || loose_releases.size() > 0) begin
      @(posedge clk);
      if (cycle - started > limit) begin
        fail($sformatf(
             "%s: %0d of %0d frames finished after %0d cycles",
             label,
             frames_done,
             frames_total,
             limit
             ));
        for (int port = 0; port < NUM_PORTS; port++) begin
          $display(
              "  port %0d: pending %0d undecided %0d unrecorded %0d read queue %0d reading %0d tap %0d",
              port, rx_pending[port].size(), undecided[port].size(), unrecorded[port].size(),
              read_queue[port].size(), reading[port].size(), tap_queue[port].size());
        end
        return;
      end
    end
    repeat (200) @(posedge clk);
    if (int'(buffer_free_cells) != NUM_CELLS) begin
      fail($sformatf(
           "%s: %0d free cells after the traffic, expected %0d", label, buffer_free_cells, NUM_CELLS
           ));
    end
    if (buffer_mode_tap_free != '1) begin
      fail($sformatf("%s: tap readers still busy (%b)", label, buffer_mode_tap_free));
    end
    $display("[%0d] %s: %0d frames finished, %0d free cells", cycle, label, frames_done,
             buffer_free_cells);
  endtask

  // Egress of frame n from an ingress, rotating so every egress sees every ingress
  function automatic int rotate(int ingress, int index);
    return (ingress + index) % NUM_PORTS;
  endfunction

  // Wire time of one frame in cycles
  function automatic real frame_cycles(int length);
    return real'((length + OVERHEAD_BYTES) * BYTE_PS) / real'(PERIOD_PS);
  endfunction

  // Line rate at one frame size, all ports phase aligned
  task automatic line_rate(int length, int frames, bit saturate, bit skew = 0);
    longint lag_first;
    longint lag_last;
    longint lag_max;
    int counted_first;
    int counted_last;
    real demand;
    real supply;
    real worst_supply;
    tb_frame sent[NUM_PORTS][$];
    clear_environment();
    record_latency_max = 0;
    overflow_records = 0;
    no_cell_records = 0;
    hold_reads = saturate;

    // Delay port p by 2p cycles less a whole rotation, so every frame gets the same start bank
    if (skew) begin
      for (int port = 0; port < NUM_PORTS; port++) begin
        rx_frame_ps[port] += PERIOD_PS * longint'((2 * ROTATION_POSITIONS - 2 * port) %
                                                  (2 * ROTATION_POSITIONS));
      end
    end
    for (int index = 0; index < frames; index++) begin
      for (int port = 0; port < NUM_PORTS; port++) begin
        sent[port].push_back(add_frame(port, length, PLAN_READ, rotate(port, index)));
      end
    end

    // Hold reads until every record is in when measuring supply
    if (saturate) begin
      while (records < frames * NUM_PORTS) @(posedge clk);
      repeat (20) @(posedge clk);
      for (int port = 0; port < NUM_PORTS; port++) begin
        first_request_cycle[port] = -1;
        read_bytes[port] = 0;
      end
      hold_reads = 0;
    end
    wait_drained($sformatf("line rate %0d B%s", length, saturate ? " saturated" : ""),
                 longint'(frame_cycles(length) * frames * 4) + 4000);

    demand = real'(length) / frame_cycles(length);
    if (saturate) begin
      worst_supply = 1.0e9;
      for (int port = 0; port < NUM_PORTS; port++) begin
        supply = real'(longint'(frames) * length) /
            real'(last_chunk_cycle[port] - first_request_cycle[port] + 1);
        if (supply < worst_supply) worst_supply = supply;
      end
      $display(
          "MEASURE line_rate size=%0d mode=saturated worst_read_supply=%.2f B/cycle demand=%.2f B/cycle ratio=%.3f",
          length, worst_supply, demand, worst_supply / demand);
    end else begin
      lag_first = 0;
      lag_last = 0;
      lag_max = 0;
      counted_first = 0;
      counted_last = 0;
      for (int port = 0; port < NUM_PORTS; port++) begin
        for (int index = 0; index < frames; index++) begin
          longint lag;
          lag = sent[port][index].done_cycle - sent[port][index].tail_cycle;
          if (lag > lag_max) lag_max = lag;
          if (index < (frames + 3) / 4) begin
            lag_first += lag;
            counted_first++;
          end
          if (index >= frames - (frames + 3) / 4) begin
            lag_last += lag;
            counted_last++;
          end
        end
      end
      $display(
          "MEASURE line_rate size=%0d mode=%s tail_to_record_max=%0d lag_first_quarter=%.1f lag_last_quarter=%.1f lag_max=%0d frame_time=%.1f cycles",
          length, skew ? "skewed" : "sustained", record_latency_max,
          real'(lag_first) / counted_first, real'(lag_last) / counted_last, lag_max, frame_cycles(
          length));
      if (!skew && real'(lag_last) / counted_last > real'(lag_first) / counted_first + frame_cycles(
              length
          ) + 2.0 * ROTATION_POSITIONS) begin
        fail($sformatf(
             "line rate %0d B: read lag grew from %.1f to %.1f cycles",
             length,
             real'(lag_first) / counted_first,
             real'(lag_last) / counted_last
             ));
      end
    end
    if (overflow_records != 0 || no_cell_records != 0) begin
      fail($sformatf(
           "line rate %0d B: %0d overflow and %0d no_cell records",
           length,
           overflow_records,
           no_cell_records
           ));
    end
  endtask

  // Every reader gets frames of a single start bank at its line rate, the worst case for its window
  task automatic same_bank(int length, int frames);
    longint lag_first;
    longint lag_last;
    int counted;
    int quarter;
    int read_frames;
    tb_frame sent[$];
    tb_frame read_frames_of[NUM_PORTS][$];
    clear_environment();
    bank_mapping = 1;
    for (int port = 0; port < NUM_PORTS; port++) begin
      bank_tokens[port] = 1.0;
      bank_token_cycle[port] = cycle;
    end
    for (int index = 0; index < frames; index++) begin
      for (int port = 0; port < NUM_PORTS; port++) begin
        sent.push_back(add_frame(port, length, PLAN_READ, 0));
      end
    end
    wait_drained($sformatf("same start bank %0d B", length), longint'(frame_cycles(length
                 ) * frames * 4) + 4000);
    bank_mapping = 0;
    foreach (sent[index]) begin
      if (sent[index].plan == PLAN_READ) read_frames_of[sent[index].egress].push_back(sent[index]);
    end
    lag_first = 0;
    lag_last = 0;
    counted = 0;
    read_frames = 0;
    for (int port = 0; port < NUM_PORTS; port++) begin
      quarter = read_frames_of[port].size() / 4;
      read_frames += read_frames_of[port].size();
      if (quarter == 0) continue;
      for (int index = 0; index < quarter; index++) begin
        lag_first += read_frames_of[port][index].done_cycle -
            read_frames_of[port][index].tail_cycle;
        lag_last += read_frames_of[port][read_frames_of[port].size()-1-index].done_cycle -
            read_frames_of[port][read_frames_of[port].size()-1-index].tail_cycle;
        counted++;
      end
    end
    $display(
        "MEASURE line_rate size=%0d mode=same_start_bank frames_read=%0d of %0d lag_first_quarter=%.1f lag_last_quarter=%.1f frame_time=%.1f cycles",
        length, read_frames, sent.size(), real'(lag_first) / counted, real'(lag_last) / counted,
        frame_cycles(length));
    if (real'(lag_last) / counted > real'(lag_first) / counted + frame_cycles(
            length
        ) + 2.0 * ROTATION_POSITIONS) begin
      fail($sformatf(
           "same start bank %0d B: read lag grew from %.1f to %.1f cycles",
           length,
           real'(lag_first) / counted,
           real'(lag_last) / counted
           ));
    end
  endtask

  // Every frame starts in one bank and reading needs every read slot of two banks
  // Port p is delayed by 2p cycles and sends a frame every 2P cycles, so each writer owns the same
  // bank at every frame start. With all ports sending, the frames need one read of the start bank
  // and one of the next bank in every step. The small build alternates between two start banks.
  task automatic bank_bound(int frames, int senders, bit backlog = 0);
    real worst_supply;
    longint lag_first;
    longint lag_last;
    int counted;
    int quarter;
    int banks_seen;
    bit [NUM_BANKS-1:0] start_banks;
    tb_frame sent[NUM_PORTS][$];
    clear_environment();
    overflow_records = 0;
    no_cell_records = 0;
    hold_reads = backlog;
    for (int port = 0; port < senders; port++) begin
      rx_frame_ps[port] += PERIOD_PS * longint'((2 * ROTATION_POSITIONS - 2 * port) %
                                                (2 * ROTATION_POSITIONS));
    end
    for (int index = 0; index < frames; index++) begin
      for (int port = 0; port < senders; port++) begin
        tb_frame frame;
        frame = add_frame(port, MIN_FRAME_BYTES, PLAN_READ, rotate(port, index));
        if (index > 0) begin
          frame.gap_ps = 2 * ROTATION_POSITIONS * PERIOD_PS -
              longint'(MIN_FRAME_BYTES + OVERHEAD_BYTES) * BYTE_PS;
        end
        sent[port].push_back(frame);
      end
    end

    // Hold every read until the whole backlog is stored
    if (backlog) begin
      while (records < frames * senders) @(posedge clk);
      for (int port = 0; port < NUM_PORTS; port++) begin
        first_request_cycle[port] = -1;
        read_bytes[port] = 0;
      end
      hold_reads = 0;
    end
    wait_drained($sformatf("%0d senders into one bank", senders), longint'(frames) * 2 *
                 ROTATION_POSITIONS * 4 + 4000);
    if (backlog) begin
      worst_supply = 1.0e9;
      for (int port = 0; port < senders; port++) begin
        real supply;
        supply = real'(read_bytes[port]) / real'(last_chunk_cycle[port] - first_request_cycle[port] + 1);
        if (supply < worst_supply) worst_supply = supply;
      end
      $display(
          "MEASURE bank_backlog senders=%0d worst_read_supply=%.2f B/cycle line_rate=%.2f B/cycle ratio=%.3f",
          senders, worst_supply, real'(CHUNK_BYTES * 2) / frame_cycles(MIN_FRAME_BYTES),
          worst_supply / (real'(CHUNK_BYTES * 2) / frame_cycles(MIN_FRAME_BYTES)));
      if (worst_supply < real'(CHUNK_BYTES * 2) / frame_cycles(MIN_FRAME_BYTES)) begin
        fail($sformatf("%0d senders: a backlog in one start bank is read below line rate", senders));
      end
      return;
    end
    lag_first = 0;
    lag_last = 0;
    counted = 0;
    start_banks = '0;
    quarter = frames / 4;
    for (int port = 0; port < senders; port++) begin
      for (int index = 0; index < frames; index++) start_banks[sent[port][index].start_bank] = 1'b1;
      for (int index = 0; index < quarter; index++) begin
        lag_first += sent[port][index].done_cycle - sent[port][index].tail_cycle;
        lag_last += sent[port][frames-1-index].done_cycle - sent[port][frames-1-index].tail_cycle;
        counted++;
      end
    end
    banks_seen = $countones(start_banks);
    $display(
        "MEASURE bank_bound senders=%0d start_banks=%0d lag_first_quarter=%.1f lag_last_quarter=%.1f frame_period=%0d cycles",
        senders, banks_seen, real'(lag_first) / counted, real'(lag_last) / counted,
        2 * ROTATION_POSITIONS);
    if (real'(lag_last) / counted > real'(lag_first) / counted + 2.0 * ROTATION_POSITIONS) begin
      fail($sformatf(
           "%0d senders into one bank: read lag grew from %.1f to %.1f cycles",
           senders,
           real'(lag_first) / counted,
           real'(lag_last) / counted
           ));
    end
    if (overflow_records != 0 || no_cell_records != 0) begin
      fail($sformatf("%0d senders: %0d overflow and %0d no_cell records", senders,
                     overflow_records, no_cell_records));
    end
  endtask

  // Cut-through frames beside stored ones, with paced, discarded and bad-tail frames
  task automatic cut_through_mix(int length, tap_plan_e plan, int frames);
    clear_environment();
    for (int index = 0; index < frames; index++) begin
      for (int port = 0; port < NUM_PORTS; port++) begin
        tb_frame frame;
        bit cut;
        cut = (index + port) % 2 == 0;
        frame = add_frame(
            port,
            (index % 3 == 2) ? 64 + $urandom_range(
                0, 63
            ) : length,
            cut ? PLAN_CUT_THROUGH : PLAN_READ,
            rotate(
                port, index)
        );
        frame.tap_plan = plan;
        frame.attach_delay = int'($urandom_range(0, 3)) - 1;
        frame.discard_after = $urandom_range(0, 6);
        frame.fcs_error = chance(20);
      end
    end
    wait_drained($sformatf("cut-through %0d B %s", length, plan.name()), 20000 + frames * 400);
  endtask

  // Random sizes, plans and backpressure
  task automatic random_mix(int frames, int batch);
    clear_environment();
    for (int index = 0; index < frames; index++) begin
      int port;
      int length;
      plan_e plan;
      tb_frame frame;
      port = $urandom_range(0, NUM_PORTS - 1);
      case ($urandom_range(
          0, 9
      ))
        0, 1, 2: length = 64 + $urandom_range(0, 8);
        3, 4, 5: length = $urandom_range(64, 600);
        6, 7: length = $urandom_range(600, 2000);
        8: length = $urandom_range(2000, 9600);
        default: length = chance(50) ? 9600 : 1518;
      endcase
      case ($urandom_range(
          0, 9
      ))
        0, 1: plan = PLAN_DROP_MODE;
        2: plan = PLAN_DROP_BOOKER;
        3, 4, 5: plan = PLAN_CUT_THROUGH;
        default: plan = PLAN_READ;
      endcase
      frame = add_frame(port, length, plan, $urandom_range(0, NUM_PORTS - 1));
      frame.fcs_error = chance(10);
      frame.gap_ps = chance(20) ? longint'($urandom_range(0, 4000)) * BYTE_PS : 0;
      frame.tap_plan = tap_plan_e'($urandom_range(0, 2));
      frame.discard_after = $urandom_range(0, 30);
      frame.attach_delay = int'($urandom_range(0, 3)) - 1;
      frame.decision_delay = DECISION_DELAY + $urandom_range(0, 3);
      if (batch != 0 && index % batch == batch - 1) begin
        wait_drained($sformatf("random batch %0d", index / batch), 200000);
      end
    end
    wait_drained("random", 400000);
  endtask

  // Runts of up to three beats between kept frames, one beat per cycle on every port
  task automatic runt_mix(int rounds);
    clear_environment();
    rx_burst = 1;
    for (int index = 0; index < rounds; index++) begin
      for (int port = 0; port < NUM_PORTS; port++) begin
        tb_frame frame;
        if (chance(60)) begin
          frame = add_frame(port, $urandom_range(1, 3 * BEAT_BYTES), PLAN_READ, port);
          frame.runt = 1;
        end else begin
          frame = add_frame(port, chance(10) ? $urandom_range(25, 63) : $urandom_range(64, 300),
                            chance(30) ? PLAN_CUT_THROUGH : PLAN_READ, rotate(port, index));
          frame.fcs_error = chance(10);
        end
      end
    end
    wait_drained("runts", 100000);
    rx_burst = 0;
  endtask

  // Hold every tail record while one port stores more frames than it can have in flight
  task automatic late_tails(int frames);
    clear_environment();
    tail_ready_percent = 0;
    for (int index = 0; index < frames; index++) begin
      void'(add_frame(0, 64 + 8 * index, PLAN_READ, 1));
    end
    repeat (frames * 40) @(posedge clk);
    $display("[%0d] %0d frames wait for their tail records", cycle, frames - records);
    if (records != 0) fail($sformatf("%0d tail records taken while held", records));
    tail_ready_percent = 100;
    wait_drained("late tails", 100000);
  endtask

  // Staging overflow behind a late decision, then normal traffic on the same port
  task automatic overflow_case();
    tb_frame frame;
    clear_environment();
    frame = add_frame(0, 1518, PLAN_READ, 1);
    frame.decision_delay = 400;
    frame.must_overflow = 1;
    for (int index = 0; index < 6; index++) begin
      frame = add_frame(0, 64, PLAN_READ, 1);
      frame.may_overflow = 1;
    end
    // A frame past the longest legal size is not stored, and its cells come back
    void'(add_frame(2, MAX_FRAME_BYTES + 100, PLAN_READ, 3));
    void'(add_frame(2, 64, PLAN_READ, 3));
    for (int index = 0; index < 20; index++) begin
      frame = add_frame(0, 64 + 37 * index, PLAN_READ, 2);
      frame.may_overflow = index < 8;
      // Start after the late decision, so at most eight frames of the port are in flight
      if (index == 0) frame.gap_ps = 400 * PERIOD_PS;
      void'(add_frame(1, 1518, PLAN_READ, 0));
    end
    overflow_records = 0;
    overflow_events  = 0;
    wait_drained("overflow", 40000);
    if (overflow_events != overflow_records || overflow_records == 0) begin
      fail($sformatf("overflow: %0d records, %0d events", overflow_records, overflow_events));
    end
    $display("MEASURE overflow records=%0d events=%0d", overflow_records, overflow_events);
  endtask

  // Run the free list dry with reads held, then read everything back
  task automatic no_cell_case();
    int frames;
    clear_environment();
    hold_reads = 1;
    no_cell_records = 0;
    no_cell_events = 0;
    frames = (NUM_CELLS / 38) + 2 * NUM_PORTS;
    for (int index = 0; index < frames; index++) begin
      tb_frame frame;
      frame = add_frame(index % NUM_PORTS, 9600, PLAN_READ, (index + 1) % NUM_PORTS);
      frame.may_no_cell = 1;
    end
    while (records < frames) @(posedge clk);
    $display("[%0d] no_cell: lowest free count %0d, %0d no_cell records", cycle, min_free,
             no_cell_records);
    hold_reads = 0;
    wait_drained("no_cell", 100000);
    if (no_cell_records == 0 || no_cell_events != no_cell_records) begin
      fail($sformatf("no_cell: %0d records, %0d events", no_cell_records, no_cell_events));
    end
    $display("MEASURE no_cell records=%0d events=%0d", no_cell_records, no_cell_events);
  endtask

  // A tap that never takes a beat must fault once and leave the port working
  task automatic tap_fault_case();
    tb_frame frame;
    clear_environment();
    tap_fault_events = 0;
    tap_fault_pulses = 0;
    expected_tap_faults = 0;
    frame = add_frame(2, 9600, PLAN_CUT_THROUGH, 3);
    frame.tap_plan = TAP_STALL;
    for (int index = 0; index < 10; index++) begin
      void'(add_frame(2, 64 + 100 * index, index % 2 ? PLAN_CUT_THROUGH : PLAN_READ, 3));
    end
    wait_drained("tap fault", 40000);
    if (tap_fault_events != 1 || tap_fault_pulses != 1 || expected_tap_faults != 1) begin
      fail($sformatf(
           "tap fault: %0d events, %0d pulses, %0d expected",
           tap_fault_events,
           tap_fault_pulses,
           expected_tap_faults
           ));
    end
    $display("MEASURE tap_fault events=%0d pulses=%0d", tap_fault_events, tap_fault_pulses);
  endtask

  // Reset in mid-traffic, then traffic from the first cycle after it
  task automatic reset_case();
    clear_environment();
    for (int index = 0; index < 40; index++) begin
      for (int port = 0; port < NUM_PORTS; port++) begin
        void'(add_frame(
            port,
            $urandom_range(
                64, 3000
            ),
            index % 3 == 0 ? PLAN_CUT_THROUGH : PLAN_READ,
            rotate(
                port, index)
        ));
      end
    end
    repeat (1500) @(posedge clk);
    rst_n <= 1'b0;
    repeat (3) @(posedge clk);
    clear_environment();
    for (int port = 0; port < NUM_PORTS; port++) rx_seq[port] = 0;
    for (int index = 0; index < 10; index++) begin
      for (int port = 0; port < NUM_PORTS; port++) begin
        void'(add_frame(port, 64 + 50 * index, index % 2 ? PLAN_CUT_THROUGH : PLAN_READ,
                        rotate(port, index)));
      end
    end
    for (int port = 0; port < NUM_PORTS; port++) rx_frame_ps[port] = 0;
    reset_releasing <= 1;
    @(posedge clk);
    rst_n <= 1'b1;
    reset_releasing <= 0;
    wait_drained("after reset", 40000);
  endtask

  // Quiet inputs during reset
  task automatic quiet_inputs();
    rx_buffer_valid <= '0;
    rx_buffer_beat <= '0;
    class_buffer_runt <= '0;
    mode_buffer_decision_valid <= '0;
    mode_buffer_decision <= '0;
    mode_buffer_tail_ready <= '0;
    mode_buffer_release_valid <= 1'b0;
    mode_buffer_release <= '0;
    booker_buffer_release_valid <= 1'b0;
    booker_buffer_release <= '0;
    launch_buffer_read_valid <= '0;
    launch_buffer_read <= '0;
    launch_buffer_chunk_ready <= '0;
    launch_buffer_tap_attach <= '0;
    launch_buffer_tap_ingress <= '0;
    launch_buffer_tap_seq <= '0;
    launch_buffer_tap_ready <= '0;
    launch_buffer_tap_discard <= '0;
  endtask

  initial begin
    int sizes[5];
    int only_size;
    sizes = '{64, 65, 128, 1518, 9600};
    if (!$value$plusargs("size=%d", only_size)) only_size = 0;
    errors = 0;
    cycle = 0;
    time_now = '0;
    if (!$value$plusargs("scenario=%s", scenario)) scenario = "line_rate";

    // Give every flop a falling edge of reset, except when testing a reset held from the start
    if (scenario != "reset_at_start") begin
      rst_n = 1'b1;
      #100ps;
      rst_n = 1'b0;
    end
    rx_burst = 0;
    hold_reads = 0;
    bank_mapping = 0;
    reset_releasing = 0;
    ready_percent = 100;
    tail_ready_percent = 100;
    min_free = NUM_CELLS;
    $display("cell buffer test %s: %0d ports, %0d cells", scenario, NUM_PORTS, NUM_CELLS);
    repeat (5) @(posedge clk);
    rst_n <= 1'b1;
    repeat (5) @(posedge clk);
    clear_environment();
    for (int port = 0; port < NUM_PORTS; port++) rx_seq[port] = 0;

    case (scenario)
      "line_rate": begin
        int frames[5];
        frames = '{240, 240, 160, 16, 4};
        foreach (sizes[index]) begin
          if (only_size == 0 || only_size == sizes[index]) begin
            $display("[%0d] line rate at %0d bytes", cycle, sizes[index]);
            line_rate(sizes[index], frames[index], 0);
          end
        end
      end
      "read_supply": begin
        int frames[5];
        frames = '{100, 100, 100, 24, 4};
        foreach (sizes[index]) begin
          if (only_size == 0 || only_size == sizes[index]) begin
            $display("[%0d] read supply at %0d bytes", cycle, sizes[index]);
            line_rate(sizes[index], frames[index], 1);
          end
        end
      end
      "read_skew": begin
        int frames[5];
        frames = '{240, 240, 160, 16, 4};
        foreach (sizes[index]) begin
          if (only_size == 0 || only_size == sizes[index]) begin
            $display("[%0d] skewed arrivals at %0d bytes", cycle, sizes[index]);
            line_rate(sizes[index], frames[index], 0, 1);
          end
        end
      end
      "read_same_bank": begin
        int frames[5];
        frames = '{240, 240, 160, 16, 4};
        foreach (sizes[index]) begin
          if (only_size == 0 || only_size == sizes[index]) begin
            $display("[%0d] one start bank per reader at %0d bytes", cycle, sizes[index]);
            same_bank(sizes[index], frames[index]);
          end
        end
      end
      "read_bank_bound": begin
        for (int senders = NUM_PORTS - 1; senders <= NUM_PORTS; senders++) begin
          $display("[%0d] %0d senders, every frame in one start bank", cycle, senders);
          bank_bound(240, senders);
        end
      end
      "read_bank_backlog": begin
        $display("[%0d] backlog of frames in one start bank on every egress", cycle);
        bank_bound(100, NUM_PORTS, 1);
      end
      "cut_through": begin
        cut_through_mix(1518, TAP_FOLLOW, 6);
        cut_through_mix(9600, TAP_PACED, 2);
        cut_through_mix(300, TAP_DISCARD, 8);
        cut_through_mix(64, TAP_PACED, 20);
      end
      "runts": begin
        runt_mix(200);
      end
      "late_tails": begin
        late_tails(16);
      end
      "errors": begin
        overflow_case();
        tap_fault_case();
        no_cell_case();
      end
      "reset_at_start": begin
        ready_percent = 80;
        tail_ready_percent = 85;
        random_mix(300, 150);
      end
      "random": begin
        ready_percent = 80;
        tail_ready_percent = 85;
        random_mix(600, 150);
        reset_case();
        random_mix(300, 0);
      end
      default: fail($sformatf("unknown scenario %s", scenario));
    endcase

    if (errors == 0) begin
      $display("TEST PASSED");
    end else begin
      $fatal(1, "TEST FAILED with %0d errors", errors);
    end
    $finish;
  end

  // Cycle watchdog
  initial begin
    #50ms;
    $fatal(1, "watchdog: test did not finish");
  end

endmodule
