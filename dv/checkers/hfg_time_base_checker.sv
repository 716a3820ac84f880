// Time base checker
module hfg_time_base_checker
  import hfg_pkg::*;
  import hfg_time_pkg::*;
(
    input logic       clk,
    input logic       rst_n,
    input fine_incr_t count_incr,
    input lt_t        lt_lead,
    input logic       load_arm_q,
    input logic       step_arm_q,
    input lt_t        time_lt,
    input lt_t        time_lt_next,
    input bt_t        time_bt_now,
    input bt_t        time_bt_setup,
    input bt_t        time_bt_period,
    input tod_t       time_tod
);

  localparam int unsigned SETUP = LAUNCH_SETUP_CYCLES;
  localparam int unsigned LINEAR_W = 128;

  typedef logic [LINEAR_W-1:0] linear_t;

  localparam linear_t TOD_SPAN = (linear_t'(1) << (TOD_SEC_W + FRAC_W)) * linear_t'(NS_PER_SECOND);

  // No increment reaches 2^INCR_NS_W ns
  localparam lt_t INCR_LIMIT = lt_t'(1) << (FRAC_W + INCR_NS_W);

  logic       [FINE_LT_W-1:0] reference_q;
  logic       [          2:0] running_q;
  fine_incr_t                 incr_previous_q;
  lt_t                        lt_previous_q;
  tod_t                       tod_previous_q;
  logic       [          3:0] change_history_q;
  linear_t                    lt_delta;
  linear_t                    tod_delta;

  // ToD as a linear count at 2^-32 ns
  function automatic linear_t tod_linear(tod_t tod);
    return ((linear_t'(tod.sec) * linear_t'(NS_PER_SECOND) + linear_t'(tod.ns)) << FRAC_W) +
        linear_t'(tod.frac);
  endfunction

  // Reference LT as one full-width accumulator, which the lead value follows a cycle late
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      reference_q     <= fine_lt_after(SETUP);
      incr_previous_q <= DEFAULT_FINE_INCR;
    end else begin
      reference_q     <= reference_q + FINE_LT_W'(incr_previous_q);
      incr_previous_q <= count_incr;
    end
  end

  a_split_exact :
  assert property (@(posedge clk) disable iff (!rst_n)
                   lt_lead == lt_t'(reference_q[FINE_LT_W-1:HIDDEN_W]));

  // Count cycles since reset, because registers hold still in reset and $past reaches into it
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      running_q <= '0;
    end else if (running_q != '1) begin
      running_q <= running_q + 1'b1;
    end
  end

  // LT never steps and advances by less than the largest increment
  a_lt_next :
  assert property (@(posedge clk) disable iff (!rst_n) running_q != '0 |-> time_lt == $past(
      time_lt_next
  ));

  a_lt_monotonic :
  assert property (@(posedge clk) disable iff (!rst_n)
                   (time_lt_next - time_lt) != '0 &&
                   (time_lt_next - time_lt) < INCR_LIMIT);

  a_setup_ahead :
  assert property (@(posedge clk) disable iff (!rst_n)
                   running_q >= 3'(SETUP) |-> time_bt_now == $past(
      time_bt_setup, SETUP
  ));

  a_period_nonzero :
  assert property (@(posedge clk) disable iff (!rst_n) time_bt_period != '0);

  // ToD nanoseconds stay inside the second
  a_tod_ns_range :
  assert property (@(posedge clk) time_tod.ns < TOD_NS_W'(NS_PER_SECOND));

  // ToD advances with LT except where a load or step lands
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lt_previous_q    <= '0;
      tod_previous_q   <= '0;
      change_history_q <= '1;
    end else begin
      lt_previous_q    <= time_lt;
      tod_previous_q   <= time_tod;
      change_history_q <= {change_history_q[2:0], load_arm_q || step_arm_q};
    end
  end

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
  assert property (@(posedge clk) disable iff (!rst_n)
                   change_history_q == '0 && !load_arm_q && !step_arm_q |-> tod_delta == lt_delta);

endmodule
