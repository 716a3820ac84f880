// Launcher output stage
module hfg_fcs_insert
  import hfg_pkg::*;
  import hfg_launch_pkg::*;
(
    input  logic                      clk,
    input  logic                      rst_n,
    input  logic                      port_insert_load,
    input  launch_beat_t              port_insert_beat,
    input  corr_t                     correction_insert_value,
    output logic                      insert_port_free,
    output logic                      insert_port_first_waiting,
    output logic                      insert_port_first_accept,
    output logic                      insert_port_last_accept,
    output frame_len_t                insert_port_bytes,
    output logic                      insert_port_stomp,
    output logic                      launch_tx_tvalid,
    input  logic                      tx_launch_tready,
    output logic         [BEAT_W-1:0] launch_tx_tdata,
    output logic         [KEEP_W-1:0] launch_tx_tkeep,
    output logic                      launch_tx_tlast
);

  localparam int unsigned CRC_W = 32;
  localparam logic [CRC_W-1:0] CRC_INIT = '1;

  logic       [BEAT_W-1:0] corrected;
  logic       [BEAT_W-1:0] outgoing;
  logic       [KEEP_W-1:0] crc_keep;
  logic       [ CRC_W-1:0] crc_in;
  logic       [ CRC_W-1:0] crc_out;
  logic       [ CRC_W-1:0] fcs_new;
  logic       [ CRC_W-1:0] fcs_source;
  lane_t                   fcs_lane;
  logic       [KEEP_W-1:0] fcs_mask;
  lane_t                   byte_index;
  logic       [ CRC_W-1:0] crc_q;
  logic       [ CRC_W-1:0] fcs_q;
  lane_t                   fcs_lane_q;
  logic                    valid_q;
  logic       [BEAT_W-1:0] data_q;
  logic       [KEEP_W-1:0] keep_q;
  logic                    last_q;
  logic                    first_q;
  frame_len_t              bytes_q;
  logic                    stomp_q;
  logic                    accept;

  // Write the correctionField, big-endian from its first lane
  always_comb begin
    corrected = port_insert_beat.data;
    for (int unsigned lane = 0; lane < BEAT_BYTES; lane++) begin
      byte_index = lane_t'(lane) - port_insert_beat.corr_lane;
      if (port_insert_beat.corr_here && port_insert_beat.corr_mask[lane]) begin
        corrected[8*lane+:8] = correction_insert_value[CORR_W-8-8*byte_index+:8];
      end
    end
  end

  // Run the CRC over the bytes ahead of the FCS
  assign crc_in = port_insert_beat.first ? CRC_INIT : crc_q;
  assign crc_keep = port_insert_beat.fcs_start ? keep_first(
      byte_count_t'(port_insert_beat.fcs_lane)
  ) : (port_insert_beat.last ? '0 : port_insert_beat.keep);

  hfg_crc32 crc (
      .beat_valid(1'b1),
      .beat_keep (crc_keep),
      .beat_data (corrected),
      .crc_state (crc_in),
      .crc_next  (crc_out)
  );

  // Invert the FCS of a stomped frame
  assign fcs_new = port_insert_beat.stomp ? crc_out : ~crc_out;

  // Place the FCS, least significant byte first
  // A last beat without an FCS start holds the bytes left over from the beat before.
  assign fcs_source = port_insert_beat.fcs_start ? fcs_new : fcs_q;
  assign fcs_lane = port_insert_beat.fcs_start ? port_insert_beat.fcs_lane : fcs_lane_q;

  always_comb begin
    for (int unsigned lane = 0; lane < BEAT_BYTES; lane++) begin
      if (port_insert_beat.fcs_start) begin
        fcs_mask[lane] = (lane_t'(lane) >= fcs_lane) && (lane < 32'(fcs_lane) + FCS_BYTES);
      end else begin
        fcs_mask[lane] = port_insert_beat.last && port_insert_beat.keep[lane];
      end
    end
  end

  always_comb begin
    outgoing = corrected;
    for (int unsigned lane = 0; lane < BEAT_BYTES; lane++) begin
      if (fcs_mask[lane]) begin
        outgoing[8*lane+:8] = fcs_source[8*(2'(lane_t'(lane)-fcs_lane))+:8];
      end
    end
  end

  // Hold the beat until the MAC takes it
  assign accept = valid_q && tx_launch_tready;
  assign insert_port_free = !valid_q || tx_launch_tready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_q <= 1'b0;
    end else if (port_insert_load || accept) begin
      valid_q <= port_insert_load;
    end
  end

  always_ff @(posedge clk) begin
    if (port_insert_load) begin
      data_q  <= outgoing;
      keep_q  <= port_insert_beat.keep;
      last_q  <= port_insert_beat.last;
      first_q <= port_insert_beat.first;
      bytes_q <= port_insert_beat.bytes;
      stomp_q <= port_insert_beat.stomp;
      crc_q   <= crc_out;
    end
    if (port_insert_load && port_insert_beat.fcs_start) begin
      fcs_q <= fcs_new;
      fcs_lane_q <= port_insert_beat.fcs_lane;
    end
  end

  // Drive TX
  assign launch_tx_tvalid = valid_q;
  assign launch_tx_tdata = data_q;
  assign launch_tx_tkeep = keep_q;
  assign launch_tx_tlast = last_q;

  // Report handshakes
  assign insert_port_first_waiting = valid_q && first_q;
  assign insert_port_first_accept = accept && first_q;
  assign insert_port_last_accept = accept && last_q;
  assign insert_port_bytes = bytes_q;
  assign insert_port_stomp = stomp_q;

endmodule
