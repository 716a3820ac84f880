// CRC-32 checker
module hfg_crc32_checker #(
    localparam int unsigned BEAT_BYTES = 8
) (
    input logic                  beat_valid,
    input logic [BEAT_BYTES-1:0] beat_keep
);

  // The module has no clock, so the check is a deferred immediate assertion
  always_comb begin
    if (beat_valid === 1'b1) begin
      keep_contiguous :
      assert final ((beat_keep & (beat_keep + 1'b1)) == '0)
      else $error("keep %b is not contiguous from byte 0", beat_keep);
    end
  end

endmodule

bind hfg_crc32 hfg_crc32_checker crc32_checker (
    .beat_valid(beat_valid),
    .beat_keep (beat_keep)
);
