// Ingress classifier
module hfg_classifier
  import hfg_pkg::*;
  import hfg_classifier_pkg::*;
(
    input  logic                              clk,
    input  logic                              rst_n,
    input  logic              [NUM_PORTS-1:0] rx_class_valid,
    input  logic              [NUM_PORTS-1:0] admit_class_valid,
    input  logic              [NUM_PORTS-1:0] admit_class_drop,
    input  beat_t             [NUM_PORTS-1:0] rx_class_beat,
    input  ts_t               [NUM_PORTS-1:0] rx_class_sfd,
    input  bt_t                               time_class_now,
    input  byte_time_t        [NUM_PORTS-1:0] time_class_byte_time,
    input  config_t                           regs_class_config,
    input  logic                              regs_class_flow_write,
    input  flow_t                             regs_class_flow_index,
    input  flow_entry_t                       regs_class_flow_entry,
    output logic                              class_mode_desc_valid,
    output ingress_desc_t                     class_mode_desc,
    output logic              [NUM_PORTS-1:0] class_buffer_runt,
    output classifier_event_t [NUM_PORTS-1:0] class_stats_event
);

  // Parsers
  logic              [NUM_PORTS-1:0]                       parser_queue_push;
  header_key_t       [NUM_PORTS-1:0]                       parser_queue_key;
  header_info_t      [NUM_PORTS-1:0]                       parser_queue_info;
  logic              [NUM_PORTS-1:0][CORRECTION_BYTES-1:0] parser_queue_correction_write;
  correction_bytes_t [NUM_PORTS-1:0]                       parser_queue_correction_data;
  logic              [NUM_PORTS-1:0]                       parser_stats_frame;
  frame_len_t        [NUM_PORTS-1:0]                       parser_stats_bytes;
  logic              [NUM_PORTS-1:0]                       parser_stats_fcs_error;

  // Header queues
  logic              [NUM_PORTS-1:0]                       queue_arbiter_next_request;
  logic              [NUM_PORTS-1:0]                       queue_arbiter_next_record;
  header_key_t       [NUM_PORTS-1:0]                       queue_arbiter_next_key;
  seq_t              [NUM_PORTS-1:0]                       queue_arbiter_next_seq;
  header_info_t      [NUM_PORTS-1:0]                       queue_class_info;
  corr_t             [NUM_PORTS-1:0]                       queue_class_correction;
  logic              [NUM_PORTS-1:0]                       class_queue_release;

  // Lookup slot
  logic              [NUM_PORTS-1:0]                       arbiter_queue_issue;
  logic                                                    arbiter_table_valid;
  flow_key_t                                               arbiter_table_key;
  logic                                                    arbiter_class_valid;
  port_t                                                   arbiter_class_port;
  logic                                                    arbiter_class_record;
  seq_t                                                    arbiter_class_seq;

  // Flow table result
  logic                                                    table_class_hit;
  flow_t                                                   table_class_flow;
  flow_result_t                                            table_class_result;
  logic                                                    table_class_rate;

  // Lookup pipeline
  logic                                                    lookup_s1_q;
  port_t                                                   port_s1_q;
  logic                                                    record_s1_q;
  seq_t                                                    seq_s1_q;
  logic                                                    lookup_s2_q;
  port_t                                                   port_s2_q;
  logic                                                    record_s2_q;
  seq_t                                                    seq_s2_q;

  // Descriptor assembly
  header_info_t                                            info_s2;
  corr_t                                                   correction_s2;
  class_entry_t                                            class_entry_s2;
  ingress_desc_t                                           desc_s2;
  logic              [NUM_PORTS-1:0]                       miss_s2;
  logic              [NUM_PORTS-1:0]                       drop_s2;
  logic              [NUM_PORTS-1:0]                       miss_q;
  logic              [NUM_PORTS-1:0]                       drop_q;

  // Keep the descriptor inside the cut-through budget
  if (DESC_LATENCY > DESC_DEADLINE) begin : g_late_descriptor
    $error("descriptor at cycle %0d is past cycle %0d", DESC_LATENCY, DESC_DEADLINE);
  end

  // Only the class table of the configuration is used here
  logic unused_config;

  assign unused_config = ^{
    regs_class_config.port,
    regs_class_config.ct_latency,
    regs_class_config.sf_latency,
    regs_class_config.min_latency,
    regs_class_config.ptp_margin,
    regs_class_config.guard_band,
    regs_class_config.protected_reserve
  };

  // Parse each port into its own header queue
  for (genvar port = 0; port < NUM_PORTS; port++) begin : g_port
    hfg_parser u_parser (
        .clk                          (clk),
        .rst_n                        (rst_n),
        .rx_parser_valid              (rx_class_valid[port]),
        .admit_parser_valid           (admit_class_valid[port]),
        .rx_parser_beat               (rx_class_beat[port]),
        .rx_parser_sfd                (rx_class_sfd[port]),
        .time_parser_now              (time_class_now),
        .parser_queue_push            (parser_queue_push[port]),
        .parser_queue_key             (parser_queue_key[port]),
        .parser_queue_info            (parser_queue_info[port]),
        .parser_queue_correction_write(parser_queue_correction_write[port]),
        .parser_queue_correction_data (parser_queue_correction_data[port]),
        .parser_runt                  (class_buffer_runt[port]),
        .parser_stats_frame           (parser_stats_frame[port]),
        .parser_stats_bytes           (parser_stats_bytes[port]),
        .parser_stats_fcs_error       (parser_stats_fcs_error[port])
    );

    hfg_header_queue u_queue (
        .clk                          (clk),
        .rst_n                        (rst_n),
        .parser_queue_push            (parser_queue_push[port]),
        .parser_queue_key             (parser_queue_key[port]),
        .parser_queue_info            (parser_queue_info[port]),
        .parser_queue_correction_write(parser_queue_correction_write[port]),
        .parser_queue_correction_data (parser_queue_correction_data[port]),
        .queue_arbiter_next_request   (queue_arbiter_next_request[port]),
        .queue_arbiter_next_record    (queue_arbiter_next_record[port]),
        .queue_arbiter_next_key       (queue_arbiter_next_key[port]),
        .queue_arbiter_next_seq       (queue_arbiter_next_seq[port]),
        .arbiter_queue_issue          (arbiter_queue_issue[port]),
        .class_queue_release          (class_queue_release[port]),
        .queue_class_info             (queue_class_info[port]),
        .queue_class_correction       (queue_class_correction[port])
    );
  end

  // Give each port its lookup slot
  hfg_lookup_arbiter u_arbiter (
      .clk                       (clk),
      .rst_n                     (rst_n),
      .queue_arbiter_next_request(queue_arbiter_next_request),
      .queue_arbiter_next_record (queue_arbiter_next_record),
      .queue_arbiter_next_key    (queue_arbiter_next_key),
      .queue_arbiter_next_seq    (queue_arbiter_next_seq),
      .arbiter_queue_issue       (arbiter_queue_issue),
      .arbiter_table_valid       (arbiter_table_valid),
      .arbiter_table_key         (arbiter_table_key),
      .arbiter_class_valid       (arbiter_class_valid),
      .arbiter_class_port        (arbiter_class_port),
      .arbiter_class_record      (arbiter_class_record),
      .arbiter_class_seq         (arbiter_class_seq)
  );

  // Look the key up
  hfg_flow_table u_flow_table (
      .clk                 (clk),
      .rst_n               (rst_n),
      .arbiter_table_valid (arbiter_table_valid),
      .arbiter_table_key   (arbiter_table_key),
      .table_class_hit     (table_class_hit),
      .table_class_flow    (table_class_flow),
      .table_class_result  (table_class_result),
      .table_class_rate    (table_class_rate),
      .regs_table_write    (regs_class_flow_write),
      .regs_table_index    (regs_class_flow_index),
      .regs_table_entry    (regs_class_flow_entry),
      .time_table_byte_time(time_class_byte_time)
  );

  // Carry the slot owner alongside the table pipeline
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lookup_s1_q <= 1'b0;
      lookup_s2_q <= 1'b0;
    end else begin
      lookup_s1_q <= arbiter_class_valid;
      lookup_s2_q <= lookup_s1_q;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      port_s1_q   <= '0;
      record_s1_q <= 1'b0;
      seq_s1_q    <= '0;
    end else if (arbiter_class_valid) begin
      port_s1_q   <= arbiter_class_port;
      record_s1_q <= arbiter_class_record;
      seq_s1_q    <= arbiter_class_seq;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      port_s2_q   <= '0;
      record_s2_q <= 1'b0;
      seq_s2_q    <= '0;
    end else if (lookup_s1_q) begin
      port_s2_q   <= port_s1_q;
      record_s2_q <= record_s1_q;
      seq_s2_q    <= seq_s1_q;
    end
  end

  // Release the record as its descriptor is written
  always_comb begin
    info_s2 = '0;
    correction_s2 = '0;
    for (int unsigned port = 0; port < NUM_PORTS; port++) begin
      class_queue_release[port] = lookup_s2_q && record_s2_q && (port_s2_q == port_t'(port));
      if (port_s2_q == port_t'(port)) begin
        info_s2 = queue_class_info[port];
        correction_s2 = queue_class_correction[port];
      end
    end
  end
  assign class_entry_s2 = regs_class_config.class_table[table_class_result.traffic_class];

  // Assemble the descriptor
  always_comb begin
    desc_s2 = '0;
    desc_s2.ingress = port_s2_q;
    desc_s2.seq = record_s2_q ? info_s2.seq : seq_s2_q;
    desc_s2.hit = table_class_hit;
    desc_s2.mode = FWD_DROP;
    if (table_class_hit) begin
      desc_s2.flow = table_class_flow;
      desc_s2.egress = table_class_result.egress;
      desc_s2.traffic_class = table_class_result.traffic_class;
      desc_s2.mode = table_class_result.mode;
      desc_s2.max_len = table_class_result.max_len;
      desc_s2.status.protect = class_entry_s2.protect;
      desc_s2.status.ct_allowed = (table_class_result.mode == FWD_CUT_THROUGH) &&
          class_entry_s2.cut_through && table_class_rate;
    end
    if (record_s2_q) begin
      desc_s2.status.ptp_event = info_s2.ptp_event;
      {desc_s2.status.corr_beat, desc_s2.status.corr_lane} = correction_position(info_s2.tag_count);
      desc_s2.status.tag_count = info_s2.tag_count;
      desc_s2.arrival = info_s2.arrival;
      desc_s2.sfd = info_s2.sfd;
      desc_s2.correction = info_s2.ptp_event ? correction_s2 : '0;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      class_mode_desc_valid <= 1'b0;
    end else begin
      class_mode_desc_valid <= lookup_s2_q;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      class_mode_desc <= '0;
    end else if (lookup_s2_q) begin
      class_mode_desc <= desc_s2;
    end
  end

  // Count misses and drops with the descriptor
  always_comb begin
    for (int unsigned port = 0; port < NUM_PORTS; port++) begin
      miss_s2[port] = lookup_s2_q && (port_s2_q == port_t'(port)) && !table_class_hit;
      drop_s2[port] = lookup_s2_q && (port_s2_q == port_t'(port)) && table_class_hit &&
          (table_class_result.mode == FWD_DROP);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      miss_q <= '0;
      drop_q <= '0;
    end else begin
      miss_q <= miss_s2;
      drop_q <= drop_s2;
    end
  end

  always_comb begin
    for (int unsigned port = 0; port < NUM_PORTS; port++) begin
      class_stats_event[port].rx_frame = parser_stats_frame[port];
      class_stats_event[port].rx_bytes = parser_stats_bytes[port];
      class_stats_event[port].fcs_error = parser_stats_fcs_error[port];
      class_stats_event[port].lookup_miss = miss_q[port];
      class_stats_event[port].flow_drop = drop_q[port];
      class_stats_event[port].runt_drop = class_buffer_runt[port];
      class_stats_event[port].admit_drop = admit_class_drop[port];
    end
  end

endmodule
