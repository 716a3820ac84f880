// Time base
module hfg_time_base
  import hfg_pkg::*;
  import hfg_time_pkg::*;
(
    input  logic                       clk,
    input  logic                       rst_n,
    input  byte_time_t [NUM_PORTS-1:0] regs_time_byte_time,
    input  logic       [NUM_PORTS-1:0] regs_time_byte_time_write,
    input  incr_t                      regs_time_incr,
    input  logic                       regs_time_incr_write,
    input  freq_t                      regs_time_freq,
    input  logic                       regs_time_freq_write,
    input  logic                       regs_time_tod_load,
    input  tod_t                       regs_time_tod_load_value,
    input  logic                       regs_time_tod_step,
    input  tod_step_t                  regs_time_tod_step_value,
    input  logic                       regs_time_convert_valid,
    input  tod_t                       regs_time_convert_tod,
    output logic                       time_regs_convert_ready,
    output logic                       time_regs_convert_valid,
    output lt_t                        time_regs_convert_lt,
    output logic                       time_regs_convert_error,
    output fine_incr_t                 time_regs_incr,
    output logic                       time_regs_busy,
    output lt_t                        time_lt,
    output lt_t                        time_lt_next,
    output bt_t                        time_bt_now,
    output bt_t                        time_bt_next,
    output bt_t                        time_bt_setup,
    output bt_t                        time_bt_period,
    output byte_time_t [NUM_PORTS-1:0] time_byte_time,
    output tod_t                       time_tod,
    output ts_t                        time_mac_lt
);

  // The lead counter runs SETUP increments ahead of time_lt
  localparam int unsigned SETUP = LAUNCH_SETUP_CYCLES;

  localparam logic signed [TOD_ADD_W-1:0] SECOND_ADD = TOD_ADD_W'(SECOND_HIGH);

  // Reset state: time_lt starts at zero and the lead counter is SETUP increments ahead
  localparam logic [FINE_LT_W-1:0] LEAD_RESET = fine_lt_after(SETUP);
  localparam logic [FINE_LT_W-1:0] LOW_RESET = fine_lt_after(SETUP + 1);

  if (SETUP < 2) begin : gen_setup_check
    $error("hfg_time_base needs LAUNCH_SETUP_CYCLES of at least 2");
  end

  if ((NS_PER_SECOND % (1 << INCR_NS_W)) != 0) begin : gen_second_check
    $error("hfg_time_base needs a second that is a multiple of the low part");
  end

  // LT lead counter
  logic        [            LOW_W-1:0] lt_low_q;
  logic        [     LOW_W-1:HIDDEN_W] lt_low_delay_q;
  logic                                lt_carry_q;
  logic        [        LT_HIGH_W-1:0] lt_high_q;
  logic        [              LOW_W:0] lt_low_sum;
  lt_t                                 lt_lead;
  lt_t         [            SETUP-1:0] lt_delay_q;

  // Increment and its copies for the ToD
  fine_incr_t                          count_incr;
  fine_incr_t  [            SETUP-1:0] incr_delay_q;
  fine_incr_t                          tod_incr;
  logic        [             BT_W-1:0] period_q;

  // ToD counter
  logic        [            LOW_W-1:0] tod_low_q;
  logic        [     LOW_W-1:HIDDEN_W] tod_low_delay_q;
  logic        [                  1:0] tod_carry_q;
  logic        [    TOD_NS_HIGH_W-1:0] tod_ns_high_q;
  logic        [        TOD_SEC_W-1:0] tod_sec_q;
  logic        [            LOW_W+1:0] tod_low_sum;
  logic        [            LOW_W-1:0] tod_low_base;
  logic        [              LOW_W:0] tod_low_addend;

  // Load and step pipeline
  logic                                load_arm_q;
  tod_t                                load_value_q;
  logic        [            LOW_W-1:0] load_low;
  logic                                step_arm_q;
  logic        [              LOW_W:0] step_incr_q;
  logic signed [        TOD_ADD_W-1:0] step_high_q;
  logic signed [        TOD_ADD_W-1:0] high_add_q;
  logic signed [        TOD_ADD_W-1:0] high_add_minus_q;
  logic signed [        TOD_ADD_W-1:0] high_add_plus_q;
  logic        [            LOW_W-1:0] step_low;
  logic signed [        TOD_ADD_W-1:0] step_high;

  // ToD high part candidates
  logic signed [        TOD_SUM_W-1:0] high_same;
  logic signed [        TOD_SUM_W-1:0] high_minus;
  logic        [    TOD_NS_HIGH_W-1:0] high_plus;
  logic        [    TOD_NS_HIGH_W-1:0] ns_high_next;
  logic        [        TOD_SEC_W-1:0] sec_next;

  lt_t                                 convert_lt;
  tod_t                                convert_tod;
  logic                                convert_scale_valid;
  logic signed [CONVERT_SECONDS_W-1:0] convert_scale_seconds;
  logic                                scale_convert_valid;
  logic        [          LT_NS_W-1:0] scale_convert_offset;
  logic                                scale_busy;

  // Shared multiplier for the increment, byte times and conversions
  hfg_time_scale u_scale (
      .clk                      (clk),
      .rst_n                    (rst_n),
      .regs_time_incr           (regs_time_incr),
      .regs_time_incr_write     (regs_time_incr_write),
      .regs_time_freq           (regs_time_freq),
      .regs_time_freq_write     (regs_time_freq_write),
      .regs_time_byte_time      (regs_time_byte_time),
      .regs_time_byte_time_write(regs_time_byte_time_write),
      .convert_scale_valid      (convert_scale_valid),
      .convert_scale_seconds    (convert_scale_seconds),
      .scale_convert_valid      (scale_convert_valid),
      .scale_convert_offset     (scale_convert_offset),
      .scale_count_incr         (count_incr),
      .time_byte_time           (time_byte_time),
      .scale_busy               (scale_busy)
  );

  // Add the increment to the LT low part, carry into the high part a cycle later
  assign lt_low_sum = {1'b0, lt_low_q} + {1'b0, count_incr};

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lt_low_q       <= LOW_RESET[LOW_W-1:0];
      lt_low_delay_q <= LEAD_RESET[LOW_W-1:HIDDEN_W];
      lt_carry_q     <= LOW_RESET[FINE_LT_W-1:LOW_W] != LEAD_RESET[FINE_LT_W-1:LOW_W];
      lt_high_q      <= LEAD_RESET[FINE_LT_W-1:LOW_W];
    end else begin
      lt_low_q       <= lt_low_sum[LOW_W-1:0];
      lt_low_delay_q <= lt_low_q[LOW_W-1:HIDDEN_W];
      lt_carry_q     <= lt_low_sum[LOW_W];
      lt_high_q      <= lt_high_q + LT_HIGH_W'(lt_carry_q);
    end
  end

  assign lt_lead = {lt_high_q, lt_low_delay_q};

  // Delay the lead value to time_lt_next and time_lt
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int unsigned stage = 0; stage < SETUP; stage++) begin
        lt_delay_q[stage] <= lt_after(SETUP - 1 - stage);
      end
    end else begin
      lt_delay_q[0] <= lt_lead;
      for (int unsigned stage = 1; stage < SETUP; stage++) begin
        lt_delay_q[stage] <= lt_delay_q[stage-1];
      end
    end
  end

  // Delay the increment so the ToD advances with time_lt
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      incr_delay_q <= {SETUP{DEFAULT_FINE_INCR}};
      period_q     <= BT_W'(DEFAULT_FINE_INCR[FINE_INCR_W-1:FINE_FRAC_W-BT_FRAC_W]) +
                      BT_W'(|DEFAULT_FINE_INCR[FINE_FRAC_W-BT_FRAC_W-1:0]);
    end else begin
      incr_delay_q[0] <= count_incr;
      for (int unsigned stage = 1; stage < SETUP; stage++) begin
        incr_delay_q[stage] <= incr_delay_q[stage-1];
      end
      period_q <= BT_W'(tod_incr[FINE_INCR_W-1:FINE_FRAC_W-BT_FRAC_W]) +
                  BT_W'(|tod_incr[FINE_FRAC_W-BT_FRAC_W-1:0]);
    end
  end

  assign tod_incr = incr_delay_q[SETUP-1];

  // Split a step into the low addend and the high part
  assign step_low = {
    regs_time_tod_step_value.ns[INCR_NS_W-1:0], regs_time_tod_step_value.frac, HIDDEN_W'(0)
  };
  assign step_high = TOD_ADD_W'(regs_time_tod_step_value.ns >>> INCR_NS_W);

  // Arm a load or a step for the next cycle
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      load_arm_q   <= 1'b0;
      step_arm_q   <= 1'b0;
      load_value_q <= '0;
      step_incr_q  <= '0;
      step_high_q  <= '0;
    end else begin
      load_arm_q <= regs_time_tod_load;
      step_arm_q <= regs_time_tod_step;
      if (regs_time_tod_load) begin
        load_value_q <= regs_time_tod_load_value;
      end
      if (regs_time_tod_step) begin
        step_incr_q <= {1'b0, incr_delay_q[SETUP-2]} + {1'b0, step_low};
        step_high_q <= step_high;
      end
    end
  end

  // Prepare the high addends for the cycle after the low step
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      high_add_q       <= '0;
      high_add_minus_q <= -SECOND_ADD;
      high_add_plus_q  <= SECOND_ADD;
    end else if (step_arm_q) begin
      high_add_q       <= step_high_q;
      high_add_minus_q <= step_high_q - SECOND_ADD;
      high_add_plus_q  <= step_high_q + SECOND_ADD;
    end else begin
      high_add_q       <= '0;
      high_add_minus_q <= -SECOND_ADD;
      high_add_plus_q  <= SECOND_ADD;
    end
  end

  // Add the increment, or the increment and a step, to the ToD low part
  assign load_low = {load_value_q.ns[INCR_NS_W-1:0], load_value_q.frac, HIDDEN_W'(0)};
  assign tod_low_base = load_arm_q ? load_low : tod_low_q;
  assign tod_low_addend = step_arm_q ? step_incr_q : {1'b0, tod_incr};
  assign tod_low_sum = {2'b00, tod_low_base} + {1'b0, tod_low_addend};

  // Compute the three ToD high candidates and select the one inside the second
  always_comb begin
    logic signed [TOD_SUM_W-1:0] ns_high;
    logic signed [TOD_SUM_W-1:0] carry;
    ns_high    = TOD_SUM_W'(tod_ns_high_q);
    carry      = TOD_SUM_W'(tod_carry_q);
    high_same  = ns_high + carry + TOD_SUM_W'(high_add_q);
    high_minus = ns_high + carry + TOD_SUM_W'(high_add_minus_q);
    high_plus  = TOD_NS_HIGH_W'(ns_high + carry + TOD_SUM_W'(high_add_plus_q));
    if (!high_minus[TOD_SUM_W-1]) begin
      ns_high_next = high_minus[TOD_NS_HIGH_W-1:0];
      sec_next     = tod_sec_q + 1'b1;
    end else if (high_same[TOD_SUM_W-1]) begin
      ns_high_next = high_plus;
      sec_next     = tod_sec_q - 1'b1;
    end else begin
      ns_high_next = high_same[TOD_NS_HIGH_W-1:0];
      sec_next     = tod_sec_q;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tod_low_q       <= DEFAULT_FINE_INCR;
      tod_low_delay_q <= '0;
      tod_carry_q     <= '0;
      tod_ns_high_q   <= '0;
      tod_sec_q       <= '0;
    end else begin
      tod_low_q       <= tod_low_sum[LOW_W-1:0];
      tod_low_delay_q <= tod_low_base[LOW_W-1:HIDDEN_W];
      tod_carry_q     <= tod_low_sum[LOW_W+1:LOW_W];
      if (load_arm_q) begin
        tod_ns_high_q <= load_value_q.ns[TOD_NS_W-1:INCR_NS_W];
        tod_sec_q     <= load_value_q.sec;
      end else begin
        tod_ns_high_q <= ns_high_next;
        tod_sec_q     <= sec_next;
      end
    end
  end

  // Conversion service
  assign convert_lt  = lt_delay_q[SETUP-1];
  assign convert_tod = time_tod;

  hfg_time_convert u_convert (
      .clk                    (clk),
      .rst_n                  (rst_n),
      .regs_time_convert_valid(regs_time_convert_valid),
      .regs_time_convert_tod  (regs_time_convert_tod),
      .time_regs_convert_ready(time_regs_convert_ready),
      .time_regs_convert_valid(time_regs_convert_valid),
      .time_regs_convert_lt   (time_regs_convert_lt),
      .time_regs_convert_error(time_regs_convert_error),
      .count_convert_lt       (convert_lt),
      .count_convert_tod      (convert_tod),
      .convert_scale_valid    (convert_scale_valid),
      .convert_scale_seconds  (convert_scale_seconds),
      .scale_convert_valid    (scale_convert_valid),
      .scale_convert_offset   (scale_convert_offset)
  );

  // Outputs
  assign time_lt = lt_delay_q[SETUP-1];
  assign time_lt_next = lt_delay_q[SETUP-2];
  assign time_bt_now = lt_to_bt(time_lt);
  assign time_bt_next = lt_to_bt(time_lt_next);
  assign time_bt_setup = lt_to_bt(lt_lead);
  assign time_bt_period = period_q;
  assign time_mac_lt = lt_to_ts(time_lt);
  assign time_tod = '{
          sec: tod_sec_q,
          ns: {tod_ns_high_q, tod_low_delay_q[LOW_W-1-:INCR_NS_W]},
          frac: tod_low_delay_q[FINE_FRAC_W-1:HIDDEN_W]
      };
  assign time_regs_incr = count_incr;
  assign time_regs_busy = scale_busy;

endmodule
