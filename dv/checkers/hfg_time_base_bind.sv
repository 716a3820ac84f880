// Time base checker binding
bind hfg_time_base hfg_time_base_checker u_hfg_time_base_checker (
    .clk                    (clk),
    .rst_n                  (rst_n),
    .regs_time_convert_valid(regs_time_convert_valid),
    .regs_time_convert_tod  (regs_time_convert_tod),
    .time_regs_convert_ready(time_regs_convert_ready),
    .time_regs_convert_valid(time_regs_convert_valid),
    .pon_time_convert_valid (pon_time_convert_valid),
    .pon_time_convert_tod   (pon_time_convert_tod),
    .time_pon_convert_ready (time_pon_convert_ready),
    .time_pon_convert_valid (time_pon_convert_valid),
    .count_incr             (count_incr),
    .lt_lead                (lt_lead),
    .load_arm_q             (load_arm_q),
    .step_arm_q             (step_arm_q),
    .time_lt                (time_lt),
    .time_lt_next           (time_lt_next),
    .time_bt_now            (time_bt_now),
    .time_bt_setup          (time_bt_setup),
    .time_bt_period         (time_bt_period),
    .time_tod               (time_tod)
);
