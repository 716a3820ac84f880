// Statistics checker binding
bind hfg_stats hfg_stats_checker u_hfg_stats_checker (
    .clk                  (clk),
    .rst_n                (rst_n),
    .regs_stats_read_valid(regs_stats_read_valid),
    .stats_regs_read_valid(stats_regs_read_valid),
    .stats_regs_free_cells(stats_regs_free_cells),
    .stats_regs_free_low  (stats_regs_free_low)
);
