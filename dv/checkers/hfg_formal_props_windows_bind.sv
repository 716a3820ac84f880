// Guarded window property binding
bind hfg_booker hfg_formal_props_windows #(
    .BOOK_NS_W(BOOK_NS_W)
) formal_props_windows (
    .clk                           (clk),
    .rst_n                         (rst_n),
    .time_booker_period            (time_booker_period),
    .regs_booker_config            (regs_booker_config),
    .regs_booker_window_write      (regs_booker_window_write),
    .regs_booker_window_write_data (regs_booker_window_write_data),
    .regs_booker_window_commit     (regs_booker_window_commit),
    .regs_booker_window_commit_data(regs_booker_window_commit_data)
);
