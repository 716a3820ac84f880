// Ingress header parser
module hfg_parser
  import hfg_pkg::*;
  import hfg_classifier_pkg::*;
(
    input  logic                                     clk,
    input  logic                                     rst_n,
    input  logic                                     rx_parser_valid,
    input  logic                                     admit_parser_valid,
    input  beat_t                                    rx_parser_beat,
    input  ts_t                                      rx_parser_sfd,
    input  bt_t                                      time_parser_now,
    output logic                                     parser_queue_push,
    output header_key_t                              parser_queue_key,
    output header_info_t                             parser_queue_info,
    output logic              [CORRECTION_BYTES-1:0] parser_queue_correction_write,
    output correction_bytes_t                        parser_queue_correction_data,
    output logic                                     parser_runt,
    output logic                                     parser_stats_frame,
    output frame_len_t                               parser_stats_bytes,
    output logic                                     parser_stats_fcs_error
);

  localparam int unsigned BEAT_INDEX_W = 3;
  localparam int unsigned KEEP_COUNT_W = $clog2(BEAT_BYTES + 1);
  localparam int unsigned POSITION_W = 6;
  localparam int unsigned DA_BYTES = MAC_W / 8;

  typedef logic [BEAT_INDEX_W-1:0] beat_index_t;
  typedef logic [POSITION_W-1:0] position_t;

  localparam beat_index_t BEAT_INDEX_MAX = '1;

  // Frame state
  logic                                in_frame_q;
  beat_index_t                         beat_index_q;
  logic                                key_done_q;
  logic                                tagged_q;
  logic                                ptp_q;
  logic        [             1:0]      tag_count_q;
  frame_len_t                          length_q;
  seq_t                                seq_q;

  // Header fields held until the key is complete
  logic        [       MAC_W-1:0]      da_q;
  logic        [       VID_W-1:0]      vid_q;
  bt_t                                 arrival_q;
  ts_t                                 sfd_q;

  // Current beat
  logic        [  BEAT_BYTES-1:0][7:0] beat_byte;
  logic        [  BEAT_BYTES-1:0]      keep;
  logic                                last;
  logic                                first;
  beat_index_t                         beat_index;
  logic        [KEEP_COUNT_W-1:0]      keep_count;
  logic        [   FRAME_LEN_W:0]      length_sum;
  frame_len_t                          length_now;

  // Header decode
  logic        [ ETHERTYPE_W-1:0]      outer_type;
  logic        [ ETHERTYPE_W-1:0]      inner_type;
  logic        [ ETHERTYPE_W-1:0]      inner_next_type;
  logic                                outer_tag;
  logic                                inner_tag;
  logic                                untagged_key;
  logic                                tagged_key;
  logic                                key_now;
  logic        [       MAC_W-1:0]      da_now;
  logic        [       VID_W-1:0]      vid_now;
  logic        [ ETHERTYPE_W-1:0]      ethertype_now;
  logic        [             3:0]      message_type;
  logic                                message_present;
  logic        [             1:0]      tag_count_now;
  logic                                ptp_now;
  logic                                runt;

  // Correction capture
  position_t                           correction_first;

  assign beat_byte = rx_parser_beat.data;
  assign keep = rx_parser_beat.keep;
  assign last = rx_parser_beat.last;
  assign first = !in_frame_q;
  assign beat_index = in_frame_q ? beat_index_q : '0;

  // Count the bytes of the frame
  always_comb begin
    keep_count = '0;
    for (int unsigned lane = 0; lane < BEAT_BYTES; lane++) begin
      keep_count = keep_count + KEEP_COUNT_W'(keep[lane]);
    end
  end

  assign length_sum = (first ? '0 : {1'b0, length_q}) + (FRAME_LEN_W + 1)'(keep_count);
  assign length_now = length_sum[FRAME_LEN_W] ? '1 : length_sum[FRAME_LEN_W-1:0];

  // Decode the type fields of beats 1 and 2
  assign outer_type = {beat_byte[4], beat_byte[5]};
  assign inner_type = {beat_byte[0], beat_byte[1]};
  assign inner_next_type = {beat_byte[4], beat_byte[5]};
  assign outer_tag = keep[5] && ((outer_type == TPID_CUSTOMER) || (outer_type == TPID_SERVICE));
  assign inner_tag = keep[1] && (inner_type == TPID_CUSTOMER);

  // Find the beat that completes the key
  assign untagged_key = (beat_index == beat_index_t'(1)) && keep[5] && !outer_tag;
  assign tagged_key = (beat_index == beat_index_t'(2)) && tagged_q && (inner_tag ? keep[5] : keep[1]);
  assign key_now = admit_parser_valid && !key_done_q && (untagged_key || tagged_key);
  assign parser_queue_push = key_now;

  // Drop a frame that ends before its key is complete, before it takes a sequence number
  assign runt = admit_parser_valid && last && !key_done_q && !key_now;

  // Assemble the key fields
  always_comb begin
    for (int unsigned index = 0; index < DA_BYTES; index++) begin
      da_now[MAC_W-1-8*index-:8] = beat_byte[index];
    end
    if (beat_index != '0) begin
      da_now = da_q;
    end
  end

  always_comb begin
    vid_now = '0;
    ethertype_now = '0;
    message_type = '0;
    message_present = 1'b0;
    tag_count_now = '0;
    if (beat_index == beat_index_t'(1)) begin
      ethertype_now = outer_type;
      message_type = beat_byte[6][3:0];
      message_present = keep[6];
      tag_count_now = outer_tag ? 2'd1 : 2'd0;
    end else if (beat_index == beat_index_t'(2) && tagged_q) begin
      vid_now = vid_q;
      if (inner_tag) begin
        ethertype_now = inner_next_type;
        message_type = beat_byte[6][3:0];
        message_present = keep[6];
        tag_count_now = 2'd2;
      end else begin
        ethertype_now = inner_type;
        message_type = beat_byte[2][3:0];
        message_present = keep[2];
        tag_count_now = 2'd1;
      end
    end
  end

  assign ptp_now = key_now && (ethertype_now == ETHERTYPE_PTP) && message_present &&
      (message_type <= PTP_EVENT_LAST);

  always_comb begin
    parser_queue_key.da = da_now;
    parser_queue_key.vid = vid_now;
    parser_queue_key.ethertype = ethertype_now;
    parser_queue_info.seq = seq_q;
    parser_queue_info.arrival = first ? time_parser_now : arrival_q;
    parser_queue_info.sfd = first ? rx_parser_sfd : sfd_q;
    parser_queue_info.ptp_event = ptp_now;
    parser_queue_info.tag_count = tag_count_now;
  end

  // Pick the correctionField bytes out of the beats after the key
  assign correction_first = correction_position(tag_count_q);

  always_comb begin
    parser_queue_correction_write = '0;
    parser_queue_correction_data  = '0;
    for (int unsigned lane = 0; lane < BEAT_BYTES; lane++) begin
      for (int unsigned index = 0; index < CORRECTION_BYTES; index++) begin
        if (admit_parser_valid && key_done_q && ptp_q && keep[lane] &&
            ({beat_index, 3'(lane)} == correction_first + position_t'(index))) begin
          parser_queue_correction_write[index] = 1'b1;
          parser_queue_correction_data[index]  = beat_byte[lane];
        end
      end
    end
  end

  // Track the frame
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      in_frame_q <= 1'b0;
      beat_index_q <= '0;
      key_done_q <= 1'b0;
      length_q <= '0;
    end else if (rx_parser_valid) begin
      in_frame_q <= !last;
      if (last) begin
        beat_index_q <= '0;
      end else if (beat_index != BEAT_INDEX_MAX) begin
        beat_index_q <= beat_index + 1'b1;
      end
      key_done_q <= !last && (key_done_q || parser_queue_push);
      length_q   <= last ? '0 : length_now;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      seq_q <= '0;
    end else if (admit_parser_valid && last && !runt) begin
      seq_q <= seq_q + 1'b1;
    end
  end

  // Remember the tags and the PTP decode for the correction capture
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tagged_q <= 1'b0;
    end else if (admit_parser_valid && beat_index == beat_index_t'(1)) begin
      tagged_q <= outer_tag;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ptp_q <= 1'b0;
      tag_count_q <= '0;
    end else if (parser_queue_push) begin
      ptp_q <= ptp_now;
      tag_count_q <= tag_count_now;
    end
  end

  // Hold the first-beat fields
  always_ff @(posedge clk) begin
    if (rx_parser_valid && first) begin
      da_q <= da_now;
      arrival_q <= time_parser_now;
      sfd_q <= rx_parser_sfd;
    end
  end

  always_ff @(posedge clk) begin
    if (rx_parser_valid && beat_index == beat_index_t'(1)) begin
      vid_q <= {beat_byte[6][3:0], beat_byte[7]};
    end
  end

  // Report the frame at its last beat, admitted or not
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      parser_runt <= 1'b0;
      parser_stats_frame <= 1'b0;
      parser_stats_bytes <= '0;
      parser_stats_fcs_error <= 1'b0;
    end else begin
      parser_runt <= runt;
      parser_stats_frame <= rx_parser_valid && last;
      parser_stats_bytes <= (rx_parser_valid && last) ? length_now : '0;
      parser_stats_fcs_error <= rx_parser_valid && last && rx_parser_beat.fcs_error;
    end
  end

endmodule
