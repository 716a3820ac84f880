// Highlander-FHGW top level
module hfg_top
  import hfg_pkg::*;
  import hfg_time_pkg::*;
  import hfg_regs_pkg::*;
  import hfg_pon_pkg::*;
  import hfg_booker_pkg::*;
#(
    // Test only: a narrower booking time wraps in reach of a simulation
    parameter int unsigned BOOK_NS_W = BT_NS_W
) (
    input logic clk,
    input logic rst_n,

    // MAC RX
    input  logic [NUM_PORTS-1:0]             rx_tvalid,
    output logic [NUM_PORTS-1:0]             rx_tready,
    input  logic [NUM_PORTS-1:0][BEAT_W-1:0] rx_tdata,
    input  logic [NUM_PORTS-1:0][KEEP_W-1:0] rx_tkeep,
    input  logic [NUM_PORTS-1:0]             rx_tlast,
    input  logic [NUM_PORTS-1:0]             rx_fcs_error,
    input  ts_t  [NUM_PORTS-1:0]             rx_sfd_ts,

    // MAC TX
    output logic [NUM_PORTS-1:0]             tx_tvalid,
    input  logic [NUM_PORTS-1:0]             tx_tready,
    output logic [NUM_PORTS-1:0][BEAT_W-1:0] tx_tdata,
    output logic [NUM_PORTS-1:0][KEEP_W-1:0] tx_tkeep,
    output logic [NUM_PORTS-1:0]             tx_tlast,

    // Time export
    output ts_t mac_lt,

    // PON grant requests
    output logic       pon_req_valid,
    input  logic       pon_req_ready,
    output grant_req_t pon_req,

    // APB4
    input  logic                  apb_psel,
    input  logic                  apb_penable,
    input  logic                  apb_pwrite,
    input  logic [APB_ADDR_W-1:0] apb_paddr,
    input  logic [APB_DATA_W-1:0] apb_pwdata,
    input  logic [           3:0] apb_pstrb,
    input  logic [           2:0] apb_pprot,
    output logic [APB_DATA_W-1:0] apb_prdata,
    output logic                  apb_pready,
    output logic                  apb_pslverr,

    output logic irq
);

  // Reset synchronizer
  logic reset_core_n;

  hfg_reset_sync u_reset_sync (
      .clk       (clk),
      .rst_n     (rst_n),
      .rst_sync_n(reset_core_n)
  );

  // RX acceptance
  logic  [NUM_PORTS-1:0] rx_accept_valid;
  logic  [NUM_PORTS-1:0] rx_core_valid;
  logic  [NUM_PORTS-1:0] rx_core_fcs_error;
  beat_t [NUM_PORTS-1:0] rx_core_beat;
  logic  [NUM_PORTS-1:0] admit_class_drop;
  logic  [NUM_PORTS-1:0] class_buffer_runt;
  logic  [NUM_PORTS-1:0] mode_admit_context_free;

  // Admit whole frames while their ingress has room for them in flight
  hfg_rx_admit u_rx_admit (
      .clk                    (clk),
      .rst_n                  (reset_core_n),
      .rx_admit_valid         (rx_tvalid),
      .rx_admit_last          (rx_tlast),
      .rx_admit_fcs_error     (rx_fcs_error),
      .class_admit_runt       (class_buffer_runt),
      .mode_admit_context_free(mode_admit_context_free),
      .admit_rx_ready         (rx_tready),
      .admit_class_rx_valid   (rx_accept_valid),
      .admit_core_valid       (rx_core_valid),
      .admit_core_fcs_error   (rx_core_fcs_error),
      .admit_class_drop       (admit_class_drop)
  );

  // RX beats to the classifier and the cell buffer
  always_comb begin
    for (int port = 0; port < NUM_PORTS; port++) begin
      rx_core_beat[port].data      = rx_tdata[port];
      rx_core_beat[port].keep      = rx_tkeep[port];
      rx_core_beat[port].last      = rx_tlast[port];
      rx_core_beat[port].fcs_error = rx_core_fcs_error[port];
    end
  end

  // One bit per ingress port
  typedef logic [NUM_PORTS-1:0] port_mask_t;

  // Time base outputs
  lt_t                                           time_lt;
  lt_t                                           time_lt_next;
  bt_t                                           time_bt_now;
  bt_t                                           time_bt_next;
  bt_t                                           time_bt_setup;
  bt_t                                           time_bt_period;
  byte_time_t        [NUM_PORTS-1:0]             time_byte_time;
  tod_t                                          time_tod;

  // Register outputs
  config_t                                       regs_config;
  logic                                          regs_class_flow_write;
  flow_t                                         regs_class_flow_index;
  flow_entry_t                                   regs_class_flow_entry;

  // Classifier to mode selector
  logic                                          class_mode_desc_valid;
  ingress_desc_t                                 class_mode_desc;
  classifier_event_t [NUM_PORTS-1:0]             class_stats_event;

  // Mode selector and cell buffer
  logic              [NUM_PORTS-1:0]             mode_buffer_decision_valid;
  header_decision_t  [NUM_PORTS-1:0]             mode_buffer_decision;
  logic              [NUM_PORTS-1:0]             buffer_mode_tap_free;
  logic              [NUM_PORTS-1:0]             buffer_mode_tail_valid;
  tail_record_t      [NUM_PORTS-1:0]             buffer_mode_tail;
  logic              [NUM_PORTS-1:0]             mode_buffer_tail_ready;
  cell_count_t                                   buffer_free_cells;
  logic                                          mode_buffer_release_valid;
  release_req_t                                  mode_buffer_release;
  logic                                          buffer_mode_release_ready;
  mode_event_t       [NUM_PORTS-1:0]             mode_stats_event;

  // Mode selector and booker
  logic                                          mode_booker_header_valid;
  book_req_t                                     mode_booker_header;
  logic                                          booker_mode_header_result_valid;
  header_result_t                                booker_mode_header_result;
  logic              [NUM_PORTS-1:0]             mode_booker_tail_valid;
  book_req_t         [NUM_PORTS-1:0]             mode_booker_tail;
  logic              [NUM_PORTS-1:0]             booker_mode_tail_ready;
  logic              [NUM_PORTS-1:0]             booker_mode_tail_drop;
  port_mask_t        [NUM_PORTS-1:0]             booker_mode_tail_done;

  // Booker, cell buffer and launcher
  logic              [NUM_PORTS-1:0]             booker_launch_valid;
  departure_t        [NUM_PORTS-1:0]             booker_launch_departure;
  logic              [NUM_PORTS-1:0]             launch_booker_ready;
  logic                                          booker_buffer_release_valid;
  release_req_t                                  booker_buffer_release;
  logic                                          buffer_booker_release_ready;
  booker_event_t     [NUM_PORTS-1:0]             booker_stats_event;

  // Launcher and cell buffer
  logic              [NUM_PORTS-1:0]             launch_buffer_read_valid;
  read_req_t         [NUM_PORTS-1:0]             launch_buffer_read;
  logic              [NUM_PORTS-1:0]             buffer_launch_read_ready;
  logic              [NUM_PORTS-1:0]             buffer_launch_chunk_valid;
  read_chunk_t       [NUM_PORTS-1:0]             buffer_launch_chunk;
  logic              [NUM_PORTS-1:0]             launch_buffer_chunk_ready;
  logic              [NUM_PORTS-1:0]             launch_buffer_tap_attach;
  port_t             [NUM_PORTS-1:0]             launch_buffer_tap_ingress;
  seq_t              [NUM_PORTS-1:0]             launch_buffer_tap_seq;
  logic              [NUM_PORTS-1:0]             buffer_launch_tap_valid;
  beat_t             [NUM_PORTS-1:0]             buffer_launch_tap_beat;
  logic              [NUM_PORTS-1:0]             launch_buffer_tap_ready;
  logic              [NUM_PORTS-1:0]             buffer_launch_tap_tail_seen;
  logic              [NUM_PORTS-1:0]             buffer_launch_tap_tail_bad;
  logic              [NUM_PORTS-1:0]             launch_buffer_tap_discard;
  logic              [NUM_PORTS-1:0]             buffer_launch_tap_fault;
  buffer_event_t     [NUM_PORTS-1:0]             buffer_stats_event;
  launcher_event_t   [NUM_PORTS-1:0]             launch_stats_event;

  // Launcher TX
  logic              [NUM_PORTS-1:0]             launch_tx_tvalid;
  logic              [NUM_PORTS-1:0][BEAT_W-1:0] launch_tx_tdata;
  logic              [NUM_PORTS-1:0][KEEP_W-1:0] launch_tx_tkeep;
  logic              [NUM_PORTS-1:0]             launch_tx_tlast;

  // Ingress classifier
  hfg_classifier u_classifier (
      .clk                  (clk),
      .rst_n                (reset_core_n),
      .rx_class_valid       (rx_accept_valid),
      .admit_class_valid    (rx_core_valid),
      .admit_class_drop     (admit_class_drop),
      .rx_class_beat        (rx_core_beat),
      .rx_class_sfd         (rx_sfd_ts),
      .time_class_now       (time_bt_now),
      .time_class_byte_time (time_byte_time),
      .regs_class_config    (regs_config),
      .regs_class_flow_write(regs_class_flow_write),
      .regs_class_flow_index(regs_class_flow_index),
      .regs_class_flow_entry(regs_class_flow_entry),
      .class_mode_desc_valid(class_mode_desc_valid),
      .class_mode_desc      (class_mode_desc),
      .class_buffer_runt    (class_buffer_runt),
      .class_stats_event    (class_stats_event)
  );

  // Cell buffer manager
  hfg_cell_buffer u_cell_buffer (
      .clk                        (clk),
      .rst_n                      (reset_core_n),
      .rx_buffer_valid            (rx_core_valid),
      .rx_buffer_beat             (rx_core_beat),
      .time_buffer_now            (time_bt_now),
      .class_buffer_runt          (class_buffer_runt),
      .mode_buffer_decision_valid (mode_buffer_decision_valid),
      .mode_buffer_decision       (mode_buffer_decision),
      .buffer_mode_tap_free       (buffer_mode_tap_free),
      .buffer_mode_tail_valid     (buffer_mode_tail_valid),
      .buffer_mode_tail           (buffer_mode_tail),
      .mode_buffer_tail_ready     (mode_buffer_tail_ready),
      .buffer_free_cells          (buffer_free_cells),
      .mode_buffer_release_valid  (mode_buffer_release_valid),
      .mode_buffer_release        (mode_buffer_release),
      .buffer_mode_release_ready  (buffer_mode_release_ready),
      .booker_buffer_release_valid(booker_buffer_release_valid),
      .booker_buffer_release      (booker_buffer_release),
      .buffer_booker_release_ready(buffer_booker_release_ready),
      .launch_buffer_read_valid   (launch_buffer_read_valid),
      .launch_buffer_read         (launch_buffer_read),
      .buffer_launch_read_ready   (buffer_launch_read_ready),
      .buffer_launch_chunk_valid  (buffer_launch_chunk_valid),
      .buffer_launch_chunk        (buffer_launch_chunk),
      .launch_buffer_chunk_ready  (launch_buffer_chunk_ready),
      .launch_buffer_tap_attach   (launch_buffer_tap_attach),
      .launch_buffer_tap_ingress  (launch_buffer_tap_ingress),
      .launch_buffer_tap_seq      (launch_buffer_tap_seq),
      .buffer_launch_tap_valid    (buffer_launch_tap_valid),
      .buffer_launch_tap_beat     (buffer_launch_tap_beat),
      .launch_buffer_tap_ready    (launch_buffer_tap_ready),
      .buffer_launch_tap_tail_seen(buffer_launch_tap_tail_seen),
      .buffer_launch_tap_tail_bad (buffer_launch_tap_tail_bad),
      .launch_buffer_tap_discard  (launch_buffer_tap_discard),
      .buffer_launch_tap_fault    (buffer_launch_tap_fault),
      .buffer_stats_event         (buffer_stats_event)
  );

  // Mode selector
  hfg_mode_select u_mode_select (
      .clk                            (clk),
      .rst_n                          (reset_core_n),
      .class_mode_desc_valid          (class_mode_desc_valid),
      .class_mode_desc                (class_mode_desc),
      .buffer_mode_tail_valid         (buffer_mode_tail_valid),
      .buffer_mode_tail               (buffer_mode_tail),
      .mode_buffer_tail_ready         (mode_buffer_tail_ready),
      .mode_admit_context_free        (mode_admit_context_free),
      .buffer_mode_tap_free           (buffer_mode_tap_free),
      .buffer_free_cells              (buffer_free_cells),
      .regs_mode_config               (regs_config),
      .mode_buffer_decision_valid     (mode_buffer_decision_valid),
      .mode_buffer_decision           (mode_buffer_decision),
      .mode_booker_header_valid       (mode_booker_header_valid),
      .mode_booker_header             (mode_booker_header),
      .booker_mode_header_result_valid(booker_mode_header_result_valid),
      .booker_mode_header_result      (booker_mode_header_result),
      .mode_booker_tail_valid         (mode_booker_tail_valid),
      .mode_booker_tail               (mode_booker_tail),
      .booker_mode_tail_ready         (booker_mode_tail_ready),
      .booker_mode_tail_drop          (booker_mode_tail_drop),
      .booker_mode_tail_done          (booker_mode_tail_done),
      .mode_buffer_release_valid      (mode_buffer_release_valid),
      .mode_buffer_release            (mode_buffer_release),
      .buffer_mode_release_ready      (buffer_mode_release_ready),
      .mode_stats_event               (mode_stats_event)
  );

  // Register block to booker windows
  logic                           regs_booker_window_write;
  window_write_t                  regs_booker_window_write_data;
  logic                           regs_booker_window_commit;
  window_commit_t                 regs_booker_window_commit_data;
  logic           [NUM_PORTS-1:0] booker_regs_window_pending;

  // Egress slot booker
  hfg_booker #(
      .BOOK_NS_W(BOOK_NS_W)
  ) u_booker (
      .clk                            (clk),
      .rst_n                          (reset_core_n),
      .mode_booker_header_valid       (mode_booker_header_valid),
      .mode_booker_header             (mode_booker_header),
      .booker_mode_header_result_valid(booker_mode_header_result_valid),
      .booker_mode_header_result      (booker_mode_header_result),
      .mode_booker_tail_valid         (mode_booker_tail_valid),
      .mode_booker_tail               (mode_booker_tail),
      .booker_mode_tail_ready         (booker_mode_tail_ready),
      .booker_mode_tail_drop          (booker_mode_tail_drop),
      .booker_mode_tail_done          (booker_mode_tail_done),
      .time_booker_now                (time_bt_now),
      .time_booker_setup              (time_bt_setup),
      .time_booker_period             (time_bt_period),
      .time_booker_byte_time          (time_byte_time),
      .regs_booker_config             (regs_config),
      .regs_booker_window_write       (regs_booker_window_write),
      .regs_booker_window_write_data  (regs_booker_window_write_data),
      .regs_booker_window_commit      (regs_booker_window_commit),
      .regs_booker_window_commit_data (regs_booker_window_commit_data),
      .booker_regs_window_pending     (booker_regs_window_pending),
      .booker_launch_valid            (booker_launch_valid),
      .booker_launch_departure        (booker_launch_departure),
      .launch_booker_ready            (launch_booker_ready),
      .booker_buffer_release_valid    (booker_buffer_release_valid),
      .booker_buffer_release          (booker_buffer_release),
      .buffer_booker_release_ready    (buffer_booker_release_ready),
      .booker_stats_event             (booker_stats_event)
  );

  // Egress launcher
  hfg_launcher #(
      .BOOK_NS_W(BOOK_NS_W)
  ) u_launcher (
      .clk                        (clk),
      .rst_n                      (reset_core_n),
      .booker_launch_valid        (booker_launch_valid),
      .booker_launch_departure    (booker_launch_departure),
      .launch_booker_ready        (launch_booker_ready),
      .launch_buffer_read_valid   (launch_buffer_read_valid),
      .launch_buffer_read         (launch_buffer_read),
      .buffer_launch_read_ready   (buffer_launch_read_ready),
      .buffer_launch_chunk_valid  (buffer_launch_chunk_valid),
      .buffer_launch_chunk        (buffer_launch_chunk),
      .launch_buffer_chunk_ready  (launch_buffer_chunk_ready),
      .launch_buffer_tap_attach   (launch_buffer_tap_attach),
      .launch_buffer_tap_ingress  (launch_buffer_tap_ingress),
      .launch_buffer_tap_seq      (launch_buffer_tap_seq),
      .buffer_launch_tap_valid    (buffer_launch_tap_valid),
      .buffer_launch_tap_beat     (buffer_launch_tap_beat),
      .launch_buffer_tap_ready    (launch_buffer_tap_ready),
      .buffer_launch_tap_tail_seen(buffer_launch_tap_tail_seen),
      .buffer_launch_tap_tail_bad (buffer_launch_tap_tail_bad),
      .launch_buffer_tap_discard  (launch_buffer_tap_discard),
      .buffer_launch_tap_fault    (buffer_launch_tap_fault),
      .time_launch_lt             (time_lt),
      .time_launch_lt_next        (time_lt_next),
      .time_launch_bt_next        (time_bt_next),
      .time_launch_byte_time      (time_byte_time),
      .regs_launch_config         (regs_config),
      .launch_tx_tvalid           (launch_tx_tvalid),
      .tx_launch_tready           (tx_tready),
      .launch_tx_tdata            (launch_tx_tdata),
      .launch_tx_tkeep            (launch_tx_tkeep),
      .launch_tx_tlast            (launch_tx_tlast),
      .launch_stats_event         (launch_stats_event)
  );

  // TX outputs
  assign tx_tvalid = launch_tx_tvalid;
  assign tx_tdata  = launch_tx_tdata;
  assign tx_tkeep  = launch_tx_tkeep;
  assign tx_tlast  = launch_tx_tlast;

  // Register block to time base
  byte_time_t     [                      NUM_PORTS-1:0] regs_time_byte_time;
  logic           [                      NUM_PORTS-1:0] regs_time_byte_time_write;
  incr_t                                                regs_time_incr;
  logic                                                 regs_time_incr_write;
  freq_t                                                regs_time_freq;
  logic                                                 regs_time_freq_write;
  logic                                                 regs_time_tod_load;
  tod_t                                                 regs_time_tod_load_value;
  logic                                                 regs_time_tod_step;
  tod_step_t                                            regs_time_tod_step_value;
  logic                                                 regs_time_convert_valid;
  tod_t                                                 regs_time_convert_tod;
  logic                                                 time_regs_convert_ready;
  logic                                                 time_regs_convert_valid;
  lt_t                                                  time_regs_convert_lt;
  logic                                                 time_regs_convert_error;
  fine_incr_t                                           time_regs_incr;
  logic                                                 time_regs_busy;

  // Register block and statistics
  logic                                                 regs_stats_read_valid;
  counter_read_t                                        regs_stats_read;
  logic                                                 stats_regs_read_valid;
  word_t                                                stats_regs_read_data;
  logic                                                 regs_stats_watermark_reset;
  cell_count_t                                          stats_regs_free_cells;
  cell_count_t                                          stats_regs_free_low;
  stats_error_t                                         stats_regs_error;

  // PON scheduler
  logic                                                 regs_pon_pattern_write;
  pattern_index_t                                       regs_pon_pattern_index;
  pon_pattern_t                                         regs_pon_pattern;
  lead_t                                                regs_pon_lead;
  logic                                                 time_pon_convert_ready;
  logic                                                 time_pon_convert_valid;
  lt_t                                                  time_pon_convert_lt;
  logic                                                 time_pon_convert_error;
  logic                                                 pon_regs_pattern_ready;
  logic                                                 pon_regs_commit_refused;
  logic           [hfg_build_pkg::NUM_PON_PATTERNS-1:0] pon_regs_active;
  logic                                                 pon_time_convert_valid;
  tod_t                                                 pon_time_convert_tod;
  logic                                                 pon_stats_late;
  logic                                                 pon_stats_skip;

  // Time base
  hfg_time_base u_time_base (
      .clk                      (clk),
      .rst_n                    (reset_core_n),
      .regs_time_byte_time      (regs_time_byte_time),
      .regs_time_byte_time_write(regs_time_byte_time_write),
      .regs_time_incr           (regs_time_incr),
      .regs_time_incr_write     (regs_time_incr_write),
      .regs_time_freq           (regs_time_freq),
      .regs_time_freq_write     (regs_time_freq_write),
      .regs_time_tod_load       (regs_time_tod_load),
      .regs_time_tod_load_value (regs_time_tod_load_value),
      .regs_time_tod_step       (regs_time_tod_step),
      .regs_time_tod_step_value (regs_time_tod_step_value),
      .regs_time_convert_valid  (regs_time_convert_valid),
      .regs_time_convert_tod    (regs_time_convert_tod),
      .time_regs_convert_ready  (time_regs_convert_ready),
      .time_regs_convert_valid  (time_regs_convert_valid),
      .time_regs_convert_lt     (time_regs_convert_lt),
      .time_regs_convert_error  (time_regs_convert_error),
      .pon_time_convert_valid   (pon_time_convert_valid),
      .pon_time_convert_tod     (pon_time_convert_tod),
      .time_pon_convert_ready   (time_pon_convert_ready),
      .time_pon_convert_valid   (time_pon_convert_valid),
      .time_pon_convert_lt      (time_pon_convert_lt),
      .time_pon_convert_error   (time_pon_convert_error),
      .time_regs_incr           (time_regs_incr),
      .time_regs_busy           (time_regs_busy),
      .time_lt                  (time_lt),
      .time_lt_next             (time_lt_next),
      .time_bt_now              (time_bt_now),
      .time_bt_next             (time_bt_next),
      .time_bt_setup            (time_bt_setup),
      .time_bt_period           (time_bt_period),
      .time_byte_time           (time_byte_time),
      .time_tod                 (time_tod),
      .time_mac_lt              (mac_lt)
  );

  // Registers
  hfg_regs u_regs (
      .clk                           (clk),
      .rst_n                         (reset_core_n),
      .apb_psel                      (apb_psel),
      .apb_penable                   (apb_penable),
      .apb_pwrite                    (apb_pwrite),
      .apb_paddr                     (apb_paddr),
      .apb_pwdata                    (apb_pwdata),
      .apb_pstrb                     (apb_pstrb),
      .apb_pprot                     (apb_pprot),
      .apb_prdata                    (apb_prdata),
      .apb_pready                    (apb_pready),
      .apb_pslverr                   (apb_pslverr),
      .irq                           (irq),
      .regs_config                   (regs_config),
      .regs_class_flow_write         (regs_class_flow_write),
      .regs_class_flow_index         (regs_class_flow_index),
      .regs_class_flow_entry         (regs_class_flow_entry),
      .regs_time_byte_time           (regs_time_byte_time),
      .regs_time_byte_time_write     (regs_time_byte_time_write),
      .regs_time_incr                (regs_time_incr),
      .regs_time_incr_write          (regs_time_incr_write),
      .regs_time_freq                (regs_time_freq),
      .regs_time_freq_write          (regs_time_freq_write),
      .regs_time_tod_load            (regs_time_tod_load),
      .regs_time_tod_load_value      (regs_time_tod_load_value),
      .regs_time_tod_step            (regs_time_tod_step),
      .regs_time_tod_step_value      (regs_time_tod_step_value),
      .regs_time_convert_valid       (regs_time_convert_valid),
      .regs_time_convert_tod         (regs_time_convert_tod),
      .time_regs_convert_ready       (time_regs_convert_ready),
      .time_regs_convert_valid       (time_regs_convert_valid),
      .time_regs_convert_lt          (time_regs_convert_lt),
      .time_regs_convert_error       (time_regs_convert_error),
      .time_regs_incr                (time_regs_incr),
      .time_regs_busy                (time_regs_busy),
      .time_lt                       (time_lt),
      .time_tod                      (time_tod),
      .time_byte_time                (time_byte_time),
      .regs_pon_pattern_write        (regs_pon_pattern_write),
      .regs_pon_pattern_index        (regs_pon_pattern_index),
      .regs_pon_pattern              (regs_pon_pattern),
      .regs_pon_lead                 (regs_pon_lead),
      .pon_regs_pattern_ready        (pon_regs_pattern_ready),
      .pon_regs_commit_refused       (pon_regs_commit_refused),
      .pon_regs_active               (pon_regs_active),
      .regs_booker_window_write      (regs_booker_window_write),
      .regs_booker_window_write_data (regs_booker_window_write_data),
      .regs_booker_window_commit     (regs_booker_window_commit),
      .regs_booker_window_commit_data(regs_booker_window_commit_data),
      .booker_regs_window_pending    (booker_regs_window_pending),
      .regs_stats_read_valid         (regs_stats_read_valid),
      .regs_stats_read               (regs_stats_read),
      .stats_regs_read_valid         (stats_regs_read_valid),
      .stats_regs_read_data          (stats_regs_read_data),
      .regs_stats_watermark_reset    (regs_stats_watermark_reset),
      .stats_regs_free_cells         (stats_regs_free_cells),
      .stats_regs_free_low           (stats_regs_free_low),
      .stats_regs_error              (stats_regs_error)
  );

  // Statistics
  hfg_stats u_stats (
      .clk                       (clk),
      .rst_n                     (reset_core_n),
      .class_stats_event         (class_stats_event),
      .buffer_stats_event        (buffer_stats_event),
      .mode_stats_event          (mode_stats_event),
      .booker_stats_event        (booker_stats_event),
      .launch_stats_event        (launch_stats_event),
      .buffer_free_cells         (buffer_free_cells),
      .pon_stats_late            (pon_stats_late),
      .pon_stats_skip            (pon_stats_skip),
      .regs_stats_read_valid     (regs_stats_read_valid),
      .regs_stats_read           (regs_stats_read),
      .stats_regs_read_valid     (stats_regs_read_valid),
      .stats_regs_read_data      (stats_regs_read_data),
      .regs_stats_watermark_reset(regs_stats_watermark_reset),
      .stats_regs_free_cells     (stats_regs_free_cells),
      .stats_regs_free_low       (stats_regs_free_low),
      .stats_regs_error          (stats_regs_error)
  );

  // PON burst scheduler
  hfg_pon_sched u_pon_sched (
      .clk                    (clk),
      .rst_n                  (reset_core_n),
      .regs_pon_pattern_write (regs_pon_pattern_write),
      .regs_pon_pattern_index (regs_pon_pattern_index),
      .regs_pon_pattern       (regs_pon_pattern),
      .pon_regs_pattern_ready (pon_regs_pattern_ready),
      .pon_regs_commit_refused(pon_regs_commit_refused),
      .pon_regs_active        (pon_regs_active),
      .regs_pon_lead          (regs_pon_lead),
      .pon_time_convert_valid (pon_time_convert_valid),
      .pon_time_convert_tod   (pon_time_convert_tod),
      .time_pon_convert_ready (time_pon_convert_ready),
      .time_pon_convert_valid (time_pon_convert_valid),
      .time_pon_convert_lt    (time_pon_convert_lt),
      .time_pon_convert_error (time_pon_convert_error),
      .time_pon_lt_next       (time_lt_next),
      .time_pon_period        (time_bt_period),
      .pon_req_valid          (pon_req_valid),
      .pon_req_ready          (pon_req_ready),
      .pon_req                (pon_req),
      .pon_stats_late         (pon_stats_late),
      .pon_stats_skip         (pon_stats_skip)
  );

endmodule
