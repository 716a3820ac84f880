// Reset synchronizer unit test
module hfg_reset_sync_tb;

  localparam int unsigned PULSES = 200;
  localparam int unsigned CYCLE_LIMIT = PULSES * 40;

  logic clk;
  logic rst_n;
  logic rst_sync_n;

  hfg_reset_sync dut (
      .clk       (clk),
      .rst_n     (rst_n),
      .rst_sync_n(rst_sync_n)
  );

  initial begin
    clk = 1'b0;
    forever #1ns clk = ~clk;
  end

  // Cycle watchdog
  initial begin
    repeat (CYCLE_LIMIT) @(posedge clk);
    $fatal(1, "watchdog: test did not finish in %0d cycles", CYCLE_LIMIT);
  end

  // Pulse the input at random phases and count edges to release
  initial begin
    int unsigned errors;
    int unsigned edges;

    errors = 0;
    rst_n  = 1'b0;
    for (int unsigned pulse = 0; pulse < PULSES; pulse++) begin
      #($urandom_range(1, 1999) * 1ps);
      if (rst_sync_n !== 1'b0) begin
        $error("output high %0t after the input was asserted", $realtime);
        errors++;
      end
      repeat ($urandom_range(0, 3)) @(posedge clk);
      @(negedge clk);
      rst_n = 1'b1;
      edges = 0;
      while (rst_sync_n !== 1'b1 && edges < 5) begin
        @(posedge clk);
        #1ps;
        edges++;
      end
      if (edges != 2) begin
        $error("released after %0d edges, expected 2", edges);
        errors++;
      end
      repeat ($urandom_range(0, 5)) @(posedge clk);
      #($urandom_range(1, 1999) * 1ps);
      rst_n = 1'b0;
      #1ps;
      if (rst_sync_n !== 1'b0) begin
        $error("output not asserted at once");
        errors++;
      end
    end
    if (errors != 0) begin
      $fatal(1, "%0d errors", errors);
    end
    $display("%0d reset pulses checked", PULSES);
    $display("TEST PASSED");
    $finish;
  end

endmodule
