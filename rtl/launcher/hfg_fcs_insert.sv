// Launcher output stage
module hfg_fcs_insert
  import hfg_pkg::*;
  import hfg_launch_pkg::*;
(
    input  logic                      clk,
    input  logic                      rst_n,
    input  logic                      port_insert_load,
    input  launch_beat_t              port_insert_beat,
    input  logic                      port_insert_dry,
    input  logic                      port_insert_empty,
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

  localparam logic [CRC_W-1:0] CRC_INIT = '1;
  localparam lane_t DRY_FCS_LANE = lane_t'(BEAT_BYTES - FCS_BYTES);

  typedef logic [CRC_W-1:0] crc_t;
  typedef logic [$clog2(FCS_BYTES)-1:0] fcs_byte_t;

  logic       [BEAT_W-1:0] corrected;
  logic       [KEEP_W-1:0] corr_lanes;
  logic       [BEAT_W-1:0] outgoing;
  logic       [BEAT_W-1:0] outgoing_dry;
  logic       [BEAT_W-1:0] outgoing_empty;
  logic       [BEAT_W-1:0] outgoing_normal;
  lane_t                   byte_index;
  crc_t                    crc_in;
  crc_t                    crc_candidate   [BEAT_BYTES+1];
  crc_t                    crc_normal;
  crc_t                    crc_out;
  crc_t                    fcs_normal;
  crc_t                    fcs_new;
  crc_t                    fcs_source;
  fcs_byte_t               fcs_shift;
  fcs_byte_t               fcs_byte;
  logic                    short_end;
  logic       [KEEP_W-1:0] keep_out;
  logic                    last_out;
  logic                    stomp_out;
  fcs_byte_t               fcs_shift_out;
  crc_t                    crc_q;
  crc_t                    fcs_q;
  fcs_byte_t               fcs_shift_q;
  logic                    valid_q;
  logic       [BEAT_W-1:0] data_q;
  logic       [KEEP_W-1:0] keep_q;
  logic                    last_q;
  logic                    first_q;
  frame_len_t              bytes_q;
  logic                    stomp_q;
  logic                    accept;

  // Write the correctionField, big-endian from its first lane
  assign corr_lanes = port_insert_beat.corr_here ? port_insert_beat.corr_mask : '0;

  always_comb begin
    corrected = port_insert_beat.data;
    for (int unsigned lane = 0; lane < BEAT_BYTES; lane++) begin
      byte_index = lane_t'(lane) - port_insert_beat.corr_lane;
      if (corr_lanes[lane]) begin
        corrected[8*lane+:8] = correction_insert_value[CORR_W-8-8*byte_index+:8];
      end
    end
  end

  // Run the CRC over the bytes ahead of the FCS, every length in parallel
  assign crc_in = port_insert_beat.first ? CRC_INIT : crc_q;

  for (genvar bytes = 0; bytes <= BEAT_BYTES; bytes++) begin : g_length
    for (genvar out_bit = 0; out_bit < CRC_W; out_bit++) begin : g_bit
      localparam logic [BEAT_W+CRC_W-1:0] TERMS = crc_terms(bytes, crc_index_t'(out_bit));
      assign crc_candidate[bytes][out_bit] = ^({corrected, crc_in} & TERMS);
    end
  end

  // Pick the length that the lanes ahead of the FCS give, a contiguous keep
  always_comb begin
    crc_normal = '0;
    for (int unsigned bytes = 0; bytes <= BEAT_BYTES; bytes++) begin
      if ((bytes == 0 || port_insert_beat.crc_keep[bytes-1]) &&
          (bytes == BEAT_BYTES || !port_insert_beat.crc_keep[bytes])) begin
        crc_normal |= crc_candidate[bytes];
      end
    end
  end

  // Invert the FCS of a stomped frame
  assign fcs_normal = port_insert_beat.stomp ? crc_normal : ~crc_normal;

  // Place the FCS, least significant byte first
  // A last beat without an FCS start holds the bytes left over from the beat before.
  assign fcs_source = port_insert_beat.fcs_start ? fcs_normal : fcs_q;
  assign fcs_shift = port_insert_beat.fcs_start ? fcs_byte_t'(port_insert_beat.fcs_lane) :
      fcs_shift_q;

  always_comb begin
    outgoing_normal = corrected;
    for (int unsigned lane = 0; lane < BEAT_BYTES; lane++) begin
      fcs_byte = fcs_byte_t'(lane) - fcs_shift;
      if (port_insert_beat.fcs_mask[lane]) begin
        outgoing_normal[8*lane+:8] = fcs_source[8*fcs_byte+:8];
      end
    end
  end

  // End a frame whose tap ran dry or empty with a stomped FCS
  // These beats are chosen by the pacing compare late in the cycle, so each is built in
  // full beside the normal beat and picked last. A dry beat ends after four bytes of its
  // own, and an empty one holds the FCS alone.
  assign short_end = port_insert_dry || port_insert_empty;
  assign outgoing_dry = {
    crc_candidate[BEAT_BYTES-FCS_BYTES], corrected[8*(BEAT_BYTES-FCS_BYTES)-1:0]
  };

  // An empty beat still carries any correctionField bytes of its lanes over zero data
  always_comb begin
    outgoing_empty = BEAT_W'(crc_in);
    for (int unsigned lane = FCS_BYTES; lane < BEAT_BYTES; lane++) begin
      if (corr_lanes[lane]) outgoing_empty[8*lane+:8] = corrected[8*lane+:8];
    end
  end

  always_comb begin
    outgoing = outgoing_normal;
    crc_out = crc_normal;
    fcs_new = fcs_normal;
    keep_out = port_insert_beat.keep;
    fcs_shift_out = fcs_byte_t'(port_insert_beat.fcs_lane);
    if (port_insert_dry) begin
      outgoing = outgoing_dry;
      crc_out = crc_candidate[BEAT_BYTES-FCS_BYTES];
      fcs_new = crc_candidate[BEAT_BYTES-FCS_BYTES];
      keep_out = '1;
      fcs_shift_out = fcs_byte_t'(DRY_FCS_LANE);
    end else if (port_insert_empty) begin
      outgoing = outgoing_empty;
      crc_out = crc_in;
      fcs_new = crc_in;
      keep_out = keep_first(byte_count_t'(FCS_BYTES));
      fcs_shift_out = '0;
    end
  end

  assign last_out = port_insert_beat.last || short_end;
  assign stomp_out = port_insert_beat.stomp || short_end;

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
      keep_q  <= keep_out;
      last_q  <= last_out;
      first_q <= port_insert_beat.first;
      bytes_q <= port_insert_beat.bytes;
      stomp_q <= stomp_out;
      crc_q   <= crc_out;
    end
    if (port_insert_load && (port_insert_beat.fcs_start || short_end)) begin
      fcs_q <= fcs_new;
      fcs_shift_q <= fcs_shift_out;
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
