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
    input  logic                       pon_time_convert_valid,
    input  tod_t                       pon_time_convert_tod,
    output logic                       time_pon_convert_ready,
    output logic                       time_pon_convert_valid,
    output lt_t                        time_pon_convert_lt,
    output logic                       time_pon_convert_error,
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
  localparam int unsigned LOWER_W = SEGMENT_LOW_W;
  localparam int unsigned UPPER_W = SEGMENT_HIGH_W;

  // A written increment reaches the lead counter after the multiplier and LT after SETUP more
  localparam int unsigned INCR_EFFECT_CYCLES = PRODUCT_LATENCY + 3 + SETUP;
  localparam int unsigned INCR_WAIT_W = $clog2(INCR_EFFECT_CYCLES);

  localparam logic signed [TOD_ADD_W-1:0] SECOND_ADD = TOD_ADD_W'(SECOND_HIGH);

  // Reset state. time_lt starts at zero, the lead value is SETUP increments ahead, and each
  // low segment one more increment than the part above it.
  localparam logic [FINE_LT_W-1:0] LEAD_RESET = fine_lt_after(SETUP);
  localparam logic [FINE_LT_W-1:0] UPPER_RESET = fine_lt_after(SETUP + 1);
  localparam logic [FINE_LT_W-1:0] LOWER_RESET = fine_lt_after(SETUP + 2);
  localparam logic [LOWER_W:0] LT_LOWER_CARRY_SUM =
      (LOWER_W + 1)'(UPPER_RESET[LOWER_W-1:0]) + (LOWER_W + 1)'(DEFAULT_FINE_INCR[LOWER_W-1:0]);
  localparam logic [LOW_W:0] LT_UPPER_CARRY_SUM =
      (LOW_W + 1)'(LEAD_RESET[LOW_W-1:0]) + (LOW_W + 1)'(DEFAULT_FINE_INCR);

  // The ToD starts at zero the same way, each of its parts one increment ahead of the part above
  localparam logic [LOW_W+1:0] TOD_HIGH_RESET = (LOW_W + 2)'(DEFAULT_FINE_INCR);
  localparam logic [LOW_W+1:0] TOD_UPPER_RESET = (LOW_W + 2)'(DEFAULT_FINE_INCR) * 2;
  localparam logic [LOW_W+1:0] TOD_LOWER_RESET = (LOW_W + 2)'(DEFAULT_FINE_INCR) * 3;
  localparam logic [LOWER_W+1:0] TOD_LOWER_CARRY_SUM =
      (LOWER_W + 2)'(TOD_UPPER_RESET[LOWER_W-1:0]) + (LOWER_W + 2)'(DEFAULT_FINE_INCR[LOWER_W-1:0]);
  localparam logic [LOW_W+1:0] TOD_UPPER_CARRY_SUM =
      (LOW_W + 2)'(TOD_HIGH_RESET[LOW_W-1:0]) + (LOW_W + 2)'(DEFAULT_FINE_INCR);

  if (SETUP < 2) begin : gen_setup_check
    $error("hfg_time_base needs LAUNCH_SETUP_CYCLES of at least 2");
  end

  if ((NS_PER_SECOND % (1 << INCR_NS_W)) != 0) begin : gen_second_check
    $error("hfg_time_base needs a second that is a multiple of the low part");
  end

  if (LOWER_W <= HIDDEN_W || UPPER_W <= INCR_NS_W) begin : gen_segment_check
    $error("hfg_time_base needs the hidden bits in the lower segment and the ns in the upper");
  end

  // LT lead counter
  logic        [          LOWER_W-1:0]                     lt_lower_q;
  logic                                                    lt_lower_carry_q;
  logic        [          UPPER_W-1:0]                     lt_upper_q;
  logic                                                    lt_upper_carry_q;
  logic        [        LT_HIGH_W-1:0]                     lt_high_q;
  logic        [                  1:0][LOWER_W-1:HIDDEN_W] lt_lower_delay_q;
  logic        [          UPPER_W-1:0]                     lt_upper_delay_q;
  logic        [            LOWER_W:0]                     lt_lower_sum;
  logic        [            UPPER_W:0]                     lt_upper_sum;
  lt_t                                                     lt_lead;
  lt_t         [            SETUP-1:0]                     lt_delay_q;

  // Increment and its copies for the upper segments and the ToD
  fine_incr_t                                              count_incr;
  fine_incr_t  [              SETUP:0]                     incr_delay_q;
  logic        [          LOWER_W-1:0]                     tod_incr_lower;
  logic        [          UPPER_W-1:0]                     tod_incr_upper;
  logic        [             BT_W-1:0]                     period_q;

  // ToD counter
  logic        [          LOWER_W-1:0]                     tod_lower_q;
  logic        [                  1:0]                     tod_lower_carry_q;
  logic        [          UPPER_W-1:0]                     tod_upper_q;
  logic        [                  1:0]                     tod_upper_carry_q;
  logic        [                  2:0][LOWER_W-1:HIDDEN_W] tod_lower_delay_q;
  logic        [                  1:0][       UPPER_W-1:0] tod_upper_delay_q;
  logic        [    TOD_NS_HIGH_W-1:0]                     tod_ns_high_q;
  logic        [    TOD_NS_HIGH_W-1:0]                     tod_ns_high_delay_q;
  logic                                                    tod_second_plus_q;
  logic                                                    tod_second_minus_q;
  logic        [        TOD_SEC_W-1:0]                     tod_sec_q;
  logic        [          LOWER_W-1:0]                     tod_lower_base;
  logic        [          LOWER_W-1:0]                     tod_lower_step;
  logic        [          LOWER_W+1:0]                     tod_lower_sum;
  logic        [          UPPER_W-1:0]                     tod_upper_base;
  logic        [          UPPER_W-1:0]                     tod_upper_step;
  logic        [          UPPER_W+1:0]                     tod_upper_sum;

  // Load and step pipeline
  logic                                                    load_arm_q;
  logic                                                    load_upper_arm_q;
  logic                                                    load_second_arm_q;
  tod_t                                                    load_value_q;
  logic        [            LOW_W-1:0]                     load_low;
  logic                                                    step_arm_q;
  logic                                                    step_upper_arm_q;
  logic        [            LOW_W-1:0]                     step_low_q;
  logic signed [        TOD_ADD_W-1:0]                     step_high_q;
  logic signed [        TOD_ADD_W-1:0]                     high_add_q;
  logic signed [        TOD_ADD_W-1:0]                     high_add_minus_q;
  logic signed [        TOD_ADD_W-1:0]                     high_add_plus_q;
  logic        [            LOW_W-1:0]                     step_low;
  logic signed [        TOD_ADD_W-1:0]                     step_high;

  // ToD high part candidates
  logic signed [        TOD_SUM_W-1:0]                     high_same;
  logic signed [        TOD_SUM_W-1:0]                     high_minus;
  logic        [    TOD_NS_HIGH_W-1:0]                     high_plus;
  logic        [    TOD_NS_HIGH_W-1:0]                     ns_high_next;
  logic                                                    second_plus;
  logic                                                    second_minus;

  // Conversion service
  lt_t                                                     convert_lt;
  tod_t                                                    convert_tod;
  logic                                                    arbiter_convert_valid;
  tod_t                                                    arbiter_convert_tod;
  logic                                                    convert_arbiter_ready;
  logic                                                    convert_arbiter_valid;
  lt_t                                                     convert_arbiter_lt;
  logic                                                    convert_arbiter_error;
  logic                                                    convert_scale_valid;
  logic signed [CONVERT_SECONDS_W-1:0]                     convert_scale_seconds;
  logic                                                    scale_convert_valid;
  logic        [          LT_NS_W-1:0]                     scale_convert_offset;

  // Update status
  logic        [      INCR_WAIT_W-1:0]                     incr_wait_q;
  logic                                                    byte_scale_busy;

  // Effective increment, recomputed in every cycle from the registers
  hfg_time_product #(
      .OPERAND_W   (INCR_NS_W + FRAC_W),
      .RESULT_LSB  (FRAC_W),
      .RESULT_W    (FINE_INCR_W),
      .ROUND_UP    (1'b0),
      .ADD_HEADROOM(1'b0),
      .RESET_RESULT(DEFAULT_FINE_INCR)
  ) u_incr_product (
      .clk                 (clk),
      .rst_n               (rst_n),
      .time_product_operand(regs_time_incr),
      .time_product_freq   (regs_time_freq),
      .product_time_result (count_incr)
  );

  // Count the cycles until LT takes a written increment
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      incr_wait_q <= '0;
    end else if (regs_time_incr_write || regs_time_freq_write) begin
      incr_wait_q <= INCR_WAIT_W'(INCR_EFFECT_CYCLES - 1);
    end else if (incr_wait_q != '0) begin
      incr_wait_q <= incr_wait_q - 1'b1;
    end
  end

  // Scaled byte times
  hfg_time_byte_scale u_byte_scale (
      .clk                      (clk),
      .rst_n                    (rst_n),
      .regs_time_byte_time      (regs_time_byte_time),
      .regs_time_byte_time_write(regs_time_byte_time_write),
      .regs_time_freq           (regs_time_freq),
      .regs_time_freq_write     (regs_time_freq_write),
      .time_byte_time           (time_byte_time),
      .byte_scale_busy          (byte_scale_busy)
  );

  // Conversion multiplier
  hfg_time_scale u_scale (
      .clk                  (clk),
      .rst_n                (rst_n),
      .convert_scale_valid  (convert_scale_valid),
      .convert_scale_seconds(convert_scale_seconds),
      .scale_convert_valid  (scale_convert_valid),
      .scale_convert_offset (scale_convert_offset)
  );

  // Add the increment to the LT low part in two segments, each carry registered into the next
  assign lt_lower_sum = {1'b0, lt_lower_q} + {1'b0, count_incr[LOWER_W-1:0]};
  assign lt_upper_sum = {1'b0, lt_upper_q} + {1'b0, incr_delay_q[0][LOW_W-1:LOWER_W]} +
      (UPPER_W + 1)'(lt_lower_carry_q);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lt_lower_q       <= LOWER_RESET[LOWER_W-1:0];
      lt_lower_carry_q <= LT_LOWER_CARRY_SUM[LOWER_W];
      lt_upper_q       <= UPPER_RESET[LOW_W-1:LOWER_W];
      lt_upper_carry_q <= LT_UPPER_CARRY_SUM[LOW_W];
      lt_high_q        <= LEAD_RESET[FINE_LT_W-1:LOW_W];
      lt_lower_delay_q <= {LEAD_RESET[LOWER_W-1:HIDDEN_W], UPPER_RESET[LOWER_W-1:HIDDEN_W]};
      lt_upper_delay_q <= LEAD_RESET[LOW_W-1:LOWER_W];
    end else begin
      lt_lower_q          <= lt_lower_sum[LOWER_W-1:0];
      lt_lower_carry_q    <= lt_lower_sum[LOWER_W];
      lt_upper_q          <= lt_upper_sum[UPPER_W-1:0];
      lt_upper_carry_q    <= lt_upper_sum[UPPER_W];
      lt_high_q           <= lt_high_q + LT_HIGH_W'(lt_upper_carry_q);
      lt_lower_delay_q[0] <= lt_lower_q[LOWER_W-1:HIDDEN_W];
      lt_lower_delay_q[1] <= lt_lower_delay_q[0];
      lt_upper_delay_q    <= lt_upper_q;
    end
  end

  assign lt_lead = {lt_high_q, lt_upper_delay_q, lt_lower_delay_q[1]};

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

  // Delay the increment for the upper segments, the ToD and the period
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      incr_delay_q <= {(SETUP + 1) {DEFAULT_FINE_INCR}};
      period_q     <= BT_W'(DEFAULT_FINE_INCR[FINE_INCR_W-1:FINE_FRAC_W-BT_FRAC_W]) +
                      BT_W'(|DEFAULT_FINE_INCR[FINE_FRAC_W-BT_FRAC_W-1:0]);
    end else begin
      incr_delay_q[0] <= count_incr;
      for (int unsigned stage = 1; stage <= SETUP; stage++) begin
        incr_delay_q[stage] <= incr_delay_q[stage-1];
      end
      period_q <= BT_W'(incr_delay_q[SETUP][FINE_INCR_W-1:FINE_FRAC_W-BT_FRAC_W]) +
                  BT_W'(|incr_delay_q[SETUP][FINE_FRAC_W-BT_FRAC_W-1:0]);
    end
  end

  assign tod_incr_lower = incr_delay_q[SETUP-2][LOWER_W-1:0];
  assign tod_incr_upper = incr_delay_q[SETUP-1][LOW_W-1:LOWER_W];

  // Split a step into the low addend and the high part
  assign step_low = {
    regs_time_tod_step_value.ns[INCR_NS_W-1:0], regs_time_tod_step_value.frac, HIDDEN_W'(0)
  };
  assign step_high = TOD_ADD_W'(regs_time_tod_step_value.ns >>> INCR_NS_W);

  // Arm a load or a step, first for the lower segment and a cycle later for the upper
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      load_arm_q        <= 1'b0;
      load_upper_arm_q  <= 1'b0;
      load_second_arm_q <= 1'b0;
      step_arm_q        <= 1'b0;
      step_upper_arm_q  <= 1'b0;
      load_value_q      <= '0;
      step_low_q        <= '0;
      step_high_q       <= '0;
    end else begin
      load_arm_q        <= regs_time_tod_load;
      load_upper_arm_q  <= load_arm_q;
      load_second_arm_q <= load_upper_arm_q;
      step_arm_q        <= regs_time_tod_step;
      step_upper_arm_q  <= step_arm_q;
      if (regs_time_tod_load) begin
        load_value_q <= regs_time_tod_load_value;
      end
      if (regs_time_tod_step) begin
        step_low_q  <= step_low;
        step_high_q <= step_high;
      end
    end
  end

  // Prepare the high addends for the cycle after the upper segment takes the step
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      high_add_q       <= '0;
      high_add_minus_q <= -SECOND_ADD;
      high_add_plus_q  <= SECOND_ADD;
    end else if (step_upper_arm_q) begin
      high_add_q       <= step_high_q;
      high_add_minus_q <= step_high_q - SECOND_ADD;
      high_add_plus_q  <= step_high_q + SECOND_ADD;
    end else begin
      high_add_q       <= '0;
      high_add_minus_q <= -SECOND_ADD;
      high_add_plus_q  <= SECOND_ADD;
    end
  end

  // Add the increment, and a step, to the ToD low part in the same two segments
  assign load_low = {load_value_q.ns[INCR_NS_W-1:0], load_value_q.frac, HIDDEN_W'(0)};
  assign tod_lower_base = load_arm_q ? load_low[LOWER_W-1:0] : tod_lower_q;
  assign tod_lower_step = step_arm_q ? step_low_q[LOWER_W-1:0] : '0;
  assign tod_lower_sum = (LOWER_W + 2)'(tod_lower_base) + (LOWER_W + 2)'(tod_incr_lower) +
      (LOWER_W + 2)'(tod_lower_step);
  assign tod_upper_base = load_upper_arm_q ? load_low[LOW_W-1:LOWER_W] : tod_upper_q;
  assign tod_upper_step = step_upper_arm_q ? step_low_q[LOW_W-1:LOWER_W] : '0;
  assign tod_upper_sum = (UPPER_W + 2)'(tod_upper_base) + (UPPER_W + 2)'(tod_incr_upper) +
      (UPPER_W + 2)'(tod_upper_step) + (UPPER_W + 2)'(tod_lower_carry_q);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tod_lower_q <= TOD_LOWER_RESET[LOWER_W-1:0];
      tod_lower_carry_q <= TOD_LOWER_CARRY_SUM[LOWER_W+1:LOWER_W];
      tod_upper_q <= TOD_UPPER_RESET[LOW_W-1:LOWER_W];
      tod_upper_carry_q <= TOD_UPPER_CARRY_SUM[LOW_W+1:LOW_W];
      tod_lower_delay_q <= {
        {(LOWER_W - HIDDEN_W) {1'b0}},
        TOD_HIGH_RESET[LOWER_W-1:HIDDEN_W],
        TOD_UPPER_RESET[LOWER_W-1:HIDDEN_W]
      };
      tod_upper_delay_q <= {{UPPER_W{1'b0}}, TOD_HIGH_RESET[LOW_W-1:LOWER_W]};
    end else begin
      tod_lower_q       <= tod_lower_sum[LOWER_W-1:0];
      tod_lower_carry_q <= tod_lower_sum[LOWER_W+1:LOWER_W];
      tod_upper_q       <= tod_upper_sum[UPPER_W-1:0];
      tod_upper_carry_q <= tod_upper_sum[UPPER_W+1:UPPER_W];
      tod_lower_delay_q <= {tod_lower_delay_q[1:0], tod_lower_base[LOWER_W-1:HIDDEN_W]};
      tod_upper_delay_q <= {tod_upper_delay_q[0], tod_upper_base};
    end
  end

  // Compute the three ToD high candidates and select the one inside the second
  always_comb begin
    logic signed [TOD_SUM_W-1:0] ns_high;
    logic signed [TOD_SUM_W-1:0] carry;
    ns_high      = TOD_SUM_W'(tod_ns_high_q);
    carry        = TOD_SUM_W'(tod_upper_carry_q);
    high_same    = ns_high + carry + TOD_SUM_W'(high_add_q);
    high_minus   = ns_high + carry + TOD_SUM_W'(high_add_minus_q);
    high_plus    = TOD_NS_HIGH_W'(ns_high + carry + TOD_SUM_W'(high_add_plus_q));
    second_plus  = !high_minus[TOD_SUM_W-1];
    second_minus = high_minus[TOD_SUM_W-1] && high_same[TOD_SUM_W-1];
    if (second_plus) begin
      ns_high_next = high_minus[TOD_NS_HIGH_W-1:0];
    end else if (second_minus) begin
      ns_high_next = high_plus;
    end else begin
      ns_high_next = high_same[TOD_NS_HIGH_W-1:0];
    end
  end

  // The nanoseconds take a load in the cycle the upper segment does, and pass a rollover on to
  // the seconds as a registered step, so that no select reaches a 48-bit add
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tod_ns_high_q       <= TOD_NS_HIGH_W'(TOD_HIGH_RESET >> LOW_W);
      tod_ns_high_delay_q <= '0;
      tod_second_plus_q   <= 1'b0;
      tod_second_minus_q  <= 1'b0;
    end else begin
      tod_ns_high_delay_q <= tod_ns_high_q;
      if (load_upper_arm_q) begin
        tod_ns_high_q      <= load_value_q.ns[TOD_NS_W-1:INCR_NS_W];
        tod_second_plus_q  <= 1'b0;
        tod_second_minus_q <= 1'b0;
      end else begin
        tod_ns_high_q      <= ns_high_next;
        tod_second_plus_q  <= second_plus;
        tod_second_minus_q <= second_minus;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tod_sec_q <= '0;
    end else if (load_second_arm_q) begin
      tod_sec_q <= load_value_q.sec;
    end else if (tod_second_plus_q) begin
      tod_sec_q <= tod_sec_q + 1'b1;
    end else if (tod_second_minus_q) begin
      tod_sec_q <= tod_sec_q - 1'b1;
    end
  end

  // Conversion service, shared by the registers and the PON scheduler
  assign convert_lt  = lt_delay_q[SETUP-1];
  assign convert_tod = time_tod;

  hfg_time_convert_arbiter u_convert_arbiter (
      .clk                    (clk),
      .rst_n                  (rst_n),
      .regs_time_convert_valid(regs_time_convert_valid),
      .regs_time_convert_tod  (regs_time_convert_tod),
      .time_regs_convert_ready(time_regs_convert_ready),
      .time_regs_convert_valid(time_regs_convert_valid),
      .time_regs_convert_lt   (time_regs_convert_lt),
      .time_regs_convert_error(time_regs_convert_error),
      .pon_time_convert_valid (pon_time_convert_valid),
      .pon_time_convert_tod   (pon_time_convert_tod),
      .time_pon_convert_ready (time_pon_convert_ready),
      .time_pon_convert_valid (time_pon_convert_valid),
      .time_pon_convert_lt    (time_pon_convert_lt),
      .time_pon_convert_error (time_pon_convert_error),
      .arbiter_convert_valid  (arbiter_convert_valid),
      .arbiter_convert_tod    (arbiter_convert_tod),
      .convert_arbiter_ready  (convert_arbiter_ready),
      .convert_arbiter_valid  (convert_arbiter_valid),
      .convert_arbiter_lt     (convert_arbiter_lt),
      .convert_arbiter_error  (convert_arbiter_error)
  );

  hfg_time_convert u_convert (
      .clk                  (clk),
      .rst_n                (rst_n),
      .arbiter_convert_valid(arbiter_convert_valid),
      .arbiter_convert_tod  (arbiter_convert_tod),
      .convert_arbiter_ready(convert_arbiter_ready),
      .convert_arbiter_valid(convert_arbiter_valid),
      .convert_arbiter_lt   (convert_arbiter_lt),
      .convert_arbiter_error(convert_arbiter_error),
      .count_convert_lt     (convert_lt),
      .count_convert_tod    (convert_tod),
      .convert_scale_valid  (convert_scale_valid),
      .convert_scale_seconds(convert_scale_seconds),
      .scale_convert_valid  (scale_convert_valid),
      .scale_convert_offset (scale_convert_offset)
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
          ns: {tod_ns_high_delay_q, tod_upper_delay_q[1][UPPER_W-1-:INCR_NS_W]},
          frac: {tod_upper_delay_q[1][UPPER_W-INCR_NS_W-1:0], tod_lower_delay_q[2]}
      };
  assign time_regs_incr = count_incr;
  assign time_regs_busy = regs_time_incr_write || regs_time_freq_write || (incr_wait_q != '0) ||
      byte_scale_busy;

endmodule
