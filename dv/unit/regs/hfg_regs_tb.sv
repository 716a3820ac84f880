// Register, time base and statistics testbench
module hfg_regs_tb;

  import hfg_build_pkg::*;
  import hfg_pkg::*;
  import hfg_time_pkg::fine_incr_t;
  import hfg_time_pkg::tod_step_t;
  import hfg_pon_pkg::pattern_index_t;
  import hfg_pon_pkg::pon_pattern_t;
  import hfg_pon_pkg::lead_t;
  import hfg_booker_pkg::window_write_t;
  import hfg_booker_pkg::window_commit_t;

  import "DPI-C" function longint hfg_header_value(input string name);

  typedef logic [31:0] word_t;
  typedef logic signed [127:0] wide_t;

  localparam real CLOCK_PERIOD = 2.352;
  localparam int unsigned APB_TIMEOUT = 1100;
  localparam int unsigned NUM_PORT_COUNTERS = 25;
  localparam int unsigned RING_DEPTH = 64;
  localparam longint NS_SECOND = 1_000_000_000;
  localparam wide_t TWO_32 = wide_t'(1) <<< 32;
  localparam wide_t TWO_40 = wide_t'(1) <<< 40;
  localparam wide_t TWO_80 = wide_t'(1) <<< 80;
  localparam wide_t TOD_SPAN = (wide_t'(1) <<< (48 + 32)) * NS_SECOND;

  // Access types of the register model
  typedef enum int {
    RW,
    RO,
    WO,
    W1C
  } access_e;

  typedef struct {
    string           name;
    int              port;
    word_t           reset;
    access_e access;
    word_t           mask;
    bit              plain;
  } register_t;

  // ToD changes the monitor expects
  typedef enum int {
    JUMP_LOAD,
    JUMP_STEP
  } jump_e;

  typedef struct {
    jump_e kind;
    tod_t  load;
    wide_t step;
  } jump_t;

  // Written increment and frequency word, with the PREADY cycle of the write
  typedef struct {
    longint unsigned ready;
    incr_t           nominal;
    freq_t           freq;
  } incr_change_t;

  // Values the specification gives
  localparam word_t SPEC_CT_LATENCY_RESET = 32'h0036_1B58;
  localparam word_t SPEC_CT_LATENCY_MIN = 32'h0033_C66B;
  localparam word_t SPEC_SF_LATENCY_RESET = 32'h00C0_0000;
  localparam word_t SPEC_MIN_LATENCY_RESET = 32'h0060_0000;
  localparam word_t SPEC_PTP_MARGIN_RESET = 32'h0002_0000;
  localparam word_t SPEC_PROTECTED_RESERVE_RESET = (NUM_CELLS / 4 < 64) ? NUM_CELLS / 4 : 64;
  localparam int unsigned SPEC_FLOW_COMMIT_SPACING = 8;
  localparam word_t SPEC_ERROR_MASK = 32'h7F;
  localparam int unsigned SPEC_PATTERN_INDEX_W = (NUM_PON_PATTERNS > 1) ? $clog2(
      NUM_PON_PATTERNS
  ) : 1;
  localparam word_t SPEC_WINDOW_NS_MASK = 32'h01FF_FFFF;
  localparam int unsigned SPEC_CONVERT_LATENCY = 19;
  localparam int unsigned SPEC_LOAD_LATENCY = 4;
  localparam int unsigned SPEC_INCR_LATENCY = 11;
  localparam int unsigned SPEC_PASS_CYCLES = NUM_PORTS + 6;
  localparam int unsigned SPEC_HEADROOM_SHIFT = 29;
  localparam int unsigned SPEC_STEP_LATENCY = 5;

  // Clock, reset and APB
  logic clk = 1'b0;
  logic rst_n;
  logic apb_psel = 1'b0;
  logic apb_penable = 1'b0;
  logic apb_pwrite = 1'b0;
  logic [APB_ADDR_W-1:0] apb_paddr = '0;
  logic [APB_DATA_W-1:0] apb_pwdata = '0;
  logic [3:0] apb_pstrb = '0;
  logic [2:0] apb_pprot = '0;
  logic [APB_DATA_W-1:0] apb_prdata;
  logic apb_pready;
  logic apb_pslverr;
  logic irq;

  // Events into the statistics
  classifier_event_t [NUM_PORTS-1:0] class_event = '0;
  buffer_event_t [NUM_PORTS-1:0] buffer_event = '0;
  mode_event_t [NUM_PORTS-1:0] mode_event = '0;
  booker_event_t [NUM_PORTS-1:0] booker_event = '0;
  launcher_event_t [NUM_PORTS-1:0] launch_event = '0;
  cell_count_t free_cells = cell_count_t'(NUM_CELLS);

  // Wires between the three units
  config_t regs_config;
  logic regs_class_flow_write;
  flow_t regs_class_flow_index;
  flow_entry_t regs_class_flow_entry;
  byte_time_t [NUM_PORTS-1:0] regs_time_byte_time;
  logic [NUM_PORTS-1:0] regs_time_byte_time_write;
  incr_t regs_time_incr;
  logic regs_time_incr_write;
  freq_t regs_time_freq;
  logic regs_time_freq_write;
  logic regs_time_tod_load;
  tod_t regs_time_tod_load_value;
  logic regs_time_tod_step;
  tod_step_t regs_time_tod_step_value;
  logic regs_time_convert_valid;
  tod_t regs_time_convert_tod;
  logic time_regs_convert_ready;
  logic time_regs_convert_valid;
  lt_t time_regs_convert_lt;
  logic time_regs_convert_error;
  fine_incr_t time_regs_incr;
  logic time_regs_busy;
  lt_t time_lt;
  lt_t time_lt_next;
  bt_t time_bt_now;
  bt_t time_bt_next;
  bt_t time_bt_setup;
  bt_t time_bt_period;
  byte_time_t [NUM_PORTS-1:0] time_byte_time;
  tod_t time_tod;
  ts_t time_mac_lt;
  logic regs_pon_pattern_write;
  pattern_index_t regs_pon_pattern_index;
  pon_pattern_t regs_pon_pattern;
  lead_t regs_pon_lead;
  logic pon_regs_pattern_ready;
  logic pon_regs_commit_refused = 1'b0;
  logic [NUM_PON_PATTERNS-1:0] pon_regs_active = '0;
  logic pon_time_convert_valid = 1'b0;
  tod_t pon_time_convert_tod = '0;
  logic time_pon_convert_ready;
  logic time_pon_convert_valid;
  lt_t time_pon_convert_lt;
  logic time_pon_convert_error;
  logic regs_booker_window_write;
  window_write_t regs_booker_window_write_data;
  logic regs_booker_window_commit;
  window_commit_t regs_booker_window_commit_data;
  logic [NUM_PORTS-1:0] booker_regs_window_pending = '0;
  logic pon_stats_late = 1'b0;
  logic pon_stats_skip = 1'b0;
  logic regs_stats_read_valid;
  hfg_regs_pkg::counter_read_t regs_stats_read;
  logic stats_regs_read_valid;
  word_t stats_regs_read_data;
  logic regs_stats_watermark_reset;
  cell_count_t stats_regs_free_cells;
  cell_count_t stats_regs_free_low;
  hfg_regs_pkg::stats_error_t stats_regs_error;

  // Testbench state
  int errors = 0;
  longint unsigned cycle = 0;
  lt_t ring_lt[RING_DEPTH];
  tod_t ring_tod[RING_DEPTH];
  jump_t jumps[$];
  bit tod_monitor_valid = 1'b0;
  lt_t previous_lt;
  tod_t previous_tod;
  wide_t previous_fine_lt;
  logic [7:0] tod_hidden_offset;
  flow_t commit_index[$];
  flow_entry_t commit_entry[$];
  longint unsigned counter_model[NUM_PORTS][NUM_PORT_COUNTERS];
  longint unsigned pon_late_model = 0;
  longint unsigned pon_skip_model = 0;
  bit inject_pon_late = 1'b0;
  bit inject_pon_skip = 1'b0;
  bit inject_pon_refused = 1'b0;
  bit pon_hold_busy = 1'b0;
  longint unsigned posedges = 0;
  longint unsigned command_edges[$];
  incr_t written_nominal;
  word_t written_incr_frac;
  freq_t written_freq;
  byte_time_t written_byte_time[NUM_PORTS];
  word_t written_byte_low[NUM_PORTS];
  incr_change_t incr_changes[$];
  longint unsigned scale_write_cycles[$];
  incr_t effective_nominal;
  freq_t effective_freq;
  wide_t model_fine_lt = 0;
  bit incr_written = 1'b0;
  longint unsigned incr_write_cycle = 0;
  bit pass_running = 1'b0;
  bit pass_stale = 1'b0;
  longint unsigned pass_start_cycle = 0;
  byte_time_t pass_byte_time[NUM_PORTS];
  freq_t pass_freq;
  byte_time_t model_scaled[NUM_PORTS];
  longint unsigned time_checks = 0;
  longint unsigned incr_switches = 0;
  longint unsigned pass_commits = 0;
  longint unsigned incr_switches_expected = 0;
  longint unsigned setup_edge = 0;
  longint unsigned flow_write_cycles[$];
  longint unsigned pon_write_cycles[$];
  pattern_index_t pon_write_index[$];
  pon_pattern_t pon_write_pattern[$];
  int unsigned pon_busy_after_commit = 0;
  int unsigned pon_busy_left = 0;
  longint unsigned regs_accept_cycles[$];
  longint unsigned pon_accept_cycles[$];
  int unsigned pon_answers = 0;
  lt_t pon_answer_lt;
  bit pon_answer_error;
  longint unsigned window_write_cycles[$];
  window_write_t window_writes[$];
  longint unsigned window_commit_cycles[$];
  window_commit_t window_commits[$];
  int traffic_mode = 0;
  int stream_port = 0;
  int stream_counter = 0;
  int stream_amount = 1;
  classifier_event_t [NUM_PORTS-1:0] inject_class = '0;
  buffer_event_t [NUM_PORTS-1:0] inject_buffer = '0;
  mode_event_t [NUM_PORTS-1:0] inject_mode = '0;
  booker_event_t [NUM_PORTS-1:0] inject_booker = '0;
  launcher_event_t [NUM_PORTS-1:0] inject_launch = '0;

  always #(CLOCK_PERIOD / 2.0) clk = ~clk;

  hfg_regs u_regs (
      .clk                           (clk),
      .rst_n                         (rst_n),
      .apb_psel                      (apb_psel),
      .apb_penable                   (apb_penable),
      .apb_pwrite                    (apb_pwrite),
      .apb_paddr                     (apb_paddr),
      .apb_pwdata                    (apb_pwdata),
      .apb_pstrb                     (apb_pstrb),
      .apb_pprot                     (apb_pprot),
      .apb_prdata                    (apb_prdata),
      .apb_pready                    (apb_pready),
      .apb_pslverr                   (apb_pslverr),
      .irq                           (irq),
      .regs_config                   (regs_config),
      .regs_class_flow_write         (regs_class_flow_write),
      .regs_class_flow_index         (regs_class_flow_index),
      .regs_class_flow_entry         (regs_class_flow_entry),
      .regs_time_byte_time           (regs_time_byte_time),
      .regs_time_byte_time_write     (regs_time_byte_time_write),
      .regs_time_incr                (regs_time_incr),
      .regs_time_incr_write          (regs_time_incr_write),
      .regs_time_freq                (regs_time_freq),
      .regs_time_freq_write          (regs_time_freq_write),
      .regs_time_tod_load            (regs_time_tod_load),
      .regs_time_tod_load_value      (regs_time_tod_load_value),
      .regs_time_tod_step            (regs_time_tod_step),
      .regs_time_tod_step_value      (regs_time_tod_step_value),
      .regs_time_convert_valid       (regs_time_convert_valid),
      .regs_time_convert_tod         (regs_time_convert_tod),
      .time_regs_convert_ready       (time_regs_convert_ready),
      .time_regs_convert_valid       (time_regs_convert_valid),
      .time_regs_convert_lt          (time_regs_convert_lt),
      .time_regs_convert_error       (time_regs_convert_error),
      .time_regs_incr                (time_regs_incr),
      .time_regs_busy                (time_regs_busy),
      .time_lt                       (time_lt),
      .time_tod                      (time_tod),
      .time_byte_time                (time_byte_time),
      .regs_pon_pattern_write        (regs_pon_pattern_write),
      .regs_pon_pattern_index        (regs_pon_pattern_index),
      .regs_pon_pattern              (regs_pon_pattern),
      .regs_pon_lead                 (regs_pon_lead),
      .pon_regs_pattern_ready        (pon_regs_pattern_ready),
      .pon_regs_commit_refused       (pon_regs_commit_refused),
      .pon_regs_active               (pon_regs_active),
      .regs_booker_window_write      (regs_booker_window_write),
      .regs_booker_window_write_data (regs_booker_window_write_data),
      .regs_booker_window_commit     (regs_booker_window_commit),
      .regs_booker_window_commit_data(regs_booker_window_commit_data),
      .booker_regs_window_pending    (booker_regs_window_pending),
      .regs_stats_read_valid         (regs_stats_read_valid),
      .regs_stats_read               (regs_stats_read),
      .stats_regs_read_valid         (stats_regs_read_valid),
      .stats_regs_read_data          (stats_regs_read_data),
      .regs_stats_watermark_reset    (regs_stats_watermark_reset),
      .stats_regs_free_cells         (stats_regs_free_cells),
      .stats_regs_free_low           (stats_regs_free_low),
      .stats_regs_error              (stats_regs_error)
  );

  hfg_time_base u_time (
      .clk                      (clk),
      .rst_n                    (rst_n),
      .regs_time_byte_time      (regs_time_byte_time),
      .regs_time_byte_time_write(regs_time_byte_time_write),
      .regs_time_incr           (regs_time_incr),
      .regs_time_incr_write     (regs_time_incr_write),
      .regs_time_freq           (regs_time_freq),
      .regs_time_freq_write     (regs_time_freq_write),
      .regs_time_tod_load       (regs_time_tod_load),
      .regs_time_tod_load_value (regs_time_tod_load_value),
      .regs_time_tod_step       (regs_time_tod_step),
      .regs_time_tod_step_value (regs_time_tod_step_value),
      .regs_time_convert_valid  (regs_time_convert_valid),
      .regs_time_convert_tod    (regs_time_convert_tod),
      .time_regs_convert_ready  (time_regs_convert_ready),
      .time_regs_convert_valid  (time_regs_convert_valid),
      .time_regs_convert_lt     (time_regs_convert_lt),
      .time_regs_convert_error  (time_regs_convert_error),
      .pon_time_convert_valid   (pon_time_convert_valid),
      .pon_time_convert_tod     (pon_time_convert_tod),
      .time_pon_convert_ready   (time_pon_convert_ready),
      .time_pon_convert_valid   (time_pon_convert_valid),
      .time_pon_convert_lt      (time_pon_convert_lt),
      .time_pon_convert_error   (time_pon_convert_error),
      .time_regs_incr           (time_regs_incr),
      .time_regs_busy           (time_regs_busy),
      .time_lt                  (time_lt),
      .time_lt_next             (time_lt_next),
      .time_bt_now              (time_bt_now),
      .time_bt_next             (time_bt_next),
      .time_bt_setup            (time_bt_setup),
      .time_bt_period           (time_bt_period),
      .time_byte_time           (time_byte_time),
      .time_tod                 (time_tod),
      .time_mac_lt              (time_mac_lt)
  );

  hfg_stats u_stats (
      .clk                       (clk),
      .rst_n                     (rst_n),
      .class_stats_event         (class_event),
      .buffer_stats_event        (buffer_event),
      .mode_stats_event          (mode_event),
      .booker_stats_event        (booker_event),
      .launch_stats_event        (launch_event),
      .buffer_free_cells         (free_cells),
      .pon_stats_late            (pon_stats_late),
      .pon_stats_skip            (pon_stats_skip),
      .regs_stats_read_valid     (regs_stats_read_valid),
      .regs_stats_read           (regs_stats_read),
      .stats_regs_read_valid     (stats_regs_read_valid),
      .stats_regs_read_data      (stats_regs_read_data),
      .regs_stats_watermark_reset(regs_stats_watermark_reset),
      .stats_regs_free_cells     (stats_regs_free_cells),
      .stats_regs_free_low       (stats_regs_free_low),
      .stats_regs_error          (stats_regs_error)
  );

  // ---------------------------------------------------------------------------------------------
  // Checks and helpers

  function automatic void check(bit condition, string message);
    if (!condition) begin
      errors++;
      $error("%0t: %s", $time, message);
    end
  endfunction

  function automatic longint header(string name);
    longint value;
    value = hfg_header_value(name);
    if (value < 0) begin
      errors++;
      $error("register header lacks %s", name);
    end
    return value;
  endfunction

  // ToD as signed 2^-32 ns since the epoch
  function automatic wide_t tod_linear(tod_t tod);
    return ((wide_t'(tod.sec) * NS_SECOND + wide_t'(tod.ns)) <<< 32) + wide_t'(tod.frac);
  endfunction

  function automatic wide_t lt_linear(lt_t lt);
    return (wide_t'(lt.ns) <<< 32) + wide_t'(lt.frac);
  endfunction

  function automatic tod_t tod_from_linear(wide_t linear);
    tod_t  tod;
    wide_t ns_total;
    ns_total = linear >>> 32;
    tod.frac = linear[31:0];
    tod.sec  = TOD_SEC_W'(ns_total / NS_SECOND);
    tod.ns   = TOD_NS_W'(ns_total % NS_SECOND);
    return tod;
  endfunction

  // Effective increment at 2^-40 ns: rounded half up and saturated
  function automatic wide_t model_incr(incr_t nominal, freq_t freq);
    wide_t base;
    wide_t increment;
    base = wide_t'({nominal.ns, nominal.frac});
    increment = (base <<< 8) + ((base * wide_t'($signed(freq)) + (wide_t'(1) <<< 31)) >>> 32);
    if (increment >= (wide_t'(1) <<< 44)) increment = (wide_t'(1) <<< 44) - 1;
    return increment;
  endfunction

  // Scaled byte time with its headroom: rounded up at 2^-40 ns and saturated
  function automatic wide_t model_byte_time(byte_time_t byte_time, freq_t freq);
    wide_t scaled;
    wide_t scale;
    scale  = wide_t'($signed(freq)) + (wide_t'(1) <<< SPEC_HEADROOM_SHIFT);
    scaled = wide_t'(byte_time) + ((wide_t'(byte_time) * scale + TWO_40 - 1) >>> 40);
    if (scaled >= TWO_40) scaled = TWO_40 - 1;
    return scaled;
  endfunction

  // Record time every cycle and follow the ToD against LT. Both add the same increment at
  // 2^-40 ns, but a load clears the ToD bits below 2^-32 ns, so the ToD advance is taken from
  // its own hidden bits, which trail those of the LT model by a fixed offset after a load.
  always @(negedge clk) begin
    cycle <= cycle + 1;
    if (!rst_n) begin
      tod_monitor_valid <= 1'b0;
      tod_hidden_offset <= '0;
    end else begin
      ring_lt[cycle%RING_DEPTH]  <= time_lt;
      ring_tod[cycle%RING_DEPTH] <= time_tod;
      if (tod_monitor_valid) begin
        wide_t lt_delta;
        wide_t tod_delta;
        wide_t tod_hidden;
        wide_t expected_delta;
        lt_delta  = lt_linear(time_lt) - lt_linear(previous_lt);
        tod_delta = tod_linear(time_tod) - tod_linear(previous_tod);
        if (tod_delta < -(TOD_SPAN >>> 1)) tod_delta += TOD_SPAN;
        if (tod_delta > (TOD_SPAN >>> 1)) tod_delta -= TOD_SPAN;
        tod_hidden = wide_t'(8'(previous_fine_lt[7:0] - tod_hidden_offset));
        expected_delta = (tod_hidden + model_fine_lt - previous_fine_lt) >>> 8;
        if (tod_delta != expected_delta) begin
          if (jumps.size() == 0) begin
            check(0, $sformatf(
                  "unexpected ToD change %0d, expected %0d with LT %0d (%h to %h)",
                  tod_delta,
                  expected_delta,
                  lt_delta,
                  previous_tod,
                  time_tod
                  ));
          end else begin
            jump_t jump;
            longint unsigned command_edge;
            jump = jumps.pop_front();
            command_edge = (command_edges.size() != 0) ? command_edges.pop_front() : 0;
            check(
                posedges - command_edge == ((jump.kind == JUMP_LOAD) ? SPEC_LOAD_LATENCY :
                                              SPEC_STEP_LATENCY),
                $sformatf(
                "ToD %s landed %0d cycles after its command",
                (jump.kind == JUMP_LOAD) ? "load" : "step",
                posedges - command_edge
                ));
            if (jump.kind == JUMP_LOAD) begin
              check(time_tod == jump.load, $sformatf(
                    "ToD after load %h, expected %h", time_tod, jump.load));
              tod_hidden_offset <= model_fine_lt[7:0];
            end else begin
              check(tod_delta - expected_delta == jump.step, $sformatf(
                    "ToD step %0d, expected %0d", tod_delta - expected_delta, jump.step));
            end
          end
        end
      end
      tod_monitor_valid <= 1'b1;
      previous_lt       <= time_lt;
      previous_tod      <= time_tod;
      previous_fine_lt  <= model_fine_lt;
    end
  end

  // Merge the strobed bytes of a write into a register value
  function automatic word_t merge_strobes(word_t old_value, word_t data, logic [3:0] strb);
    word_t merged;
    merged = old_value;
    for (int lane = 0; lane < 4; lane++) begin
      if (strb[lane]) merged[8*lane+:8] = data[8*lane+:8];
    end
    return merged;
  endfunction

  // Put the time base model back to its reset state
  function automatic void reset_time_model();
    byte_time_t default_byte_time;
    default_byte_time = 40'(header("PORT_BYTE_TIME_HI_RESET") << 32 |
                            header("PORT_BYTE_TIME_LO_RESET"));
    written_nominal = '{ns: 4'(header("TIME_INCR_NS_RESET")),
                        frac: 32'(header("TIME_INCR_FRAC_RESET"))};
    written_incr_frac = written_nominal.frac;
    written_freq = '0;
    effective_nominal = written_nominal;
    effective_freq = '0;
    for (int port = 0; port < NUM_PORTS; port++) begin
      written_byte_time[port] = default_byte_time;
      written_byte_low[port]  = default_byte_time[31:0];
      model_scaled[port]      = 40'(model_byte_time(default_byte_time, '0));
    end
    incr_changes.delete();
    scale_write_cycles.delete();
    model_fine_lt = 0;
    incr_written  = 1'b0;
    pass_running  = 1'b0;
    pass_stale    = 1'b0;
  endfunction

  // Follow a completed write of a time base register, in the cycle of its PREADY
  function automatic void note_time_write(int unsigned address, word_t data, logic [3:0] strb);
    longint unsigned ready;
    ready = posedges;
    if (address == header("TIME_INCR_FRAC")) begin
      written_incr_frac = merge_strobes(written_incr_frac, data, strb);
    end else if (address == header("TIME_INCR_NS")) begin
      written_nominal.ns   = 4'(merge_strobes(word_t'(written_nominal.ns), data, strb));
      written_nominal.frac = written_incr_frac;
      incr_changes.push_back('{ready, written_nominal, written_freq});
      incr_written     = 1'b1;
      incr_write_cycle = ready;
    end else if (address == header("TIME_FREQ")) begin
      written_freq = freq_t'(merge_strobes(word_t'(written_freq), data, strb));
      incr_changes.push_back('{ready, written_nominal, written_freq});
      scale_write_cycles.push_back(ready);
      incr_written     = 1'b1;
      incr_write_cycle = ready;
    end else begin
      for (int port = 0; port < NUM_PORTS; port++) begin
        if (address == port_address("PORT_BYTE_TIME_LO", port)) begin
          written_byte_low[port] = merge_strobes(written_byte_low[port], data, strb);
        end else if (address == port_address("PORT_BYTE_TIME_HI", port)) begin
          written_byte_time[port] = {
            8'(merge_strobes(word_t'(written_byte_time[port][39:32]), data, strb)),
            written_byte_low[port]
          };
          scale_write_cycles.push_back(ready);
        end
      end
    end
  endfunction

  // Check LT, the scaled byte times and update busy in every cycle against the specification.
  // At a rising edge the signals still hold the cycle that ends there, whose writes are noted.
  always @(posedge clk) begin
    longint unsigned current;
    bit              written;
    bit              running;
    bit              start;
    bit              busy;
    wide_t           increment;
    current = posedges;
    if (!rst_n) begin
      reset_time_model();
    end else begin
      time_checks++;
      check(lt_linear(time_lt) == ((model_fine_lt >>> 8) & ((wide_t'(1) <<< 80) - 1)), $sformatf(
            "LT %h in cycle %0d, model %h", lt_linear(time_lt), current, model_fine_lt >>> 8));

      // Byte time passes
      written = 1'b0;
      while (scale_write_cycles.size() != 0 && scale_write_cycles[0] <= current) begin
        written = 1'b1;
        void'(scale_write_cycles.pop_front());
      end
      running = pass_running && current > pass_start_cycle &&
          current < pass_start_cycle + SPEC_PASS_CYCLES;
      start = (written || pass_stale) && !running;
      busy = start || running ||
          (incr_written && current - incr_write_cycle < SPEC_INCR_LATENCY);
      check(time_regs_busy == busy, $sformatf(
            "update busy %0d in cycle %0d, model %0d", time_regs_busy, current, busy));
      for (int port = 0; port < NUM_PORTS; port++) begin
        check(time_byte_time[port] == model_scaled[port], $sformatf(
              "port %0d scaled byte time %h in cycle %0d, model %h",
              port,
              time_byte_time[port],
              current,
              model_scaled[port]
              ));
      end
      if (running && written) pass_stale = 1'b1;
      if (start) begin
        pass_stale       = 1'b0;
        pass_running     = 1'b1;
        pass_start_cycle = current;
        pass_byte_time   = written_byte_time;
        pass_freq        = written_freq;
      end
      if (pass_running && current + 1 == pass_start_cycle + SPEC_PASS_CYCLES) begin
        for (int port = 0; port < NUM_PORTS; port++) begin
          model_scaled[port] = 40'(model_byte_time(pass_byte_time[port], pass_freq));
        end
        pass_running = 1'b0;
        pass_commits++;
      end

      // The increment of the next cycle comes from writes at least eleven cycles old
      increment = model_incr(effective_nominal, effective_freq);
      while (incr_changes.size() != 0 &&
             incr_changes[0].ready + SPEC_INCR_LATENCY <= current + 1) begin
        effective_nominal = incr_changes[0].nominal;
        effective_freq    = incr_changes[0].freq;
        void'(incr_changes.pop_front());
      end
      if (model_incr(effective_nominal, effective_freq) != increment) incr_switches++;
      model_fine_lt = model_fine_lt + model_incr(effective_nominal, effective_freq);
    end
  end

  // Count rising edges, so that a monitor and a task agree on which edge samples a signal
  always @(posedge clk) begin
    posedges <= posedges + 1;
  end

  // Collect flow and PON commits and conversion handshakes
  always @(posedge clk) begin
    if (rst_n && regs_class_flow_write) begin
      commit_index.push_back(regs_class_flow_index);
      commit_entry.push_back(regs_class_flow_entry);
      flow_write_cycles.push_back(posedges);
    end
    if (rst_n && regs_pon_pattern_write) begin
      check(pon_regs_pattern_ready, "PON commit presented while the scheduler was busy");
      pon_write_cycles.push_back(posedges);
      pon_write_index.push_back(regs_pon_pattern_index);
      pon_write_pattern.push_back(regs_pon_pattern);
    end
    if (rst_n && (regs_time_tod_load || regs_time_tod_step)) begin
      command_edges.push_back(posedges);
    end
    if (rst_n && regs_booker_window_write) begin
      window_write_cycles.push_back(posedges);
      window_writes.push_back(regs_booker_window_write_data);
    end
    if (rst_n && regs_booker_window_commit) begin
      window_commit_cycles.push_back(posedges);
      window_commits.push_back(regs_booker_window_commit_data);
    end
    if (rst_n && regs_time_convert_valid && time_regs_convert_ready) begin
      regs_accept_cycles.push_back(posedges);
    end
    if (rst_n && pon_time_convert_valid && time_pon_convert_ready) begin
      pon_accept_cycles.push_back(posedges);
    end
    if (rst_n && time_pon_convert_valid) begin
      pon_answers <= pon_answers + 1;
      pon_answer_lt <= time_pon_convert_lt;
      pon_answer_error <= time_pon_convert_error;
    end
  end

  // PON scheduler model: busy for a while after each commit, or while a test holds it
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pon_busy_left <= 0;
    end else if (regs_pon_pattern_write) begin
      pon_busy_left <= pon_busy_after_commit;
    end else if (pon_busy_left != 0) begin
      pon_busy_left <= pon_busy_left - 1;
    end
  end

  assign pon_regs_pattern_ready = !pon_hold_busy && (pon_busy_left == 0);

  // Drive statistics events, and single events that a test injects
  always @(negedge clk) begin
    class_event <= inject_class;
    buffer_event <= inject_buffer;
    mode_event <= inject_mode;
    booker_event <= inject_booker;
    launch_event <= inject_launch;
    pon_stats_late <= inject_pon_late;
    pon_stats_skip <= inject_pon_skip;
    pon_regs_commit_refused <= inject_pon_refused;
    inject_class = '0;
    inject_buffer = '0;
    inject_mode = '0;
    inject_booker = '0;
    inject_launch = '0;
    inject_pon_late = 1'b0;
    inject_pon_skip = 1'b0;
    inject_pon_refused = 1'b0;
    if (rst_n && traffic_mode == 1) begin
      classifier_event_t [NUM_PORTS-1:0] class_next;
      buffer_event_t [NUM_PORTS-1:0] buffer_next;
      mode_event_t [NUM_PORTS-1:0] mode_next;
      booker_event_t [NUM_PORTS-1:0] booker_next;
      launcher_event_t [NUM_PORTS-1:0] launch_next;
      logic [NUM_PORT_COUNTERS-1:0] bits;
      logic class_runt;
      for (int port = 0; port < NUM_PORTS; port++) begin
        for (int counter = 0; counter < NUM_PORT_COUNTERS; counter++) begin
          bits[counter] = ($urandom_range(7) == 0);
        end
        class_runt = ($urandom_range(3) == 0);

        // Every field of every event struct is random, and only the counted fields count
        class_next[port] =
            classifier_event_t'($bits(classifier_event_t)'({$urandom(), $urandom()}));
        buffer_next[port] = buffer_event_t'($bits(buffer_event_t)'($urandom()));
        mode_next[port] = mode_event_t'($bits(mode_event_t)'($urandom()));
        booker_next[port] = booker_event_t'($bits(booker_event_t)'($urandom()));
        launch_next[port] = launcher_event_t'($bits(launcher_event_t)'({$urandom(), $urandom()}));
        class_next[port].rx_frame = bits[0];
        class_next[port].rx_bytes = frame_len_t'($urandom_range(16383, 1));
        class_next[port].fcs_error = bits[2];
        class_next[port].lookup_miss = bits[3];
        class_next[port].flow_drop = bits[4];
        class_next[port].runt_drop = class_runt;
        class_next[port].admit_drop = bits[24];
        buffer_next[port].no_cell_drop = bits[5];
        buffer_next[port].overflow_drop = bits[6];
        buffer_next[port].tap_fault = bits[7];
        mode_next[port].cut_through = bits[8];
        mode_next[port].store_forward = bits[9];
        mode_next[port].fcs_drop = bits[10];
        mode_next[port].runt_drop = bits[11];
        mode_next[port].oversize_drop = bits[12];
        mode_next[port].reserve_drop = bits[13];
        mode_next[port].disabled_drop = bits[14];
        launch_next[port].ct_bad_tail_drop = bits[15];
        booker_next[port].queue_full_drop = bits[16];
        booker_next[port].no_gap_drop = bits[17];
        booker_next[port].commit_refused = bits[18];
        launch_next[port].tx_frame = bits[19];
        launch_next[port].tx_bytes = frame_len_t'($urandom_range(16383, 1));
        launch_next[port].stomp = bits[21];
        launch_next[port].late_launch = bits[22];
        launch_next[port].late_drop = bits[23];
        for (int counter = 0; counter < NUM_PORT_COUNTERS; counter++) begin
          if (counter == 1) begin
            if (bits[0]) counter_model[port][1] += class_next[port].rx_bytes;
          end else if (counter == 20) begin
            if (bits[19]) counter_model[port][20] += launch_next[port].tx_bytes;
          end else if (bits[counter]) begin
            counter_model[port][counter]++;
          end
        end

        // Runts found at the header and at the tail both count
        counter_model[port][11] += class_runt;
      end
      class_event  <= class_next;
      buffer_event <= buffer_next;
      mode_event   <= mode_next;
      booker_event <= booker_next;
      launch_event <= launch_next;
      begin
        bit late;
        bit skip;
        late = ($urandom_range(3) == 0);
        skip = ($urandom_range(3) == 0);
        pon_stats_late <= late;
        pon_stats_skip <= skip;
        pon_late_model += late;
        pon_skip_model += skip;
      end
    end else if (rst_n && traffic_mode == 2) begin
      classifier_event_t [NUM_PORTS-1:0] class_next;
      launcher_event_t [NUM_PORTS-1:0] launch_next;
      mode_event_t [NUM_PORTS-1:0] mode_next;
      class_next  = '0;
      launch_next = '0;
      mode_next   = '0;
      unique case (stream_counter)
        1: begin
          class_next[stream_port].rx_frame = 1'b1;
          class_next[stream_port].rx_bytes = frame_len_t'(stream_amount);
          counter_model[stream_port][0]++;
          counter_model[stream_port][1] += longint'(stream_amount);
        end
        11: begin
          class_next[stream_port].runt_drop = 1'b1;
          mode_next[stream_port].runt_drop  = 1'b1;
          counter_model[stream_port][11] += 2;
        end
        20: begin
          launch_next[stream_port].tx_frame = 1'b1;
          launch_next[stream_port].tx_bytes = frame_len_t'(stream_amount);
          counter_model[stream_port][19]++;
          counter_model[stream_port][20] += longint'(stream_amount);
        end
        default: begin
          mode_next[stream_port].store_forward = 1'b1;
          counter_model[stream_port][9]++;
        end
      endcase
      class_event  <= class_next;
      launch_event <= launch_next;
      mode_event   <= mode_next;
    end
  end

  // ---------------------------------------------------------------------------------------------
  // APB master

  task automatic apb_transfer(input bit write, input int unsigned address, input word_t wdata,
                              input logic [3:0] strb, output word_t rdata, output bit slverr,
                              output int unsigned waits);
    @(negedge clk);
    setup_edge  = posedges;
    apb_psel    = 1'b1;
    apb_penable = 1'b0;
    apb_pwrite  = write;
    apb_paddr   = APB_ADDR_W'(address);
    apb_pwdata  = wdata;
    apb_pstrb   = strb;
    @(negedge clk);
    apb_penable = 1'b1;
    waits = 0;
    while (!apb_pready) begin
      @(negedge clk);
      waits++;
      if (waits > APB_TIMEOUT) begin
        $fatal(1, "APB transfer to %h never completed", address);
      end
    end
    rdata  = apb_prdata;
    slverr = apb_pslverr;
    if (write && !slverr) note_time_write(address, wdata, strb);
    @(negedge clk);
    apb_psel    = 1'b0;
    apb_penable = 1'b0;
  endtask

  task automatic apb_write(input int unsigned address, input word_t data,
                           input bit expect_error = 0, input logic [3:0] strb = 4'hF);
    word_t       rdata;
    bit          slverr;
    int unsigned waits;
    apb_transfer(1'b1, address, data, strb, rdata, slverr, waits);
    check(slverr == expect_error, $sformatf(
          "write %h to %h: PSLVERR %0d, expected %0d", data, address, slverr, expect_error));
  endtask

  task automatic apb_read(input int unsigned address, output word_t data,
                          input bit expect_error = 0);
    bit          slverr;
    int unsigned waits;
    apb_transfer(1'b0, address, '0, 4'h0, data, slverr, waits);
    check(slverr == expect_error, $sformatf(
          "read %h: PSLVERR %0d, expected %0d", address, slverr, expect_error));
  endtask

  task automatic expect_read(input int unsigned address, input word_t expected, input string what);
    word_t data;
    apb_read(address, data);
    check(data == expected, $sformatf(
          "%s at %h reads %h, expected %h", what, address, data, expected));
  endtask

  task automatic wait_cycles(input int unsigned count);
    repeat (count) @(negedge clk);
  endtask

  // Poll a status bit until it reads as the given value
  task automatic wait_status(input word_t mask, input bit value, input string what);
    word_t data;
    for (int attempt = 0; attempt < 200; attempt++) begin
      apb_read(header("TIME_STATUS"), data);
      if (((data & mask) != 0) == value) return;
    end
    check(0, $sformatf("time status never showed %s", what));
  endtask

  // ---------------------------------------------------------------------------------------------
  // Register model

  function automatic int unsigned port_address(string name, int port);
    return int'(header(name)) + port * int'(header("PORT_STRIDE"));
  endfunction

  function automatic int unsigned counter_address(int port, int counter, bit high);
    return int'(header("COUNTER_BASE")) + port * int'(header("COUNTER_PORT_STRIDE")) +
        counter * int'(header("COUNTER_STRIDE")) + (high ? int'(header("COUNTER_HI_OFFSET")) : 0);
  endfunction

  function automatic int unsigned model_address(register_t register);
    return (register.port < 0) ? int'(header(register.name)) :
        port_address(register.name, register.port);
  endfunction

  // Registers from the register map, with reset values, access types and writable bits
  function automatic void build_model(ref register_t model[$]);
    wide_t default_incr;
    word_t reserve_mask;
    byte_time_t default_scaled;
    default_incr = model_incr('{ns: 4'(header("TIME_INCR_NS_RESET")),
                                frac: 32'(header("TIME_INCR_FRAC_RESET"))}, '0);
    default_scaled = 40'(model_byte_time(
        40'(header("PORT_BYTE_TIME_HI_RESET") << 32 | header("PORT_BYTE_TIME_LO_RESET")), '0));
    reserve_mask = word_t'((64'd1 << CELL_COUNT_W) - 1);
    model.delete();
    model.push_back('{"ID", -1, word_t'(header("ID_VALUE")), RO, '0, 1});
    model.push_back('{"VERSION", -1, word_t'(header("VERSION_VALUE")), RO, '0, 1});
    model.push_back('{"BUILD", -1, {16'(NUM_FLOWS), 8'(NUM_WINDOWS), 8'(NUM_PORTS)}, RO, '0, 1});
    model.push_back('{"BUILD_CELLS", -1, {8'h00, 8'(NUM_PON_PATTERNS), 16'(NUM_CELLS)}, RO, '0, 1});
    model.push_back('{"SCRATCH", -1, '0, RW, '1, 1});
    model.push_back('{"ERROR_STATUS", -1, '0, W1C, SPEC_ERROR_MASK, 0});
    model.push_back('{"ERROR_ENABLE", -1, '0, RW, SPEC_ERROR_MASK, 1});
    model.push_back('{"CT_LATENCY", -1, SPEC_CT_LATENCY_RESET, RW, '1, 0});
    model.push_back('{"SF_LATENCY", -1, SPEC_SF_LATENCY_RESET, RW, '1, 1});
    model.push_back('{"MIN_LATENCY", -1, SPEC_MIN_LATENCY_RESET, RW, '1, 1});
    model.push_back('{"PTP_MARGIN", -1, SPEC_PTP_MARGIN_RESET, RW, '1, 1});
    model.push_back('{"GUARD_BAND", -1, '0, RW, '1, 1});
    model.push_back('{"PROTECTED_RESERVE", -1, SPEC_PROTECTED_RESERVE_RESET, RW, reserve_mask, 1});
    model.push_back('{"CLASS_TABLE", -1, '0, RW, 32'hFFFF, 1});
    model.push_back('{"TIME_INCR_FRAC", -1, word_t'(header("TIME_INCR_FRAC_RESET")), RW, '1, 0});
    model.push_back('{"TIME_INCR_NS", -1, word_t'(header("TIME_INCR_NS_RESET")), RW, 32'hF, 0});
    model.push_back('{"TIME_FREQ", -1, '0, RW, '1, 0});
    model.push_back('{"TIME_STATUS", -1, '0, RO, '0, 0});
    model.push_back('{"TIME_INCR_EFF_LO", -1, default_incr[31:0], RO, '0, 1});
    model.push_back('{"TIME_INCR_EFF_HI", -1, word_t'(default_incr[63:32]), RO, '0, 1});
    model.push_back('{"TIME_COMMAND", -1, '0, WO, '0, 0});
    model.push_back('{"TOD_LOAD_FRAC", -1, '0, RW, '1, 1});
    model.push_back('{"TOD_LOAD_NS", -1, '0, RW, 32'h3FFF_FFFF, 0});
    model.push_back('{"TOD_LOAD_SEC_LO", -1, '0, RW, '1, 1});
    model.push_back('{"TOD_LOAD_SEC_HI", -1, '0, RW, 32'hFFFF, 1});
    model.push_back('{"TOD_STEP_FRAC", -1, '0, RW, '1, 1});
    model.push_back('{"TOD_STEP_NS", -1, '0, RW, '1, 0});
    model.push_back('{"SNAP_TOD_FRAC", -1, '0, RO, '0, 0});
    model.push_back('{"SNAP_TOD_NS", -1, '0, RO, '0, 0});
    model.push_back('{"SNAP_TOD_SEC_LO", -1, '0, RO, '0, 0});
    model.push_back('{"SNAP_TOD_SEC_HI", -1, '0, RO, '0, 0});
    model.push_back('{"SNAP_LT_FRAC", -1, '0, RO, '0, 0});
    model.push_back('{"SNAP_LT_NS_LO", -1, '0, RO, '0, 0});
    model.push_back('{"SNAP_LT_NS_HI", -1, '0, RO, '0, 0});
    model.push_back('{"CONV_TOD_FRAC", -1, '0, RW, '1, 1});
    model.push_back('{"CONV_TOD_NS", -1, '0, RW, 32'h3FFF_FFFF, 0});
    model.push_back('{"CONV_TOD_SEC_LO", -1, '0, RW, '1, 1});
    model.push_back('{"CONV_TOD_SEC_HI", -1, '0, RW, 32'hFFFF, 1});
    model.push_back('{"CONV_LT_FRAC", -1, '0, RO, '0, 0});
    model.push_back('{"CONV_LT_NS_LO", -1, '0, RO, '0, 0});
    model.push_back('{"CONV_LT_NS_HI", -1, '0, RO, '0, 0});
    for (int port = 0; port < NUM_PORTS; port++) begin
      model.push_back('{"PORT_CTRL", port, word_t'(header("PORT_CTRL_RESET")), RW, 32'h3F01, 1});
      model.push_back('{"PORT_BYTE_TIME_LO", port, word_t'(header("PORT_BYTE_TIME_LO_RESET")), RW,
                      '1, 0});
      model.push_back('{"PORT_BYTE_TIME_HI", port, word_t'(header("PORT_BYTE_TIME_HI_RESET")), RW,
                      32'hFF, 0});
      model.push_back('{"PORT_INGRESS_LATENCY", port, '0, RW, '1, 1});
      model.push_back('{"PORT_EGRESS_LATENCY", port, '0, RW, '1, 1});
      model.push_back('{"PORT_SCALED_LO", port, default_scaled[31:0], RO, '0, 0});
      model.push_back('{"PORT_SCALED_HI", port, word_t'(default_scaled[39:32]), RO, '0, 0});
    end
    model.push_back('{"FLOW_INDEX", -1, '0, RW, word_t'(NUM_FLOWS - 1), 1});
    model.push_back('{"FLOW_DA_LO", -1, '0, RW, '1, 1});
    model.push_back('{"FLOW_DA_HI", -1, '0, RW, 32'hFFFF, 1});
    model.push_back('{"FLOW_MATCH", -1, '0, RW, 32'hFFFF_0FFF, 1});
    model.push_back('{"FLOW_PORTS", -1, '0, RW, 32'h0F0F, 0});
    model.push_back('{"FLOW_ACTION", -1, '0, RW, 32'h3FFF_0731, 0});
    model.push_back('{"FLOW_COMMIT", -1, '0, WO, '0, 0});
    model.push_back('{"FREE_CELLS", -1, word_t'(NUM_CELLS), RO, '0, 0});
    model.push_back('{"FREE_CELLS_LOW", -1, word_t'(NUM_CELLS), RO, '0, 0});
    model.push_back('{"STATS_COMMAND", -1, '0, WO, '0, 0});
    model.push_back('{"PON_LEAD", -1, '0, RW, 32'h3FFF_FFFF, 1});
    model.push_back('{"PON_STATUS", -1, '0, RO, '0, 0});
    model.push_back('{"PON_INDEX", -1, '0, RW, word_t'((1 << SPEC_PATTERN_INDEX_W) - 1), 1});
    model.push_back('{"PON_CTRL", -1, '0, RW, 32'hFFFF_0001, 1});
    model.push_back('{"PON_PERIOD_FRAC", -1, '0, RW, '1, 1});
    model.push_back('{"PON_PERIOD_NS", -1, '0, RW, '1, 1});
    model.push_back('{"PON_OFFSET", -1, '0, RW, '1, 1});
    model.push_back('{"PON_BYTES", -1, '0, RW, 32'h00FF_FFFF, 1});
    model.push_back('{"PON_BASE_FRAC", -1, '0, RW, '1, 1});
    model.push_back('{"PON_BASE_NS", -1, '0, RW, 32'h3FFF_FFFF, 0});
    model.push_back('{"PON_BASE_SEC_LO", -1, '0, RW, '1, 1});
    model.push_back('{"PON_BASE_SEC_HI", -1, '0, RW, 32'hFFFF, 1});
    model.push_back('{"PON_COMMIT", -1, '0, WO, '0, 0});
    model.push_back('{"WINDOW_PORT", -1, '0, RW, '1, 0});
    model.push_back('{"WINDOW_INDEX", -1, '0, RW, word_t'(NUM_WINDOWS - 1), 1});
    model.push_back('{"WINDOW_START", -1, '0, RW, SPEC_WINDOW_NS_MASK, 1});
    model.push_back('{"WINDOW_STOP", -1, '0, RW, SPEC_WINDOW_NS_MASK, 1});
    model.push_back('{"WINDOW_WRITE", -1, '0, WO, '0, 0});
    model.push_back('{"WINDOW_STATUS", -1, '0, RO, '0, 0});
    model.push_back('{"WINDOW_CYCLE_TIME", -1, '0, RW, SPEC_WINDOW_NS_MASK, 1});
    model.push_back('{"WINDOW_COUNT", -1, '0, RW, '1, 0});
    model.push_back('{"WINDOW_BASE_FRAC", -1, '0, RW, '1, 1});
    model.push_back('{"WINDOW_BASE_NS", -1, '0, RW, 32'h3FFF_FFFF, 0});
    model.push_back('{"WINDOW_BASE_SEC_LO", -1, '0, RW, '1, 1});
    model.push_back('{"WINDOW_BASE_SEC_HI", -1, '0, RW, 32'hFFFF, 1});
    model.push_back('{"WINDOW_COMMIT", -1, '0, WO, '0, 0});
  endfunction

  // RTL map entry for a header name
  function automatic longint rtl_value(string name);
    import hfg_regs_pkg::*;
    case (name)
      "ID": return ADDR_ID;
      "VERSION": return ADDR_VERSION;
      "BUILD": return ADDR_BUILD;
      "BUILD_CELLS": return ADDR_BUILD_CELLS;
      "SCRATCH": return ADDR_SCRATCH;
      "ERROR_STATUS": return ADDR_ERROR_STATUS;
      "ERROR_ENABLE": return ADDR_ERROR_ENABLE;
      "CT_LATENCY": return ADDR_CT_LATENCY;
      "SF_LATENCY": return ADDR_SF_LATENCY;
      "MIN_LATENCY": return ADDR_MIN_LATENCY;
      "PTP_MARGIN": return ADDR_PTP_MARGIN;
      "GUARD_BAND": return ADDR_GUARD_BAND;
      "PROTECTED_RESERVE": return ADDR_PROTECTED_RESERVE;
      "CLASS_TABLE": return ADDR_CLASS_TABLE;
      "TIME_INCR_FRAC": return ADDR_TIME_INCR_FRAC;
      "TIME_INCR_NS": return ADDR_TIME_INCR_NS;
      "TIME_FREQ": return ADDR_TIME_FREQ;
      "TIME_STATUS": return ADDR_TIME_STATUS;
      "TIME_INCR_EFF_LO": return ADDR_TIME_INCR_EFF_LO;
      "TIME_INCR_EFF_HI": return ADDR_TIME_INCR_EFF_HI;
      "TIME_COMMAND": return ADDR_TIME_COMMAND;
      "TOD_LOAD_FRAC": return ADDR_TOD_LOAD_FRAC;
      "TOD_LOAD_NS": return ADDR_TOD_LOAD_NS;
      "TOD_LOAD_SEC_LO": return ADDR_TOD_LOAD_SEC_LO;
      "TOD_LOAD_SEC_HI": return ADDR_TOD_LOAD_SEC_HI;
      "TOD_STEP_FRAC": return ADDR_TOD_STEP_FRAC;
      "TOD_STEP_NS": return ADDR_TOD_STEP_NS;
      "SNAP_TOD_FRAC": return ADDR_SNAP_TOD_FRAC;
      "SNAP_TOD_NS": return ADDR_SNAP_TOD_NS;
      "SNAP_TOD_SEC_LO": return ADDR_SNAP_TOD_SEC_LO;
      "SNAP_TOD_SEC_HI": return ADDR_SNAP_TOD_SEC_HI;
      "SNAP_LT_FRAC": return ADDR_SNAP_LT_FRAC;
      "SNAP_LT_NS_LO": return ADDR_SNAP_LT_NS_LO;
      "SNAP_LT_NS_HI": return ADDR_SNAP_LT_NS_HI;
      "CONV_TOD_FRAC": return ADDR_CONV_TOD_FRAC;
      "CONV_TOD_NS": return ADDR_CONV_TOD_NS;
      "CONV_TOD_SEC_LO": return ADDR_CONV_TOD_SEC_LO;
      "CONV_TOD_SEC_HI": return ADDR_CONV_TOD_SEC_HI;
      "CONV_LT_FRAC": return ADDR_CONV_LT_FRAC;
      "CONV_LT_NS_LO": return ADDR_CONV_LT_NS_LO;
      "CONV_LT_NS_HI": return ADDR_CONV_LT_NS_HI;
      "PORT_CTRL": return ADDR_PORT_BASE + PORT_CTRL_OFFSET;
      "PORT_BYTE_TIME_LO": return ADDR_PORT_BASE + PORT_BYTE_TIME_LO_OFFSET;
      "PORT_BYTE_TIME_HI": return ADDR_PORT_BASE + PORT_BYTE_TIME_HI_OFFSET;
      "PORT_INGRESS_LATENCY": return ADDR_PORT_BASE + PORT_INGRESS_LATENCY_OFFSET;
      "PORT_EGRESS_LATENCY": return ADDR_PORT_BASE + PORT_EGRESS_LATENCY_OFFSET;
      "PORT_SCALED_LO": return ADDR_PORT_BASE + PORT_SCALED_LO_OFFSET;
      "PORT_SCALED_HI": return ADDR_PORT_BASE + PORT_SCALED_HI_OFFSET;
      "PORT_STRIDE": return 1 << PORT_STRIDE_W;
      "FLOW_INDEX": return ADDR_FLOW_INDEX;
      "FLOW_DA_LO": return ADDR_FLOW_DA_LO;
      "FLOW_DA_HI": return ADDR_FLOW_DA_HI;
      "FLOW_MATCH": return ADDR_FLOW_MATCH;
      "FLOW_PORTS": return ADDR_FLOW_PORTS;
      "FLOW_ACTION": return ADDR_FLOW_ACTION;
      "FLOW_COMMIT": return ADDR_FLOW_COMMIT;
      "FREE_CELLS": return ADDR_FREE_CELLS;
      "FREE_CELLS_LOW": return ADDR_FREE_CELLS_LOW;
      "STATS_COMMAND": return ADDR_STATS_COMMAND;
      "PON_LATE_LO": return ADDR_PON_LATE_LO;
      "PON_LATE_HI": return ADDR_PON_LATE_HI;
      "PON_SKIP_LO": return ADDR_PON_SKIP_LO;
      "PON_SKIP_HI": return ADDR_PON_SKIP_HI;
      "PON_LEAD": return ADDR_PON_LEAD;
      "PON_STATUS": return ADDR_PON_STATUS;
      "PON_INDEX": return ADDR_PON_INDEX;
      "PON_CTRL": return ADDR_PON_CTRL;
      "PON_PERIOD_FRAC": return ADDR_PON_PERIOD_FRAC;
      "PON_PERIOD_NS": return ADDR_PON_PERIOD_NS;
      "PON_OFFSET": return ADDR_PON_OFFSET;
      "PON_BYTES": return ADDR_PON_BYTES;
      "PON_BASE_FRAC": return ADDR_PON_BASE_FRAC;
      "PON_BASE_NS": return ADDR_PON_BASE_NS;
      "PON_BASE_SEC_LO": return ADDR_PON_BASE_SEC_LO;
      "PON_BASE_SEC_HI": return ADDR_PON_BASE_SEC_HI;
      "PON_COMMIT": return ADDR_PON_COMMIT;
      "PON_CTRL_ALLOC_ID_SHIFT": return PON_CTRL_ALLOC_ID_LSB;
      "PON_STATUS_BUSY": return 1 << PON_STATUS_BUSY_BIT;
      "PON_STATUS_ACTIVE_SHIFT": return PON_STATUS_ACTIVE_LSB;
      "COUNTER_BASE": return ADDR_COUNTER_BASE;
      "COUNTER_PORT_STRIDE": return 256;
      "COUNTER_STRIDE": return 8;
      "COUNTER_HI_OFFSET": return 4;
      "NUM_COUNTERS": return NUM_COUNTERS;
      "COUNTER_RX_BYTES": return COUNTER_RX_BYTES;
      "COUNTER_TX_BYTES": return COUNTER_TX_BYTES;
      "COUNTER_RUNT_DROP": return COUNTER_RUNT_DROP;
      "COUNTER_LATE_DROP": return COUNTER_LATE_DROP;
      "COUNTER_ADMIT_DROP": return COUNTER_ADMIT_DROP;
      "WINDOW_PORT": return ADDR_WINDOW_PORT;
      "WINDOW_INDEX": return ADDR_WINDOW_INDEX;
      "WINDOW_START": return ADDR_WINDOW_START;
      "WINDOW_STOP": return ADDR_WINDOW_STOP;
      "WINDOW_WRITE": return ADDR_WINDOW_WRITE;
      "WINDOW_STATUS": return ADDR_WINDOW_STATUS;
      "WINDOW_CYCLE_TIME": return ADDR_WINDOW_CYCLE_TIME;
      "WINDOW_COUNT": return ADDR_WINDOW_COUNT;
      "WINDOW_BASE_FRAC": return ADDR_WINDOW_BASE_FRAC;
      "WINDOW_BASE_NS": return ADDR_WINDOW_BASE_NS;
      "WINDOW_BASE_SEC_LO": return ADDR_WINDOW_BASE_SEC_LO;
      "WINDOW_BASE_SEC_HI": return ADDR_WINDOW_BASE_SEC_HI;
      "WINDOW_COMMIT": return ADDR_WINDOW_COMMIT;
      "ID_VALUE": return BLOCK_ID;
      "VERSION_VALUE": return BLOCK_VERSION;
      "PORT_CTRL_OVERHEAD_SHIFT": return PORT_CTRL_OVERHEAD_LSB;
      "FLOW_MATCH_ETHERTYPE_SHIFT": return FLOW_MATCH_ETHERTYPE_LSB;
      "FLOW_PORTS_EGRESS_SHIFT": return FLOW_PORTS_EGRESS_LSB;
      "FLOW_ACTION_MODE_SHIFT": return FLOW_ACTION_MODE_LSB;
      "FLOW_ACTION_CLASS_SHIFT": return FLOW_ACTION_CLASS_LSB;
      "FLOW_ACTION_MAX_LEN_SHIFT": return FLOW_ACTION_MAX_LEN_LSB;
      "CLASS_TABLE_CUT_THROUGH_SHIFT": return CLASS_TABLE_CUT_THROUGH_LSB;
      "TIME_INCR_NS_RESET": return hfg_time_pkg::DEFAULT_INCR.ns;
      "TIME_INCR_FRAC_RESET": return hfg_time_pkg::DEFAULT_INCR.frac;
      "PORT_BYTE_TIME_LO_RESET": return hfg_time_pkg::DEFAULT_BYTE_TIME[31:0];
      "PORT_BYTE_TIME_HI_RESET": return hfg_time_pkg::DEFAULT_BYTE_TIME[39:32];
      "PORT_CTRL_RESET": return (longint'(DEFAULT_OVERHEAD) << PORT_CTRL_OVERHEAD_LSB) | 1;
      "CT_LATENCY_MIN": return CT_LATENCY_MIN;
      "CT_LATENCY_RESET": return DEFAULT_CT_LATENCY;
      "SF_LATENCY_RESET": return DEFAULT_SF_LATENCY;
      "TOD_STEP_NS_LIMIT": return hfg_time_pkg::STEP_NS_LIMIT;
      "MIN_LATENCY_RESET": return DEFAULT_MIN_LATENCY;
      "PTP_MARGIN_RESET": return DEFAULT_PTP_MARGIN;
      "PROTECTED_RESERVE_RESET": return DEFAULT_PROTECTED_RESERVE;
      "ERROR_LATE_LAUNCH": return 1 << 0;
      "ERROR_COMMIT_REFUSED": return 1 << 1;
      "ERROR_TAP_FAULT": return 1 << 2;
      "ERROR_NO_CELL": return 1 << 3;
      "ERROR_APB": return 1 << 4;
      "ERROR_CONVERT_RANGE": return 1 << 5;
      "ERROR_PON_COMMIT_REFUSED": return 1 << 6;
      "TIME_COMMAND_LOAD": return 1 << TIME_COMMAND_LOAD_BIT;
      "TIME_COMMAND_STEP": return 1 << TIME_COMMAND_STEP_BIT;
      "TIME_COMMAND_SNAPSHOT": return 1 << TIME_COMMAND_SNAPSHOT_BIT;
      "TIME_COMMAND_CONVERT": return 1 << TIME_COMMAND_CONVERT_BIT;
      "TIME_STATUS_UPDATE_BUSY": return 1 << TIME_STATUS_UPDATE_BUSY_BIT;
      "TIME_STATUS_CONVERT_BUSY": return 1 << TIME_STATUS_CONVERT_BUSY_BIT;
      "TIME_STATUS_CONVERT_DONE": return 1 << TIME_STATUS_CONVERT_DONE_BIT;
      "TIME_STATUS_CONVERT_ERROR": return 1 << TIME_STATUS_CONVERT_ERROR_BIT;
      default: return -1;
    endcase
  endfunction

  // ---------------------------------------------------------------------------------------------
  // Tests

  task automatic test_header_map();
    string names[$];
    hfg_regs_pkg::error_bits_t error_bits;
    $display("[regs] header: compare every address and field with the RTL map");
    names = '{
        "ID",
        "VERSION",
        "BUILD",
        "BUILD_CELLS",
        "SCRATCH",
        "ERROR_STATUS",
        "ERROR_ENABLE",
        "CT_LATENCY",
        "SF_LATENCY",
        "MIN_LATENCY",
        "PTP_MARGIN",
        "GUARD_BAND",
        "PROTECTED_RESERVE",
        "CLASS_TABLE",
        "TIME_INCR_FRAC",
        "TIME_INCR_NS",
        "TIME_FREQ",
        "TIME_STATUS",
        "TIME_INCR_EFF_LO",
        "TIME_INCR_EFF_HI",
        "TIME_COMMAND",
        "TOD_LOAD_FRAC",
        "TOD_LOAD_NS",
        "TOD_LOAD_SEC_LO",
        "TOD_LOAD_SEC_HI",
        "TOD_STEP_FRAC",
        "TOD_STEP_NS",
        "SNAP_TOD_FRAC",
        "SNAP_TOD_NS",
        "SNAP_TOD_SEC_LO",
        "SNAP_TOD_SEC_HI",
        "SNAP_LT_FRAC",
        "SNAP_LT_NS_LO",
        "SNAP_LT_NS_HI",
        "CONV_TOD_FRAC",
        "CONV_TOD_NS",
        "CONV_TOD_SEC_LO",
        "CONV_TOD_SEC_HI",
        "CONV_LT_FRAC",
        "CONV_LT_NS_LO",
        "CONV_LT_NS_HI",
        "PORT_CTRL",
        "PORT_BYTE_TIME_LO",
        "PORT_BYTE_TIME_HI",
        "PORT_INGRESS_LATENCY",
        "PORT_EGRESS_LATENCY",
        "PORT_SCALED_LO",
        "PORT_SCALED_HI",
        "PORT_STRIDE",
        "FLOW_INDEX",
        "FLOW_DA_LO",
        "FLOW_DA_HI",
        "FLOW_MATCH",
        "FLOW_PORTS",
        "FLOW_ACTION",
        "FLOW_COMMIT",
        "FREE_CELLS",
        "FREE_CELLS_LOW",
        "STATS_COMMAND",
        "PON_LATE_LO",
        "PON_LATE_HI",
        "PON_SKIP_LO",
        "PON_SKIP_HI",
        "PON_LEAD",
        "PON_STATUS",
        "PON_INDEX",
        "PON_CTRL",
        "PON_PERIOD_FRAC",
        "PON_PERIOD_NS",
        "PON_OFFSET",
        "PON_BYTES",
        "PON_BASE_FRAC",
        "PON_BASE_NS",
        "PON_BASE_SEC_LO",
        "PON_BASE_SEC_HI",
        "PON_COMMIT",
        "PON_CTRL_ALLOC_ID_SHIFT",
        "PON_STATUS_BUSY",
        "PON_STATUS_ACTIVE_SHIFT",
        "COUNTER_BASE",
        "COUNTER_PORT_STRIDE",
        "COUNTER_STRIDE",
        "COUNTER_HI_OFFSET",
        "NUM_COUNTERS",
        "COUNTER_RX_BYTES",
        "COUNTER_TX_BYTES",
        "COUNTER_RUNT_DROP",
        "COUNTER_LATE_DROP",
        "COUNTER_ADMIT_DROP",
        "WINDOW_PORT",
        "WINDOW_INDEX",
        "WINDOW_START",
        "WINDOW_STOP",
        "WINDOW_WRITE",
        "WINDOW_STATUS",
        "WINDOW_CYCLE_TIME",
        "WINDOW_COUNT",
        "WINDOW_BASE_FRAC",
        "WINDOW_BASE_NS",
        "WINDOW_BASE_SEC_LO",
        "WINDOW_BASE_SEC_HI",
        "WINDOW_COMMIT",
        "ID_VALUE",
        "VERSION_VALUE",
        "PORT_CTRL_OVERHEAD_SHIFT",
        "FLOW_MATCH_ETHERTYPE_SHIFT",
        "FLOW_PORTS_EGRESS_SHIFT",
        "FLOW_ACTION_MODE_SHIFT",
        "FLOW_ACTION_CLASS_SHIFT",
        "FLOW_ACTION_MAX_LEN_SHIFT",
        "CLASS_TABLE_CUT_THROUGH_SHIFT",
        "TIME_INCR_NS_RESET",
        "TIME_INCR_FRAC_RESET",
        "PORT_BYTE_TIME_LO_RESET",
        "PORT_BYTE_TIME_HI_RESET",
        "PORT_CTRL_RESET",
        "CT_LATENCY_MIN",
        "CT_LATENCY_RESET",
        "SF_LATENCY_RESET",
        "MIN_LATENCY_RESET",
        "PTP_MARGIN_RESET",
        "ERROR_LATE_LAUNCH",
        "ERROR_COMMIT_REFUSED",
        "ERROR_TAP_FAULT",
        "ERROR_NO_CELL",
        "ERROR_APB",
        "ERROR_CONVERT_RANGE",
        "ERROR_PON_COMMIT_REFUSED",
        "TIME_COMMAND_LOAD",
        "TIME_COMMAND_STEP",
        "TIME_COMMAND_SNAPSHOT",
        "TIME_COMMAND_CONVERT",
        "TIME_STATUS_UPDATE_BUSY",
        "TIME_STATUS_CONVERT_BUSY",
        "TIME_STATUS_CONVERT_DONE",
        "TIME_STATUS_CONVERT_ERROR"
    };
    foreach (names[index]) begin
      check(
          header(names[index]) == rtl_value(names[index]), $sformatf(
          "header %s is %h, RTL map %h", names[index], header(names[index]), rtl_value(names[index])
          ));
    end

    // Error bit positions of the RTL struct
    error_bits = '0;
    error_bits.late_launch = 1'b1;
    check(32'(error_bits) == 32'(header("ERROR_LATE_LAUNCH")), "late launch error bit");
    error_bits = '0;
    error_bits.convert_range = 1'b1;
    check(32'(error_bits) == 32'(header("ERROR_CONVERT_RANGE")), "conversion error bit");
    error_bits = '0;
    error_bits.pon_commit_refused = 1'b1;
    check(32'(error_bits) == 32'(header("ERROR_PON_COMMIT_REFUSED")), "PON commit error bit");
    check(rtl_value("NUM_COUNTERS") == NUM_PORT_COUNTERS, "counter count");

    // Values the specification fixes, in the header and in the RTL
    check(header("CT_LATENCY_RESET") == SPEC_CT_LATENCY_RESET, "header ct_latency reset");
    check(header("CT_LATENCY_MIN") == SPEC_CT_LATENCY_MIN, "header ct_latency minimum");
    check(header("SF_LATENCY_RESET") == SPEC_SF_LATENCY_RESET, "header sf_latency reset");
    check(header("MIN_LATENCY_RESET") == SPEC_MIN_LATENCY_RESET, "header min_latency reset");
    check(header("PTP_MARGIN_RESET") == SPEC_PTP_MARGIN_RESET, "header ptp_margin reset");
    check(header("ERROR_PON_COMMIT_REFUSED") == 32'h40, "header PON commit error bit");
    check(rtl_value("PROTECTED_RESERVE_RESET") == SPEC_PROTECTED_RESERVE_RESET,
          "protected reserve reset of this build");
    check(header("PROTECTED_RESERVE_RESET") == 64, "header protected reserve reset");
    check(header("PON_LATE_LO") == 32'h0810 && header("PON_SKIP_HI") == 32'h081C,
          "PON counter addresses");
    check(header("PON_LEAD") == 32'h8000 && header("PON_COMMIT") == 32'h8030,
          "PON register addresses");
    check(header("WINDOW_PORT") == 32'h4000 && header("WINDOW_COMMIT") == 32'h4038,
          "window register addresses");
  endtask

  task automatic test_reset_values(ref register_t model[$]);
    $display("[regs] reset: read %0d registers and %0d counters", model.size(),
             NUM_PORTS * NUM_PORT_COUNTERS + 2);
    foreach (model[index]) begin
      expect_read(model_address(model[index]), model[index].reset, $sformatf(
                  "%s(%0d) reset", model[index].name, model[index].port));
    end
    for (int port = 0; port < NUM_PORTS; port++) begin
      for (int counter = 0; counter < NUM_PORT_COUNTERS; counter++) begin
        expect_read(counter_address(port, counter, 0), '0, "counter reset");
        expect_read(counter_address(port, counter, 1), '0, "counter reset");
      end
    end
    expect_read(header("PON_LATE_LO"), '0, "PON late counter reset");
    expect_read(header("PON_LATE_HI"), '0, "PON late counter reset");
    expect_read(header("PON_SKIP_LO"), '0, "PON skip counter reset");
    expect_read(header("PON_SKIP_HI"), '0, "PON skip counter reset");
    check(regs_config.ct_latency == SPEC_CT_LATENCY_RESET, "ct_latency on the configuration");
    check(regs_config.sf_latency == SPEC_SF_LATENCY_RESET, "sf_latency on the configuration");
    check(regs_config.min_latency == SPEC_MIN_LATENCY_RESET, "min_latency on the configuration");
    check(regs_config.ptp_margin == SPEC_PTP_MARGIN_RESET, "ptp_margin on the configuration");
    check(32'(regs_config.protected_reserve) == SPEC_PROTECTED_RESERVE_RESET,
          "protected reserve on the configuration");
    check(
        !regs_pon_pattern_write && regs_pon_lead == '0 && regs_pon_pattern == '0 &&
          regs_pon_pattern_index == '0,
        "PON outputs after reset");
  endtask

  task automatic test_access(ref register_t model[$]);
    word_t data;
    word_t pattern;
    $display("[regs] access: read-write, read-only and write-only behaviour");
    foreach (model[index]) begin
      int unsigned address;
      address = model_address(model[index]);
      unique case (model[index].access)
        RW: begin
          if (model[index].plain) begin
            for (int round = 0; round < 3; round++) begin
              pattern = (round == 0) ? '1 : (round == 1) ? '0 : $urandom();
              apb_write(address, pattern);
              expect_read(address, pattern & model[index].mask, $sformatf(
                          "%s(%0d) after write %h", model[index].name, model[index].port, pattern));
            end
            apb_write(address, model[index].reset);
          end
        end
        RO: begin
          apb_read(address, data);
          apb_write(address, ~data, 1'b1);
          if (model[index].plain) begin
            expect_read(address, data, $sformatf("%s after refused write", model[index].name));
          end
        end
        WO: begin
          expect_read(address, '0, $sformatf("%s reads as zero", model[index].name));
        end
        W1C: begin
          apb_read(address, data);
        end
        default: ;
      endcase
    end

    // Byte strobes
    apb_write(header("SCRATCH"), 32'h1122_3344);
    apb_write(header("SCRATCH"), 32'hAABB_CCDD, 0, 4'b0101);
    expect_read(header("SCRATCH"), 32'h11BB_33DD, "strobed scratch");

    // Clamp of the cut-through latency
    apb_write(header("CT_LATENCY"), 0);
    expect_read(header("CT_LATENCY"), SPEC_CT_LATENCY_MIN, "clamped ct_latency");
    apb_write(header("CT_LATENCY"), SPEC_CT_LATENCY_MIN - 1);
    expect_read(header("CT_LATENCY"), SPEC_CT_LATENCY_MIN, "clamped ct_latency");
    check(regs_config.ct_latency == SPEC_CT_LATENCY_MIN, "clamped ct_latency on the configuration");
    apb_write(header("CT_LATENCY"), SPEC_CT_LATENCY_MIN);
    expect_read(header("CT_LATENCY"), SPEC_CT_LATENCY_MIN, "smallest ct_latency");
    apb_write(header("CT_LATENCY"), SPEC_CT_LATENCY_MIN + 1);
    expect_read(header("CT_LATENCY"), SPEC_CT_LATENCY_MIN + 1, "ct_latency");
    check(regs_config.ct_latency == SPEC_CT_LATENCY_MIN + 1, "ct_latency on the configuration");
    apb_write(header("CT_LATENCY"), 32'h0000_0001, 0, 4'b0001);
    expect_read(header("CT_LATENCY"), SPEC_CT_LATENCY_MIN, "strobed write below the minimum");
    apb_write(header("CT_LATENCY"), SPEC_CT_LATENCY_RESET);
    expect_read(header("CT_LATENCY"), SPEC_CT_LATENCY_RESET, "ct_latency back at reset");

    // A PON base time must be a ToD
    apb_write(header("PON_BASE_NS"), 1_000_000_000, 1'b1);
    apb_write(header("PON_BASE_NS"), 999_999_999);
    expect_read(header("PON_BASE_NS"), 999_999_999, "largest PON base nanoseconds");
    apb_write(header("PON_BASE_NS"), 32'h4000_0000, 1'b1);
    apb_write(header("PON_BASE_NS"), 0);

    // Window staging values the booker cannot take
    apb_write(header("WINDOW_PORT"), word_t'(NUM_PORTS), 1'b1);
    apb_write(header("WINDOW_PORT"), 32'hFFFF_FFFF, 1'b1);
    apb_write(header("WINDOW_PORT"), word_t'(NUM_PORTS - 1));
    expect_read(header("WINDOW_PORT"), word_t'(NUM_PORTS - 1), "last window port");
    apb_write(header("WINDOW_PORT"), 0);
    apb_write(header("WINDOW_COUNT"), word_t'(NUM_WINDOWS + 1), 1'b1);
    apb_write(header("WINDOW_COUNT"), word_t'(NUM_WINDOWS));
    expect_read(header("WINDOW_COUNT"), word_t'(NUM_WINDOWS), "largest window count");
    apb_write(header("WINDOW_COUNT"), 0);
    apb_write(header("WINDOW_BASE_NS"), 1_000_000_000, 1'b1);
    apb_write(header("WINDOW_BASE_NS"), 999_999_999);
    expect_read(header("WINDOW_BASE_NS"), 999_999_999, "largest window base nanoseconds");
    apb_write(header("WINDOW_BASE_NS"), 0);

    // Values the units cannot take
    apb_write(header("TOD_LOAD_NS"), 1_000_000_000, 1'b1);
    apb_write(header("TOD_LOAD_NS"), 999_999_999);
    expect_read(header("TOD_LOAD_NS"), 999_999_999, "largest load nanoseconds");
    apb_write(header("TOD_LOAD_NS"), 0);
    apb_write(header("CONV_TOD_NS"), 32'hFFFF_FFFF, 1'b1);
    apb_write(header("TOD_STEP_NS"), word_t'(header("TOD_STEP_NS_LIMIT")) + 1, 1'b1);
    apb_write(header("TOD_STEP_NS"), -word_t'(header("TOD_STEP_NS_LIMIT")) - 1, 1'b1);
    apb_write(header("TOD_STEP_NS"), word_t'(header("TOD_STEP_NS_LIMIT")));
    expect_read(header("TOD_STEP_NS"), word_t'(header("TOD_STEP_NS_LIMIT")), "largest step");
    apb_write(header("TOD_STEP_NS"), -word_t'(header("TOD_STEP_NS_LIMIT")));
    expect_read(header("TOD_STEP_NS"), -word_t'(header("TOD_STEP_NS_LIMIT")), "most negative step");
    apb_write(header("TOD_STEP_NS"), 0);
    apb_write(header("FLOW_PORTS"), word_t'(NUM_PORTS) << header("FLOW_PORTS_EGRESS_SHIFT"), 1'b1);
    apb_write(header("FLOW_PORTS"), word_t'(NUM_PORTS), 1'b1);
    apb_write(header("FLOW_PORTS"), word_t'(NUM_PORTS - 1) * 32'h101);
    expect_read(header("FLOW_PORTS"), word_t'(NUM_PORTS - 1) * 32'h101, "flow ports");
    apb_write(header("FLOW_PORTS"), 0);
    apb_write(header("FLOW_ACTION"), 32'h30, 1'b1);
    apb_write(header("TIME_COMMAND"), header("TIME_COMMAND_LOAD") | header("TIME_COMMAND_STEP"),
              1'b1);
    apb_write(header("TIME_INCR_FRAC"), 0);
    apb_write(header("TIME_INCR_NS"), 0, 1'b1);
    apb_write(header("TIME_INCR_FRAC"), word_t'(header("TIME_INCR_FRAC_RESET")));
    expect_read(header("TIME_INCR_NS"), word_t'(header("TIME_INCR_NS_RESET")), "refused increment");
  endtask

  task automatic test_unmapped();
    int unsigned addresses[$];
    word_t data;
    $display("[regs] unmapped: PSLVERR on gaps, missing ports and counters, table ranges");
    apb_write(header("ERROR_STATUS"), '1);
    expect_read(header("ERROR_STATUS"), '0, "error status after clear");
    addresses = '{
        32'h0014,
        32'h005C,
        32'h00FC,
        32'h017C,
        32'h01FC,
        32'h021C,
        32'h03FC,
        32'h041C,
        32'h07FC,
        32'h080C,
        32'h0820,
        32'h0FFC,
        32'h2000,
        32'h3FFC,
        32'h8034,
        32'h8100,
        32'h8FFC,
        32'h9000,
        32'hFFFC,
        32'h4018,
        32'h401C,
        32'h403C,
        32'h4400,
        32'h5230,
        32'h7FFC,
        port_address("PORT_CTRL", NUM_PORTS),
        counter_address(NUM_PORTS, 0, 0),
        counter_address(0, 25, 0),
        counter_address(0, 26, 0),
        counter_address(0, 31, 1)
    };
    foreach (addresses[index]) begin
      apb_read(addresses[index], data, 1'b1);
      apb_write(addresses[index], 32'hDEAD_BEEF, 1'b1);
    end
    expect_read(header("ERROR_STATUS"), word_t'(header("ERROR_APB")), "APB error recorded");
    apb_write(header("ERROR_STATUS"), word_t'(header("ERROR_APB")));
    expect_read(header("ERROR_STATUS"), '0, "APB error cleared");
  endtask

  task automatic test_wait_states();
    word_t       data;
    bit          slverr;
    int unsigned waits;
    $display("[regs] wait states: two for registers, five for counters");
    apb_transfer(1'b0, header("ID"), '0, 4'h0, data, slverr, waits);
    check(waits == 2, $sformatf("register read took %0d wait states", waits));
    apb_transfer(1'b1, header("SCRATCH"), 32'h5, 4'hF, data, slverr, waits);
    check(waits == 2, $sformatf("register write took %0d wait states", waits));
    apb_transfer(1'b0, counter_address(0, 0, 0), '0, 4'h0, data, slverr, waits);
    check(waits == 5, $sformatf("counter read took %0d wait states", waits));
  endtask

  task automatic flow_stage(input flow_t index, input flow_entry_t entry);
    apb_write(header("FLOW_INDEX"), word_t'(index));
    apb_write(header("FLOW_DA_LO"), entry.key.da[31:0]);
    apb_write(header("FLOW_DA_HI"), word_t'(entry.key.da[47:32]));
    apb_write(header("FLOW_MATCH"), {entry.key.ethertype, 4'h0, entry.key.vid});
    apb_write(header("FLOW_PORTS"), (word_t'(entry.egress) << 8) | word_t'(entry.key.ingress));
    apb_write(header("FLOW_ACTION"),
              (word_t'(entry.max_len) << 16) |
              (word_t'(entry.traffic_class) << 8) | (word_t'(entry.mode) << 4) |
              word_t'(entry.valid));
  endtask

  function automatic flow_entry_t random_entry();
    flow_entry_t entry;
    entry.valid         = 1'($urandom_range(1));
    entry.key.ingress   = port_t'($urandom_range(NUM_PORTS - 1));
    entry.key.da        = {$urandom(), $urandom()};
    entry.key.vid       = 12'($urandom());
    entry.key.ethertype = 16'($urandom());
    entry.egress        = port_t'($urandom_range(NUM_PORTS - 1));
    entry.traffic_class = 3'($urandom());
    entry.mode          = fwd_mode_e'($urandom_range(2));
    entry.max_len       = 14'($urandom());
    return entry;
  endfunction

  task automatic test_flow_commit();
    flow_t       index;
    flow_entry_t entry;
    flow_entry_t later;
    $display("[regs] flow: one commit writes one whole entry");
    commit_index.delete();
    commit_entry.delete();
    for (int round = 0; round < 12; round++) begin
      index = flow_t'($urandom_range(NUM_FLOWS - 1));
      entry = random_entry();
      flow_stage(index, entry);
      wait_cycles(4);
      check(commit_index.size() == 0, "flow entry written without a commit");
      apb_write(header("FLOW_COMMIT"), 1);
      wait_cycles(3);
      check(commit_index.size() == 1, $sformatf(
            "%0d flow writes for one commit", commit_index.size()));
      if (commit_index.size() == 1) begin
        check(commit_index[0] == index, "committed flow index");
        check(commit_entry[0] == entry, $sformatf(
              "committed entry %h, expected %h", commit_entry[0], entry));
      end
      commit_index.delete();
      commit_entry.delete();

      // Staging writes after the commit stay staged
      later = random_entry();
      apb_write(header("FLOW_DA_LO"), later.key.da[31:0]);
      wait_cycles(4);
      check(commit_index.size() == 0, "staging write reached the table");
    end

    // A commit whose strobes miss the commit bit does nothing
    apb_write(header("FLOW_COMMIT"), 1, 0, 4'b1110);
    wait_cycles(4);
    check(commit_index.size() == 0, "commit without its strobe");
    apb_write(header("FLOW_COMMIT"), 0);
    wait_cycles(4);
    check(commit_index.size() == 0, "commit of zero");
    test_flow_spacing();
  endtask

  // Back-to-back commits of this master are five cycles apart, so the register block holds the
  // later ones until the commit spacing has passed
  task automatic test_flow_spacing();
    word_t       data;
    bit          slverr;
    int unsigned waits  [4];
    $display("[regs] flow: commits at least %0d cycles apart", SPEC_FLOW_COMMIT_SPACING);
    wait_cycles(SPEC_FLOW_COMMIT_SPACING);
    flow_write_cycles.delete();
    commit_index.delete();
    commit_entry.delete();
    for (int index = 0; index < 3; index++) begin
      apb_transfer(1'b1, header("FLOW_COMMIT"), 1, 4'hF, data, slverr, waits[index]);
      check(!slverr, "flow commit refused");
    end
    wait_cycles(SPEC_FLOW_COMMIT_SPACING - 1);
    apb_transfer(1'b1, header("FLOW_COMMIT"), 1, 4'hF, data, slverr, waits[3]);
    wait_cycles(4);
    check(flow_write_cycles.size() == 4, $sformatf(
          "%0d flow writes for four commits", flow_write_cycles.size()));
    if (flow_write_cycles.size() == 4) begin
      check(
          flow_write_cycles[1] - flow_write_cycles[0] == SPEC_FLOW_COMMIT_SPACING &&
            flow_write_cycles[2] - flow_write_cycles[1] == SPEC_FLOW_COMMIT_SPACING,
          $sformatf(
          "flow writes %0d and %0d cycles apart",
          flow_write_cycles[1] - flow_write_cycles[0],
          flow_write_cycles[2] - flow_write_cycles[1]
          ));
      check(flow_write_cycles[3] - flow_write_cycles[2] > SPEC_FLOW_COMMIT_SPACING,
            "late flow write delayed");
    end
    check(
        waits[0] == 2 && waits[1] == 2 + SPEC_FLOW_COMMIT_SPACING - 5 &&
          waits[2] == 2 + SPEC_FLOW_COMMIT_SPACING - 5 && waits[3] == 2,
        $sformatf("flow commit wait states %0d %0d %0d %0d", waits[0], waits[1], waits[2], waits[3]
        ));
    commit_index.delete();
    commit_entry.delete();
  endtask

  // Take a snapshot and check it against the cycle it came from
  task automatic snapshot(output lt_t lt, output tod_t tod);
    word_t words[7];
    bit    found;
    apb_write(header("TIME_COMMAND"), word_t'(header("TIME_COMMAND_SNAPSHOT")));
    apb_read(header("SNAP_TOD_FRAC"), words[0]);
    apb_read(header("SNAP_TOD_NS"), words[1]);
    apb_read(header("SNAP_TOD_SEC_LO"), words[2]);
    apb_read(header("SNAP_TOD_SEC_HI"), words[3]);
    apb_read(header("SNAP_LT_FRAC"), words[4]);
    apb_read(header("SNAP_LT_NS_LO"), words[5]);
    apb_read(header("SNAP_LT_NS_HI"), words[6]);
    tod = '{sec: {words[3][15:0], words[2]}, ns: words[1][29:0], frac: words[0]};
    lt = '{ns: {words[6][15:0], words[5]}, frac: words[4]};
    found = 0;
    for (int slot = 0; slot < RING_DEPTH; slot++) begin
      if (ring_lt[slot] == lt) begin
        found = 1;
        check(ring_tod[slot] == tod, $sformatf(
              "snapshot ToD %h is not of the LT cycle (%h)", tod, ring_tod[slot]));
      end
    end
    check(found, $sformatf("snapshot LT %h matches no recent cycle", lt));
  endtask

  task automatic tod_load(input tod_t value);
    jumps.push_back('{JUMP_LOAD, value, '0});
    apb_write(header("TOD_LOAD_FRAC"), value.frac);
    apb_write(header("TOD_LOAD_NS"), word_t'(value.ns));
    apb_write(header("TOD_LOAD_SEC_LO"), value.sec[31:0]);
    apb_write(header("TOD_LOAD_SEC_HI"), word_t'(value.sec[47:32]));
    apb_write(header("TIME_COMMAND"), word_t'(header("TIME_COMMAND_LOAD")));
    wait_cycles(6);
    check(jumps.size() == 0, "ToD load did not land");
    jumps.delete();
    command_edges.delete();
  endtask

  task automatic tod_step(input int signed ns, input word_t frac);
    wide_t step;
    step = (wide_t'(ns) <<< 32) + wide_t'(frac);
    jumps.push_back('{JUMP_STEP, '0, step});
    apb_write(header("TOD_STEP_FRAC"), frac);
    apb_write(header("TOD_STEP_NS"), ns);
    apb_write(header("TIME_COMMAND"), word_t'(header("TIME_COMMAND_STEP")));
    wait_cycles(6);
    check(jumps.size() == 0, "ToD step did not land");
    jumps.delete();
    command_edges.delete();
  endtask

  // Load, then step six cycles later, with the monitor checking both changes
  task automatic largest_step(input tod_t value, input int signed ns, input word_t frac);
    jumps.push_back('{JUMP_LOAD, value, '0});
    jumps.push_back('{JUMP_STEP, '0, (wide_t'(ns) <<< 32) + wide_t'(frac)});
    apb_write(header("TOD_STEP_FRAC"), frac);
    apb_write(header("TOD_STEP_NS"), ns);
    apb_write(header("TOD_LOAD_FRAC"), value.frac);
    apb_write(header("TOD_LOAD_NS"), word_t'(value.ns));
    apb_write(header("TOD_LOAD_SEC_LO"), value.sec[31:0]);
    apb_write(header("TOD_LOAD_SEC_HI"), word_t'(value.sec[47:32]));
    apb_write(header("TIME_COMMAND"), word_t'(header("TIME_COMMAND_LOAD")));
    apb_write(header("TIME_COMMAND"), word_t'(header("TIME_COMMAND_STEP")));
    wait_cycles(6);
    check(jumps.size() == 0, "load and step did not land");
    jumps.delete();
    command_edges.delete();
  endtask

  task automatic test_tod();
    lt_t  lt;
    tod_t tod;
    tod_t value;
    $display("[regs] ToD: snapshots, load, rollover and steps");
    for (int round = 0; round < 4; round++) begin
      snapshot(lt, tod);
      wait_cycles($urandom_range(40));
    end

    // Load just before a second and roll over
    value = '{sec: 48'h1234_5678_9ABC, ns: 30'(NS_SECOND - 500), frac: 32'h8000_0000};
    tod_load(value);
    wait_cycles(400);
    snapshot(lt, tod);
    check(tod.sec == value.sec + 1, $sformatf("seconds after rollover %h", tod.sec));
    check(tod.ns < 1000, $sformatf("nanoseconds after rollover %0d", tod.ns));

    // Steps inside a second, across a second forward and backward, and negative fractions
    tod_step(3, 32'h4000_0000);
    tod_step(-1, 32'hC000_0000);
    tod_step(750_000_000, 32'h1);
    tod_step(-int'(header("TOD_STEP_NS_LIMIT")), 32'h0);
    value = '{sec: 48'h0000_0000_1000, ns: 30'(NS_SECOND - 30), frac: 32'h0};
    tod_load(value);
    tod_step(100, 32'h0);
    snapshot(lt, tod);
    check(tod.sec == value.sec + 1, "step across a second forward");
    value = '{sec: 48'h0000_0000_2000, ns: 30'd20, frac: 32'h0};
    tod_load(value);
    tod_step(-200, 32'h0);
    snapshot(lt, tod);
    check(tod.sec == value.sec - 1, "step across a second backward");
    // The largest steps landing at the two ends of a second, a few cycles after a load
    largest_step('{sec: 48'h0000_0000_3000, ns: 30'(NS_SECOND - 15), frac: 32'hFFFF_FFFF},
                 int'(header("TOD_STEP_NS_LIMIT")), 32'hFFFF_FFFF);
    largest_step('{sec: 48'h0000_0000_4000, ns: 30'd0, frac: 32'h0}, -int'(header(
                 "TOD_STEP_NS_LIMIT")), 32'h0);
    value = '{sec: 48'hFFFF_FFFF_FFFF, ns: 30'(NS_SECOND - 1), frac: 32'hFFFF_FFFF};
    tod_load(value);
    wait_cycles(10);
    tod_step(0, 32'h0000_0001);
    check(jumps.size() == 0, "all ToD changes landed");
  endtask

  task automatic set_freq(input freq_t freq);
    apb_write(header("TIME_FREQ"), word_t'(freq));
    wait_status(word_t'(header("TIME_STATUS_UPDATE_BUSY")), 1'b0, "update done");
    wait_cycles(8);
  endtask

  task automatic set_byte_time(input int port, input byte_time_t byte_time);
    apb_write(port_address("PORT_BYTE_TIME_LO", port), byte_time[31:0]);
    apb_write(port_address("PORT_BYTE_TIME_HI", port), word_t'(byte_time[39:32]));
  endtask

  // Check the effective increment, every scaled byte time and the LT rate over some cycles
  task automatic check_rate(input incr_t nominal, input freq_t freq,
                            input byte_time_t byte_times[NUM_PORTS], input int unsigned cycles);
    wide_t increment;
    wide_t measured;
    wide_t ideal;
    wide_t error;
    word_t low;
    word_t high;
    lt_t   start;
    lt_t   finish;
    real   error_ns;
    increment = model_incr(nominal, freq);
    apb_read(header("TIME_INCR_EFF_LO"), low);
    apb_read(header("TIME_INCR_EFF_HI"), high);
    check({high, low} == 64'(increment), $sformatf(
          "effective increment %h, model %h", {high, low}, increment));
    for (int port = 0; port < NUM_PORTS; port++) begin
      wide_t scaled;
      scaled = model_byte_time(byte_times[port], freq);
      apb_read(port_address("PORT_SCALED_LO", port), low);
      apb_read(port_address("PORT_SCALED_HI", port), high);
      check({high[7:0], low} == 40'(scaled), $sformatf(
            "port %0d scaled byte time %h, model %h (byte time %h, freq %0d)",
            port,
            {
              high[7:0], low
            },
            scaled,
            byte_times[port],
            $signed(
                freq
            )
            ));
      check(time_byte_time[port] == 40'(scaled), "scaled byte time output");
    end

    // LT over a number of cycles against the rounded increment and the exact rate
    @(negedge clk);
    start = time_lt;
    repeat (cycles) @(negedge clk);
    finish   = time_lt;
    measured = lt_linear(finish) - lt_linear(start);
    error    = (measured <<< 8) - wide_t'(cycles) * increment;
    check(error < 256 && error > -256, $sformatf(
          "LT advanced %0d over %0d cycles, rounded increment gives %0d",
          measured,
          cycles,
          (wide_t'(cycles) * increment) >>> 8
          ));
    ideal = wide_t'(cycles) * wide_t'({nominal.ns, nominal.frac}) *
        (TWO_40 + wide_t'($signed(freq)));
    error = (measured <<< 40) - ideal;
    error_ns = real'(error) / (2.0 ** 72);
    check(error_ns < 0.1 && error_ns > -0.1, $sformatf(
          "LT is %e ns from exact after %0d cycles", error_ns, cycles));
    $display("[regs] rate: freq %0d over %0d cycles, LT is %e ns from the exact time",
             $signed(freq), cycles, error_ns);
  endtask

  task automatic test_frequency(input bit long_run);
    incr_t      nominal;
    byte_time_t byte_times[NUM_PORTS];
    freq_t      freqs     [        $];
    $display("[regs] frequency: effective increment, scaled byte times and LT rate");
    nominal = '{ns: 4'(header("TIME_INCR_NS_RESET")), frac: 32'(header("TIME_INCR_FRAC_RESET"))};
    for (int port = 0; port < NUM_PORTS; port++) begin
      unique case (port % 4)
        0:
        byte_times[port] =
            40'(header("PORT_BYTE_TIME_HI_RESET") << 32 | header("PORT_BYTE_TIME_LO_RESET"));
        1: byte_times[port] = 40'hFF_FFFF_FFFF;
        2: byte_times[port] = 40'h0;
        default: byte_times[port] = 40'({$urandom(), $urandom()});
      endcase
      set_byte_time(port, byte_times[port]);
    end
    freqs = '{
        32'sd219902326,
        -32'sd219902326,
        32'sd1,
        -32'sd1,
        32'sh7FFF_FFFF,
        32'sh8000_0000,
        freq_t'($urandom()),
        32'sd0
    };
    foreach (freqs[index]) begin
      set_freq(freqs[index]);
      check_rate(nominal, freqs[index], byte_times, (long_run && index == 0) ? 1_000_000 : 5000);
    end

    // A new nominal increment, committed by its nanosecond word
    nominal = '{ns: 4'd3, frac: 32'h1234_5679};
    apb_write(header("TIME_INCR_FRAC"), nominal.frac);
    apb_write(header("TIME_INCR_NS"), word_t'(nominal.ns));
    set_freq(-32'sd12345);
    check_rate(nominal, -32'sd12345, byte_times, 3000);

    // Back to the defaults
    nominal = '{ns: 4'(header("TIME_INCR_NS_RESET")), frac: 32'(header("TIME_INCR_FRAC_RESET"))};
    apb_write(header("TIME_INCR_FRAC"), nominal.frac);
    apb_write(header("TIME_INCR_NS"), word_t'(nominal.ns));
    for (int port = 0; port < NUM_PORTS; port++) begin
      byte_times[port] =
          40'(header("PORT_BYTE_TIME_HI_RESET") << 32 | header("PORT_BYTE_TIME_LO_RESET"));
      set_byte_time(port, byte_times[port]);
    end
    set_freq('0);
    check_rate(nominal, '0, byte_times, 1000);
  endtask

  // Wait until every written value is in use, then check the changes the monitor saw. Writes
  // during a pass share the next one, so the number of passes lies between the given bounds.
  task automatic settle_updates(input longint unsigned switches, input longint unsigned commits,
                                input longint unsigned passes_least,
                                input longint unsigned passes_most, input string what);
    wait_status(word_t'(header("TIME_STATUS_UPDATE_BUSY")), 1'b0, "update done");
    check(incr_switches - switches == incr_switches_expected, $sformatf(
          "%s: %0d increment changes, expected %0d",
          what,
          incr_switches - switches,
          incr_switches_expected
          ));
    check(pass_commits - commits >= passes_least && pass_commits - commits <= passes_most,
          $sformatf(
          "%s: %0d byte time passes, expected %0d to %0d",
          what,
          pass_commits - commits,
          passes_least,
          passes_most
          ));
    $display("[regs] update timing: %s matched the model in every cycle (%0d passes)", what,
             pass_commits - commits);
  endtask

  // Writes of every kind, alone, back to back and during conversions. The time base monitor
  // checks LT, the scaled byte times and update busy in every cycle.
  task automatic test_update_timing();
    longint unsigned switches;
    longint unsigned commits;
    longint unsigned checks;
    byte_time_t      default_byte_time;
    tod_t            target;
    lt_t             pon_lt;
    bit              pon_error;
    $display("[regs] update timing: exact cycles of increment, frequency and byte time writes");
    default_byte_time = 40'(header("PORT_BYTE_TIME_HI_RESET") << 32 |
                            header("PORT_BYTE_TIME_LO_RESET"));
    checks = time_checks;

    // Each kind of write alone
    switches = incr_switches;
    commits = pass_commits;
    incr_switches_expected = 1;
    apb_write(header("TIME_INCR_FRAC"), 32'h1234_5679);
    apb_write(header("TIME_INCR_NS"), 32'd3);
    settle_updates(switches, commits, 0, 0, "increment write");

    switches = incr_switches;
    commits = pass_commits;
    apb_write(header("TIME_FREQ"), 32'sd219902326);
    settle_updates(switches, commits, 1, 1, "frequency write");

    switches = incr_switches;
    commits = pass_commits;
    incr_switches_expected = 0;
    set_byte_time(0, 40'h66_6666_6667);
    settle_updates(switches, commits, 1, 1, "byte time write");

    // Back to back, each write while the one before is still in progress
    switches = incr_switches;
    commits = pass_commits;
    incr_switches_expected = 4;
    apb_write(header("TIME_FREQ"), -32'sd219902326);
    apb_write(header("TIME_FREQ"), 32'sd109951163);
    apb_write(header("TIME_INCR_NS"), 32'd2);
    apb_write(port_address("PORT_BYTE_TIME_HI", NUM_PORTS - 1), 32'h0000_0057);
    apb_write(header("TIME_FREQ"), -32'sd109951163);
    settle_updates(switches, commits, 2, 4, "back-to-back writes");

    // Writes while a register conversion and a PON conversion run
    switches = incr_switches;
    commits = pass_commits;
    incr_switches_expected = 2;
    target = '{sec: 48'd5, ns: 30'd123_456_789, frac: 32'h8000_0000};
    apb_write(header("CONV_TOD_FRAC"), target.frac);
    apb_write(header("CONV_TOD_NS"), word_t'(target.ns));
    apb_write(header("CONV_TOD_SEC_LO"), target.sec[31:0]);
    apb_write(header("CONV_TOD_SEC_HI"), word_t'(target.sec[47:32]));
    fork
      pon_convert(target, pon_lt, pon_error);
      begin
        apb_write(header("TIME_COMMAND"), word_t'(header("TIME_COMMAND_CONVERT")));
        apb_write(header("TIME_FREQ"), 32'sd219902326);
        set_byte_time(1, default_byte_time);
        apb_write(header("TIME_INCR_FRAC"), 32'(header("TIME_INCR_FRAC_RESET")));
        apb_write(header("TIME_INCR_NS"), 32'(header("TIME_INCR_NS_RESET")));
      end
    join
    wait_status(word_t'(header("TIME_STATUS_CONVERT_DONE")), 1'b1, "conversion done");
    check(!pon_error, "PON conversion during updates");
    settle_updates(switches, commits, 1, 2, "writes during conversions");

    // Back to the defaults
    switches = incr_switches;
    commits = pass_commits;
    incr_switches_expected = 1;
    set_byte_time(0, default_byte_time);
    set_byte_time(NUM_PORTS - 1, default_byte_time);
    apb_write(header("TIME_FREQ"), '0);
    settle_updates(switches, commits, 1, 3, "return to the defaults");
    check(time_checks - checks > 100, "time base monitor ran");
  endtask

  // Convert a ToD and compare with LT + (ToD - sampled ToD)
  task automatic convert(input tod_t target, input bit expect_error);
    word_t status;
    word_t words[3];
    lt_t result;
    wide_t expected;
    apb_write(header("CONV_TOD_FRAC"), target.frac);
    apb_write(header("CONV_TOD_NS"), word_t'(target.ns));
    apb_write(header("CONV_TOD_SEC_LO"), target.sec[31:0]);
    apb_write(header("CONV_TOD_SEC_HI"), word_t'(target.sec[47:32]));
    apb_write(header("TIME_COMMAND"), word_t'(header("TIME_COMMAND_CONVERT")));
    wait_status(word_t'(header("TIME_STATUS_CONVERT_DONE")), 1'b1, "conversion done");
    apb_read(header("TIME_STATUS"), status);
    check(((status & word_t'(header("TIME_STATUS_CONVERT_ERROR"))) != 0) == expect_error, $sformatf(
          "conversion error flag %h", status));
    if (!expect_error) begin
      apb_read(header("CONV_LT_FRAC"), words[0]);
      apb_read(header("CONV_LT_NS_LO"), words[1]);
      apb_read(header("CONV_LT_NS_HI"), words[2]);
      result = '{ns: {words[2][15:0], words[1]}, frac: words[0]};
      expected = lt_linear(ring_lt[(cycle-1)%RING_DEPTH]) + tod_linear(target) -
          tod_linear(ring_tod[(cycle-1)%RING_DEPTH]);
      expected = expected & (TWO_80 - 1);
      check(result == lt_t'(expected[79:0]), $sformatf(
            "converted LT %h, model %h", result, expected[79:0]));
    end
  endtask

  task automatic test_conversion();
    lt_t   lt;
    tod_t  now;
    wide_t base;
    $display("[regs] conversion: ToD to LT");
    tod_load('{sec: 48'h0000_1234_5678, ns: 30'd123_456_789, frac: 32'h9ABC_DEF0});
    wait_cycles(20);
    snapshot(lt, now);
    base = tod_linear(now);
    convert(tod_from_linear(base + (wide_t'(5_000_000_123) <<< 32) + 77), 0);
    convert(tod_from_linear(base - (wide_t'(3_000_000_000) <<< 32)), 0);
    convert(tod_from_linear(base + 32'h8000_0000), 0);
    convert(now, 0);
    convert('{sec: now.sec + 48'h7FFF_FFFF, ns: 30'd5, frac: 32'h0}, 0);
    convert('{sec: now.sec - 48'h8000_0000, ns: 30'd5, frac: 32'h0}, 0);
    apb_write(header("ERROR_STATUS"), '1);
    convert('{sec: now.sec + 48'h8000_0000, ns: 30'd5, frac: 32'h0}, 1);
    expect_read(header("ERROR_STATUS"), word_t'(header("ERROR_CONVERT_RANGE")),
                "conversion range error");
    apb_write(header("ERROR_STATUS"), '1);

    // A second request while one runs is refused
    apb_write(header("CONV_TOD_SEC_LO"), now.sec[31:0]);
    apb_write(header("CONV_TOD_SEC_HI"), word_t'(now.sec[47:32]));
    apb_write(header("TIME_COMMAND"), word_t'(header("TIME_COMMAND_CONVERT")));
    apb_write(header("TIME_COMMAND"), word_t'(header("TIME_COMMAND_CONVERT")), 1'b1);
    wait_status(word_t'(header("TIME_STATUS_CONVERT_DONE")), 1'b1, "conversion done");
    apb_write(header("ERROR_STATUS"), '1);
  endtask

  task automatic test_interrupt();
    $display("[regs] interrupt: sticky errors, enable and W1C");
    apb_write(header("ERROR_STATUS"), '1);
    apb_write(header("ERROR_ENABLE"), '0);
    inject_launch[NUM_PORTS-1].late_launch = 1'b1;
    counter_model[NUM_PORTS-1][22]++;
    wait_cycles(5);
    check(!irq, "interrupt while disabled");
    expect_read(header("ERROR_STATUS"), word_t'(header("ERROR_LATE_LAUNCH")), "late launch error");
    apb_write(header("ERROR_ENABLE"), word_t'(header("ERROR_LATE_LAUNCH")));
    wait_cycles(2);
    check(irq, "interrupt when enabled");
    apb_write(header("ERROR_STATUS"), word_t'(header("ERROR_LATE_LAUNCH")));
    wait_cycles(2);
    check(!irq, "interrupt after clear");

    // Other sources
    inject_booker[0].commit_refused = 1'b1;
    inject_buffer[NUM_PORTS-1].tap_fault = 1'b1;
    counter_model[0][18]++;
    counter_model[NUM_PORTS-1][7]++;
    wait_cycles(2);
    inject_buffer[0].no_cell_drop = 1'b1;
    counter_model[0][5]++;
    wait_cycles(5);
    expect_read(header("ERROR_STATUS"), word_t'(header("ERROR_COMMIT_REFUSED") | header(
                "ERROR_TAP_FAULT") | header("ERROR_NO_CELL")), "error sources");
    apb_write(header("ERROR_ENABLE"), SPEC_ERROR_MASK);
    wait_cycles(2);
    check(irq, "interrupt from any enabled source");
    apb_write(header("ERROR_STATUS"), word_t'(header("ERROR_TAP_FAULT")), 0, 4'b0001);
    expect_read(header("ERROR_STATUS"), word_t'(header("ERROR_COMMIT_REFUSED") | header(
                "ERROR_NO_CELL")), "partial clear");
    apb_write(header("ERROR_STATUS"), '1);
    wait_cycles(2);
    check(!irq, "interrupt after clearing all");

    // A refused PON commit
    apb_write(header("ERROR_ENABLE"), word_t'(header("ERROR_PON_COMMIT_REFUSED")));
    inject_pon_refused = 1'b1;
    wait_cycles(4);
    check(irq, "interrupt from a refused PON commit");
    expect_read(header("ERROR_STATUS"), word_t'(header("ERROR_PON_COMMIT_REFUSED")),
                "PON commit error");
    apb_write(header("ERROR_STATUS"), word_t'(header("ERROR_PON_COMMIT_REFUSED")));
    wait_cycles(2);
    check(!irq, "interrupt after the PON error is cleared");
    apb_write(header("ERROR_ENABLE"), SPEC_ERROR_MASK);

    // An event in the cycle of its clear stays set; the injection lands with the setup phase
    @(negedge clk);
    #(CLOCK_PERIOD / 4.0);
    inject_buffer[0].tap_fault = 1'b1;
    counter_model[0][7]++;
    apb_write(header("ERROR_STATUS"), word_t'(header("ERROR_TAP_FAULT")));
    expect_read(header("ERROR_STATUS"), word_t'(header("ERROR_TAP_FAULT")), "event against clear");
    apb_write(header("ERROR_STATUS"), '1);
    apb_write(header("ERROR_ENABLE"), '0);
  endtask

  task automatic read_counter(input int port, input int counter, output longint unsigned value);
    word_t low;
    word_t high;
    apb_read(counter_address(port, counter, 0), low);
    apb_read(counter_address(port, counter, 1), high);
    value = {high, low};
  endtask

  task automatic check_counters(input string what);
    longint unsigned value;
    word_t low;
    word_t high;
    apb_read(header("PON_LATE_LO"), low);
    apb_read(header("PON_LATE_HI"), high);
    check({high, low} == pon_late_model, $sformatf(
          "%s: PON late counter reads %0d, model %0d", what, {high, low}, pon_late_model));
    apb_read(header("PON_SKIP_LO"), low);
    apb_read(header("PON_SKIP_HI"), high);
    check({high, low} == pon_skip_model, $sformatf(
          "%s: PON skip counter reads %0d, model %0d", what, {high, low}, pon_skip_model));
    for (int port = 0; port < NUM_PORTS; port++) begin
      for (int counter = 0; counter < NUM_PORT_COUNTERS; counter++) begin
        read_counter(port, counter, value);
        check(value == counter_model[port][counter], $sformatf(
              "%s: port %0d counter %0d reads %0d, model %0d",
              what,
              port,
              counter,
              value,
              counter_model[port][counter]
              ));
      end
    end
  endtask

  task automatic test_counters(input bit long_run);
    longint unsigned lower_bound;
    longint unsigned upper_bound;
    longint unsigned value;
    int unsigned     reads;
    $display("[regs] statistics: random events on every port");
    traffic_mode = 1;
    wait_cycles(3000);
    traffic_mode = 0;
    wait_cycles(6);
    check_counters("random events");

    // The cut-through bad-tail drop is the launcher's event, not the mode selector's
    $display("[regs] statistics: cut-through bad-tail drops come from the launcher");
    @(negedge clk);
    inject_mode[0] = mode_event_t'('1);
    inject_mode[0].cut_through = 1'b0;
    inject_mode[0].store_forward = 1'b0;
    inject_mode[0].fcs_drop = 1'b0;
    inject_mode[0].runt_drop = 1'b0;
    inject_mode[0].oversize_drop = 1'b0;
    inject_mode[0].reserve_drop = 1'b0;
    inject_mode[0].disabled_drop = 1'b0;
    @(negedge clk);
    inject_launch[NUM_PORTS-1].ct_bad_tail_drop = 1'b1;
    counter_model[NUM_PORTS-1][15]++;
    @(negedge clk);
    inject_pon_late = 1'b1;
    pon_late_model++;
    @(negedge clk);
    inject_pon_skip = 1'b1;
    pon_skip_model++;

    // Count a header runt and a tail runt of one port in one cycle as two
    $display("[regs] statistics: runts at the header and at the tail, admission drops");
    @(negedge clk);
    inject_class[0].runt_drop = 1'b1;
    inject_mode[0].runt_drop  = 1'b1;
    counter_model[0][11] += 2;
    @(negedge clk);
    inject_class[1].runt_drop = 1'b1;
    inject_class[NUM_PORTS-1].admit_drop = 1'b1;
    counter_model[1][11]++;
    counter_model[NUM_PORTS-1][24]++;
    wait_cycles(6);
    check_counters("single events");

    // Carries out of the low parts
    $display("[regs] statistics: carries of event and byte counters");
    stream_port    = NUM_PORTS - 1;
    stream_counter = 9;
    traffic_mode   = 2;
    wait_cycles(66_000);
    stream_counter = 1;
    stream_amount  = 16383;
    wait_cycles(1100);
    stream_counter = 11;
    wait_cycles(33_000);
    traffic_mode = 0;
    wait_cycles(6);
    check_counters("carries");

    // Low word latches high word while a byte counter crosses 2^32
    if (long_run) begin
      $display("[regs] statistics: 64-bit reads while a byte counter crosses 2^32");
      stream_port    = 0;
      stream_counter = 20;
      stream_amount  = 16383;
      traffic_mode   = 2;
      while (counter_model[0][20] < 64'h1_0000_0000 - 64'd600 * 16383) @(negedge clk);
      reads = 0;
      while (counter_model[0][20] < 64'h1_0000_0000 + 64'd600 * 16383) begin
        word_t low;
        word_t high;
        lower_bound = counter_model[0][20];
        apb_read(counter_address(0, 20, 0), low);
        upper_bound = counter_model[0][20];
        wait_cycles($urandom_range(3));
        apb_read(counter_address(0, 20, 1), high);
        value = {high, low};
        check(value >= lower_bound && value <= upper_bound, $sformatf(
              "64-bit read %h outside %h..%h", value, lower_bound, upper_bound));
        reads++;
      end
      traffic_mode = 0;
      wait_cycles(6);
      check(reads > 20, "reads across the carry");
      check_counters("after the 2^32 crossing");

      // Read in the one cycle where the carry into bit 32 is still pending
      $display("[regs] statistics: 64-bit read against a pending carry into the high word");
      stream_port    = NUM_PORTS - 1;
      stream_counter = 1;
      stream_amount  = 16383;
      traffic_mode   = 2;
      while (counter_model[NUM_PORTS-1][1] < 64'h1_0000_0000 - 64'd20 * 16383) @(negedge clk);
      traffic_mode = 0;
      while (counter_model[NUM_PORTS-1][1] < 64'h0_FFFF_FFFF) begin
        longint unsigned amount;
        amount = 64'h0_FFFF_FFFF - counter_model[NUM_PORTS-1][1];
        if (amount > 16383) amount = 16383;
        @(negedge clk);
        #(CLOCK_PERIOD / 4.0);
        inject_class[NUM_PORTS-1] = '{rx_frame: 1'b1, rx_bytes: frame_len_t'(amount), default: 1'b0};
        counter_model[NUM_PORTS-1][0]++;
        counter_model[NUM_PORTS-1][1] += amount;
      end
      wait_cycles(4);
      fork
        begin
          word_t low;
          word_t high;
          apb_read(counter_address(NUM_PORTS - 1, 1, 0), low);
          apb_read(counter_address(NUM_PORTS - 1, 1, 1), high);
          check({high, low} == 64'h1_0000_0000, $sformatf(
                "read against pending carry %h", {high, low}));
        end
        begin
          // The event must reach the counter as the read samples it, three cycles after setup
          @(negedge clk);
          #(CLOCK_PERIOD / 4.0);
          inject_class[NUM_PORTS-1] = '{rx_frame: 1'b1, rx_bytes: frame_len_t'(1), default: 1'b0};
          counter_model[NUM_PORTS-1][0]++;
          counter_model[NUM_PORTS-1][1] += 1;
        end
      join
      wait_cycles(6);
      check_counters("after the pending carry");
    end

    // Free-cell level and low watermark
    $display("[regs] statistics: free cells and low watermark");
    free_cells = cell_count_t'(NUM_CELLS - NUM_CELLS / 16);
    wait_cycles(3);
    free_cells = cell_count_t'(NUM_CELLS - NUM_CELLS / 4);
    wait_cycles(3);
    free_cells = cell_count_t'(NUM_CELLS - NUM_CELLS / 8);
    wait_cycles(3);
    expect_read(header("FREE_CELLS"), word_t'(NUM_CELLS - NUM_CELLS / 8), "free cells");
    expect_read(header("FREE_CELLS_LOW"), word_t'(NUM_CELLS - NUM_CELLS / 4), "low watermark");
    apb_write(header("STATS_COMMAND"), 1);
    wait_cycles(2);
    expect_read(header("FREE_CELLS_LOW"), word_t'(NUM_CELLS - NUM_CELLS / 8),
                "watermark after reset");
    free_cells = cell_count_t'(NUM_CELLS);
  endtask

  // ---------------------------------------------------------------------------------------------
  // PON pattern registers

  function automatic pon_pattern_t random_pattern();
    pon_pattern_t pattern;
    pattern.enable      = 1'($urandom());
    pattern.alloc_id    = 16'($urandom());
    pattern.period.ns   = $urandom();
    pattern.period.frac = $urandom();
    pattern.offset      = $urandom();
    pattern.bytes       = 24'($urandom());
    pattern.base.sec    = {16'($urandom()), $urandom()};
    pattern.base.ns     = 30'($urandom_range(999_999_999));
    pattern.base.frac   = $urandom();
    return pattern;
  endfunction

  task automatic pon_stage(input pattern_index_t index, input pon_pattern_t pattern);
    apb_write(header("PON_INDEX"), word_t'(index));
    apb_write(header("PON_CTRL"), (word_t'(pattern.alloc_id) << header("PON_CTRL_ALLOC_ID_SHIFT"
              )) | word_t'(pattern.enable));
    apb_write(header("PON_PERIOD_FRAC"), pattern.period.frac);
    apb_write(header("PON_PERIOD_NS"), pattern.period.ns);
    apb_write(header("PON_OFFSET"), pattern.offset);
    apb_write(header("PON_BYTES"), word_t'(pattern.bytes));
    apb_write(header("PON_BASE_FRAC"), pattern.base.frac);
    apb_write(header("PON_BASE_NS"), word_t'(pattern.base.ns));
    apb_write(header("PON_BASE_SEC_LO"), pattern.base.sec[31:0]);
    apb_write(header("PON_BASE_SEC_HI"), word_t'(pattern.base.sec[47:32]));
  endtask

  // Commit while the scheduler stays busy until the given number of cycles after the setup
  // phase. The commit is presented in the first cycle from the execute stage on (two cycles
  // after the setup) in which the scheduler is ready, and PREADY follows a cycle later.
  task automatic pon_commit_released(input int unsigned release_after, input pattern_index_t index,
                                     input pon_pattern_t pattern);
    word_t       data;
    bit          slverr;
    int unsigned waits;
    int unsigned expected;
    pon_write_cycles.delete();
    pon_write_index.delete();
    pon_write_pattern.delete();
    @(negedge clk);
    pon_hold_busy = 1'b1;
    fork
      apb_transfer(1'b1, header("PON_COMMIT"), 1, 4'hF, data, slverr, waits);
      begin
        @(negedge clk);
        repeat (release_after) @(negedge clk);
        pon_hold_busy = 1'b0;
      end
    join
    wait_cycles(3);
    expected = (release_after > 2) ? release_after : 2;
    check(!slverr, "PON commit refused by the register block");
    check(waits == expected, $sformatf(
          "PON commit released after %0d cycles took %0d wait states, expected %0d",
          release_after,
          waits,
          expected
          ));
    check(pon_write_cycles.size() == 1, $sformatf(
          "%0d PON commits for one write", pon_write_cycles.size()));
    if (pon_write_cycles.size() == 1) begin
      check(pon_write_cycles[0] == setup_edge + expected, $sformatf(
            "PON commit %0d cycles after the setup, expected %0d",
            pon_write_cycles[0] - setup_edge,
            expected
            ));
      check(pon_write_index[0] == index && pon_write_pattern[0] == pattern, $sformatf(
            "PON commit of %0d %h, staged %0d %h",
            pon_write_index[0],
            pon_write_pattern[0],
            index,
            pattern
            ));
    end
  endtask

  task automatic test_pon();
    pattern_index_t index;
    pon_pattern_t   pattern;
    word_t          data;
    bit             slverr;
    int unsigned    waits            [                                2];
    lead_t          lead;
    int unsigned    release_distances[] = '{0, 1, 2, 3, 4, 9, 40, 300};
    $display("[regs] PON: staging, lead, status and commits held for the scheduler");

    // Staging writes reach the outputs but present no commit
    pon_write_cycles.delete();
    index   = pattern_index_t'($urandom());
    pattern = random_pattern();
    pon_stage(index, pattern);
    lead = lead_t'($urandom());
    apb_write(header("PON_LEAD"), word_t'(lead));
    wait_cycles(3);
    check(pon_write_cycles.size() == 0, "PON staging write presented a commit");
    check(regs_pon_pattern == pattern && regs_pon_pattern_index == index, "staged PON pattern");
    check(regs_pon_lead == lead, "PON lead output");

    // Status mirrors the scheduler
    pon_regs_active = NUM_PON_PATTERNS'({$urandom(), $urandom()});
    @(negedge clk);
    pon_hold_busy = 1'b1;
    expect_read(header("PON_STATUS"), (word_t'(pon_regs_active) << header("PON_STATUS_ACTIVE_SHIFT"
                )) | word_t'(header("PON_STATUS_BUSY")), "PON status busy");
    pon_hold_busy = 1'b0;
    expect_read(header("PON_STATUS"), word_t'(pon_regs_active) << header("PON_STATUS_ACTIVE_SHIFT"),
                "PON status ready");
    pon_regs_active = '0;

    // Commits released at several distances from the setup phase
    foreach (release_distances[distance]) begin
      index   = pattern_index_t'($urandom());
      pattern = random_pattern();
      pon_stage(index, pattern);
      pon_commit_released(release_distances[distance], index, pattern);
    end

    // A scheduler that is busy after each commit holds the next one
    pon_busy_after_commit = 20;
    pon_write_cycles.delete();
    apb_transfer(1'b1, header("PON_COMMIT"), 1, 4'hF, data, slverr, waits[0]);
    apb_transfer(1'b1, header("PON_COMMIT"), 1, 4'hF, data, slverr, waits[1]);
    wait_cycles(3);
    check(pon_write_cycles.size() == 2, $sformatf(
          "%0d PON commits for two writes", pon_write_cycles.size()));
    if (pon_write_cycles.size() == 2) begin
      check(pon_write_cycles[1] - pon_write_cycles[0] == pon_busy_after_commit + 1, $sformatf(
            "PON commits %0d cycles apart, scheduler busy for %0d",
            pon_write_cycles[1] - pon_write_cycles[0],
            pon_busy_after_commit
            ));
    end
    check(waits[0] == 2 && waits[1] == pon_busy_after_commit - 2, $sformatf(
          "PON commit wait states %0d and %0d", waits[0], waits[1]));
    wait_cycles(pon_busy_after_commit);
    pon_busy_after_commit = 0;

    // Commits without the strobe of bit 0, or with bit 0 clear, do nothing and do not wait
    pon_write_cycles.delete();
    @(negedge clk);
    pon_hold_busy = 1'b1;
    apb_transfer(1'b1, header("PON_COMMIT"), 1, 4'b1110, data, slverr, waits[0]);
    apb_transfer(1'b1, header("PON_COMMIT"), 32'hFFFF_FFFE, 4'hF, data, slverr, waits[1]);
    pon_hold_busy = 1'b0;
    wait_cycles(3);
    check(pon_write_cycles.size() == 0, "PON commit without its bit");
    check(waits[0] == 2 && waits[1] == 2, "PON commit without its bit waited");
    expect_read(header("PON_COMMIT"), '0, "PON commit reads as zero");
  endtask

  // ---------------------------------------------------------------------------------------------
  // Window table registers

  task automatic window_stage_commit(input port_t port, input logic [24:0] cycle_time,
                                     input int unsigned count, input tod_t base);
    apb_write(header("WINDOW_PORT"), word_t'(port));
    apb_write(header("WINDOW_CYCLE_TIME"), word_t'(cycle_time));
    apb_write(header("WINDOW_COUNT"), word_t'(count));
    apb_write(header("WINDOW_BASE_FRAC"), base.frac);
    apb_write(header("WINDOW_BASE_NS"), word_t'(base.ns));
    apb_write(header("WINDOW_BASE_SEC_LO"), base.sec[31:0]);
    apb_write(header("WINDOW_BASE_SEC_HI"), word_t'(base.sec[47:32]));
  endtask

  task automatic test_windows();
    word_t                  data;
    bit                     slverr;
    int unsigned            waits;
    port_t                  port;
    window_write_t          entry;
    tod_t                   base;
    logic            [24:0] cycle_time;
    int unsigned            count;
    longint unsigned        setup;
    $display("[regs] windows: entry writes, commits with their base time in LT, pending ports");

    // Entry writes, one write per command with the whole staged entry
    window_write_cycles.delete();
    window_writes.delete();
    for (int round = 0; round < 8; round++) begin
      entry.port = port_t'($urandom_range(NUM_PORTS - 1));
      entry.index = hfg_booker_pkg::window_index_t'($urandom());
      entry.entry.start = 25'($urandom());
      entry.entry.stop = 25'($urandom());
      apb_write(header("WINDOW_PORT"), word_t'(entry.port));
      apb_write(header("WINDOW_INDEX"), word_t'(entry.index));
      apb_write(header("WINDOW_START"), word_t'(entry.entry.start) | 32'hFE00_0000);
      apb_write(header("WINDOW_STOP"), word_t'(entry.entry.stop));
      wait_cycles(3);
      check(window_write_cycles.size() == 0, "window staging write reached the booker");
      apb_transfer(1'b1, header("WINDOW_WRITE"), 1, 4'hF, data, slverr, waits);
      setup = setup_edge;
      wait_cycles(3);
      check(!slverr && waits == 2, $sformatf(
            "window write: PSLVERR %0d, %0d wait states", slverr, waits));
      check(window_write_cycles.size() == 1, $sformatf(
            "%0d window writes for one command", window_write_cycles.size()));
      if (window_write_cycles.size() == 1) begin
        check(window_write_cycles[0] == setup + 3, "window write with the register response");
        check(window_writes[0] == entry, $sformatf(
              "window write %h, staged %h", window_writes[0], entry));
      end
      window_write_cycles.delete();
      window_writes.delete();
    end
    apb_write(header("WINDOW_WRITE"), 1, 0, 4'b1110);
    apb_write(header("WINDOW_WRITE"), 32'hFFFF_FFFE);
    wait_cycles(3);
    check(window_write_cycles.size() == 0, "window write without its bit");

    // A commit converts its base time and then reaches the booker with every staged field
    window_commit_cycles.delete();
    window_commits.delete();
    for (int round = 0; round < 4; round++) begin
      port = port_t'($urandom_range(NUM_PORTS - 1));
      cycle_time = 25'($urandom());
      count = $urandom_range(NUM_WINDOWS);
      base = tod_from_linear(
          tod_linear(time_tod) + (wide_t'($urandom_range(3_000_000)) <<< 32) + wide_t'($urandom()));
      window_stage_commit(port, cycle_time, count, base);
      apb_transfer(1'b1, header("WINDOW_COMMIT"), 1, 4'hF, data, slverr, waits);
      setup = setup_edge;
      wait_cycles(3);
      check(!slverr, "window commit refused");
      check(waits == SPEC_CONVERT_LATENCY + 4, $sformatf(
            "window commit took %0d wait states, expected %0d", waits, SPEC_CONVERT_LATENCY + 4));
      check(window_commit_cycles.size() == 1, $sformatf(
            "%0d window commits for one command", window_commit_cycles.size()));
      if (window_commit_cycles.size() == 1) begin
        check(window_commit_cycles[0] == setup + SPEC_CONVERT_LATENCY + 5,
              "window commit with the register response");
        check(
            window_commits[0].port == port && window_commits[0].cycle_time == cycle_time &&
              window_commits[0].count == hfg_booker_pkg::window_count_t'(count),
            $sformatf("window commit %h", window_commits[0]));
        check(window_commits[0].base == lt_to_bt(expected_lt(base)), $sformatf(
              "window commit base %h, model %h", window_commits[0].base, lt_to_bt(expected_lt(base))
              ));
      end
      window_commit_cycles.delete();
      window_commits.delete();
    end

    // A commit waits for a software conversion that runs
    port = port_t'(NUM_PORTS - 1);
    base = tod_from_linear(tod_linear(time_tod) + (wide_t'(5_000_000) <<< 32));
    window_stage_commit(port, 25'd1000, 1, base);
    apb_write(header("CONV_TOD_SEC_LO"), time_tod.sec[31:0] + 2);
    apb_write(header("CONV_TOD_SEC_HI"), word_t'(time_tod.sec[47:32]));
    apb_write(header("TIME_COMMAND"), word_t'(header("TIME_COMMAND_CONVERT")));
    apb_transfer(1'b1, header("WINDOW_COMMIT"), 1, 4'hF, data, slverr, waits);
    wait_cycles(3);
    check(!slverr && waits > SPEC_CONVERT_LATENCY + 4, $sformatf(
          "window commit behind a software conversion: PSLVERR %0d, %0d wait states", slverr, waits
          ));
    check(window_commits.size() == 1 && window_commits[0].base == lt_to_bt(expected_lt(base)),
          "window commit behind a software conversion");
    expect_read(header("TIME_STATUS"), word_t'(header("TIME_STATUS_CONVERT_DONE")),
                "software conversion done before the window commit");
    window_commit_cycles.delete();
    window_commits.delete();

    // ... also while the software conversion still waits behind a PON conversion
    begin
      tod_t        regs_target;
      tod_t        pon_target;
      int unsigned accepts;
      int unsigned answers;
      word_t       words       [3];
      regs_target = tod_from_linear(tod_linear(time_tod) + (wide_t'(4_000_000_000) <<< 32) + 3);
      pon_target = tod_from_linear(tod_linear(time_tod) + (wide_t'(9_000) <<< 32) + 7);
      base = tod_from_linear(tod_linear(time_tod) + (wide_t'(6_000_000) <<< 32) + 11);
      window_stage_commit(port, 25'd2000, 2, base);
      apb_write(header("CONV_TOD_FRAC"), regs_target.frac);
      apb_write(header("CONV_TOD_NS"), word_t'(regs_target.ns));
      apb_write(header("CONV_TOD_SEC_LO"), regs_target.sec[31:0]);
      apb_write(header("CONV_TOD_SEC_HI"), word_t'(regs_target.sec[47:32]));
      accepts = pon_accept_cycles.size();
      answers = pon_answers;
      @(negedge clk);
      pon_time_convert_tod   = pon_target;
      pon_time_convert_valid = 1'b1;
      while (pon_accept_cycles.size() == accepts) @(negedge clk);
      pon_time_convert_valid = 1'b0;
      apb_write(header("TIME_COMMAND"), word_t'(header("TIME_COMMAND_CONVERT")));
      check(regs_time_convert_valid && !time_regs_convert_ready,
            "software conversion waits behind the PON conversion");
      apb_transfer(1'b1, header("WINDOW_COMMIT"), 1, 4'hF, data, slverr, waits);
      wait_cycles(3);
      check(!slverr && pon_answers == answers + 1 && pon_answer_lt == expected_lt(pon_target),
            "PON conversion ahead of the software conversion and the window commit");
      check(window_commits.size() == 1 && window_commits[0].base == lt_to_bt(expected_lt(base)),
            "window commit behind a waiting software conversion");
      apb_read(header("CONV_LT_FRAC"), words[0]);
      apb_read(header("CONV_LT_NS_LO"), words[1]);
      apb_read(header("CONV_LT_NS_HI"), words[2]);
      check(lt_t'({words[2][15:0], words[1], words[0]}) == expected_lt(regs_target), $sformatf(
            "software conversion %h next to a window commit, model %h",
            {
              words[2][15:0], words[1], words[0]
            },
            expected_lt(
                regs_target
            )
            ));
      window_commit_cycles.delete();
      window_commits.delete();
    end

    // A base time outside the conversion range is refused and flagged
    apb_write(header("ERROR_STATUS"), '1);
    window_stage_commit(0, 25'd1000, 1,
                        '{sec: time_tod.sec + 48'h8000_0000, ns: 30'd0, frac: 0});
    apb_write(header("WINDOW_COMMIT"), 1, 1'b1);
    wait_cycles(3);
    check(window_commits.size() == 0, "window commit with a base out of range");
    expect_read(header("ERROR_STATUS"), word_t'(header("ERROR_CONVERT_RANGE") | header("ERROR_APB"
                )), "window base out of range");
    apb_write(header("ERROR_STATUS"), '1);

    // A pending port takes neither entry writes nor commits
    port = port_t'($urandom_range(NUM_PORTS - 1));
    booker_regs_window_pending = NUM_PORTS'(1) << port;
    wait_cycles(2);
    expect_read(header("WINDOW_STATUS"), word_t'(booker_regs_window_pending), "pending ports");
    window_stage_commit(port, 25'd1000, 1, time_tod);
    apb_transfer(1'b1, header("WINDOW_WRITE"), 1, 4'hF, data, slverr, waits);
    check(slverr && waits == 2, "window write to a pending port");
    apb_transfer(1'b1, header("WINDOW_COMMIT"), 1, 4'hF, data, slverr, waits);
    check(slverr && waits == 2, "window commit to a pending port");
    apb_write(header("WINDOW_PORT"), word_t'((port + 1) % NUM_PORTS));
    apb_write(header("WINDOW_WRITE"), 1);
    wait_cycles(3);
    check(
        window_commits.size() == 0 && window_writes.size() == 1 &&
          window_writes[0].port == port_t'((port + 1) % NUM_PORTS),
        "only the port that is not pending takes a write");
    booker_regs_window_pending = '0;
    wait_cycles(2);
    expect_read(header("WINDOW_STATUS"), '0, "no pending port");
    apb_write(header("ERROR_STATUS"), '1);
    window_write_cycles.delete();
    window_writes.delete();
  endtask

  // ---------------------------------------------------------------------------------------------
  // Conversion arbiter

  // Expected LT of a ToD: LT and ToD advance together, so any recent cycle gives the offset
  function automatic lt_t expected_lt(input tod_t target);
    wide_t expected;
    expected = lt_linear(time_lt) + tod_linear(target) - tod_linear(time_tod);
    expected = expected & (TWO_80 - 1);
    return lt_t'(expected[79:0]);
  endfunction

  // Request a conversion as the PON scheduler does and wait for its answer
  task automatic pon_convert(input tod_t target, output lt_t lt, output bit error);
    int unsigned accepts;
    int unsigned answers;
    accepts = pon_accept_cycles.size();
    answers = pon_answers;
    pon_time_convert_tod = target;
    pon_time_convert_valid = 1'b1;
    while (pon_accept_cycles.size() == accepts) @(negedge clk);
    pon_time_convert_valid = 1'b0;
    pon_time_convert_tod   = '0;
    for (int wait_index = 0; wait_index < 2000 && pon_answers == answers; wait_index++) begin
      @(negedge clk);
    end
    wait_cycles(2);
    check(pon_answers == answers + 1, $sformatf(
          "%0d PON answers for one request", pon_answers - answers));
    lt    = pon_answer_lt;
    error = pon_answer_error;
  endtask

  // Start a register conversion and, in the cycle its request appears, a PON conversion
  task automatic convert_tie(input tod_t regs_target, input tod_t pon_target, input bit pon_first,
                             input string what);
    lt_t             pon_lt;
    bit              pon_error;
    longint unsigned tie_edge;
    int unsigned     regs_accepts;
    int unsigned     pon_accepts;
    word_t           words        [3];
    lt_t             regs_lt;
    apb_write(header("CONV_TOD_FRAC"), regs_target.frac);
    apb_write(header("CONV_TOD_NS"), word_t'(regs_target.ns));
    apb_write(header("CONV_TOD_SEC_LO"), regs_target.sec[31:0]);
    apb_write(header("CONV_TOD_SEC_HI"), word_t'(regs_target.sec[47:32]));
    regs_accepts = regs_accept_cycles.size();
    pon_accepts  = pon_accept_cycles.size();
    fork
      apb_write(header("TIME_COMMAND"), word_t'(header("TIME_COMMAND_CONVERT")));
      begin
        while (!regs_time_convert_valid) @(negedge clk);
        tie_edge = posedges;
        pon_convert(pon_target, pon_lt, pon_error);
      end
    join
    wait_status(word_t'(header("TIME_STATUS_CONVERT_DONE")), 1'b1, "conversion done");
    check(
        regs_accept_cycles.size() == regs_accepts + 1 && pon_accept_cycles.size() ==
          pon_accepts + 1,
        $sformatf("%s: one request of each accepted", what));
    if (regs_accept_cycles.size() == regs_accepts + 1 && pon_accept_cycles.size() ==
        pon_accepts + 1) begin
      if (pon_first) begin
        check(
            pon_accept_cycles[pon_accepts] == tie_edge &&
              regs_accept_cycles[regs_accepts] > tie_edge,
            $sformatf(
            "%s: PON request should go first (PON at %0d, registers at %0d, tie at %0d)",
            what,
            pon_accept_cycles[pon_accepts],
            regs_accept_cycles[regs_accepts],
            tie_edge
            ));
      end else begin
        check(
            regs_accept_cycles[regs_accepts] == tie_edge &&
              pon_accept_cycles[pon_accepts] > tie_edge,
            $sformatf(
            "%s: register request should go first (PON at %0d, registers at %0d, tie at %0d)",
            what,
            pon_accept_cycles[pon_accepts],
            regs_accept_cycles[regs_accepts],
            tie_edge
            ));
      end
    end

    // Each answer reached its own requester
    check(!pon_error && pon_lt == expected_lt(pon_target), $sformatf(
          "%s: PON conversion %h, model %h", what, pon_lt, expected_lt(pon_target)));
    apb_read(header("CONV_LT_FRAC"), words[0]);
    apb_read(header("CONV_LT_NS_LO"), words[1]);
    apb_read(header("CONV_LT_NS_HI"), words[2]);
    regs_lt = '{ns: {words[2][15:0], words[1]}, frac: words[0]};
    check(regs_lt == expected_lt(regs_target), $sformatf(
          "%s: register conversion %h, model %h", what, regs_lt, expected_lt(regs_target)));
  endtask

  // A PON conversion alone is served, within one conversion at most. A request that is never
  // accepted or answered ends the test here, because every later conversion would wait for it.
  task automatic test_lone_pon_conversion();
    int unsigned accepts;
    int unsigned answers;
    int unsigned limit;
    int unsigned waits;
    tod_t        target;
    lt_t         expected;
    $display("[regs] arbiter: a PON conversion alone is served");
    // Allow one conversion, with 13 cycles for each of the multiplier's NUM_PORTS + 2 jobs
    limit = SPEC_CONVERT_LATENCY + 13 * (NUM_PORTS + 2);
    target = tod_from_linear(tod_linear(time_tod) + (wide_t'(1_500_000_000) <<< 32) + 3);
    accepts = pon_accept_cycles.size();
    answers = pon_answers;
    pon_time_convert_tod = target;
    pon_time_convert_valid = 1'b1;
    waits = 0;
    while (pon_accept_cycles.size() == accepts) begin
      @(negedge clk);
      waits++;
      if (waits > limit) $fatal(1, "a PON conversion alone was not accepted in %0d cycles", limit);
    end
    expected = expected_lt(target);
    pon_time_convert_valid = 1'b0;
    pon_time_convert_tod   = '0;
    waits = 0;
    while (pon_answers == answers) begin
      @(negedge clk);
      waits++;
      if (waits > limit) $fatal(1, "a PON conversion alone was not answered in %0d cycles", limit);
    end
    wait_cycles(2);
    check(pon_answers == answers + 1, $sformatf(
          "%0d PON answers for a PON conversion alone", pon_answers - answers));
    check(!pon_answer_error && pon_answer_lt == expected, $sformatf(
          "PON conversion alone %h error %b, model %h", pon_answer_lt, pon_answer_error, expected));
  endtask

  task automatic test_arbiter(input bit after_reset);
    lt_t   lt;
    tod_t  now;
    bit    error;
    tod_t  regs_target;
    tod_t  pon_target;
    word_t status;
    now = time_tod;
    regs_target = tod_from_linear(tod_linear(now) + (wide_t'(7_000_000_000) <<< 32) + 5);
    pon_target = tod_from_linear(tod_linear(now) - (wide_t'(2_500_000_000) <<< 32) + 9);
    if (after_reset) begin
      $display("[regs] arbiter: the first tie after reset goes to the registers");
      convert_tie(regs_target, pon_target, 1'b0, "first tie after reset");
      return;
    end
    $display("[regs] arbiter: ties go to the requester not served last, answers to their owner");

    // The register block was served last by the conversion test
    convert_tie(regs_target, pon_target, 1'b1, "tie after register conversions");
    convert_tie(pon_target, regs_target, 1'b1, "tie after a tie");
    pon_convert(pon_target, lt, error);
    check(!error && lt == expected_lt(pon_target), "PON conversion alone");
    convert_tie(regs_target, pon_target, 1'b0, "tie after a PON conversion");

    // A PON conversion out of range is flagged to the scheduler and is not a register error
    apb_write(header("ERROR_STATUS"), '1);
    pon_convert('{sec: now.sec + 48'h8000_0000, ns: 30'd5, frac: 32'h0}, lt, error);
    check(error && lt == '0, "PON conversion out of range");
    apb_read(header("ERROR_STATUS"), status);
    check(status == '0, $sformatf("PON conversion error reached ERROR_STATUS %h", status));
  endtask

  // Reset in mid-transfer and mid-traffic, then access in the first cycle after it
  task automatic test_reset_in_traffic(ref register_t model[$]);
    word_t       data;
    int unsigned waits;
    $display("[regs] reset: in mid-transfer and mid-traffic, then an access right after");
    apb_write(header("SCRATCH"), 32'hCAFE_F00D);
    apb_write(header("TIME_FREQ"), 32'h0100_0000);
    traffic_mode = 1;
    @(negedge clk);
    apb_psel    = 1'b1;
    apb_penable = 1'b0;
    apb_pwrite  = 1'b1;
    apb_paddr   = APB_ADDR_W'(header("SCRATCH"));
    apb_pwdata  = 32'h1111_1111;
    apb_pstrb   = 4'hF;
    @(negedge clk);
    apb_penable = 1'b1;
    #(CLOCK_PERIOD / 4.0);
    rst_n = 1'b0;
    for (int index = 0; index < 6; index++) begin
      @(negedge clk);
      check(!apb_pready, "PREADY during reset");
    end
    traffic_mode = 0;
    for (int port = 0; port < NUM_PORTS; port++) begin
      for (int counter = 0; counter < NUM_PORT_COUNTERS; counter++)
      counter_model[port][counter] = 0;
    end
    pon_late_model = 0;
    pon_skip_model = 0;
    jumps.delete();
    command_edges.delete();

    // The master still holds its access phase as reset ends
    apb_pwrite = 1'b0;
    apb_paddr  = APB_ADDR_W'(header("SCRATCH"));
    rst_n      = 1'b1;
    waits      = 0;
    while (!apb_pready) begin
      @(negedge clk);
      waits++;
      if (waits > APB_TIMEOUT) $fatal(1, "access after reset never completed");
    end
    check(apb_prdata == '0 && !apb_pslverr, $sformatf("scratch after reset %h", apb_prdata));
    @(negedge clk);
    apb_psel    = 1'b0;
    apb_penable = 1'b0;
    check(time_lt.ns < 64'd200, "LT restarted");
    foreach (model[index]) begin
      if (model[index].plain) begin
        expect_read(model_address(model[index]), model[index].reset, $sformatf(
                    "%s(%0d) after reset", model[index].name, model[index].port));
      end
    end
    expect_read(header("TIME_FREQ"), '0, "frequency word after reset");
    expect_read(header("CT_LATENCY"), SPEC_CT_LATENCY_RESET, "ct_latency after reset");
    expect_read(header("PON_STATUS"), '0, "PON status after reset");
    check_counters("after reset");

    // A setup phase in the very first cycle after reset
    @(negedge clk);
    rst_n = 1'b0;
    wait_cycles(2);
    apb_psel    = 1'b1;
    apb_penable = 1'b0;
    apb_pwrite  = 1'b0;
    apb_paddr   = APB_ADDR_W'(header("ID"));
    rst_n       = 1'b1;
    @(negedge clk);
    apb_penable = 1'b1;
    waits = 0;
    while (!apb_pready) begin
      @(negedge clk);
      waits++;
      if (waits > APB_TIMEOUT) $fatal(1, "first access after reset never completed");
    end
    check(apb_prdata == word_t'(header("ID_VALUE")) && waits == 2, $sformatf(
          "first access after reset read %h with %0d wait states", apb_prdata, waits));
    @(negedge clk);
    apb_psel    = 1'b0;
    apb_penable = 1'b0;
  endtask

  // The byte times of every port at their reset value
  function automatic void default_byte_times(output byte_time_t byte_times[NUM_PORTS]);
    for (int port = 0; port < NUM_PORTS; port++) begin
      byte_times[port] =
          40'(header("PORT_BYTE_TIME_HI_RESET") << 32 | header("PORT_BYTE_TIME_LO_RESET"));
    end
  endfunction

  // Stage the held increment fraction and byte time words one lane at a time, as a driver on a
  // narrow bus does. Runs with both held words at their reset values.
  task automatic test_byte_lanes();
    incr_t            nominal;
    word_t            staged;
    word_t            lanes       [        3];
    logic       [3:0] strobes     [        3];
    word_t            byte_lanes  [        2];
    logic       [3:0] byte_strobes[        2];
    byte_time_t       byte_times  [NUM_PORTS];
    byte_time_t       expected;
    int               port;
    $display("[regs] byte lanes: strobed writes merge into the held increment and byte time");
    default_byte_times(byte_times);

    // Increment fraction, three lanes, then the ns word takes the pair
    lanes   = '{32'h0000_005D, 32'h0000_5C00, 32'h005B_0000};
    strobes = '{4'b0001, 4'b0010, 4'b0100};
    staged  = 32'(header("TIME_INCR_FRAC_RESET"));
    foreach (lanes[index]) begin
      apb_write(header("TIME_INCR_FRAC"), lanes[index], 0, strobes[index]);
      staged = merge_strobes(staged, lanes[index], strobes[index]);
    end
    expect_read(header("TIME_INCR_FRAC"), 32'(header("TIME_INCR_FRAC_RESET")),
                "active fraction while a strobed fraction is held");
    apb_write(header("TIME_INCR_NS"), 32'd2);
    nominal = '{ns: 4'd2, frac: staged};
    $display("[regs] byte lanes: increment %0d ns + %h, staged in three lanes", nominal.ns,
             nominal.frac);
    expect_read(header("TIME_INCR_FRAC"), nominal.frac, "fraction staged in byte lanes");
    expect_read(header("TIME_INCR_NS"), 32'd2, "ns after a strobed fraction");
    check(regs_time_incr == nominal, $sformatf(
          "increment to the time base %h, expected %h", regs_time_incr, nominal));

    // Byte time of the first and the last port, two lanes each, then the high word
    for (int round = 0; round < 2; round++) begin
      if (round == 0) begin
        port         = 0;
        byte_lanes   = '{32'h0000_0000, 32'h0086_0000};
        byte_strobes = '{4'b0001, 4'b0100};
      end else begin
        port         = NUM_PORTS - 1;
        byte_lanes   = '{32'h0000_3400, 32'h1200_0000};
        byte_strobes = '{4'b0010, 4'b1000};
      end
      staged = byte_times[port][31:0];
      foreach (byte_lanes[index]) begin
        apb_write(port_address("PORT_BYTE_TIME_LO", port), byte_lanes[index], 0,
                  byte_strobes[index]);
        staged = merge_strobes(staged, byte_lanes[index], byte_strobes[index]);
      end
      expect_read(port_address("PORT_BYTE_TIME_LO", port), byte_times[port][31:0], $sformatf(
                  "port %0d active byte time while a strobed word is held", port));
      apb_write(port_address("PORT_BYTE_TIME_HI", port), word_t'(byte_times[port][39:32]));
      expected = {byte_times[port][39:32], staged};
      byte_times[port] = expected;
      expect_read(port_address("PORT_BYTE_TIME_LO", port), expected[31:0], $sformatf(
                  "port %0d byte time staged in byte lanes", port));
      expect_read(port_address("PORT_BYTE_TIME_HI", port), word_t'(expected[39:32]), $sformatf(
                  "port %0d byte time high word", port));
      check(regs_config.port[port].byte_time == expected, $sformatf(
            "port %0d byte time in the configuration %h, expected %h",
            port,
            regs_config.port[port].byte_time,
            expected
            ));
    end

    // Increment, scaled byte times and LT rate in force
    wait_status(word_t'(header("TIME_STATUS_UPDATE_BUSY")), 1'b0, "update done");
    check_rate(nominal, '0, byte_times, 2000);

    // Back to the defaults
    default_byte_times(byte_times);
    nominal = '{ns: 4'(header("TIME_INCR_NS_RESET")), frac: 32'(header("TIME_INCR_FRAC_RESET"))};
    apb_write(header("TIME_INCR_FRAC"), nominal.frac);
    apb_write(header("TIME_INCR_NS"), word_t'(nominal.ns));
    set_byte_time(0, byte_times[0]);
    set_byte_time(NUM_PORTS - 1, byte_times[NUM_PORTS-1]);
    wait_status(word_t'(header("TIME_STATUS_UPDATE_BUSY")), 1'b0, "update done");
    check_rate(nominal, '0, byte_times, 500);
  endtask

  // The largest nominal increment, with the smallest frequency word above zero and then
  // saturated. LT then carries into 2^36 (16 ns) at 2^-32 ns in some cycles.
  task automatic test_incr_limit();
    incr_t      nominal;
    byte_time_t byte_times[NUM_PORTS];
    word_t      low;
    word_t      high;
    wide_t      increment;
    $display("[regs] increment limit: LT under the largest increments");
    default_byte_times(byte_times);
    nominal = '{ns: 4'd15, frac: 32'hFFFF_FFFF};
    apb_write(header("TIME_INCR_FRAC"), nominal.frac);
    apb_write(header("TIME_INCR_NS"), word_t'(nominal.ns));
    set_freq(32'sd1);
    check_rate(nominal, 32'sd1, byte_times, 3000);

    // Saturated at 2^44 - 1, which the exact rate no longer follows, so only the monitor checks LT
    set_freq(32'sh7FFF_FFFF);
    increment = model_incr(nominal, 32'sh7FFF_FFFF);
    apb_read(header("TIME_INCR_EFF_LO"), low);
    apb_read(header("TIME_INCR_EFF_HI"), high);
    check({high, low} == 64'(increment) && increment == (wide_t'(1) <<< 44) - 1, $sformatf(
          "saturated effective increment %h, model %h", {high, low}, increment));
    wait_cycles(1000);
    $display("[regs] increment limit: %0d cycles at the saturated increment", 1000);

    // Back to the defaults
    nominal = '{ns: 4'(header("TIME_INCR_NS_RESET")), frac: 32'(header("TIME_INCR_FRAC_RESET"))};
    apb_write(header("TIME_INCR_FRAC"), nominal.frac);
    apb_write(header("TIME_INCR_NS"), word_t'(nominal.ns));
    set_freq('0);
    check_rate(nominal, '0, byte_times, 500);
  endtask

  // Load the ToD while the frequency word trims the increment below 2^-32 ns. The load clears
  // the ToD bits below 2^-32 ns and LT keeps its own, so the two advances differ by one LSB in
  // some cycles from then on.
  task automatic test_tod_load_trimmed();
    lt_t  lt;
    tod_t tod;
    tod_t value;
    $display("[regs] ToD load at +200 ppm: ToD and LT advances apart by the truncation only");
    set_freq(32'sd219902326);
    wait_cycles(100);
    for (int round = 0; round < 3; round++) begin
      value = '{sec: 48'h0000_0000_5000 + round, ns: 30'(round * 333_333_333), frac: 32'h0};
      tod_load(value);
      wait_cycles(300);
      snapshot(lt, tod);
      tod_step(round - 1, 32'h8000_0001);
      wait_cycles(50 + round);
    end

    // A load with the frequency word back at zero, where both advance exactly alike again
    set_freq('0);
    tod_load('{sec: 48'h0000_0000_6000, ns: 30'd0, frac: 32'h0});
    wait_cycles(300);
    snapshot(lt, tod);
    check(jumps.size() == 0, "all ToD changes landed");
  endtask

  // ---------------------------------------------------------------------------------------------
  // Sequence

  task automatic finish_run();
    wait_cycles(10);
    if (errors == 0) begin
      $display("[regs] all checks passed after %0d cycles", cycle);
      $display("TEST PASSED");
    end else begin
      $fatal(1, "TEST FAILED with %0d errors", errors);
    end
    $finish;
  endtask

  initial begin
    register_t model    [$];
    bit        long_run;
    string     only;
    // Give reset a falling edge whatever the start value
    rst_n = 1'b1;
    #(CLOCK_PERIOD / 8.0);
    rst_n    = 1'b0;
    long_run = !$test$plusargs("short");
    for (int port = 0; port < NUM_PORTS; port++) begin
      for (int counter = 0; counter < NUM_PORT_COUNTERS; counter++)
      counter_model[port][counter] = 0;
    end
    $display("[regs] start: %0d ports, %0d flows, %0d cells", NUM_PORTS, NUM_FLOWS, NUM_CELLS);
    wait_cycles(5);
    @(negedge clk);
    rst_n = 1'b1;
    wait_cycles(2);

    build_model(model);
    if ($value$plusargs("TEST=%s", only)) begin
      $display("[regs] only test %s", only);
      case (only)
        "byte_lanes": test_byte_lanes();
        "incr_limit": test_incr_limit();
        "tod_load_trimmed": test_tod_load_trimmed();
        default: check(0, $sformatf("no test named %s", only));
      endcase
      finish_run();
    end
    test_header_map();
    test_reset_values(model);
    test_byte_lanes();
    test_wait_states();
    test_access(model);
    test_unmapped();
    test_flow_commit();
    test_tod();
    test_frequency(long_run);
    test_update_timing();
    test_lone_pon_conversion();
    test_conversion();
    test_arbiter(1'b0);
    test_pon();
    test_windows();
    test_interrupt();
    test_counters(long_run);
    test_incr_limit();
    test_tod_load_trimmed();
    test_reset_in_traffic(model);
    test_arbiter(1'b1);
    finish_run();
  end

endmodule
