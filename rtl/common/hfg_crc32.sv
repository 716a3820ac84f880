// Ethernet CRC-32 over one beat
module hfg_crc32 #(
    localparam int unsigned BEAT_BYTES = 8,
    localparam int unsigned BEAT_W = 8 * BEAT_BYTES,
    localparam int unsigned CRC_W = 32
) (
    input  logic                  beat_valid,
    input  logic [BEAT_BYTES-1:0] beat_keep,
    input  logic [    BEAT_W-1:0] beat_data,
    input  logic [     CRC_W-1:0] crc_state,
    output logic [     CRC_W-1:0] crc_next
);

  localparam logic [CRC_W-1:0] POLYNOMIAL = 32'hEDB8_8320;

  // Advance the reflected register over the first bytes of the beat, bit 0 first
  function automatic logic [CRC_W-1:0] advance(
      input logic [CRC_W-1:0] state, input logic [BEAT_W-1:0] data, input int unsigned bytes);
    logic [CRC_W-1:0] next;
    next = state;
    for (int unsigned index = 0; index < 8 * bytes; index++) begin
      next = (next >> 1) ^ ((next[0] ^ data[index]) ? POLYNOMIAL : '0);
    end
    return next;
  endfunction

  logic [CRC_W-1:0] candidate[BEAT_BYTES+1];
  logic [BEAT_BYTES:0] select;

  // Compute every length in parallel
  always_comb begin
    for (int unsigned bytes = 0; bytes <= BEAT_BYTES; bytes++) begin
      candidate[bytes] = advance(crc_state, beat_data, bytes);
    end
  end

  // Decode the kept length
  always_comb begin
    select = '0;
    select[0] = !beat_valid || (beat_keep == '0);
    for (int unsigned bytes = 1; bytes <= BEAT_BYTES; bytes++) begin
      select[bytes] = beat_valid && (beat_keep == BEAT_BYTES'((1 << bytes) - 1));
    end
  end

  always_comb begin
    crc_next = '0;
    for (int unsigned bytes = 0; bytes <= BEAT_BYTES; bytes++) begin
      crc_next |= candidate[bytes] & {CRC_W{select[bytes]}};
    end
  end

endmodule
