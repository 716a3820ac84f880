// RX admission checker binding
bind hfg_rx_admit hfg_classifier_admit_checker #(
    .FRAME_LIMIT(FRAME_LIMIT),
    .HOLD_CYCLES(HOLD_CYCLES),
    .LATE_CYCLES(HOLD_CYCLES - 1)
) u_hfg_classifier_admit_checker (
    .clk                    (clk),
    .rst_n                  (rst_n),
    .rx_admit_valid         (admit_class_rx_valid),
    .rx_admit_last          (rx_admit_last),
    .class_admit_runt       (class_admit_runt),
    .mode_admit_context_free(mode_admit_context_free),
    .admit_credit           (admit_credit),
    .admit_core_valid       (admit_core_valid),
    .admit_class_drop       (admit_class_drop)
);
