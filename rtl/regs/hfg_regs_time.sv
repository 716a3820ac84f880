// Time base registers
module hfg_regs_time
  import hfg_pkg::*;
  import hfg_time_pkg::*;
  import hfg_regs_pkg::*;
(
    input  logic       clk,
    input  logic       rst_n,
    input  reg_e       access_id,
    input  logic       access_transfer_write,
    input  logic       access_write,
    input  logic       access_stage_write,
    input  word_t      access_value,
    input  word_t      access_mask,
    input  word_t      access_bits,
    output word_t      time_access_data,
    output logic       time_access_error,
    output logic       time_access_range,
    output logic       time_window_busy,
    input  logic       window_time_convert_valid,
    input  tod_t       window_time_convert_tod,
    output incr_t      regs_time_incr,
    output logic       regs_time_incr_write,
    output freq_t      regs_time_freq,
    output logic       regs_time_freq_write,
    output logic       regs_time_tod_load,
    output tod_t       regs_time_tod_load_value,
    output logic       regs_time_tod_step,
    output tod_step_t  regs_time_tod_step_value,
    output logic       regs_time_convert_valid,
    output tod_t       regs_time_convert_tod,
    input  logic       time_regs_convert_ready,
    input  logic       time_regs_convert_valid,
    input  lt_t        time_regs_convert_lt,
    input  logic       time_regs_convert_error,
    input  fine_incr_t time_regs_incr,
    input  logic       time_regs_busy,
    input  lt_t        time_lt,
    input  tod_t       time_tod
);

  incr_t                  incr_q;
  logic      [FRAC_W-1:0] incr_frac_shadow_q;
  freq_t                  freq_q;
  tod_t                   tod_load_q;
  tod_step_t              tod_step_q;
  tod_t                   snap_tod_q;
  lt_t                    snap_lt_q;
  tod_t                   conv_tod_q;
  lt_t                    conv_lt_q;
  logic                   conv_pending_q;
  logic                   conv_flight_q;
  logic                   conv_done_q;
  logic                   conv_error_q;
  logic                   incr_write_q;
  logic                   freq_write_q;
  logic                   tod_load_pulse_q;
  logic                   tod_step_pulse_q;
  logic                   command_write;

  assign command_write = access_write && access_id == REG_TIME_COMMAND;

  // Read the time base registers
  always_comb begin
    time_access_data = '0;
    case (access_id)
      REG_TIME_INCR_FRAC: time_access_data = incr_q.frac;
      REG_TIME_INCR_NS: time_access_data = word_t'(incr_q.ns);
      REG_TIME_FREQ: time_access_data = freq_q;
      REG_TIME_STATUS: begin
        time_access_data[TIME_STATUS_UPDATE_BUSY_BIT]   = time_regs_busy;
        time_access_data[TIME_STATUS_CONVERT_BUSY_BIT]  = conv_pending_q || conv_flight_q;
        time_access_data[TIME_STATUS_CONVERT_DONE_BIT]  = conv_done_q;
        time_access_data[TIME_STATUS_CONVERT_ERROR_BIT] = conv_error_q;
      end
      REG_TIME_INCR_EFF_LO: time_access_data = time_regs_incr[APB_DATA_W-1:0];
      REG_TIME_INCR_EFF_HI: time_access_data = word_t'(time_regs_incr[FINE_INCR_W-1:APB_DATA_W]);
      REG_TOD_LOAD_FRAC: time_access_data = tod_load_q.frac;
      REG_TOD_LOAD_NS: time_access_data = word_t'(tod_load_q.ns);
      REG_TOD_LOAD_SEC_LO: time_access_data = tod_load_q.sec[APB_DATA_W-1:0];
      REG_TOD_LOAD_SEC_HI: time_access_data = word_t'(tod_load_q.sec[TOD_SEC_W-1:APB_DATA_W]);
      REG_TOD_STEP_FRAC: time_access_data = tod_step_q.frac;
      REG_TOD_STEP_NS: time_access_data = tod_step_q.ns;
      REG_SNAP_TOD_FRAC: time_access_data = snap_tod_q.frac;
      REG_SNAP_TOD_NS: time_access_data = word_t'(snap_tod_q.ns);
      REG_SNAP_TOD_SEC_LO: time_access_data = snap_tod_q.sec[APB_DATA_W-1:0];
      REG_SNAP_TOD_SEC_HI: time_access_data = word_t'(snap_tod_q.sec[TOD_SEC_W-1:APB_DATA_W]);
      REG_SNAP_LT_FRAC: time_access_data = snap_lt_q.frac;
      REG_SNAP_LT_NS_LO: time_access_data = snap_lt_q.ns[APB_DATA_W-1:0];
      REG_SNAP_LT_NS_HI: time_access_data = word_t'(snap_lt_q.ns[LT_NS_W-1:APB_DATA_W]);
      REG_CONV_TOD_FRAC: time_access_data = conv_tod_q.frac;
      REG_CONV_TOD_NS: time_access_data = word_t'(conv_tod_q.ns);
      REG_CONV_TOD_SEC_LO: time_access_data = conv_tod_q.sec[APB_DATA_W-1:0];
      REG_CONV_TOD_SEC_HI: time_access_data = word_t'(conv_tod_q.sec[TOD_SEC_W-1:APB_DATA_W]);
      REG_CONV_LT_FRAC: time_access_data = conv_lt_q.frac;
      REG_CONV_LT_NS_LO: time_access_data = conv_lt_q.ns[APB_DATA_W-1:0];
      REG_CONV_LT_NS_HI: time_access_data = word_t'(conv_lt_q.ns[LT_NS_W-1:APB_DATA_W]);
      default: time_access_data = '0;
    endcase
  end

  // Refuse values that the time base cannot take
  always_comb begin
    time_access_error = 1'b0;
    if (access_transfer_write) begin
      case (access_id)
        REG_TOD_LOAD_NS, REG_CONV_TOD_NS: time_access_error = (access_value >= NS_PER_SECOND);
        REG_TOD_STEP_NS:
        time_access_error = ($signed(access_value) > $signed(STEP_NS_LIMIT)) ||
            ($signed(access_value) < -$signed(STEP_NS_LIMIT));
        REG_TIME_INCR_NS:
        time_access_error = (access_value[INCR_NS_W-1:0] == '0) && (incr_frac_shadow_q == '0);
        REG_TIME_COMMAND:
        time_access_error = (access_bits[TIME_COMMAND_LOAD_BIT] && access_bits[TIME_COMMAND_STEP_BIT]) ||
            (access_bits[TIME_COMMAND_CONVERT_BIT] && (conv_pending_q || conv_flight_q));
        default: time_access_error = 1'b0;
      endcase
    end
  end

  // Registers and command pulses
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
      incr_write_q     <= access_write && access_id == REG_TIME_INCR_NS;
      freq_write_q     <= access_write && access_id == REG_TIME_FREQ;
      tod_load_pulse_q <= command_write && access_bits[TIME_COMMAND_LOAD_BIT];
      tod_step_pulse_q <= command_write && access_bits[TIME_COMMAND_STEP_BIT];
      // Merge the strobed bytes into the held fraction, which the read does not show
      if (access_stage_write && access_id == REG_TIME_INCR_FRAC) begin
        incr_frac_shadow_q <= (incr_frac_shadow_q & ~access_mask) | access_bits;
      end
      if (access_write) begin
        case (access_id)
          REG_TIME_INCR_NS:
          incr_q <= '{ns: access_value[INCR_NS_W-1:0], frac: incr_frac_shadow_q};
          REG_TIME_FREQ: freq_q <= access_value;
          REG_TOD_LOAD_FRAC: tod_load_q.frac <= access_value;
          REG_TOD_LOAD_NS: tod_load_q.ns <= access_value[TOD_NS_W-1:0];
          REG_TOD_LOAD_SEC_LO: tod_load_q.sec[APB_DATA_W-1:0] <= access_value;
          REG_TOD_LOAD_SEC_HI:
          tod_load_q.sec[TOD_SEC_W-1:APB_DATA_W] <= access_value[TOD_SEC_W-APB_DATA_W-1:0];
          REG_TOD_STEP_FRAC: tod_step_q.frac <= access_value;
          REG_TOD_STEP_NS: tod_step_q.ns <= access_value;
          REG_CONV_TOD_FRAC: conv_tod_q.frac <= access_value;
          REG_CONV_TOD_NS: conv_tod_q.ns <= access_value[TOD_NS_W-1:0];
          REG_CONV_TOD_SEC_LO: conv_tod_q.sec[APB_DATA_W-1:0] <= access_value;
          REG_CONV_TOD_SEC_HI:
          conv_tod_q.sec[TOD_SEC_W-1:APB_DATA_W] <= access_value[TOD_SEC_W-APB_DATA_W-1:0];
          REG_TIME_COMMAND: begin
            if (access_bits[TIME_COMMAND_SNAPSHOT_BIT]) begin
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
      if (command_write && access_bits[TIME_COMMAND_CONVERT_BIT]) begin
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

  // The window commit shares the conversion port. It waits for a software conversion to finish,
  // and holds the APB transfer while its own runs, so the two never overlap.
  assign time_window_busy = conv_pending_q || conv_flight_q;

  // Outputs
  assign time_access_range = conv_flight_q && time_regs_convert_valid && time_regs_convert_error;
  assign regs_time_incr = incr_q;
  assign regs_time_incr_write = incr_write_q;
  assign regs_time_freq = freq_q;
  assign regs_time_freq_write = freq_write_q;
  assign regs_time_tod_load = tod_load_pulse_q;
  assign regs_time_tod_load_value = tod_load_q;
  assign regs_time_tod_step = tod_step_pulse_q;
  assign regs_time_tod_step_value = tod_step_q;
  assign regs_time_convert_valid = conv_pending_q || window_time_convert_valid;
  assign regs_time_convert_tod = window_time_convert_valid ? window_time_convert_tod : conv_tod_q;

endmodule
