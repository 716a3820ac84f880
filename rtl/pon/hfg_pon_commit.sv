// PON pattern commit
module hfg_pon_commit
  import hfg_build_pkg::*;
  import hfg_pkg::*;
  import hfg_pon_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Commit from the registers
    input  logic           regs_pon_pattern_write,
    input  pattern_index_t regs_pon_pattern_index,
    input  pon_pattern_t   regs_pon_pattern,
    output logic           pon_regs_pattern_ready,
    output logic           pon_regs_commit_refused,

    // ToD to LT conversion of the base time
    output logic pon_time_convert_valid,
    output tod_t pon_time_convert_tod,
    input  logic time_pon_convert_ready,
    input  logic time_pon_convert_valid,
    input  lt_t  time_pon_convert_lt,
    input  logic time_pon_convert_error,

    // Write into the pattern table
    output logic           commit_table_valid,
    output pattern_index_t commit_table_index,
    output pattern_entry_t commit_table_entry,
    input  logic           table_commit_done,
    input  logic           table_commit_refused
);

  typedef enum logic [2:0] {
    COMMIT_IDLE,
    COMMIT_REQUEST,
    COMMIT_WAIT,
    COMMIT_SUM,
    COMMIT_WRITE
  } commit_state_e;

  commit_state_e  state_q;
  pattern_index_t index_q;
  pon_pattern_t   pattern_q;
  lt_t            base_q;
  pattern_entry_t entry_q;
  logic           refused_q;
  logic           accept;
  logic           index_valid;
  logic           period_valid;
  logic           reject;

  // Check the index and the period on acceptance. The index is widened rather than cast to int,
  // because a cast to int would read an unknown index as 0 and accept it.
  assign accept = regs_pon_pattern_write && (state_q == COMMIT_IDLE);
  assign index_valid = (32'(regs_pon_pattern_index) < NUM_PON_PATTERNS);
  assign period_valid = (regs_pon_pattern.period.ns >= MIN_PERIOD_NS);
  assign reject = !index_valid || (regs_pon_pattern.enable && !period_valid);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q   <= COMMIT_IDLE;
      index_q   <= '0;
      pattern_q <= '0;
      base_q    <= '0;
      entry_q   <= '0;
      refused_q <= 1'b0;
    end else begin
      refused_q <= 1'b0;
      case (state_q)
        // Take one commit, and convert the base time only for an enabled pattern
        COMMIT_IDLE: begin
          if (accept) begin
            index_q   <= regs_pon_pattern_index;
            pattern_q <= regs_pon_pattern;
            if (reject) begin
              refused_q <= 1'b1;
            end else if (regs_pon_pattern.enable) begin
              state_q <= COMMIT_REQUEST;
            end else begin
              state_q <= COMMIT_WRITE;
              entry_q <= '0;
            end
          end
        end
        COMMIT_REQUEST: begin
          if (time_pon_convert_ready) begin
            state_q <= COMMIT_WAIT;
          end
        end
        // Refuse a base time outside the conversion range
        COMMIT_WAIT: begin
          if (time_pon_convert_valid) begin
            if (time_pon_convert_error) begin
              state_q   <= COMMIT_IDLE;
              refused_q <= 1'b1;
            end else begin
              state_q <= COMMIT_SUM;
              base_q  <= time_pon_convert_lt;
            end
          end
        end
        // Add the offset to the converted base
        COMMIT_SUM: begin
          state_q <= COMMIT_WRITE;
          entry_q <= '{
              enable: pattern_q.enable,
              alloc_id: pattern_q.alloc_id,
              period: pattern_q.period,
              bytes: pattern_q.bytes,
              start: '{ns: base_q.ns + LT_NS_W'(pattern_q.offset), frac: base_q.frac}
          };
        end
        COMMIT_WRITE: begin
          if (table_commit_done) begin
            state_q   <= COMMIT_IDLE;
            refused_q <= table_commit_refused;
          end
        end
        default: begin
          state_q <= COMMIT_IDLE;
        end
      endcase
    end
  end

  assign pon_regs_pattern_ready = (state_q == COMMIT_IDLE);
  assign pon_regs_commit_refused = refused_q;

  assign pon_time_convert_valid = (state_q == COMMIT_REQUEST);
  assign pon_time_convert_tod = pattern_q.base;

  assign commit_table_valid = (state_q == COMMIT_WRITE);
  assign commit_table_index = index_q;
  assign commit_table_entry = entry_q;

endmodule
