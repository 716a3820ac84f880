// Register file and APB slave
module hfg_regs
  import hfg_build_pkg::*;
  import hfg_pkg::*;
  import hfg_time_pkg::*;
  import hfg_pon_pkg::*;
  import hfg_booker_pkg::*;
  import hfg_regs_pkg::*;
(
    input  logic                                  clk,
    input  logic                                  rst_n,
    input  logic                                  apb_psel,
    // A transfer starts on PSEL alone, so one whose setup phase fell in reset still completes.
    // Address bits 1:0 and the protection attributes are ignored.
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic                                  apb_penable,
    input  logic                                  apb_pwrite,
    input  logic           [      APB_ADDR_W-1:0] apb_paddr,
    input  logic           [      APB_DATA_W-1:0] apb_pwdata,
    input  logic           [    APB_DATA_W/8-1:0] apb_pstrb,
    input  logic           [                 2:0] apb_pprot,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic           [      APB_DATA_W-1:0] apb_prdata,
    output logic                                  apb_pready,
    output logic                                  apb_pslverr,
    output logic                                  irq,
    output config_t                               regs_config,
    output logic                                  regs_class_flow_write,
    output flow_t                                 regs_class_flow_index,
    output flow_entry_t                           regs_class_flow_entry,
    output byte_time_t     [       NUM_PORTS-1:0] regs_time_byte_time,
    output logic           [       NUM_PORTS-1:0] regs_time_byte_time_write,
    output incr_t                                 regs_time_incr,
    output logic                                  regs_time_incr_write,
    output freq_t                                 regs_time_freq,
    output logic                                  regs_time_freq_write,
    output logic                                  regs_time_tod_load,
    output tod_t                                  regs_time_tod_load_value,
    output logic                                  regs_time_tod_step,
    output tod_step_t                             regs_time_tod_step_value,
    output logic                                  regs_time_convert_valid,
    output tod_t                                  regs_time_convert_tod,
    input  logic                                  time_regs_convert_ready,
    input  logic                                  time_regs_convert_valid,
    input  lt_t                                   time_regs_convert_lt,
    input  logic                                  time_regs_convert_error,
    input  fine_incr_t                            time_regs_incr,
    input  logic                                  time_regs_busy,
    input  lt_t                                   time_lt,
    input  tod_t                                  time_tod,
    input  byte_time_t     [       NUM_PORTS-1:0] time_byte_time,
    output logic                                  regs_pon_pattern_write,
    output pattern_index_t                        regs_pon_pattern_index,
    output pon_pattern_t                          regs_pon_pattern,
    output lead_t                                 regs_pon_lead,
    input  logic                                  pon_regs_pattern_ready,
    input  logic                                  pon_regs_commit_refused,
    input  logic           [NUM_PON_PATTERNS-1:0] pon_regs_active,
    output logic                                  regs_booker_window_write,
    output window_write_t                         regs_booker_window_write_data,
    output logic                                  regs_booker_window_commit,
    output window_commit_t                        regs_booker_window_commit_data,
    input  logic           [       NUM_PORTS-1:0] booker_regs_window_pending,
    output logic                                  regs_stats_read_valid,
    output counter_read_t                         regs_stats_read,
    input  logic                                  stats_regs_read_valid,
    input  word_t                                 stats_regs_read_data,
    output logic                                  regs_stats_watermark_reset,
    input  cell_count_t                           stats_regs_free_cells,
    input  cell_count_t                           stats_regs_free_low,
    input  stats_error_t                          stats_regs_error
);

  localparam int unsigned STRB_W = APB_DATA_W / 8;

  // APB request pipeline
  logic                                            capture;
  logic                                            busy_q;
  logic                                            request_valid_q;
  address_t                                        request_address_q;
  word_t                                           request_wdata_q;
  logic                                            request_write_q;
  logic          [     STRB_W-1:0]                 request_strb_q;
  decode_t                                         decode;
  logic                                            decode_valid_q;
  decode_t                                         decode_q;
  logic                                            counter_wait_q;
  logic                                            ready_q;
  word_t                                           rdata_q;
  logic                                            slverr_q;

  // Execute stage
  logic                                            hold_q;
  logic                                            execute_active;
  logic                                            execute_done;
  logic                                            hold;
  logic                                            flow_hold;
  word_t                                           byte_mask;
  word_t                                           read_value;
  word_t                                           write_value;
  word_t                                           write_bits;
  logic                                            counter_read;
  logic                                            value_error;
  logic                                            access_error;
  logic                                            write_enable;
  logic                                            stage_write;
  logic                                            command_active;
  logic                                            respond;

  // Register groups
  word_t                                           time_access_data;
  logic                                            time_access_error;
  logic                                            time_access_range;
  word_t                                           pon_access_data;
  logic                                            pon_access_error;
  logic                                            pon_access_hold;
  word_t                                           window_access_data;
  logic                                            window_access_error;
  logic                                            window_access_hold;
  logic                                            window_access_range;
  logic                                            time_window_busy;
  logic                                            window_time_convert_valid;
  tod_t                                            window_time_convert_tod;

  // Registers
  word_t                                           scratch_q;
  error_bits_t                                     error_status_q;
  error_bits_t                                     error_enable_q;
  error_bits_t                                     error_set;
  error_bits_t                                     error_clear;
  logic                                            irq_q;
  latency_t                                        ct_latency_q;
  latency_t                                        sf_latency_q;
  latency_t                                        min_latency_q;
  latency_t                                        ptp_margin_q;
  latency_t                                        guard_band_q;
  cell_count_t                                     protected_reserve_q;
  class_entry_t  [NUM_CLASSES-1:0]                 class_table_q;
  logic          [  NUM_PORTS-1:0]                 port_enable_q;
  logic          [  NUM_PORTS-1:0][OVERHEAD_W-1:0] port_overhead_q;
  byte_time_t    [  NUM_PORTS-1:0]                 port_byte_time_q;
  word_t         [  NUM_PORTS-1:0]                 byte_time_shadow_q;
  latency_t      [  NUM_PORTS-1:0]                 ingress_latency_q;
  latency_t      [  NUM_PORTS-1:0]                 egress_latency_q;
  logic          [  NUM_PORTS-1:0]                 port_selected;
  flow_t                                           flow_index_q;
  flow_entry_t                                     flow_entry_q;
  logic          [ FLOW_GAP_W-1:0]                 flow_gap_q;

  // Single-cycle pulses to the other units
  logic                                            flow_write_q;
  logic          [  NUM_PORTS-1:0]                 byte_time_write_q;
  logic                                            watermark_reset_q;
  logic                                            stats_read_valid_q;
  counter_read_t                                   stats_read_q;

  // Start a transfer when the slave is free, whatever phase the master is in
  assign capture = apb_psel && !busy_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      busy_q            <= 1'b0;
      request_valid_q   <= 1'b0;
      request_address_q <= '0;
      request_wdata_q   <= '0;
      request_write_q   <= 1'b0;
      request_strb_q    <= '0;
    end else begin
      request_valid_q <= capture;
      if (capture) begin
        busy_q            <= 1'b1;
        request_address_q <= {apb_paddr[APB_ADDR_W-1:2], 2'b00};
        request_wdata_q   <= apb_pwdata;
        request_write_q   <= apb_pwrite;
        request_strb_q    <= apb_pstrb;
      end else if (ready_q) begin
        busy_q <= 1'b0;
      end
    end
  end

  // Decode the captured address
  assign decode = decode_address(request_address_q, request_write_q);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      decode_valid_q <= 1'b0;
      decode_q       <= '{id: REG_NONE, port: '0, counter: '0, high: 1'b0, error: 1'b0};
    end else begin
      decode_valid_q <= request_valid_q;
      if (request_valid_q) begin
        decode_q <= decode;
      end
    end
  end

  // Select the addressed port once for every per-port register
  always_comb begin
    for (int unsigned port = 0; port < NUM_PORTS; port++) begin
      port_selected[port] = (decode_q.port == port_t'(port));
    end
  end

  // Expand byte strobes
  always_comb begin
    for (int unsigned lane = 0; lane < STRB_W; lane++) begin
      byte_mask[8*lane+:8] = {8{request_strb_q[lane]}};
    end
  end

  // Read every register
  always_comb begin
    read_value = '0;
    case (decode_q.id)
      REG_ID: read_value = BLOCK_ID;
      REG_VERSION: read_value = BLOCK_VERSION;
      REG_BUILD: read_value = {16'(NUM_FLOWS), 8'(NUM_WINDOWS), 8'(NUM_PORTS)};
      REG_BUILD_CELLS: read_value = {8'h00, 8'(NUM_PON_PATTERNS), 16'(NUM_CELLS)};
      REG_SCRATCH: read_value = scratch_q;
      REG_ERROR_STATUS: read_value = word_t'(error_status_q);
      REG_ERROR_ENABLE: read_value = word_t'(error_enable_q);
      REG_CT_LATENCY: read_value = ct_latency_q;
      REG_SF_LATENCY: read_value = sf_latency_q;
      REG_MIN_LATENCY: read_value = min_latency_q;
      REG_PTP_MARGIN: read_value = ptp_margin_q;
      REG_GUARD_BAND: read_value = guard_band_q;
      REG_PROTECTED_RESERVE: read_value = word_t'(protected_reserve_q);
      REG_CLASS_TABLE: begin
        for (int unsigned index = 0; index < NUM_CLASSES; index++) begin
          read_value[index] = class_table_q[index].protect;
          read_value[CLASS_TABLE_CUT_THROUGH_LSB+index] = class_table_q[index].cut_through;
        end
      end
      REG_PORT_CTRL: begin
        for (int unsigned port = 0; port < NUM_PORTS; port++) begin
          if (port_selected[port]) begin
            read_value[PORT_CTRL_ENABLE_BIT] = port_enable_q[port];
            read_value[PORT_CTRL_OVERHEAD_LSB+:OVERHEAD_W] = port_overhead_q[port];
          end
        end
      end
      REG_PORT_BYTE_TIME_LO, REG_PORT_BYTE_TIME_HI, REG_PORT_INGRESS_LATENCY,
          REG_PORT_EGRESS_LATENCY, REG_PORT_SCALED_LO, REG_PORT_SCALED_HI: begin
        for (int unsigned port = 0; port < NUM_PORTS; port++) begin
          if (port_selected[port]) begin
            case (decode_q.id)
              REG_PORT_BYTE_TIME_LO: read_value = port_byte_time_q[port][APB_DATA_W-1:0];
              REG_PORT_BYTE_TIME_HI:
              read_value = word_t'(port_byte_time_q[port][BYTE_TIME_W-1:APB_DATA_W]);
              REG_PORT_INGRESS_LATENCY: read_value = ingress_latency_q[port];
              REG_PORT_EGRESS_LATENCY: read_value = egress_latency_q[port];
              REG_PORT_SCALED_LO: read_value = time_byte_time[port][APB_DATA_W-1:0];
              default: read_value = word_t'(time_byte_time[port][BYTE_TIME_W-1:APB_DATA_W]);
            endcase
          end
        end
      end
      REG_FLOW_INDEX: read_value = word_t'(flow_index_q);
      REG_FLOW_DA_LO: read_value = flow_entry_q.key.da[APB_DATA_W-1:0];
      REG_FLOW_DA_HI: read_value = word_t'(flow_entry_q.key.da[MAC_W-1:APB_DATA_W]);
      REG_FLOW_MATCH: begin
        read_value[VID_W-1:0] = flow_entry_q.key.vid;
        read_value[FLOW_MATCH_ETHERTYPE_LSB+:ETHERTYPE_W] = flow_entry_q.key.ethertype;
      end
      REG_FLOW_PORTS: begin
        read_value[FLOW_PORT_FIELD_W-1:0] = FLOW_PORT_FIELD_W'(flow_entry_q.key.ingress);
        read_value[FLOW_PORTS_EGRESS_LSB+:FLOW_PORT_FIELD_W] = FLOW_PORT_FIELD_W'(flow_entry_q.egress);
      end
      REG_FLOW_ACTION: begin
        read_value[0] = flow_entry_q.valid;
        read_value[FLOW_ACTION_MODE_LSB+:2] = flow_entry_q.mode;
        read_value[FLOW_ACTION_CLASS_LSB+:CLASS_W] = flow_entry_q.traffic_class;
        read_value[FLOW_ACTION_MAX_LEN_LSB+:FRAME_LEN_W] = flow_entry_q.max_len;
      end
      REG_FREE_CELLS: read_value = word_t'(stats_regs_free_cells);
      REG_FREE_CELLS_LOW: read_value = word_t'(stats_regs_free_low);
      default: read_value = time_access_data | pon_access_data | window_access_data;
    endcase
  end

  // Merge strobed bytes into the current value
  assign write_value = (read_value & ~byte_mask) | (request_wdata_q & byte_mask);
  assign write_bits  = request_wdata_q & byte_mask;

  // Refuse values that the units cannot take
  always_comb begin
    value_error = 1'b0;
    if (request_write_q) begin
      case (decode_q.id)
        REG_FLOW_PORTS:
        value_error = (32'(write_value[FLOW_PORT_FIELD_W-1:0]) >= NUM_PORTS) ||
                      (32'(write_value[FLOW_PORTS_EGRESS_LSB+:FLOW_PORT_FIELD_W]) >= NUM_PORTS);
        REG_FLOW_ACTION: value_error = (write_value[FLOW_ACTION_MODE_LSB+:2] == FWD_RESERVED);
        default: value_error = 1'b0;
      endcase
    end
  end

  assign access_error = decode_q.error || value_error || time_access_error || pon_access_error ||
      window_access_error;

  // Execute an access in its first cycle. A commit whose unit cannot take it yet holds the
  // execute stage, and with it PREADY, until it can. No value of a command register is refused,
  // so a command skips the value checks and their read multiplexer.
  assign execute_active = decode_valid_q || hold_q;
  assign command_active = execute_active && request_write_q && !decode_q.error;
  assign flow_hold = command_active && decode_q.id == REG_FLOW_COMMIT && write_bits[0] &&
      (flow_gap_q != '0);
  assign hold = flow_hold || pon_access_hold || window_access_hold;
  assign execute_done = execute_active && !hold;
  assign write_enable = decode_valid_q && request_write_q && !access_error;

  // No value of a held word is refused, so its write skips the value checks and their fanout
  assign stage_write = decode_valid_q && request_write_q && !decode_q.error;

  assign counter_read = execute_done && (decode_q.id == REG_COUNTER) && !decode_q.error;
  assign respond = (execute_done && !counter_read) || (counter_wait_q && stats_regs_read_valid);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hold_q <= 1'b0;
    end else begin
      hold_q <= hold;
    end
  end

  // Respond a cycle after the execute stage, or when the counter arrives
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ready_q            <= 1'b0;
      rdata_q            <= '0;
      slverr_q           <= 1'b0;
      counter_wait_q     <= 1'b0;
      stats_read_valid_q <= 1'b0;
      stats_read_q       <= '0;
    end else begin
      ready_q            <= respond;
      stats_read_valid_q <= counter_read;
      if (counter_read) begin
        counter_wait_q <= 1'b1;
        stats_read_q   <= '{port: decode_q.port, counter: decode_q.counter, high: decode_q.high};
      end else if (counter_wait_q && stats_regs_read_valid) begin
        counter_wait_q <= 1'b0;
      end
      slverr_q <= 1'b0;
      if (counter_wait_q && stats_regs_read_valid) begin
        rdata_q <= stats_regs_read_data;
      end else if (execute_done && !counter_read) begin
        rdata_q <= (request_write_q || access_error || access_of(
            decode_q.id
        ) == ACCESS_WO) ? '0 : read_value;
        slverr_q <= access_error;
      end
    end
  end

  // Global registers
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      scratch_q           <= '0;
      error_enable_q      <= '0;
      ct_latency_q        <= DEFAULT_CT_LATENCY;
      sf_latency_q        <= DEFAULT_SF_LATENCY;
      min_latency_q       <= DEFAULT_MIN_LATENCY;
      ptp_margin_q        <= DEFAULT_PTP_MARGIN;
      guard_band_q        <= '0;
      protected_reserve_q <= DEFAULT_PROTECTED_RESERVE;
      class_table_q       <= '0;
    end else if (write_enable) begin
      case (decode_q.id)
        REG_SCRATCH: scratch_q <= write_value;
        REG_ERROR_ENABLE: error_enable_q <= error_bits_t'(write_value[ERROR_W-1:0]);
        REG_CT_LATENCY:
        ct_latency_q <= (write_value < CT_LATENCY_MIN) ? CT_LATENCY_MIN : write_value;
        REG_SF_LATENCY: sf_latency_q <= write_value;
        REG_MIN_LATENCY: min_latency_q <= write_value;
        REG_PTP_MARGIN: ptp_margin_q <= write_value;
        REG_GUARD_BAND: guard_band_q <= write_value;
        REG_PROTECTED_RESERVE: protected_reserve_q <= write_value[CELL_COUNT_W-1:0];
        REG_CLASS_TABLE: begin
          for (int unsigned index = 0; index < NUM_CLASSES; index++) begin
            class_table_q[index].protect     <= write_value[index];
            class_table_q[index].cut_through <= write_value[CLASS_TABLE_CUT_THROUGH_LSB+index];
          end
        end
        default: ;
      endcase
    end
  end

  // Sticky errors: a new event wins over a clear in the same cycle
  always_comb begin
    error_set                    = '0;
    error_set.no_cell            = stats_regs_error.no_cell;
    error_set.tap_fault          = stats_regs_error.tap_fault;
    error_set.commit_refused     = stats_regs_error.commit_refused;
    error_set.late_launch        = stats_regs_error.late_launch;
    error_set.apb_error          = execute_done && access_error;
    error_set.convert_range      = time_access_range || window_access_range;
    error_set.pon_commit_refused = pon_regs_commit_refused;
    error_clear                  = '0;
    if (write_enable && decode_q.id == REG_ERROR_STATUS) begin
      error_clear = error_bits_t'(write_bits[ERROR_W-1:0]);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      error_status_q <= '0;
      irq_q          <= 1'b0;
    end else begin
      error_status_q <= (error_status_q & ~error_clear) | error_set;
      irq_q          <= |(error_status_q & error_enable_q);
    end
  end

  // Time base registers
  hfg_regs_time u_time (
      .clk                      (clk),
      .rst_n                    (rst_n),
      .access_id                (decode_q.id),
      .access_transfer_write    (request_write_q),
      .access_write             (write_enable),
      .access_stage_write       (stage_write),
      .access_value             (write_value),
      .access_mask              (byte_mask),
      .access_bits              (write_bits),
      .time_access_data         (time_access_data),
      .time_access_error        (time_access_error),
      .time_access_range        (time_access_range),
      .time_window_busy         (time_window_busy),
      .window_time_convert_valid(window_time_convert_valid),
      .window_time_convert_tod  (window_time_convert_tod),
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
      .time_regs_incr           (time_regs_incr),
      .time_regs_busy           (time_regs_busy),
      .time_lt                  (time_lt),
      .time_tod                 (time_tod)
  );

  // PON pattern registers
  hfg_regs_pon u_pon (
      .clk                   (clk),
      .rst_n                 (rst_n),
      .access_id             (decode_q.id),
      .access_transfer_write (request_write_q),
      .access_write          (write_enable),
      .access_command        (command_active && write_bits[0]),
      .access_value          (write_value),
      .pon_access_data       (pon_access_data),
      .pon_access_error      (pon_access_error),
      .pon_access_hold       (pon_access_hold),
      .regs_pon_pattern_write(regs_pon_pattern_write),
      .regs_pon_pattern_index(regs_pon_pattern_index),
      .regs_pon_pattern      (regs_pon_pattern),
      .regs_pon_lead         (regs_pon_lead),
      .pon_regs_pattern_ready(pon_regs_pattern_ready),
      .pon_regs_active       (pon_regs_active)
  );

  // Window table registers
  hfg_regs_window u_window (
      .clk                           (clk),
      .rst_n                         (rst_n),
      .access_id                     (decode_q.id),
      .access_transfer_write         (request_write_q),
      .access_write                  (write_enable),
      .access_command                (command_active && write_bits[0]),
      .access_value                  (write_value),
      .window_access_data            (window_access_data),
      .window_access_error           (window_access_error),
      .window_access_hold            (window_access_hold),
      .window_access_range           (window_access_range),
      .time_window_busy              (time_window_busy),
      .window_time_convert_valid     (window_time_convert_valid),
      .window_time_convert_tod       (window_time_convert_tod),
      .time_regs_convert_ready       (time_regs_convert_ready),
      .time_regs_convert_valid       (time_regs_convert_valid),
      .time_regs_convert_lt          (time_regs_convert_lt),
      .time_regs_convert_error       (time_regs_convert_error),
      .regs_booker_window_write      (regs_booker_window_write),
      .regs_booker_window_write_data (regs_booker_window_write_data),
      .regs_booker_window_commit     (regs_booker_window_commit),
      .regs_booker_window_commit_data(regs_booker_window_commit_data),
      .booker_regs_window_pending    (booker_regs_window_pending)
  );

  // Port registers
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      port_enable_q      <= '1;
      port_overhead_q    <= {NUM_PORTS{DEFAULT_OVERHEAD}};
      port_byte_time_q   <= {NUM_PORTS{DEFAULT_BYTE_TIME}};
      byte_time_shadow_q <= {NUM_PORTS{DEFAULT_BYTE_TIME[APB_DATA_W-1:0]}};
      ingress_latency_q  <= '0;
      egress_latency_q   <= '0;
      byte_time_write_q  <= '0;
    end else begin
      byte_time_write_q <= '0;
      for (int unsigned port = 0; port < NUM_PORTS; port++) begin
        // Merge the strobed bytes into the held word, which the read does not show
        if (stage_write && port_selected[port] && decode_q.id == REG_PORT_BYTE_TIME_LO) begin
          byte_time_shadow_q[port] <= (byte_time_shadow_q[port] & ~byte_mask) | write_bits;
        end
        if (write_enable && port_selected[port]) begin
          case (decode_q.id)
            REG_PORT_CTRL: begin
              port_enable_q[port]   <= write_value[PORT_CTRL_ENABLE_BIT];
              port_overhead_q[port] <= write_value[PORT_CTRL_OVERHEAD_LSB+:OVERHEAD_W];
            end
            REG_PORT_BYTE_TIME_HI: begin
              port_byte_time_q[port] <= {
                write_value[BYTE_TIME_W-APB_DATA_W-1:0], byte_time_shadow_q[port]
              };
              byte_time_write_q[port] <= 1'b1;
            end
            REG_PORT_INGRESS_LATENCY: ingress_latency_q[port] <= write_value;
            REG_PORT_EGRESS_LATENCY: egress_latency_q[port] <= write_value;
            default: ;
          endcase
        end
      end
    end
  end

  // Flow staging and commit, with the commits spaced for the classifier
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      flow_index_q      <= '0;
      flow_entry_q      <= '0;
      flow_write_q      <= 1'b0;
      flow_gap_q        <= '0;
      watermark_reset_q <= 1'b0;
    end else begin
      flow_write_q <= execute_done && command_active && decode_q.id == REG_FLOW_COMMIT &&
          write_bits[0];
      if (execute_done && command_active && decode_q.id == REG_FLOW_COMMIT && write_bits[0]) begin
        flow_gap_q <= FLOW_GAP_W'(FLOW_COMMIT_SPACING - 1);
      end else if (flow_gap_q != '0) begin
        flow_gap_q <= flow_gap_q - 1'b1;
      end
      watermark_reset_q <= write_enable && decode_q.id == REG_STATS_COMMAND && write_bits[0];
      if (write_enable) begin
        case (decode_q.id)
          REG_FLOW_INDEX: flow_index_q <= write_value[FLOW_W-1:0];
          REG_FLOW_DA_LO: flow_entry_q.key.da[APB_DATA_W-1:0] <= write_value;
          REG_FLOW_DA_HI:
          flow_entry_q.key.da[MAC_W-1:APB_DATA_W] <= write_value[MAC_W-APB_DATA_W-1:0];
          REG_FLOW_MATCH: begin
            flow_entry_q.key.vid       <= write_value[VID_W-1:0];
            flow_entry_q.key.ethertype <= write_value[FLOW_MATCH_ETHERTYPE_LSB+:ETHERTYPE_W];
          end
          REG_FLOW_PORTS: begin
            flow_entry_q.key.ingress <= port_t'(write_value[FLOW_PORT_FIELD_W-1:0]);
            flow_entry_q.egress <= port_t'(write_value[FLOW_PORTS_EGRESS_LSB+:FLOW_PORT_FIELD_W]);
          end
          REG_FLOW_ACTION: begin
            flow_entry_q.valid         <= write_value[0];
            flow_entry_q.mode          <= fwd_mode_e'(write_value[FLOW_ACTION_MODE_LSB+:2]);
            flow_entry_q.traffic_class <= write_value[FLOW_ACTION_CLASS_LSB+:CLASS_W];
            flow_entry_q.max_len       <= write_value[FLOW_ACTION_MAX_LEN_LSB+:FRAME_LEN_W];
          end
          default: ;
        endcase
      end
    end
  end

  // Configuration
  always_comb begin
    regs_config = '0;
    for (int unsigned port = 0; port < NUM_PORTS; port++) begin
      regs_config.port[port].enable          = port_enable_q[port];
      regs_config.port[port].byte_time       = port_byte_time_q[port];
      regs_config.port[port].overhead        = port_overhead_q[port];
      regs_config.port[port].ingress_latency = ingress_latency_q[port];
      regs_config.port[port].egress_latency  = egress_latency_q[port];
    end
    regs_config.class_table       = class_table_q;
    regs_config.ct_latency        = ct_latency_q;
    regs_config.sf_latency        = sf_latency_q;
    regs_config.min_latency       = min_latency_q;
    regs_config.ptp_margin        = ptp_margin_q;
    regs_config.guard_band        = guard_band_q;
    regs_config.protected_reserve = protected_reserve_q;
  end

  // Outputs
  assign apb_pready                 = ready_q;
  assign apb_prdata                 = rdata_q;
  assign apb_pslverr                = slverr_q;
  assign irq                        = irq_q;
  assign regs_class_flow_write      = flow_write_q;
  assign regs_class_flow_index      = flow_index_q;
  assign regs_class_flow_entry      = flow_entry_q;
  assign regs_time_byte_time        = port_byte_time_q;
  assign regs_time_byte_time_write  = byte_time_write_q;
  assign regs_stats_read_valid      = stats_read_valid_q;
  assign regs_stats_read            = stats_read_q;
  assign regs_stats_watermark_reset = watermark_reset_q;

endmodule
