// CRC-32 unit test
module hfg_crc32_tb;

  localparam int unsigned BEAT_BYTES = 8;
  localparam time STEP = 1ns;
  localparam time TIME_LIMIT = 10ms;

  logic                    beat_valid;
  logic [  BEAT_BYTES-1:0] beat_keep;
  logic [8*BEAT_BYTES-1:0] beat_data;
  logic [            31:0] crc_state;
  logic [            31:0] crc_next;

  hfg_crc32 dut (
      .beat_valid(beat_valid),
      .beat_keep (beat_keep),
      .beat_data (beat_data),
      .crc_state (crc_state),
      .crc_next  (crc_next)
  );

  // Watchdog
  initial begin
    #(TIME_LIMIT);
    $fatal(1, "watchdog: test did not finish");
  end

  initial begin
    string path;
    int file;
    int beats;
    int fields;
    logic [31:0] expected;
    int frames;
    int errors;

    if (!$value$plusargs("vectors=%s", path)) begin
      $fatal(1, "no +vectors file given");
    end
    file = $fopen(path, "r");
    if (file == 0) begin
      $fatal(1, "cannot open %s", path);
    end

    beat_valid = 1'b0;
    beat_keep  = '0;
    beat_data  = '0;
    crc_state  = '1;
    frames     = 0;
    errors     = 0;

    // Run each frame through the CRC, with idle beats in between
    while ($fscanf(
        file, "%d %h\n", beats, expected
    ) == 2) begin
      crc_state = '1;
      for (int beat = 0; beat < beats; beat++) begin
        if ($urandom_range(3) == 0) begin
          beat_valid = 1'b0;
          beat_keep  = BEAT_BYTES'($urandom);
          beat_data  = {$urandom, $urandom};
          #(STEP);
          if (crc_next !== crc_state) begin
            $error("frame %0d: idle beat changed the CRC state", frames);
            errors++;
          end
        end
        fields = $fscanf(file, "%h %h\n", beat_keep, beat_data);
        if (fields != 2) begin
          $fatal(1, "frame %0d: vector file ends inside a frame", frames);
        end
        beat_valid = 1'b1;
        #(STEP);
        crc_state = crc_next;
      end
      if (~crc_state !== expected) begin
        $error("frame %0d of %0d beats: FCS %h, expected %h", frames, beats, ~crc_state, expected);
        errors++;
      end
      frames++;
      if (frames % 100 == 0) begin
        $display("checked %0d frames", frames);
      end
    end
    $fclose(file);

    if (frames == 0) begin
      $fatal(1, "no frames read from %s", path);
    end
    if (errors != 0) begin
      $fatal(1, "%0d of %0d frames wrong", errors, frames);
    end
    $display("checked %0d frames against zlib", frames);
    $display("TEST PASSED");
    $finish;
  end

endmodule
