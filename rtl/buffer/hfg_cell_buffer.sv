// Cell buffer manager
module hfg_cell_buffer
  import hfg_pkg::*, hfg_build_pkg::*;
(
    input  logic                             clk,
    input  logic                             rst_n,
    input  logic             [NUM_PORTS-1:0] rx_buffer_valid,
    input  beat_t            [NUM_PORTS-1:0] rx_buffer_beat,
    input  bt_t                              time_buffer_now,
    input  logic             [NUM_PORTS-1:0] class_buffer_runt,
    input  logic             [NUM_PORTS-1:0] mode_buffer_decision_valid,
    input  header_decision_t [NUM_PORTS-1:0] mode_buffer_decision,
    output logic             [NUM_PORTS-1:0] buffer_mode_tap_free,
    output logic             [NUM_PORTS-1:0] buffer_mode_tail_valid,
    output tail_record_t     [NUM_PORTS-1:0] buffer_mode_tail,
    input  logic             [NUM_PORTS-1:0] mode_buffer_tail_ready,
    output cell_count_t                      buffer_free_cells,
    input  logic                             mode_buffer_release_valid,
    input  release_req_t                     mode_buffer_release,
    output logic                             buffer_mode_release_ready,
    input  logic                             booker_buffer_release_valid,
    input  release_req_t                     booker_buffer_release,
    output logic                             buffer_booker_release_ready,
    input  logic             [NUM_PORTS-1:0] launch_buffer_read_valid,
    input  read_req_t        [NUM_PORTS-1:0] launch_buffer_read,
    output logic             [NUM_PORTS-1:0] buffer_launch_read_ready,
    output logic             [NUM_PORTS-1:0] buffer_launch_chunk_valid,
    output read_chunk_t      [NUM_PORTS-1:0] buffer_launch_chunk,
    input  logic             [NUM_PORTS-1:0] launch_buffer_chunk_ready,
    input  logic             [NUM_PORTS-1:0] launch_buffer_tap_attach,
    input  port_t            [NUM_PORTS-1:0] launch_buffer_tap_ingress,
    input  seq_t             [NUM_PORTS-1:0] launch_buffer_tap_seq,
    output logic             [NUM_PORTS-1:0] buffer_launch_tap_valid,
    output beat_t            [NUM_PORTS-1:0] buffer_launch_tap_beat,
    input  logic             [NUM_PORTS-1:0] launch_buffer_tap_ready,
    output logic             [NUM_PORTS-1:0] buffer_launch_tap_tail_seen,
    output logic             [NUM_PORTS-1:0] buffer_launch_tap_tail_bad,
    input  logic             [NUM_PORTS-1:0] launch_buffer_tap_discard,
    output logic             [NUM_PORTS-1:0] buffer_launch_tap_fault,
    output buffer_event_t    [NUM_PORTS-1:0] buffer_stats_event
);

  // Eight frames in flight and eight that left flight before their tail record
  localparam int unsigned FRAME_SLOTS = 16;
  localparam int unsigned CELLS_W = 7;
  localparam int unsigned WALK_SLOTS = 4;
  localparam int unsigned WALK_TAG_W = $clog2(WALK_SLOTS);

  // Rotation and banks
  logic rotation_phase;
  // The current owners go to the bound checker only
  /* verilator lint_off UNUSEDSIGNAL */
  bank_t [NUM_PORTS-1:0] rotation_bank;
  logic [NUM_PORTS-1:0] rotation_owned;
  /* verilator lint_on UNUSEDSIGNAL */
  bank_t [NUM_PORTS-1:0] rotation_next_bank;
  logic [NUM_PORTS-1:0] rotation_next_owned;
  logic [NUM_PORTS-1:0] writer_bank_valid;
  // The writer's own bank goes to the bound checker only
  /* verilator lint_off UNUSEDSIGNAL */
  bank_t [NUM_PORTS-1:0] writer_bank_bank;
  /* verilator lint_on UNUSEDSIGNAL */
  cell_t [NUM_PORTS-1:0] writer_bank_cell;
  chunk_data_t [NUM_PORTS-1:0] writer_bank_data;
  logic [NUM_PORTS-1:0] reader_bank_valid;
  bank_t [NUM_PORTS-1:0] reader_bank_bank;
  cell_t [NUM_PORTS-1:0] reader_bank_cell;
  logic [NUM_PORTS-1:0] bank_reader_grant;
  logic [NUM_PORTS-1:0] bank_reader_valid;
  chunk_data_t [NUM_PORTS-1:0] bank_reader_data;

  hfg_bank_array u_banks (
      .clk                (clk),
      .rst_n              (rst_n),
      .rotation_phase     (rotation_phase),
      .rotation_bank      (rotation_bank),
      .rotation_owned     (rotation_owned),
      .rotation_next_bank (rotation_next_bank),
      .rotation_next_owned(rotation_next_owned),
      .writer_bank_valid  (writer_bank_valid),
      .writer_bank_cell   (writer_bank_cell),
      .writer_bank_data   (writer_bank_data),
      .reader_bank_valid  (reader_bank_valid),
      .reader_bank_bank   (reader_bank_bank),
      .reader_bank_cell   (reader_bank_cell),
      .bank_reader_grant  (bank_reader_grant),
      .bank_reader_valid  (bank_reader_valid),
      .bank_reader_data   (bank_reader_data)
  );

  // Free list
  logic [NUM_PORTS-1:0] writer_free_request;
  logic [NUM_PORTS-1:0] writer_free_miss;
  logic [NUM_PORTS-1:0] free_writer_grant;
  logic [NUM_PORTS-1:0] free_writer_refuse;
  cell_t free_writer_cell;
  logic [NUM_PORTS-1:0] reader_free_valid;
  cell_t [NUM_PORTS-1:0] reader_free_cell;
  logic [NUM_PORTS-1:0] free_reader_ready;
  logic walker_free_valid;
  cell_t walker_free_cell;
  logic free_walker_ready;
  cell_count_t free_cells;

  hfg_free_list u_free_list (
      .clk                (clk),
      .rst_n              (rst_n),
      .writer_free_request(writer_free_request),
      .writer_free_miss   (writer_free_miss),
      .free_writer_grant  (free_writer_grant),
      .free_writer_cell   (free_writer_cell),
      .free_writer_refuse (free_writer_refuse),
      .reader_free_valid  (reader_free_valid),
      .reader_free_cell   (reader_free_cell),
      .free_reader_ready  (free_reader_ready),
      .walker_free_valid  (walker_free_valid),
      .walker_free_cell   (walker_free_cell),
      .free_walker_ready  (free_walker_ready),
      .free_cells         (free_cells)
  );

  // Count the spare cell each writer holds as free, as it belongs to no frame yet
  logic [NUM_PORTS-1:0] writer_spare_valid;
  cell_count_t spare_cells;
  cell_count_t free_cells_q;

  always_comb begin
    spare_cells = '0;
    for (int unsigned port = 0; port < NUM_PORTS; port++) begin
      spare_cells = spare_cells + cell_count_t'(writer_spare_valid[port]);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      free_cells_q <= cell_count_t'(NUM_CELLS);
    end else begin
      free_cells_q <= free_cells + spare_cells;
    end
  end

  assign buffer_free_cells = free_cells_q;

  // Link RAM
  logic [NUM_PORTS-1:0] writer_link_valid;
  cell_t [NUM_PORTS-1:0] writer_link_cell;
  cell_t [NUM_PORTS-1:0] writer_link_next;
  logic [NUM_PORTS-1:0] link_writer_ready;
  logic [NUM_PORTS-1:0] reader_link_valid;
  cell_t [NUM_PORTS-1:0] reader_link_cell;
  logic [NUM_PORTS-1:0] link_reader_ready;
  logic [NUM_PORTS-1:0] link_reader_valid;
  cell_t [NUM_PORTS-1:0] link_reader_next;
  logic walker_link_valid;
  cell_t walker_link_cell;
  logic [WALK_TAG_W-1:0] walker_link_tag;
  logic link_walker_ready;
  logic link_walker_valid;
  cell_t link_walker_next;
  logic [WALK_TAG_W-1:0] link_walker_tag;

  hfg_link_ram #(
      .TAG_W(WALK_TAG_W)
  ) u_link (
      .clk              (clk),
      .rst_n            (rst_n),
      .writer_link_valid(writer_link_valid),
      .writer_link_cell (writer_link_cell),
      .writer_link_next (writer_link_next),
      .link_writer_ready(link_writer_ready),
      .reader_link_valid(reader_link_valid),
      .reader_link_cell (reader_link_cell),
      .link_reader_ready(link_reader_ready),
      .link_reader_valid(link_reader_valid),
      .link_reader_next (link_reader_next),
      .walker_link_valid(walker_link_valid),
      .walker_link_cell (walker_link_cell),
      .walker_link_tag  (walker_link_tag),
      .link_walker_ready(link_walker_ready),
      .link_walker_valid(link_walker_valid),
      .link_walker_next (link_walker_next),
      .link_walker_tag  (link_walker_tag)
  );

  // Drop walker
  hfg_drop_walker #(
      .SLOTS  (WALK_SLOTS),
      .CELLS_W(CELLS_W)
  ) u_walker (
      .clk                  (clk),
      .rst_n                (rst_n),
      .mode_walker_valid    (mode_buffer_release_valid),
      .mode_walker_release  (mode_buffer_release),
      .walker_mode_ready    (buffer_mode_release_ready),
      .booker_walker_valid  (booker_buffer_release_valid),
      .booker_walker_release(booker_buffer_release),
      .walker_booker_ready  (buffer_booker_release_ready),
      .walker_link_valid    (walker_link_valid),
      .walker_link_cell     (walker_link_cell),
      .walker_link_tag      (walker_link_tag),
      .link_walker_ready    (link_walker_ready),
      .link_walker_valid    (link_walker_valid),
      .link_walker_next     (link_walker_next),
      .link_walker_tag      (link_walker_tag),
      .walker_free_valid    (walker_free_valid),
      .walker_free_cell     (walker_free_cell),
      .free_walker_ready    (free_walker_ready)
  );

  // Staging and writer of each ingress port
  logic [NUM_PORTS-1:0][TAP_READERS-1:0] tap_crossbar_busy;
  seq_t [NUM_PORTS-1:0][TAP_READERS-1:0] tap_crossbar_seq;
  logic [NUM_PORTS-1:0][TAP_READERS-1:0] tap_crossbar_attached;
  port_t [NUM_PORTS-1:0][TAP_READERS-1:0] tap_crossbar_egress;
  logic [NUM_PORTS-1:0][TAP_READERS-1:0] tap_crossbar_reserve;
  seq_t [NUM_PORTS-1:0] tap_crossbar_reserve_seq;
  logic [NUM_PORTS-1:0][TAP_READERS-1:0] tap_crossbar_valid;
  beat_t [NUM_PORTS-1:0][TAP_READERS-1:0] tap_crossbar_beat;
  logic [NUM_PORTS-1:0][TAP_READERS-1:0] tap_crossbar_tail_seen;
  logic [NUM_PORTS-1:0][TAP_READERS-1:0] tap_crossbar_tail_bad;
  logic [NUM_PORTS-1:0][TAP_READERS-1:0] tap_crossbar_fault;
  logic [NUM_PORTS-1:0][TAP_READERS-1:0] crossbar_tap_attach;
  port_t [NUM_PORTS-1:0][TAP_READERS-1:0] crossbar_tap_attach_egress;
  logic [NUM_PORTS-1:0][TAP_READERS-1:0] crossbar_tap_ready;
  logic [NUM_PORTS-1:0][TAP_READERS-1:0] crossbar_tap_discard;

  for (genvar port = 0; port < NUM_PORTS; port++) begin : g_ingress
    staging_index_t writer_staging_chunk;
    logic writer_staging_chunk_done;
    logic staging_writer_chunk_valid;
    seq_t staging_writer_chunk_seq;
    logic staging_writer_chunk_last;
    logic staging_writer_chunk_ready;
    chunk_data_t staging_writer_chunk_data;
    seq_t writer_staging_frame_seq;
    logic staging_writer_frame_valid;
    logic staging_writer_frame_cut_through;
    logic staging_writer_frame_overflow;
    logic staging_writer_frame_ended;
    seq_t writer_staging_emit_seq;
    logic writer_staging_emit;
    logic staging_writer_emit_valid;
    logic staging_writer_emit_cut_through;
    logic staging_writer_emit_overflow;
    logic staging_writer_emit_fcs_error;
    frame_len_t staging_writer_emit_length;
    bt_t staging_writer_emit_tail;
    logic staging_stats_tap_fault;
    logic writer_stats_no_cell;
    logic writer_stats_overflow;

    hfg_staging #(
        .FRAME_SLOTS(FRAME_SLOTS)
    ) u_staging (
        .clk                             (clk),
        .rst_n                           (rst_n),
        .rx_staging_valid                (rx_buffer_valid[port]),
        .rx_staging_beat                 (rx_buffer_beat[port]),
        .time_staging_now                (time_buffer_now),
        .class_staging_runt              (class_buffer_runt[port]),
        .mode_staging_decision_valid     (mode_buffer_decision_valid[port]),
        .mode_staging_decision           (mode_buffer_decision[port]),
        .staging_mode_tap_free           (buffer_mode_tap_free[port]),
        .writer_staging_chunk            (writer_staging_chunk),
        .writer_staging_chunk_done       (writer_staging_chunk_done),
        .staging_writer_chunk_valid      (staging_writer_chunk_valid),
        .staging_writer_chunk_seq        (staging_writer_chunk_seq),
        .staging_writer_chunk_last       (staging_writer_chunk_last),
        .staging_writer_chunk_ready      (staging_writer_chunk_ready),
        .staging_writer_chunk_data       (staging_writer_chunk_data),
        .writer_staging_frame_seq        (writer_staging_frame_seq),
        .staging_writer_frame_valid      (staging_writer_frame_valid),
        .staging_writer_frame_cut_through(staging_writer_frame_cut_through),
        .staging_writer_frame_overflow   (staging_writer_frame_overflow),
        .staging_writer_frame_ended      (staging_writer_frame_ended),
        .writer_staging_emit_seq         (writer_staging_emit_seq),
        .writer_staging_emit             (writer_staging_emit),
        .staging_writer_emit_valid       (staging_writer_emit_valid),
        .staging_writer_emit_cut_through (staging_writer_emit_cut_through),
        .staging_writer_emit_overflow    (staging_writer_emit_overflow),
        .staging_writer_emit_fcs_error   (staging_writer_emit_fcs_error),
        .staging_writer_emit_length      (staging_writer_emit_length),
        .staging_writer_emit_tail        (staging_writer_emit_tail),
        .tap_crossbar_busy               (tap_crossbar_busy[port]),
        .tap_crossbar_seq                (tap_crossbar_seq[port]),
        .tap_crossbar_attached           (tap_crossbar_attached[port]),
        .tap_crossbar_egress             (tap_crossbar_egress[port]),
        .tap_crossbar_reserve            (tap_crossbar_reserve[port]),
        .tap_crossbar_reserve_seq        (tap_crossbar_reserve_seq[port]),
        .tap_crossbar_valid              (tap_crossbar_valid[port]),
        .tap_crossbar_beat               (tap_crossbar_beat[port]),
        .tap_crossbar_tail_seen          (tap_crossbar_tail_seen[port]),
        .tap_crossbar_tail_bad           (tap_crossbar_tail_bad[port]),
        .tap_crossbar_fault              (tap_crossbar_fault[port]),
        .crossbar_tap_attach             (crossbar_tap_attach[port]),
        .crossbar_tap_attach_egress      (crossbar_tap_attach_egress[port]),
        .crossbar_tap_ready              (crossbar_tap_ready[port]),
        .crossbar_tap_discard            (crossbar_tap_discard[port]),
        .staging_stats_tap_fault         (staging_stats_tap_fault)
    );

    hfg_cell_writer #(
        .PORT       (port),
        .FRAME_SLOTS(FRAME_SLOTS),
        .CELLS_W    (CELLS_W)
    ) u_writer (
        .clk                             (clk),
        .rst_n                           (rst_n),
        .rotation_writer_phase           (rotation_phase),
        .rotation_writer_next_bank       (rotation_next_bank[port]),
        .rotation_writer_next_owned      (rotation_next_owned[port]),
        .writer_staging_chunk            (writer_staging_chunk),
        .writer_staging_chunk_done       (writer_staging_chunk_done),
        .staging_writer_chunk_valid      (staging_writer_chunk_valid),
        .staging_writer_chunk_seq        (staging_writer_chunk_seq),
        .staging_writer_chunk_last       (staging_writer_chunk_last),
        .staging_writer_chunk_ready      (staging_writer_chunk_ready),
        .staging_writer_chunk_data       (staging_writer_chunk_data),
        .writer_staging_frame_seq        (writer_staging_frame_seq),
        .staging_writer_frame_valid      (staging_writer_frame_valid),
        .staging_writer_frame_cut_through(staging_writer_frame_cut_through),
        .staging_writer_frame_overflow   (staging_writer_frame_overflow),
        .staging_writer_frame_ended      (staging_writer_frame_ended),
        .writer_staging_emit_seq         (writer_staging_emit_seq),
        .writer_staging_emit             (writer_staging_emit),
        .staging_writer_emit_valid       (staging_writer_emit_valid),
        .staging_writer_emit_cut_through (staging_writer_emit_cut_through),
        .staging_writer_emit_overflow    (staging_writer_emit_overflow),
        .staging_writer_emit_fcs_error   (staging_writer_emit_fcs_error),
        .staging_writer_emit_length      (staging_writer_emit_length),
        .staging_writer_emit_tail        (staging_writer_emit_tail),
        .writer_free_request             (writer_free_request[port]),
        .writer_spare_valid              (writer_spare_valid[port]),
        .writer_free_miss                (writer_free_miss[port]),
        .free_writer_grant               (free_writer_grant[port]),
        .free_writer_cell                (free_writer_cell),
        .free_writer_refuse              (free_writer_refuse[port]),
        .writer_link_valid               (writer_link_valid[port]),
        .writer_link_cell                (writer_link_cell[port]),
        .writer_link_next                (writer_link_next[port]),
        .link_writer_ready               (link_writer_ready[port]),
        .writer_bank_valid               (writer_bank_valid[port]),
        .writer_bank_bank                (writer_bank_bank[port]),
        .writer_bank_cell                (writer_bank_cell[port]),
        .writer_bank_data                (writer_bank_data[port]),
        .writer_mode_tail_valid          (buffer_mode_tail_valid[port]),
        .writer_mode_tail                (buffer_mode_tail[port]),
        .mode_writer_tail_ready          (mode_buffer_tail_ready[port]),
        .writer_stats_no_cell            (writer_stats_no_cell),
        .writer_stats_overflow           (writer_stats_overflow)
    );

    assign buffer_stats_event[port].no_cell_drop = writer_stats_no_cell;
    assign buffer_stats_event[port].overflow_drop = writer_stats_overflow;
    assign buffer_stats_event[port].tap_fault = staging_stats_tap_fault;
  end

  // Taps to egress ports
  hfg_tap_crossbar u_crossbar (
      .clk                        (clk),
      .rst_n                      (rst_n),
      .tap_crossbar_busy          (tap_crossbar_busy),
      .tap_crossbar_seq           (tap_crossbar_seq),
      .tap_crossbar_attached      (tap_crossbar_attached),
      .tap_crossbar_egress        (tap_crossbar_egress),
      .tap_crossbar_reserve       (tap_crossbar_reserve),
      .tap_crossbar_reserve_seq   (tap_crossbar_reserve_seq),
      .tap_crossbar_valid         (tap_crossbar_valid),
      .tap_crossbar_beat          (tap_crossbar_beat),
      .tap_crossbar_tail_seen     (tap_crossbar_tail_seen),
      .tap_crossbar_tail_bad      (tap_crossbar_tail_bad),
      .tap_crossbar_fault         (tap_crossbar_fault),
      .crossbar_tap_attach        (crossbar_tap_attach),
      .crossbar_tap_attach_egress (crossbar_tap_attach_egress),
      .crossbar_tap_ready         (crossbar_tap_ready),
      .crossbar_tap_discard       (crossbar_tap_discard),
      .launch_buffer_tap_attach   (launch_buffer_tap_attach),
      .launch_buffer_tap_ingress  (launch_buffer_tap_ingress),
      .launch_buffer_tap_seq      (launch_buffer_tap_seq),
      .buffer_launch_tap_valid    (buffer_launch_tap_valid),
      .buffer_launch_tap_beat     (buffer_launch_tap_beat),
      .launch_buffer_tap_ready    (launch_buffer_tap_ready),
      .buffer_launch_tap_tail_seen(buffer_launch_tap_tail_seen),
      .buffer_launch_tap_tail_bad (buffer_launch_tap_tail_bad),
      .launch_buffer_tap_discard  (launch_buffer_tap_discard),
      .buffer_launch_tap_fault    (buffer_launch_tap_fault)
  );

  // Cell reader of each egress port
  for (genvar port = 0; port < NUM_PORTS; port++) begin : g_egress
    hfg_cell_reader u_reader (
        .clk                       (clk),
        .rst_n                     (rst_n),
        .launch_reader_valid       (launch_buffer_read_valid[port]),
        .launch_reader_req         (launch_buffer_read[port]),
        .reader_launch_ready       (buffer_launch_read_ready[port]),
        .reader_launch_chunk_valid (buffer_launch_chunk_valid[port]),
        .reader_launch_chunk       (buffer_launch_chunk[port]),
        .launch_reader_chunk_ready (launch_buffer_chunk_ready[port]),
        .rotation_reader_phase     (rotation_phase),
        .rotation_reader_next_bank (rotation_next_bank[port]),
        .rotation_reader_next_owned(rotation_next_owned[port]),
        .reader_bank_valid         (reader_bank_valid[port]),
        .reader_bank_bank          (reader_bank_bank[port]),
        .reader_bank_cell          (reader_bank_cell[port]),
        .bank_reader_grant         (bank_reader_grant[port]),
        .bank_reader_valid         (bank_reader_valid[port]),
        .bank_reader_data          (bank_reader_data[port]),
        .reader_link_valid         (reader_link_valid[port]),
        .reader_link_cell          (reader_link_cell[port]),
        .link_reader_ready         (link_reader_ready[port]),
        .link_reader_valid         (link_reader_valid[port]),
        .link_reader_next          (link_reader_next[port]),
        .reader_free_valid         (reader_free_valid[port]),
        .reader_free_cell          (reader_free_cell[port]),
        .free_reader_ready         (free_reader_ready[port])
    );
  end

endmodule
