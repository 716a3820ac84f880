// PON pattern registers
module hfg_regs_pon
  import hfg_build_pkg::*;
  import hfg_pkg::*;
  import hfg_pon_pkg::*;
  import hfg_regs_pkg::*;
(
    input  logic                                  clk,
    input  logic                                  rst_n,
    input  reg_e                                  access_id,
    input  logic                                  access_transfer_write,
    input  logic                                  access_write,
    input  logic                                  access_command,
    input  word_t                                 access_value,
    output word_t                                 pon_access_data,
    output logic                                  pon_access_error,
    output logic                                  pon_access_hold,
    output logic                                  regs_pon_pattern_write,
    output pattern_index_t                        regs_pon_pattern_index,
    output pon_pattern_t                          regs_pon_pattern,
    output lead_t                                 regs_pon_lead,
    input  logic                                  pon_regs_pattern_ready,
    input  logic           [NUM_PON_PATTERNS-1:0] pon_regs_active
);

  lead_t          lead_q;
  pattern_index_t index_q;
  pon_pattern_t   pattern_q;
  logic           commit;


  // Read the PON registers
  always_comb begin
    pon_access_data = '0;
    case (access_id)
      REG_PON_LEAD: pon_access_data = word_t'(lead_q);
      REG_PON_STATUS: begin
        pon_access_data[PON_STATUS_BUSY_BIT] = !pon_regs_pattern_ready;
        pon_access_data[PON_STATUS_ACTIVE_LSB+:NUM_PON_PATTERNS] = pon_regs_active;
      end
      REG_PON_INDEX: pon_access_data = word_t'(index_q);
      REG_PON_CTRL: begin
        pon_access_data[0] = pattern_q.enable;
        pon_access_data[PON_CTRL_ALLOC_ID_LSB+:ALLOC_ID_W] = pattern_q.alloc_id;
      end
      REG_PON_PERIOD_FRAC: pon_access_data = pattern_q.period.frac;
      REG_PON_PERIOD_NS: pon_access_data = pattern_q.period.ns;
      REG_PON_OFFSET: pon_access_data = pattern_q.offset;
      REG_PON_BYTES: pon_access_data = word_t'(pattern_q.bytes);
      REG_PON_BASE_FRAC: pon_access_data = pattern_q.base.frac;
      REG_PON_BASE_NS: pon_access_data = word_t'(pattern_q.base.ns);
      REG_PON_BASE_SEC_LO: pon_access_data = pattern_q.base.sec[APB_DATA_W-1:0];
      REG_PON_BASE_SEC_HI: pon_access_data = word_t'(pattern_q.base.sec[TOD_SEC_W-1:APB_DATA_W]);
      default: pon_access_data = '0;
    endcase
  end

  // The base time is a ToD, so its nanoseconds stay below one second
  assign pon_access_error = access_transfer_write &&
      access_id == REG_PON_BASE_NS && (access_value >= NS_PER_SECOND);

  // Staging registers
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lead_q    <= '0;
      index_q   <= '0;
      pattern_q <= '0;
    end else if (access_write) begin
      case (access_id)
        REG_PON_LEAD: lead_q <= access_value[LEAD_W-1:0];
        REG_PON_INDEX: index_q <= access_value[PATTERN_W-1:0];
        REG_PON_CTRL: begin
          pattern_q.enable   <= access_value[0];
          pattern_q.alloc_id <= access_value[PON_CTRL_ALLOC_ID_LSB+:ALLOC_ID_W];
        end
        REG_PON_PERIOD_FRAC: pattern_q.period.frac <= access_value;
        REG_PON_PERIOD_NS: pattern_q.period.ns <= access_value;
        REG_PON_OFFSET: pattern_q.offset <= access_value;
        REG_PON_BYTES: pattern_q.bytes <= access_value[BURST_BYTES_W-1:0];
        REG_PON_BASE_FRAC: pattern_q.base.frac <= access_value;
        REG_PON_BASE_NS: pattern_q.base.ns <= access_value[TOD_NS_W-1:0];
        REG_PON_BASE_SEC_LO: pattern_q.base.sec[APB_DATA_W-1:0] <= access_value;
        REG_PON_BASE_SEC_HI:
        pattern_q.base.sec[TOD_SEC_W-1:APB_DATA_W] <= access_value[TOD_SEC_W-APB_DATA_W-1:0];
        default: ;
      endcase
    end
  end

  // Hold a commit until the scheduler is ready, then present it in that same cycle
  assign commit = access_command && access_id == REG_PON_COMMIT;
  assign pon_access_hold = commit && !pon_regs_pattern_ready;

  assign regs_pon_pattern_write = commit && pon_regs_pattern_ready;
  assign regs_pon_pattern_index = index_q;
  assign regs_pon_pattern = pattern_q;
  assign regs_pon_lead = lead_q;

endmodule
