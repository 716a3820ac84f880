// ToD to LT conversion
module hfg_time_convert
  import hfg_pkg::*;
  import hfg_time_pkg::*;
(
    input  logic                                clk,
    input  logic                                rst_n,
    input  logic                                arbiter_convert_valid,
    input  tod_t                                arbiter_convert_tod,
    output logic                                convert_arbiter_ready,
    output logic                                convert_arbiter_valid,
    output lt_t                                 convert_arbiter_lt,
    output logic                                convert_arbiter_error,
    input  lt_t                                 count_convert_lt,
    input  tod_t                                count_convert_tod,
    output logic                                convert_scale_valid,
    output logic signed [CONVERT_SECONDS_W-1:0] convert_scale_seconds,
    input  logic                                scale_convert_valid,
    input  logic        [          LT_NS_W-1:0] scale_convert_offset
);

  typedef enum logic [2:0] {
    CONVERT_IDLE,
    CONVERT_SECONDS,
    CONVERT_NANOSECONDS,
    CONVERT_MULTIPLY,
    CONVERT_SUM_LOW,
    CONVERT_SUM_HIGH,
    CONVERT_DONE
  } convert_state_e;

  convert_state_e                 state_q;
  tod_t                           target_q;
  lt_t                            lt_sample_q;
  tod_t                           tod_sample_q;
  logic signed    [TOD_SEC_W-1:0] seconds_difference_q;
  logic           [   FRAC_W-1:0] frac_difference_q;
  logic                           frac_borrow_q;
  logic signed    [ TOD_NS_W+1:0] ns_difference_q;
  logic                           range_error_q;
  logic           [  LT_NS_W-1:0] offset_q;
  logic           [   FRAC_W-1:0] result_frac_q;
  logic                           result_carry_q;
  logic           [  LT_NS_W-1:0] partial_ns_q;
  logic           [  LT_NS_W-1:0] result_ns_q;
  logic                           seconds_in_range;

  // Seconds difference must fit the multiplier operand
  assign seconds_in_range =
      (seconds_difference_q[TOD_SEC_W-1:CONVERT_SECONDS_W-1] == '0) ||
      (seconds_difference_q[TOD_SEC_W-1:CONVERT_SECONDS_W-1] == '1);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q              <= CONVERT_IDLE;
      target_q             <= '0;
      lt_sample_q          <= '0;
      tod_sample_q         <= '0;
      seconds_difference_q <= '0;
      frac_difference_q    <= '0;
      frac_borrow_q        <= 1'b0;
      ns_difference_q      <= '0;
      range_error_q        <= 1'b0;
      offset_q             <= '0;
      result_frac_q        <= '0;
      result_carry_q       <= 1'b0;
      partial_ns_q         <= '0;
      result_ns_q          <= '0;
    end else begin
      case (state_q)
        // Sample ToD and LT of one cycle with the request
        CONVERT_IDLE: begin
          if (arbiter_convert_valid) begin
            state_q      <= CONVERT_SECONDS;
            target_q     <= arbiter_convert_tod;
            lt_sample_q  <= count_convert_lt;
            tod_sample_q <= count_convert_tod;
          end
        end
        // Subtract seconds and fractions
        CONVERT_SECONDS: begin
          state_q <= CONVERT_NANOSECONDS;
          seconds_difference_q <= $signed(target_q.sec - tod_sample_q.sec);
          {frac_borrow_q, frac_difference_q} <= {1'b0, target_q.frac} - {1'b0, tod_sample_q.frac};
        end
        // Subtract nanoseconds with the fraction borrow
        CONVERT_NANOSECONDS: begin
          ns_difference_q <= $signed(
              {2'b00, target_q.ns}
          ) - $signed(
              {2'b00, tod_sample_q.ns}
          ) - $signed(
              {{(TOD_NS_W + 1) {1'b0}}, frac_borrow_q}
          );
          range_error_q <= !seconds_in_range;
          state_q <= seconds_in_range ? CONVERT_MULTIPLY : CONVERT_DONE;
        end
        // Wait for the seconds times 10^9 product
        CONVERT_MULTIPLY: begin
          if (scale_convert_valid) begin
            state_q  <= CONVERT_SUM_LOW;
            offset_q <= scale_convert_offset;
          end
        end
        // Add the fraction and the nanosecond difference
        CONVERT_SUM_LOW: begin
          state_q <= CONVERT_SUM_HIGH;
          {result_carry_q, result_frac_q} <= {1'b0, lt_sample_q.frac} + {1'b0, frac_difference_q};
          partial_ns_q <= lt_sample_q.ns + LT_NS_W'(ns_difference_q);
        end
        // Add the seconds product and the fraction carry
        CONVERT_SUM_HIGH: begin
          state_q     <= CONVERT_DONE;
          result_ns_q <= partial_ns_q + offset_q + LT_NS_W'(result_carry_q);
        end
        CONVERT_DONE: begin
          state_q <= CONVERT_IDLE;
        end
        default: begin
          state_q <= CONVERT_IDLE;
        end
      endcase
    end
  end

  assign convert_arbiter_ready = (state_q == CONVERT_IDLE);
  assign convert_arbiter_valid = (state_q == CONVERT_DONE);
  assign convert_arbiter_lt = range_error_q ? '0 : '{ns: result_ns_q, frac: result_frac_q};
  assign convert_arbiter_error = range_error_q;

  // Request one product from the shared multiplier
  assign convert_scale_valid = (state_q == CONVERT_NANOSECONDS) && seconds_in_range;
  assign convert_scale_seconds = seconds_difference_q[CONVERT_SECONDS_W-1:0];

endmodule
