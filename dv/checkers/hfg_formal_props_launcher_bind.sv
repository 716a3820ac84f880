// Launch time property binding
bind hfg_launch_port hfg_formal_props_launcher #(
    .BOOK_NS_W(BOOK_NS_W)
) formal_props_launcher (
    .clk             (clk),
    .rst_n           (rst_n),
    .time_launch_lt  (time_launch_lt),
    .launch          (launch),
    .head            (head),
    .head_index      (head_index),
    .intake          (intake),
    .intake_index    (intake_index),
    .slots           (queue.slot_q),
    .launch_tx_tvalid(launch_tx_tvalid),
    .tx_launch_tready(tx_launch_tready),
    .launch_tx_tlast (launch_tx_tlast)
);
