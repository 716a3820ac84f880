// RAM wrapper unit test
module hfg_ram_tb;

  localparam int unsigned CONFIGS = 9;
  localparam int unsigned CYCLE_LIMIT = 20000;

  logic clk;
  logic [CONFIGS-1:0] done;
  int unsigned errors[CONFIGS];

  initial begin
    clk = 1'b0;
    forever #1ns clk = ~clk;
  end

  // One-port RAMs: flops, then tiles of each macro
  hfg_ram_sp_exerciser #(
      .WIDTH(16),
      .DEPTH(64)
  ) sp_flops (
      .clk   (clk),
      .done  (done[0]),
      .errors(errors[0])
  );

  hfg_ram_sp_exerciser #(
      .WIDTH(256),
      .DEPTH(2048)
  ) sp_buffer_bank (
      .clk   (clk),
      .done  (done[1]),
      .errors(errors[1])
  );

  hfg_ram_sp_exerciser #(
      .WIDTH(80),
      .DEPTH(2048)
  ) sp_wide_deep (
      .clk   (clk),
      .done  (done[2]),
      .errors(errors[2])
  );

  hfg_ram_sp_exerciser #(
      .WIDTH(60),
      .DEPTH(200)
  ) sp_partial (
      .clk   (clk),
      .done  (done[3]),
      .errors(errors[3])
  );

  hfg_ram_sp_exerciser #(
      .WIDTH(256),
      .DEPTH(40)
  ) sp_shallow (
      .clk   (clk),
      .done  (done[4]),
      .errors(errors[4])
  );

  hfg_ram_sp_exerciser #(
      .WIDTH(32),
      .DEPTH(256)
  ) sp_narrow (
      .clk   (clk),
      .done  (done[8]),
      .errors(errors[8])
  );

  // Two-port RAMs: flops, tiled register files, one register file
  hfg_ram_1r1w_exerciser #(
      .WIDTH(32),
      .DEPTH(128)
  ) dual_flops (
      .clk   (clk),
      .done  (done[5]),
      .errors(errors[5])
  );

  hfg_ram_1r1w_exerciser #(
      .WIDTH(130),
      .DEPTH(256)
  ) dual_tiled (
      .clk   (clk),
      .done  (done[6]),
      .errors(errors[6])
  );

  hfg_ram_1r1w_exerciser #(
      .WIDTH(64),
      .DEPTH(100)
  ) dual_one_macro (
      .clk   (clk),
      .done  (done[7]),
      .errors(errors[7])
  );

  // Cycle watchdog
  initial begin
    repeat (CYCLE_LIMIT) @(posedge clk);
    $fatal(1, "watchdog: test did not finish in %0d cycles", CYCLE_LIMIT);
  end

  initial begin
    int unsigned total;
    wait (&done);
    total = 0;
    for (int unsigned index = 0; index < CONFIGS; index++) begin
      total += errors[index];
    end
    if (total != 0) begin
      $fatal(1, "%0d read errors", total);
    end
    $display("TEST PASSED");
    $finish;
  end

endmodule
