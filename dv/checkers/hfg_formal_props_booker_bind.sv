// Booking property binding
bind hfg_booker hfg_formal_props_booker #(
    .BOOK_NS_W(BOOK_NS_W)
) formal_props_booker (
    .clk                     (clk),
    .rst_n                   (rst_n),
    .mode_booker_header_valid(mode_booker_header_valid),
    .mode_booker_header      (mode_booker_header),
    .mode_booker_tail_valid  (mode_booker_tail_valid),
    .mode_booker_tail        (mode_booker_tail),
    .booker_mode_tail_ready  (booker_mode_tail_ready),
    .time_booker_now         (time_booker_now),
    .time_booker_setup       (time_booker_setup),
    .time_booker_byte_time   (time_booker_byte_time),
    .regs_booker_config      (regs_booker_config)
);
