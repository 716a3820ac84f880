// Ingress classifier checker binding
bind hfg_classifier hfg_classifier_checker u_hfg_classifier_checker (
    .clk                  (clk),
    .rst_n                (rst_n),
    .rx_class_valid       (rx_class_valid),
    .admit_class_valid    (admit_class_valid),
    .admit_class_drop     (admit_class_drop),
    .rx_class_beat        (rx_class_beat),
    .rx_class_sfd         (rx_class_sfd),
    .time_class_now       (time_class_now),
    .time_class_byte_time (time_class_byte_time),
    .regs_class_config    (regs_class_config),
    .regs_class_flow_write(regs_class_flow_write),
    .regs_class_flow_index(regs_class_flow_index),
    .regs_class_flow_entry(regs_class_flow_entry),
    .class_mode_desc_valid(class_mode_desc_valid),
    .class_mode_desc      (class_mode_desc),
    .class_buffer_runt    (class_buffer_runt),
    .class_stats_event    (class_stats_event)
);

bind hfg_header_queue hfg_classifier_queue_checker u_hfg_classifier_queue_checker (
    .clk                (clk),
    .rst_n              (rst_n),
    .push_pointer_q     (push_pointer_q),
    .issue_pointer_q    (issue_pointer_q),
    .release_pointer_q  (release_pointer_q),
    .overflow_count_q   (overflow_count_q),
    .parser_queue_push  (parser_queue_push),
    .push_record        (push_record),
    .push_overflow      (push_overflow),
    .arbiter_queue_issue(arbiter_queue_issue),
    .class_queue_release(class_queue_release)
);

bind hfg_flow_table hfg_classifier_table_checker u_hfg_classifier_table_checker (
    .clk             (clk),
    .rst_n           (rst_n),
    .hit_s1          (hit_s1),
    .index_s1        (index_s1),
    .copy_s1_q       (copy_s1_q),
    .active_q        (active_q),
    .maintain_enable (maintain_enable),
    .maintain_address(maintain_address),
    .ram_enable      (ram_enable),
    .ram_write       (ram_write),
    .ram_address     (ram_address),
    .commit_state_q  (commit_state_q),
    .commit_pending_q(commit_pending_q),
    .commit_start    (commit_start),
    .write_new       (write_new),
    .write_copy      (write_copy),
    .sweep_start     (sweep_start),
    .rate_valid      (rate_valid),
    .rate_tag        (rate_tag),
    .regs_table_write(regs_table_write)
);
