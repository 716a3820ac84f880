// Cell ownership property binding
bind hfg_free_list hfg_formal_props_free_list formal_props_free_list (
    .clk               (clk),
    .rst_n             (rst_n),
    .writer_free_miss  (writer_free_miss),
    .free_writer_grant (free_writer_grant),
    .free_writer_cell  (free_writer_cell),
    .free_writer_refuse(free_writer_refuse),
    .reader_free_valid (reader_free_valid),
    .reader_free_cell  (reader_free_cell),
    .free_reader_ready (free_reader_ready),
    .walker_free_valid (walker_free_valid),
    .walker_free_cell  (walker_free_cell),
    .free_walker_ready (free_walker_ready),
    .free_cells        (free_cells),
    .offer_valid_q     (offer_valid_q)
);
