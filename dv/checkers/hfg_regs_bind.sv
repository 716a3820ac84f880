// Register checker binding
bind hfg_regs hfg_regs_checker u_hfg_regs_checker (
    .clk                      (clk),
    .rst_n                    (rst_n),
    .apb_psel                 (apb_psel),
    .apb_penable              (apb_penable),
    .apb_pwrite               (apb_pwrite),
    .apb_paddr                (apb_paddr),
    .apb_pwdata               (apb_pwdata),
    .apb_prdata               (apb_prdata),
    .apb_pready               (apb_pready),
    .apb_pslverr              (apb_pslverr),
    .irq                      (irq),
    .regs_class_flow_write    (regs_class_flow_write),
    .regs_time_tod_load       (regs_time_tod_load),
    .regs_time_tod_step       (regs_time_tod_step),
    .regs_pon_pattern_write   (regs_pon_pattern_write),
    .pon_regs_pattern_ready   (pon_regs_pattern_ready),
    .regs_booker_window_write (regs_booker_window_write),
    .regs_booker_window_commit(regs_booker_window_commit)
);
