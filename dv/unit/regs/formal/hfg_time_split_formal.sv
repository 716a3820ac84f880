// LT split proof harness
module hfg_time_split_formal
  import hfg_pkg::*;
  import hfg_time_pkg::*;
(
    input logic                       clk,
    input logic                       rst_n,
    input byte_time_t [NUM_PORTS-1:0] regs_time_byte_time,
    input logic       [NUM_PORTS-1:0] regs_time_byte_time_write,
    input incr_t                      regs_time_incr,
    input logic                       regs_time_incr_write,
    input freq_t                      regs_time_freq,
    input logic                       regs_time_freq_write,
    input logic                       regs_time_tod_load,
    input tod_t                       regs_time_tod_load_value,
    input logic                       regs_time_tod_step,
    input tod_step_t                  regs_time_tod_step_value,
    input logic                       regs_time_convert_valid,
    input tod_t                       regs_time_convert_tod,
    input logic                       pon_time_convert_valid,
    input tod_t                       pon_time_convert_tod
);

  localparam int unsigned SETUP = LAUNCH_SETUP_CYCLES;
  localparam int unsigned LOWER_W = SEGMENT_LOW_W;

  logic                       time_regs_convert_ready;
  logic                       time_regs_convert_valid;
  lt_t                        time_regs_convert_lt;
  logic                       time_regs_convert_error;
  logic                       time_pon_convert_ready;
  logic                       time_pon_convert_valid;
  lt_t                        time_pon_convert_lt;
  logic                       time_pon_convert_error;
  fine_incr_t                 time_regs_incr;
  logic                       time_regs_busy;
  lt_t                        time_lt;
  lt_t                        time_lt_next;
  bt_t                        time_bt_now;
  bt_t                        time_bt_next;
  bt_t                        time_bt_setup;
  bt_t                        time_bt_period;
  byte_time_t [NUM_PORTS-1:0] time_byte_time;
  tod_t                       time_tod;
  ts_t                        time_mac_lt;

  logic       [FINE_LT_W-1:0] reference_q;
  fine_incr_t [          1:0] incr_previous_q;
  logic       [FINE_LT_W-1:0] upper_value;
  logic       [FINE_LT_W-1:0] lower_value;
  logic       [      LOW_W:0] upper_carry_sum;
  logic       [    LOWER_W:0] lower_carry_sum;
  logic                       started_q = 1'b0;
  logic       [          2:0] command_history_q;
  logic       [          2:0] step_history_q;

  hfg_time_base u_time (.*);

  // Start in reset and stay out of it
  always_ff @(posedge clk) begin
    started_q <= 1'b1;
  end

  always_comb begin
    assume (rst_n == started_q);
  end

  // Loads and steps as the registers send them
  always_comb begin
    assume (regs_time_tod_load_value.ns < TOD_NS_W'(NS_PER_SECOND));
    assume ($signed(regs_time_tod_step_value.ns) <= $signed(STEP_NS_W'(STEP_NS_LIMIT)));
    assume ($signed(regs_time_tod_step_value.ns) >= -$signed(STEP_NS_W'(STEP_NS_LIMIT)));
    assume (!(regs_time_tod_load && regs_time_tod_step));
    assume (!(regs_time_tod_load || regs_time_tod_step) || (command_history_q == '0));
  end

  // APB spacing keeps time commands at least four cycles apart
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      command_history_q <= '0;
      step_history_q    <= '0;
    end else begin
      command_history_q <= {command_history_q[1:0], regs_time_tod_load || regs_time_tod_step};
      step_history_q    <= {step_history_q[1:0], regs_time_tod_step};
    end
  end

  // One full-width accumulator of the increments the counter received, two cycles late
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      reference_q     <= fine_lt_after(SETUP);
      incr_previous_q <= {2{DEFAULT_FINE_INCR}};
    end else begin
      reference_q     <= reference_q + FINE_LT_W'(incr_previous_q[1]);
      incr_previous_q <= {incr_previous_q[0], u_time.count_incr};
    end
  end

  // Values that the upper and the lower segment run ahead with
  assign upper_value = reference_q + FINE_LT_W'(incr_previous_q[1]);
  assign lower_value = upper_value + FINE_LT_W'(incr_previous_q[0]);
  assign upper_carry_sum = {1'b0, reference_q[LOW_W-1:0]} + {1'b0, incr_previous_q[1]};
  assign lower_carry_sum = {1'b0, upper_value[LOWER_W-1:0]} +
      {1'b0, incr_previous_q[0][LOWER_W-1:0]};

  // The lead value is the accumulator, and the split registers hold its parts
  always_comb begin
    if (rst_n) begin
      assert (u_time.lt_lead == lt_t'(reference_q[FINE_LT_W-1:HIDDEN_W]));
      assert (u_time.lt_high_q == reference_q[FINE_LT_W-1:LOW_W]);
      assert (u_time.lt_upper_delay_q == reference_q[LOW_W-1:LOWER_W]);
      assert (u_time.lt_lower_delay_q[1] == reference_q[LOWER_W-1:HIDDEN_W]);
      assert (u_time.lt_lower_delay_q[0] == upper_value[LOWER_W-1:HIDDEN_W]);
      assert (u_time.lt_upper_q == upper_value[LOW_W-1:LOWER_W]);
      assert (u_time.lt_upper_carry_q == upper_carry_sum[LOW_W]);
      assert (u_time.lt_lower_q == lower_value[LOWER_W-1:0]);
      assert (u_time.lt_lower_carry_q == lower_carry_sum[LOWER_W]);
      assert (u_time.incr_delay_q[0] == incr_previous_q[0]);
    end
  end

  // ToD nanoseconds stay inside the second, with every pipeline register in range
  always_comb begin
    assert (time_tod.ns < TOD_NS_W'(NS_PER_SECOND));
    assert (u_time.tod_ns_high_q < TOD_NS_HIGH_W'(SECOND_HIGH));
    assert (u_time.tod_ns_high_delay_q < TOD_NS_HIGH_W'(SECOND_HIGH));
    assert (!(u_time.tod_second_plus_q && u_time.tod_second_minus_q));
    assert (u_time.load_second_arm_q == (command_history_q[2] && !step_history_q[2]));
    assert (u_time.tod_lower_carry_q != 2'd3);
    assert (u_time.tod_upper_carry_q != 2'd3);
    assert (u_time.load_value_q.ns < TOD_NS_W'(NS_PER_SECOND));
    assert ($signed(u_time.step_high_q) < $signed(TOD_ADD_W'(SECOND_HIGH - 1)));
    assert ($signed(u_time.step_high_q) >= -$signed(TOD_ADD_W'(SECOND_HIGH)));
    assert ($signed(u_time.high_add_q) < $signed(TOD_ADD_W'(SECOND_HIGH - 1)));
    assert ($signed(u_time.high_add_q) >= -$signed(TOD_ADD_W'(SECOND_HIGH)));
    assert (u_time.high_add_minus_q == u_time.high_add_q - TOD_ADD_W'(SECOND_HIGH));
    assert (u_time.high_add_plus_q == u_time.high_add_q + TOD_ADD_W'(SECOND_HIGH));
    assert (u_time.step_arm_q == step_history_q[0]);
    assert (u_time.step_upper_arm_q == step_history_q[1]);
    assert (u_time.load_arm_q == (command_history_q[0] && !step_history_q[0]));
    assert (u_time.load_upper_arm_q == (command_history_q[1] && !step_history_q[1]));
    assert (step_history_q[2] || u_time.high_add_q == '0);
    assert (!step_history_q[0] || command_history_q[0]);
    assert (!step_history_q[1] || command_history_q[1]);
    assert (!step_history_q[2] || command_history_q[2]);
  end

endmodule
