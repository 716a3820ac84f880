// Register file and APB slave
module hfg_regs
  import hfg_build_pkg::*;
  import hfg_pkg::*;
  import hfg_time_pkg::*;
  import hfg_regs_pkg::*;
(
    input  logic                             clk,
    input  logic                             rst_n,
    input  logic                             apb_psel,
    // A transfer starts on PSEL alone, so one whose setup phase fell in reset still completes.
    // Address bits 1:0 and the protection attributes are ignored.
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic                             apb_penable,
    input  logic                             apb_pwrite,
    input  logic          [  APB_ADDR_W-1:0] apb_paddr,
    input  logic          [  APB_DATA_W-1:0] apb_pwdata,
    input  logic          [APB_DATA_W/8-1:0] apb_pstrb,
    input  logic          [             2:0] apb_pprot,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic          [  APB_DATA_W-1:0] apb_prdata,
    output logic                             apb_pready,
    output logic                             apb_pslverr,
    output logic                             irq,
    output config_t                          regs_config,
    output logic                             regs_class_flow_write,
    output flow_t                            regs_class_flow_index,
    output flow_entry_t                      regs_class_flow_entry,
    output byte_time_t    [   NUM_PORTS-1:0] regs_time_byte_time,
    output logic          [   NUM_PORTS-1:0] regs_time_byte_time_write,
    output incr_t                            regs_time_incr,
    output logic                             regs_time_incr_write,
    output freq_t                            regs_time_freq,
    output logic                             regs_time_freq_write,
    output logic                             regs_time_tod_load,
    output tod_t                             regs_time_tod_load_value,
    output logic                             regs_time_tod_step,
    output tod_step_t                        regs_time_tod_step_value,
    output logic                             regs_time_convert_valid,
    output tod_t                             regs_time_convert_tod,
    input  logic                             time_regs_convert_ready,
    input  logic                             time_regs_convert_valid,
    input  lt_t                              time_regs_convert_lt,
    input  logic                             time_regs_convert_error,
    input  fine_incr_t                       time_regs_incr,
    input  logic                             time_regs_busy,
    input  lt_t                              time_lt,
    input  tod_t                             time_tod,
    input  byte_time_t    [   NUM_PORTS-1:0] time_byte_time,
    output logic                             regs_stats_read_valid,
    output counter_read_t                    regs_stats_read,
    input  logic                             stats_regs_read_valid,
    input  word_t                            stats_regs_read_data,
    output logic                             regs_stats_watermark_reset,
    input  cell_count_t                      stats_regs_free_cells,
    input  cell_count_t                      stats_regs_free_low,
    input  stats_error_t                     stats_regs_error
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
  word_t                                           byte_mask;
  word_t                                           read_value;
  word_t                                           write_value;
  word_t                                           write_bits;
  logic                                            execute;
  logic                                            counter_read;
  logic                                            value_error;
  logic                                            access_error;
  logic                                            write_enable;
  logic                                            respond;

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
  incr_t                                           incr_q;
  logic          [     FRAC_W-1:0]                 incr_frac_shadow_q;
  freq_t                                           freq_q;
  tod_t                                            tod_load_q;
  tod_step_t                                       tod_step_q;
  tod_t                                            snap_tod_q;
  lt_t                                             snap_lt_q;
  tod_t                                            conv_tod_q;
  lt_t                                             conv_lt_q;
  logic                                            conv_pending_q;
  logic                                            conv_flight_q;
  logic                                            conv_done_q;
  logic                                            conv_error_q;
  logic          [  NUM_PORTS-1:0]                 port_enable_q;
  logic          [  NUM_PORTS-1:0][OVERHEAD_W-1:0] port_overhead_q;
  byte_time_t    [  NUM_PORTS-1:0]                 port_byte_time_q;
  word_t         [  NUM_PORTS-1:0]                 byte_time_shadow_q;
  latency_t      [  NUM_PORTS-1:0]                 ingress_latency_q;
  latency_t      [  NUM_PORTS-1:0]                 egress_latency_q;
  flow_t                                           flow_index_q;
  flow_entry_t                                     flow_entry_q;

  // Single-cycle pulses to the other units
  logic                                            flow_write_q;
  logic                                            incr_write_q;
  logic                                            freq_write_q;
  logic          [  NUM_PORTS-1:0]                 byte_time_write_q;
  logic                                            tod_load_pulse_q;
  logic                                            tod_step_pulse_q;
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
      REG_TIME_INCR_FRAC: read_value = incr_q.frac;
      REG_TIME_INCR_NS: read_value = word_t'(incr_q.ns);
      REG_TIME_FREQ: read_value = freq_q;
      REG_TIME_STATUS: begin
        read_value[TIME_STATUS_UPDATE_BUSY_BIT]   = time_regs_busy;
        read_value[TIME_STATUS_CONVERT_BUSY_BIT]  = conv_pending_q || conv_flight_q;
        read_value[TIME_STATUS_CONVERT_DONE_BIT]  = conv_done_q;
        read_value[TIME_STATUS_CONVERT_ERROR_BIT] = conv_error_q;
      end
      REG_TIME_INCR_EFF_LO: read_value = time_regs_incr[APB_DATA_W-1:0];
      REG_TIME_INCR_EFF_HI: read_value = word_t'(time_regs_incr[FINE_INCR_W-1:APB_DATA_W]);
      REG_TOD_LOAD_FRAC: read_value = tod_load_q.frac;
      REG_TOD_LOAD_NS: read_value = word_t'(tod_load_q.ns);
      REG_TOD_LOAD_SEC_LO: read_value = tod_load_q.sec[APB_DATA_W-1:0];
      REG_TOD_LOAD_SEC_HI: read_value = word_t'(tod_load_q.sec[TOD_SEC_W-1:APB_DATA_W]);
      REG_TOD_STEP_FRAC: read_value = tod_step_q.frac;
      REG_TOD_STEP_NS: read_value = tod_step_q.ns;
      REG_SNAP_TOD_FRAC: read_value = snap_tod_q.frac;
      REG_SNAP_TOD_NS: read_value = word_t'(snap_tod_q.ns);
      REG_SNAP_TOD_SEC_LO: read_value = snap_tod_q.sec[APB_DATA_W-1:0];
      REG_SNAP_TOD_SEC_HI: read_value = word_t'(snap_tod_q.sec[TOD_SEC_W-1:APB_DATA_W]);
      REG_SNAP_LT_FRAC: read_value = snap_lt_q.frac;
      REG_SNAP_LT_NS_LO: read_value = snap_lt_q.ns[APB_DATA_W-1:0];
      REG_SNAP_LT_NS_HI: read_value = word_t'(snap_lt_q.ns[LT_NS_W-1:APB_DATA_W]);
      REG_CONV_TOD_FRAC: read_value = conv_tod_q.frac;
      REG_CONV_TOD_NS: read_value = word_t'(conv_tod_q.ns);
      REG_CONV_TOD_SEC_LO: read_value = conv_tod_q.sec[APB_DATA_W-1:0];
      REG_CONV_TOD_SEC_HI: read_value = word_t'(conv_tod_q.sec[TOD_SEC_W-1:APB_DATA_W]);
      REG_CONV_LT_FRAC: read_value = conv_lt_q.frac;
      REG_CONV_LT_NS_LO: read_value = conv_lt_q.ns[APB_DATA_W-1:0];
      REG_CONV_LT_NS_HI: read_value = word_t'(conv_lt_q.ns[LT_NS_W-1:APB_DATA_W]);
      REG_PORT_CTRL: begin
        read_value[PORT_CTRL_ENABLE_BIT] = port_enable_q[decode_q.port];
        read_value[PORT_CTRL_OVERHEAD_LSB+:OVERHEAD_W] = port_overhead_q[decode_q.port];
      end
      REG_PORT_BYTE_TIME_LO: read_value = port_byte_time_q[decode_q.port][APB_DATA_W-1:0];
      REG_PORT_BYTE_TIME_HI:
      read_value = word_t'(port_byte_time_q[decode_q.port][BYTE_TIME_W-1:APB_DATA_W]);
      REG_PORT_INGRESS_LATENCY: read_value = ingress_latency_q[decode_q.port];
      REG_PORT_EGRESS_LATENCY: read_value = egress_latency_q[decode_q.port];
      REG_PORT_SCALED_LO: read_value = time_byte_time[decode_q.port][APB_DATA_W-1:0];
      REG_PORT_SCALED_HI:
      read_value = word_t'(time_byte_time[decode_q.port][BYTE_TIME_W-1:APB_DATA_W]);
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
      default: read_value = '0;
    endcase
  end

  // Merge strobed bytes into the current value
  assign write_value = (read_value & ~byte_mask) | (request_wdata_q & byte_mask);
  assign write_bits = request_wdata_q & byte_mask;

  assign execute = decode_valid_q;
  assign counter_read = execute && (decode_q.id == REG_COUNTER) && !decode_q.error;

  // Refuse values that the units cannot take
  always_comb begin
    value_error = 1'b0;
    if (request_write_q) begin
      case (decode_q.id)
        REG_TOD_LOAD_NS, REG_CONV_TOD_NS: value_error = (write_value >= NS_PER_SECOND);
        REG_TOD_STEP_NS:
        value_error = ($signed(write_value) > $signed(STEP_NS_LIMIT)) ||
            ($signed(write_value) < -$signed(STEP_NS_LIMIT));
        REG_TIME_INCR_NS:
        value_error = (write_value[INCR_NS_W-1:0] == '0) && (incr_frac_shadow_q == '0);
        REG_TIME_COMMAND:
        value_error = (write_bits[TIME_COMMAND_LOAD_BIT] && write_bits[TIME_COMMAND_STEP_BIT]) ||
                      (write_bits[TIME_COMMAND_CONVERT_BIT] && (conv_pending_q || conv_flight_q));
        REG_FLOW_PORTS:
        value_error = (32'(write_value[FLOW_PORT_FIELD_W-1:0]) >= NUM_PORTS) ||
                      (32'(write_value[FLOW_PORTS_EGRESS_LSB+:FLOW_PORT_FIELD_W]) >= NUM_PORTS);
        REG_FLOW_ACTION: value_error = (write_value[FLOW_ACTION_MODE_LSB+:2] == FWD_RESERVED);
        default: value_error = 1'b0;
      endcase
    end
  end

  assign access_error = decode_q.error || value_error;
  assign write_enable = execute && request_write_q && !access_error;
  assign respond = (execute && !counter_read) || (counter_wait_q && stats_regs_read_valid);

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
      end else if (execute && !counter_read) begin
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
      ct_latency_q        <= CT_LATENCY_MIN;
      sf_latency_q        <= '0;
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
    error_set                = '0;
    error_set.no_cell        = stats_regs_error.no_cell;
    error_set.tap_fault      = stats_regs_error.tap_fault;
    error_set.commit_refused = stats_regs_error.commit_refused;
    error_set.late_launch    = stats_regs_error.late_launch;
    error_set.apb_error      = execute && access_error;
    error_set.convert_range  = time_regs_convert_valid && time_regs_convert_error;
    error_clear              = '0;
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

  // Time base registers and commands
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      incr_q             <= DEFAULT_INCR;
      incr_frac_shadow_q <= DEFAULT_INCR.frac;
      freq_q             <= '0;
      tod_load_q         <= '0;
      tod_step_q         <= '0;
      snap_tod_q         <= '0;
      snap_lt_q          <= '0;
      conv_tod_q         <= '0;
      incr_write_q       <= 1'b0;
      freq_write_q       <= 1'b0;
      tod_load_pulse_q   <= 1'b0;
      tod_step_pulse_q   <= 1'b0;
    end else begin
      incr_write_q <= write_enable && decode_q.id == REG_TIME_INCR_NS;
      freq_write_q <= write_enable && decode_q.id == REG_TIME_FREQ;
      tod_load_pulse_q <= write_enable && decode_q.id == REG_TIME_COMMAND &&
                          write_bits[TIME_COMMAND_LOAD_BIT];
      tod_step_pulse_q <= write_enable && decode_q.id == REG_TIME_COMMAND &&
                          write_bits[TIME_COMMAND_STEP_BIT];
      if (write_enable) begin
        case (decode_q.id)
          REG_TIME_INCR_FRAC: incr_frac_shadow_q <= write_value;
          REG_TIME_INCR_NS: incr_q <= '{ns: write_value[INCR_NS_W-1:0], frac: incr_frac_shadow_q};
          REG_TIME_FREQ: freq_q <= write_value;
          REG_TOD_LOAD_FRAC: tod_load_q.frac <= write_value;
          REG_TOD_LOAD_NS: tod_load_q.ns <= write_value[TOD_NS_W-1:0];
          REG_TOD_LOAD_SEC_LO: tod_load_q.sec[APB_DATA_W-1:0] <= write_value;
          REG_TOD_LOAD_SEC_HI:
          tod_load_q.sec[TOD_SEC_W-1:APB_DATA_W] <= write_value[TOD_SEC_W-APB_DATA_W-1:0];
          REG_TOD_STEP_FRAC: tod_step_q.frac <= write_value;
          REG_TOD_STEP_NS: tod_step_q.ns <= write_value;
          REG_CONV_TOD_FRAC: conv_tod_q.frac <= write_value;
          REG_CONV_TOD_NS: conv_tod_q.ns <= write_value[TOD_NS_W-1:0];
          REG_CONV_TOD_SEC_LO: conv_tod_q.sec[APB_DATA_W-1:0] <= write_value;
          REG_CONV_TOD_SEC_HI:
          conv_tod_q.sec[TOD_SEC_W-1:APB_DATA_W] <= write_value[TOD_SEC_W-APB_DATA_W-1:0];
          REG_TIME_COMMAND: begin
            if (write_bits[TIME_COMMAND_SNAPSHOT_BIT]) begin
              snap_tod_q <= time_tod;
              snap_lt_q  <= time_lt;
            end
          end
          default: ;
        endcase
      end
    end
  end

  // Conversion requests from software
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      conv_pending_q <= 1'b0;
      conv_flight_q  <= 1'b0;
      conv_done_q    <= 1'b0;
      conv_error_q   <= 1'b0;
      conv_lt_q      <= '0;
    end else begin
      if (write_enable && decode_q.id == REG_TIME_COMMAND && write_bits[TIME_COMMAND_CONVERT_BIT]) begin
        conv_pending_q <= 1'b1;
        conv_done_q    <= 1'b0;
        conv_error_q   <= 1'b0;
      end else if (conv_pending_q && time_regs_convert_ready) begin
        conv_pending_q <= 1'b0;
        conv_flight_q  <= 1'b1;
      end else if (conv_flight_q && time_regs_convert_valid) begin
        conv_flight_q <= 1'b0;
        conv_done_q   <= 1'b1;
        conv_error_q  <= time_regs_convert_error;
        conv_lt_q     <= time_regs_convert_lt;
      end
    end
  end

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
      if (write_enable) begin
        case (decode_q.id)
          REG_PORT_CTRL: begin
            port_enable_q[decode_q.port]   <= write_value[PORT_CTRL_ENABLE_BIT];
            port_overhead_q[decode_q.port] <= write_value[PORT_CTRL_OVERHEAD_LSB+:OVERHEAD_W];
          end
          REG_PORT_BYTE_TIME_LO: byte_time_shadow_q[decode_q.port] <= write_value;
          REG_PORT_BYTE_TIME_HI: begin
            port_byte_time_q[decode_q.port] <= {
              write_value[BYTE_TIME_W-APB_DATA_W-1:0], byte_time_shadow_q[decode_q.port]
            };
            byte_time_write_q[decode_q.port] <= 1'b1;
          end
          REG_PORT_INGRESS_LATENCY: ingress_latency_q[decode_q.port] <= write_value;
          REG_PORT_EGRESS_LATENCY: egress_latency_q[decode_q.port] <= write_value;
          default: ;
        endcase
      end
    end
  end

  // Flow staging and commit
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      flow_index_q      <= '0;
      flow_entry_q      <= '0;
      flow_write_q      <= 1'b0;
      watermark_reset_q <= 1'b0;
    end else begin
      flow_write_q <= write_enable && decode_q.id == REG_FLOW_COMMIT && write_bits[0];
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
  assign regs_time_incr             = incr_q;
  assign regs_time_incr_write       = incr_write_q;
  assign regs_time_freq             = freq_q;
  assign regs_time_freq_write       = freq_write_q;
  assign regs_time_tod_load         = tod_load_pulse_q;
  assign regs_time_tod_load_value   = tod_load_q;
  assign regs_time_tod_step         = tod_step_pulse_q;
  assign regs_time_tod_step_value   = tod_step_q;
  assign regs_time_convert_valid    = conv_pending_q;
  assign regs_time_convert_tod      = conv_tod_q;
  assign regs_stats_read_valid      = stats_read_valid_q;
  assign regs_stats_read            = stats_read_q;
  assign regs_stats_watermark_reset = watermark_reset_q;

endmodule
