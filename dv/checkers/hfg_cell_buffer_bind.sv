// Cell buffer checker binding
bind hfg_cell_buffer hfg_cell_buffer_checker cell_buffer_checker (
    .clk                        (clk),
    .rst_n                      (rst_n),
    .rotation_phase             (rotation_phase),
    .rotation_bank              (rotation_bank),
    .rotation_owned             (rotation_owned),
    .writer_bank_valid          (writer_bank_valid),
    .writer_bank_bank           (writer_bank_bank),
    .reader_bank_valid          (reader_bank_valid),
    .reader_bank_bank           (reader_bank_bank),
    .bank_reader_grant          (bank_reader_grant),
    .bank_reader_valid          (bank_reader_valid),
    .free_writer_grant          (free_writer_grant),
    .free_writer_cell           (free_writer_cell),
    .reader_free_valid          (reader_free_valid),
    .reader_free_cell           (reader_free_cell),
    .free_reader_ready          (free_reader_ready),
    .walker_free_valid          (walker_free_valid),
    .walker_free_cell           (walker_free_cell),
    .free_walker_ready          (free_walker_ready),
    .buffer_free_cells          (buffer_free_cells),
    .free_cells                 (free_cells),
    .rx_buffer_valid            (rx_buffer_valid),
    .rx_buffer_beat             (rx_buffer_beat),
    .mode_buffer_decision_valid (mode_buffer_decision_valid),
    .mode_buffer_decision       (mode_buffer_decision),
    .buffer_mode_tap_free       (buffer_mode_tap_free),
    .buffer_mode_tail_valid     (buffer_mode_tail_valid),
    .buffer_mode_tail           (buffer_mode_tail),
    .mode_buffer_tail_ready     (mode_buffer_tail_ready),
    .mode_buffer_release_valid  (mode_buffer_release_valid),
    .mode_buffer_release        (mode_buffer_release),
    .buffer_mode_release_ready  (buffer_mode_release_ready),
    .booker_buffer_release_valid(booker_buffer_release_valid),
    .booker_buffer_release      (booker_buffer_release),
    .buffer_booker_release_ready(buffer_booker_release_ready),
    .buffer_launch_tap_valid    (buffer_launch_tap_valid),
    .buffer_launch_tap_beat     (buffer_launch_tap_beat),
    .launch_buffer_tap_ready    (launch_buffer_tap_ready),
    .buffer_launch_chunk_valid  (buffer_launch_chunk_valid),
    .buffer_launch_chunk        (buffer_launch_chunk),
    .launch_buffer_chunk_ready  (launch_buffer_chunk_ready)
);

bind hfg_free_list hfg_cell_buffer_free_checker #(
    .PACK         (PACK),
    .CACHE        (CACHE),
    .WORDS        (WORDS),
    .CACHE_COUNT_W(CACHE_COUNT_W),
    .WORD_COUNT_W (WORD_COUNT_W)
) free_checker (
    .clk                (clk),
    .rst_n              (rst_n),
    .head_count_q       (head_count_q),
    .tail_count_q       (tail_count_q),
    .word_count_q       (word_count_q),
    .head_pop           (head_pop),
    .bypass_pop         (bypass_pop),
    .read_issue         (read_issue),
    .read_busy_q        (read_busy_q),
    .spill              (spill),
    .release_accept     (release_accept),
    .take               (take),
    .offer_valid_q      (offer_valid_q),
    .fill_q             (fill_q),
    .free_count_q       (free_count_q),
    .writer_free_request(writer_free_request),
    .writer_free_miss   (writer_free_miss),
    .free_writer_grant  (free_writer_grant),
    .free_writer_refuse (free_writer_refuse),
    .promised_q         (promised_q)
);

bind hfg_free_list hfg_cell_buffer_cover cell_buffer_cover (
    .clk               (clk),
    .rst_n             (rst_n),
    .claim_promise     (claim_promise),
    .free_writer_refuse(free_writer_refuse),
    .promised_q        (promised_q)
);

bind hfg_cell_writer hfg_cell_writer_checker #(
    .PORT(PORT)
) writer_checker (
    .clk               (clk),
    .rst_n             (rst_n),
    .miss              (miss),
    .first_chunk       (first_chunk),
    .write             (write),
    .finish            (finish),
    .target_bank       (target_bank),
    .writer_free_miss  (writer_free_miss),
    .free_writer_grant (free_writer_grant),
    .free_writer_refuse(free_writer_refuse)
);

bind hfg_staging hfg_cell_buffer_staging_checker #(
    .FRAME_SLOTS(FRAME_SLOTS)
) staging_checker (
    .clk                        (clk),
    .rst_n                      (rst_n),
    .used                       (used),
    .full                       (full),
    .allocate                   (allocate),
    .head_release               (head_release),
    .start                      (start),
    .runt                       (runt),
    .runt_rollback              (runt_rollback),
    .drop_q                     (drop_q),
    .beat_q                     (beat_q),
    .allocate_q                 (allocate_q),
    .chunk_q                    (chunk_q),
    .rx_slot                    (rx_slot),
    .slot_valid                 (slot_valid),
    .writer_staging_emit        (writer_staging_emit),
    .emit_slot                  (emit_slot),
    .mode_staging_decision_valid(mode_staging_decision_valid),
    .decision_slot              (decision_slot),
    .reserve                    (reserve),
    .tap_busy                   (tap_busy),
    .no_reader                  (no_reader)
);
