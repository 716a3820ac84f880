// Window table registers
module hfg_regs_window
  import hfg_build_pkg::*;
  import hfg_pkg::*;
  import hfg_booker_pkg::*;
  import hfg_regs_pkg::*;
(
    input  logic                           clk,
    input  logic                           rst_n,
    input  reg_e                           access_id,
    input  logic                           access_transfer_write,
    input  logic                           access_write,
    input  logic                           access_command,
    input  word_t                          access_value,
    output word_t                          window_access_data,
    output logic                           window_access_error,
    output logic                           window_access_hold,
    output logic                           window_access_range,
    input  logic                           time_window_busy,
    output logic                           window_time_convert_valid,
    output tod_t                           window_time_convert_tod,
    input  logic                           time_regs_convert_ready,
    input  logic                           time_regs_convert_valid,
    input  lt_t                            time_regs_convert_lt,
    input  logic                           time_regs_convert_error,
    output logic                           regs_booker_window_write,
    output window_write_t                  regs_booker_window_write_data,
    output logic                           regs_booker_window_commit,
    output window_commit_t                 regs_booker_window_commit_data,
    input  logic           [NUM_PORTS-1:0] booker_regs_window_pending
);

  typedef enum logic [1:0] {
    WINDOW_IDLE,
    WINDOW_REQUEST,
    WINDOW_FLIGHT,
    WINDOW_RESULT
  } window_state_e;

  window_state_e                 state_q;
  port_t                         port_q;
  window_index_t                 index_q;
  window_entry_t                 entry_q;
  window_ns_t                    cycle_time_q;
  window_count_t                 count_q;
  tod_t                          base_tod_q;
  bt_t                           base_q;
  logic                          range_error_q;
  logic          [NUM_PORTS-1:0] pending_q;
  logic                          port_pending;
  logic                          commit_request;
  logic                          write_pulse_q;
  logic                          commit_pulse_q;

  // The booker only changes a pending bit after a commit, so a registered copy is exact for every
  // access that follows the commit's own transfer
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pending_q <= '0;
    end else begin
      pending_q <= booker_regs_window_pending;
    end
  end

  always_comb begin
    port_pending = 1'b0;
    for (int unsigned port = 0; port < NUM_PORTS; port++) begin
      if (port_q == port_t'(port)) begin
        port_pending = pending_q[port];
      end
    end
  end

  // Read the window registers
  always_comb begin
    window_access_data = '0;
    case (access_id)
      REG_WINDOW_PORT: window_access_data = word_t'(port_q);
      REG_WINDOW_INDEX: window_access_data = word_t'(index_q);
      REG_WINDOW_START: window_access_data = word_t'(entry_q.start);
      REG_WINDOW_STOP: window_access_data = word_t'(entry_q.stop);
      REG_WINDOW_STATUS: window_access_data = word_t'(pending_q);
      REG_WINDOW_CYCLE_TIME: window_access_data = word_t'(cycle_time_q);
      REG_WINDOW_COUNT: window_access_data = word_t'(count_q);
      REG_WINDOW_BASE_FRAC: window_access_data = base_tod_q.frac;
      REG_WINDOW_BASE_NS: window_access_data = word_t'(base_tod_q.ns);
      REG_WINDOW_BASE_SEC_LO: window_access_data = base_tod_q.sec[APB_DATA_W-1:0];
      REG_WINDOW_BASE_SEC_HI: window_access_data = word_t'(base_tod_q.sec[TOD_SEC_W-1:APB_DATA_W]);
      default: window_access_data = '0;
    endcase
  end

  // Refuse values the booker cannot take, writes and commits that it would ignore, and a base
  // time that the time base cannot convert
  always_comb begin
    window_access_error = 1'b0;
    if (access_transfer_write) begin
      case (access_id)
        REG_WINDOW_PORT: window_access_error = (access_value >= NUM_PORTS);
        REG_WINDOW_COUNT: window_access_error = (access_value > NUM_WINDOWS);
        REG_WINDOW_BASE_NS: window_access_error = (access_value >= NS_PER_SECOND);
        REG_WINDOW_WRITE: window_access_error = access_value[0] && port_pending;
        REG_WINDOW_COMMIT:
        window_access_error = access_value[0] &&
            (port_pending || (state_q == WINDOW_RESULT && range_error_q));
        default: window_access_error = 1'b0;
      endcase
    end
  end

  // Staging registers
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      port_q       <= '0;
      index_q      <= '0;
      entry_q      <= '0;
      cycle_time_q <= '0;
      count_q      <= '0;
      base_tod_q   <= '0;
    end else if (access_write) begin
      case (access_id)
        REG_WINDOW_PORT: port_q <= port_t'(access_value);
        REG_WINDOW_INDEX: index_q <= access_value[WINDOW_W-1:0];
        REG_WINDOW_START: entry_q.start <= access_value[WINDOW_NS_W-1:0];
        REG_WINDOW_STOP: entry_q.stop <= access_value[WINDOW_NS_W-1:0];
        REG_WINDOW_CYCLE_TIME: cycle_time_q <= access_value[WINDOW_NS_W-1:0];
        REG_WINDOW_COUNT: count_q <= access_value[WINDOW_COUNT_W-1:0];
        REG_WINDOW_BASE_FRAC: base_tod_q.frac <= access_value;
        REG_WINDOW_BASE_NS: base_tod_q.ns <= access_value[TOD_NS_W-1:0];
        REG_WINDOW_BASE_SEC_LO: base_tod_q.sec[APB_DATA_W-1:0] <= access_value;
        REG_WINDOW_BASE_SEC_HI:
        base_tod_q.sec[TOD_SEC_W-1:APB_DATA_W] <= access_value[TOD_SEC_W-APB_DATA_W-1:0];
        default: ;
      endcase
    end
  end

  // Convert the base time, waiting first for a software conversion to finish, then present the
  // commit in the cycle after the result
  assign commit_request = access_command && access_id == REG_WINDOW_COMMIT && !port_pending;
  assign window_access_hold = commit_request && (state_q != WINDOW_RESULT);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q       <= WINDOW_IDLE;
      base_q        <= '0;
      range_error_q <= 1'b0;
    end else begin
      case (state_q)
        WINDOW_IDLE: begin
          if (commit_request && !time_window_busy) begin
            state_q <= WINDOW_REQUEST;
          end
        end
        WINDOW_REQUEST: begin
          if (time_regs_convert_ready) begin
            state_q <= WINDOW_FLIGHT;
          end
        end
        WINDOW_FLIGHT: begin
          if (time_regs_convert_valid) begin
            state_q       <= WINDOW_RESULT;
            base_q        <= lt_to_bt(time_regs_convert_lt);
            range_error_q <= time_regs_convert_error;
          end
        end
        WINDOW_RESULT: begin
          state_q <= WINDOW_IDLE;
        end
        default: begin
          state_q <= WINDOW_IDLE;
        end
      endcase
    end
  end

  // Pulses to the booker
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      write_pulse_q  <= 1'b0;
      commit_pulse_q <= 1'b0;
    end else begin
      write_pulse_q  <= access_write && access_command && access_id == REG_WINDOW_WRITE;
      commit_pulse_q <= (state_q == WINDOW_RESULT) && !range_error_q;
    end
  end

  assign window_access_range = (state_q == WINDOW_RESULT) && range_error_q;
  assign window_time_convert_valid = (state_q == WINDOW_REQUEST);
  assign window_time_convert_tod = base_tod_q;
  assign regs_booker_window_write = write_pulse_q;
  assign regs_booker_window_write_data = '{port: port_q, index: index_q, entry: entry_q};
  assign regs_booker_window_commit = commit_pulse_q;
  assign regs_booker_window_commit_data = '{
          port: port_q,
          cycle_time: cycle_time_q,
          count: count_q,
          base: base_q
      };

endmodule
