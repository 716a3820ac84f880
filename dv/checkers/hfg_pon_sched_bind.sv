// PON scheduler checker bindings
bind hfg_pon_sched hfg_pon_sched_checker u_hfg_pon_sched_checker (
    .clk                   (clk),
    .rst_n                 (rst_n),
    .regs_pon_pattern_write(regs_pon_pattern_write),
    .pon_regs_pattern_ready(pon_regs_pattern_ready),
    .regs_pon_lead         (regs_pon_lead),
    .time_pon_lt_next      (time_pon_lt_next),
    .pon_req_valid         (pon_req_valid),
    .pon_req_ready         (pon_req_ready),
    .pon_req               (pon_req),
    .pon_stats_late        (pon_stats_late),
    .pon_stats_skip        (pon_stats_skip)
);

bind hfg_pon_table hfg_pon_sched_order_checker u_hfg_pon_sched_order_checker (
    .clk               (clk),
    .rst_n             (rst_n),
    .entry_q           (entry_q),
    .candidate         (candidate),
    .select_onehot     (select_onehot),
    .select_fire       (select_fire),
    .first_q           (first_q),
    .commit_apply      (commit_apply),
    .commit_table_index(commit_table_index),
    .advance2_valid_q  (advance2_valid_q),
    .advance2_index_q  (advance2_index_q),
    .advance_start     (advance_start)
);
