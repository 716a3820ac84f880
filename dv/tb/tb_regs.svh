// Register access by name

class tb_regs;
  tb_apb apb;
  tb_cfg cfg;

  // Global registers
  localparam bit [15:0] ID = 16'h0000;
  localparam bit [15:0] SCRATCH = 16'h0010;
  localparam bit [15:0] CT_LATENCY = 16'h0040;
  localparam bit [15:0] SF_LATENCY = 16'h0044;
  localparam bit [15:0] MIN_LATENCY = 16'h0048;
  localparam bit [15:0] PTP_MARGIN = 16'h004C;
  localparam bit [15:0] GUARD_BAND = 16'h0050;
  localparam bit [15:0] PROTECTED_RESERVE = 16'h0054;
  localparam bit [15:0] CLASS_TABLE = 16'h0058;
  localparam bit [15:0] TIME_INCR_FRAC = 16'h0100;
  localparam bit [15:0] TIME_INCR_NS = 16'h0104;
  localparam bit [15:0] TIME_FREQ = 16'h0108;
  localparam bit [15:0] TIME_STATUS = 16'h010C;
  localparam bit [15:0] TIME_INCR_EFF_LO = 16'h0110;
  localparam bit [15:0] TIME_INCR_EFF_HI = 16'h0114;
  localparam bit [15:0] TIME_COMMAND = 16'h0118;
  localparam bit [15:0] SNAP_TOD_FRAC = 16'h0140;

  // Ports
  localparam bit [15:0] PORT_BASE = 16'h0200;
  localparam bit [15:0] PORT_STRIDE = 16'h0020;
  localparam bit [15:0] PORT_CTRL = 16'h00;
  localparam bit [15:0] PORT_BYTE_TIME_LO = 16'h04;
  localparam bit [15:0] PORT_BYTE_TIME_HI = 16'h08;
  localparam bit [15:0] PORT_INGRESS_LATENCY = 16'h0C;
  localparam bit [15:0] PORT_EGRESS_LATENCY = 16'h10;
  localparam bit [15:0] PORT_SCALED_LO = 16'h14;
  localparam bit [15:0] PORT_SCALED_HI = 16'h18;

  // Flow table staging
  localparam bit [15:0] FLOW_INDEX = 16'h0400;
  localparam bit [15:0] FLOW_DA_LO = 16'h0404;
  localparam bit [15:0] FLOW_DA_HI = 16'h0408;
  localparam bit [15:0] FLOW_MATCH = 16'h040C;
  localparam bit [15:0] FLOW_PORTS = 16'h0410;
  localparam bit [15:0] FLOW_ACTION = 16'h0414;
  localparam bit [15:0] FLOW_COMMIT = 16'h0418;

  // Statistics
  localparam bit [15:0] FREE_CELLS = 16'h0800;
  localparam bit [15:0] PON_LATE_LO = 16'h0810;
  localparam bit [15:0] PON_SKIP_LO = 16'h0818;
  localparam bit [15:0] COUNTER_BASE = 16'h1000;
  localparam bit [15:0] COUNTER_PORT_STRIDE = 16'h0100;
  localparam bit [15:0] COUNTER_STRIDE = 16'h0008;

  // PON patterns
  localparam bit [15:0] PON_LEAD = 16'h8000;
  localparam bit [15:0] PON_STATUS = 16'h8004;
  localparam bit [15:0] PON_INDEX = 16'h8008;
  localparam bit [15:0] PON_CTRL = 16'h800C;
  localparam bit [15:0] PON_PERIOD_FRAC = 16'h8010;
  localparam bit [15:0] PON_PERIOD_NS = 16'h8014;
  localparam bit [15:0] PON_OFFSET = 16'h8018;
  localparam bit [15:0] PON_BYTES = 16'h801C;
  localparam bit [15:0] PON_BASE_FRAC = 16'h8020;
  localparam bit [15:0] PON_BASE_NS = 16'h8024;
  localparam bit [15:0] PON_BASE_SEC_LO = 16'h8028;
  localparam bit [15:0] PON_BASE_SEC_HI = 16'h802C;
  localparam bit [15:0] PON_COMMIT = 16'h8030;

  // Values
  localparam bit [31:0] ID_VALUE = 32'h4846_4757;

  localparam bit [15:0] ERROR_STATUS = 16'h0020;

  function new(tb_apb apb, tb_cfg cfg);
    this.apb = apb;
    this.cfg = cfg;
  endfunction

  // The block's reset clears the flow table in the model too
  function void reset();
    cfg.set_reset_values();
  endfunction

  // One flow entry through the staging registers; commits are at least 8 cycles apart
  task write_flow(int index);
    write_flow_entry(index, cfg.flow[index]);
    repeat (8) @(posedge apb.vif.clk);
  endtask

  // The same from an entry that the model does not hold yet
  task write_flow_entry(int index, tb_flow_cfg entry);
    apb.write(FLOW_INDEX, index);
    apb.write(FLOW_DA_LO, entry.da[31:0]);
    apb.write(FLOW_DA_HI, {16'h0, entry.da[47:32]});
    apb.write(FLOW_MATCH, {entry.ethertype[15:0], 4'h0, entry.vid[11:0]});
    apb.write(FLOW_PORTS, {20'h0, entry.egress[3:0], 4'h0, entry.ingress[3:0]});
    apb.write(FLOW_ACTION, {2'b00, entry.max_len[13:0], 5'h0, entry.traffic_class[2:0], 2'b00,
                            entry.mode, 3'b000, entry.valid});
    apb.write(FLOW_COMMIT, 32'h1);
  endtask

  task write_classes();
    bit [31:0] value = 0;
    for (int c = 0; c < NUM_CLASSES; c++) begin
      value[c] = cfg.class_protect[c];
      value[8+c] = cfg.class_cut_through[c];
    end
    apb.write(CLASS_TABLE, value);
  endtask

  task write_latencies();
    apb.write(CT_LATENCY, cfg.ct_latency);
    apb.write(SF_LATENCY, cfg.sf_latency);
    apb.write(MIN_LATENCY, cfg.min_latency);
    apb.write(PTP_MARGIN, cfg.ptp_margin);
    apb.write(GUARD_BAND, cfg.guard_band);
    apb.write(PROTECTED_RESERVE, cfg.protected_reserve);
  endtask

  task write_port(int port);
    bit [15:0] base = PORT_BASE + 16'(port) * PORT_STRIDE;
    tb_port_cfg settings = cfg.port[port];
    apb.write(base + PORT_CTRL, {18'h0, 6'(settings.overhead), 7'h0, settings.enable});
    apb.write(base + PORT_BYTE_TIME_LO, settings.byte_time[31:0]);
    apb.write(base + PORT_BYTE_TIME_HI, {24'h0, settings.byte_time[39:32]});
    apb.write(base + PORT_INGRESS_LATENCY, settings.ingress_latency);
    apb.write(base + PORT_EGRESS_LATENCY, settings.egress_latency);
  endtask

  // Read a register in the first cycle out of reset; the ID has a known value
  task first_access();
    bit [31:0] value;
    apb.read(ID, value);
    if (value != ID_VALUE)
      tb_log::error($sformatf("regs: ID read %08h in the first access after reset, expected %08h",
                              value, ID_VALUE));
  endtask

  task read_ct_latency(output latency_t value);
    bit [31:0] data;
    apb.read(CT_LATENCY, data);
    value = data;
  endtask

  // A 64-bit counter: the low word latches the high word
  task read_counter(int port, int index, output longint value);
    bit [31:0] low;
    bit [31:0] high;
    bit [15:0] address = COUNTER_BASE + 16'(port) * COUNTER_PORT_STRIDE + 16'(index) * COUNTER_STRIDE;
    apb.read(address, low);
    apb.read(address + 16'h4, high);
    value = longint'({high, low});
  endtask

  // Frequency word, then wait until the block has recomputed the increment and byte times
  longint frequency_ready_cycle;

  task write_frequency(bit signed [31:0] value);
    bit [31:0] status;
    int polls = 0;
    cfg.freq_word = value;
    apb.write(TIME_FREQ, value);
    frequency_ready_cycle = apb.ready_cycle;
    do begin
      apb.read(TIME_STATUS, status);
      polls++;
    end while (status[0] && polls < 200);
    if (status[0]) tb_log::error("regs: TIME_STATUS.UPDATE_BUSY still set 200 reads after a TIME_FREQ write");
  endtask

  // Effective increment and scaled byte times against the model's arithmetic
  task check_time_results();
    bit [31:0] low;
    bit [31:0] high;
    bit [63:0] expected = cfg.effective_incr();
    apb.read(TIME_INCR_EFF_LO, low);
    apb.read(TIME_INCR_EFF_HI, high);
    if ({high[11:0], low} != expected[43:0])
      tb_log::error($sformatf("regs: TIME_INCR_EFF %03h_%08h, expected %011h", high[11:0], low,
                              expected[43:0]));
    for (int p = 0; p < NUM_PORTS; p++) begin
      bit [15:0] base = PORT_BASE + 16'(p) * PORT_STRIDE;
      bit [39:0] scaled = cfg.scaled_byte_time(p);
      apb.read(base + PORT_SCALED_LO, low);
      apb.read(base + PORT_SCALED_HI, high);
      if ({high[7:0], low} != scaled)
        tb_log::error($sformatf("regs: PORT_SCALED(%0d) %02h_%08h, expected %010h", p, high[7:0],
                                low, scaled));
    end
  endtask

  // A PON pattern through the staging registers; the base time is ToD in ns at 2^-32 ns
  task write_pon_pattern(int index, bit enable, bit [15:0] alloc_id, bit [63:0] period,
                         bit [31:0] offset, bit [23:0] bytes, bit [95:0] base);
    bit [63:0] base_ns = base[95:32];
    apb.write(PON_INDEX, index);
    apb.write(PON_CTRL, {alloc_id, 15'h0, enable});
    apb.write(PON_PERIOD_FRAC, period[31:0]);
    apb.write(PON_PERIOD_NS, period[63:32]);
    apb.write(PON_OFFSET, offset);
    apb.write(PON_BYTES, {8'h0, bytes});
    apb.write(PON_BASE_FRAC, base[31:0]);
    apb.write(PON_BASE_NS, 32'(base_ns % 64'd1_000_000_000));
    apb.write(PON_BASE_SEC_LO, 32'(base_ns / 64'd1_000_000_000));
    apb.write(PON_BASE_SEC_HI, 32'h0);
    apb.write(PON_COMMIT, 32'h1);
  endtask

  task write_pon_lead(int unsigned lead_ns);
    apb.write(PON_LEAD, lead_ns);
  endtask

  // The scheduler has applied or refused the last commit
  task wait_pon_idle();
    bit [31:0] status;
    int polls = 0;
    do begin
      apb.read(PON_STATUS, status);
      polls++;
    end while (status[0] && polls < 100);
    if (status[0]) tb_log::error("regs: PON_STATUS commit busy 100 reads after a commit");
  endtask

  // The global PON counters, low word first
  task read_pon_counts(output longint late, output longint skipped);
    bit [31:0] low;
    bit [31:0] high;
    apb.read(PON_LATE_LO, low);
    apb.read(PON_LATE_LO + 16'h4, high);
    late = longint'({high, low});
    apb.read(PON_SKIP_LO, low);
    apb.read(PON_SKIP_LO + 16'h4, high);
    skipped = longint'({high, low});
  endtask

  // Every counter of every port, then the free cells and the sticky errors
  task check_counters(tb_model model, tb_scoreboard scoreboard);
    tb_counts counts = new();
    bit [31:0] value;
    counts.collect(model, scoreboard);
    for (int p = 0; p < NUM_PORTS; p++)
      for (int c = 0; c < COUNTERS; c++) begin
        longint count;
        read_counter(p, c, count);
        counts.check(tb_counter_e'(c), p, count);
      end
    tb_log::info($sformatf("counters: %0d read on %0d ports", COUNTERS * NUM_PORTS, NUM_PORTS));
    apb.read(FREE_CELLS, value);
    if (value != NUM_CELLS)
      tb_log::error($sformatf("regs: FREE_CELLS %0d with no frame held, expected %0d", value,
                              NUM_CELLS));
    apb.read(ERROR_STATUS, value);
    if (value != 0) tb_log::error($sformatf("regs: ERROR_STATUS %08h, expected 0", value));
  endtask

endclass
