// Frame outcome property binding
bind hfg_mode_select hfg_formal_props_mode formal_props_mode (
    .clk                   (clk),
    .rst_n                 (rst_n),
    .class_mode_desc_valid (class_mode_desc_valid),
    .class_mode_desc       (class_mode_desc),
    .buffer_mode_tail_valid(buffer_mode_tail_valid),
    .buffer_mode_tail      (buffer_mode_tail),
    .mode_buffer_tail_ready(mode_buffer_tail_ready),
    .result_granted        (result_granted),
    .result_stage          (result_stage),
    .tail_forward          (tail_forward),
    .tail_matched          (tail_matched),
    .head_cut_through      (head_cut_through)
);
