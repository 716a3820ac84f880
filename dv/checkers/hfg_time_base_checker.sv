// Time base checker
module hfg_time_base_checker
  import hfg_pkg::*;
  import hfg_time_pkg::*;
(
    input logic                       clk,
    input logic                       rst_n,
    input logic                       regs_time_convert_valid,
    input tod_t                       regs_time_convert_tod,
    input logic                       time_regs_convert_ready,
    input logic                       time_regs_convert_valid,
    input logic                       pon_time_convert_valid,
    input tod_t                       pon_time_convert_tod,
    input logic                       time_pon_convert_ready,
    input logic                       time_pon_convert_valid,
    input fine_incr_t                 count_incr,
    input logic       [          3:0] incr_wait_q,
    input logic                       byte_scale_busy,
    input byte_time_t [NUM_PORTS-1:0] time_byte_time,
    input lt_t                        lt_lead,
    input logic                       load_arm_q,
    input logic                       step_arm_q,
    input lt_t                        time_lt,
    input lt_t                        time_lt_next,
    input bt_t                        time_bt_now,
    input bt_t                        time_bt_setup,
    input bt_t                        time_bt_period,
    input tod_t                       time_tod
);

  // Check only after the first reset, because the design starts from unknown values
  bit reset_seen;
  always @(posedge clk or negedge rst_n) begin
    if (rst_n === 1'b0) reset_seen <= 1'b1;
  end

  localparam int unsigned SETUP = LAUNCH_SETUP_CYCLES;
  localparam int unsigned LINEAR_W = 128;

  typedef logic [LINEAR_W-1:0] linear_t;

  localparam linear_t TOD_SPAN = (linear_t'(1) << (TOD_SEC_W + FRAC_W)) * linear_t'(NS_PER_SECOND);

  // The largest increment is 2^44 - 1 at 2^-40 ns. With the carry out of the bits below 2^-32 ns
  // a truncated LT advance reaches 2^36 (16 ns) at 2^-32 ns.
  localparam lt_t LT_ADVANCE_LIMIT = lt_t'({FINE_INCR_W{1'b1}} >> HIDDEN_W) + 1'b1;

  logic       [FINE_LT_W-1:0]               reference_q;
  logic       [          2:0]               running_q;
  fine_incr_t [          1:0]               incr_previous_q;
  logic                                     regs_waiting_q;
  logic                                     pon_waiting_q;
  logic                                     pon_first_q;
  logic                                     regs_accept;
  logic                                     pon_accept;
  lt_t                                      lt_previous_q;
  tod_t                                     tod_previous_q;
  logic       [          3:0]               change_history_q;
  logic       [          2:0]               load_history_q;
  logic       [    SETUP-1:0][HIDDEN_W-1:0] lt_hidden_q;
  logic       [ HIDDEN_W-1:0]               hidden_offset_q;
  linear_t                                  tod_follow_limit;
  linear_t                                  lt_delta;
  linear_t                                  tod_delta;

  // ToD as a linear count at 2^-32 ns
  function automatic linear_t tod_linear(tod_t tod);
    return ((linear_t'(tod.sec) * linear_t'(NS_PER_SECOND) + linear_t'(tod.ns)) << FRAC_W) +
        linear_t'(tod.frac);
  endfunction

  // Reference LT as one full-width accumulator, which the lead value follows two cycles late
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      reference_q     <= fine_lt_after(SETUP);
      incr_previous_q <= {2{DEFAULT_FINE_INCR}};
    end else begin
      reference_q     <= reference_q + FINE_LT_W'(incr_previous_q[1]);
      incr_previous_q <= {incr_previous_q[0], count_incr};
    end
  end

  a_split_exact :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
                   lt_lead == lt_t'(reference_q[FINE_LT_W-1:HIDDEN_W]));

  // Count cycles since reset, because registers hold still in reset and $past reaches into it
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      running_q <= '0;
    end else if (running_q != '1) begin
      running_q <= running_q + 1'b1;
    end
  end

  // LT never steps and advances by at most the largest increment
  a_lt_next :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) running_q != '0 |-> time_lt == $past(
      time_lt_next
  ));

  a_lt_monotonic :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
                   (time_lt_next - time_lt) != '0 &&
                   (time_lt_next - time_lt) <= LT_ADVANCE_LIMIT);

  a_setup_ahead :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
                   running_q >= 3'(SETUP) |-> time_bt_now == $past(
      time_bt_setup, SETUP
  ));

  a_period_nonzero :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) time_bt_period != '0);

  // The increment changes only while a write is on its way to LT, and the scaled byte times only
  // at the end of a pass
  a_incr_after_write :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) running_q != '0 && !$stable(
      count_incr
  ) |-> incr_wait_q != '0);

  a_byte_time_after_pass :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) running_q != '0 && !$stable(
      time_byte_time
  ) |-> $past(
      byte_scale_busy
  ));

  // ToD nanoseconds stay inside the second
  a_tod_ns_range :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
                   time_tod.ns < TOD_NS_W'(NS_PER_SECOND));

  // ToD advances with LT except where a load or step lands
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lt_previous_q    <= '0;
      tod_previous_q   <= '0;
      change_history_q <= '1;
      load_history_q   <= '0;
    end else begin
      lt_previous_q    <= time_lt;
      tod_previous_q   <= time_tod;
      change_history_q <= {change_history_q[2:0], load_arm_q || step_arm_q};
      load_history_q   <= {load_history_q[1:0], load_arm_q};
    end
  end

  // Follow the bits below 2^-32 ns. Both counters add the same increment, and a loaded ToD starts
  // with these bits clear three cycles after its arm, while LT keeps its own. A step leaves them.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int unsigned stage = 0; stage < SETUP; stage++) begin
        lt_hidden_q[stage] <= HIDDEN_W'(fine_lt_after(SETUP - 1 - stage));
      end
      hidden_offset_q <= '0;
    end else begin
      lt_hidden_q <= {lt_hidden_q[SETUP-2:0], reference_q[HIDDEN_W-1:0]};
      if (load_history_q[2]) begin
        hidden_offset_q <= lt_hidden_q[SETUP-1];
      end
    end
  end

  // Equal advances while the ToD's bits below 2^-32 ns match those of LT, and one LSB apart at
  // most while they differ
  assign tod_follow_limit = linear_t'(hidden_offset_q != '0);

  assign lt_delta = linear_t'(lt_t'(time_lt - lt_previous_q));
  // Seconds wrap at 2^48
  always_comb begin
    if (tod_linear(time_tod) >= tod_linear(tod_previous_q)) begin
      tod_delta = tod_linear(time_tod) - tod_linear(tod_previous_q);
    end else begin
      tod_delta = tod_linear(time_tod) + TOD_SPAN - tod_linear(tod_previous_q);
    end
  end

  a_tod_follows_lt :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
                   change_history_q == '0 && !load_arm_q && !step_arm_q |->
                   tod_delta + tod_follow_limit >= lt_delta &&
                   tod_delta <= lt_delta + tod_follow_limit);

  // Conversion requests: one outstanding in all, each answer to the requester that asked
  assign regs_accept = regs_time_convert_valid && time_regs_convert_ready;
  assign pon_accept  = pon_time_convert_valid && time_pon_convert_ready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      regs_waiting_q <= 1'b0;
      pon_waiting_q  <= 1'b0;
      pon_first_q    <= 1'b0;
    end else begin
      if (regs_accept) begin
        regs_waiting_q <= 1'b1;
        pon_first_q    <= 1'b1;
      end else if (time_regs_convert_valid) begin
        regs_waiting_q <= 1'b0;
      end
      if (pon_accept) begin
        pon_waiting_q <= 1'b1;
        pon_first_q   <= 1'b0;
      end else if (time_pon_convert_valid) begin
        pon_waiting_q <= 1'b0;
      end
    end
  end

  a_convert_single :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
                   !(regs_accept && pon_accept) &&
                   !((regs_accept || pon_accept) && (regs_waiting_q || pon_waiting_q)));

  a_regs_answer_requested :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) time_regs_convert_valid |-> regs_waiting_q);

  a_pon_answer_requested :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) time_pon_convert_valid |-> pon_waiting_q);

  // On a tie the requester not served last goes first
  a_convert_tie_order :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
                   regs_time_convert_valid && pon_time_convert_valid &&
                   (regs_accept || pon_accept) |-> (pon_accept == pon_first_q));

  // Requesters hold their request until it is taken
  a_regs_request_held :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
                   regs_time_convert_valid && !time_regs_convert_ready |=>
                   regs_time_convert_valid && $stable(
      regs_time_convert_tod
  ));

  a_pon_request_held :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
                   pon_time_convert_valid && !time_pon_convert_ready |=>
                   pon_time_convert_valid && $stable(
      pon_time_convert_tod
  ));

endmodule
