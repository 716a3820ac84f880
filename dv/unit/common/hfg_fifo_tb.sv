// FIFO unit test
module hfg_fifo_tb;

  localparam int unsigned WIDTH = 16;
  localparam int unsigned DEPTH = 8;
  localparam int unsigned COUNT_W = $clog2(DEPTH) + 1;
  localparam int unsigned CYCLES = 20000;
  localparam int unsigned CYCLE_LIMIT = CYCLES + 1000;

  logic               clk;
  logic               rst_n;
  logic               push_valid;
  logic               push_ready;
  logic [  WIDTH-1:0] push_data;
  logic               pop_valid;
  logic               pop_ready;
  logic [  WIDTH-1:0] pop_data;
  logic [COUNT_W-1:0] count;
  logic               full;
  logic               empty;

  hfg_fifo #(
      .WIDTH(WIDTH),
      .DEPTH(DEPTH)
  ) dut (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(push_valid),
      .push_ready(push_ready),
      .push_data (push_data),
      .pop_valid (pop_valid),
      .pop_ready (pop_ready),
      .pop_data  (pop_data),
      .count     (count),
      .full      (full),
      .empty     (empty)
  );

  initial begin
    clk = 1'b0;
    forever #1ns clk = ~clk;
  end

  // Cycle watchdog
  int unsigned cycle;
  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > CYCLE_LIMIT) begin
      $fatal(1, "watchdog: test did not finish in %0d cycles", CYCLE_LIMIT);
    end
  end

  logic [WIDTH-1:0] expected[$];
  int unsigned pushes;
  int unsigned pops;
  int unsigned full_cycles;
  int unsigned errors;

  // Score every pop against the pushes
  always @(posedge clk) begin
    if (rst_n) begin
      if (count !== COUNT_W'(expected.size())) begin
        $error("count %0d expected %0d", count, expected.size());
        errors++;
      end
      if (pop_valid && pop_ready) begin
        if (expected.size() == 0) begin
          $error("pop from an empty FIFO");
          errors++;
        end else if (pop_data !== expected[0]) begin
          $error("popped %h, expected %h", pop_data, expected[0]);
          errors++;
          void'(expected.pop_front());
        end else begin
          void'(expected.pop_front());
        end
        pops++;
      end
      if (push_valid && push_ready) begin
        expected.push_back(push_data);
        pushes++;
      end
      if (full) begin
        full_cycles++;
      end
    end
  end

  // Drive random traffic in phases of pressure, with one reset in mid-traffic
  initial begin
    int unsigned push_percent;
    int unsigned pop_percent;

    rst_n = 1'b0;
    push_valid = 1'b0;
    push_data = '0;
    pop_ready = 1'b0;
    cycle = 0;
    repeat (3) @(posedge clk);
    rst_n <= 1'b1;

    for (int unsigned step = 0; step < CYCLES; step++) begin
      if (step % 1000 == 0) begin
        push_percent = $urandom_range(10, 100);
        pop_percent  = $urandom_range(10, 100);
      end
      if (step == CYCLES / 2) begin
        $display("reset in mid-traffic at step %0d with %0d entries", step, count);
        rst_n <= 1'b0;
        @(posedge clk);
        expected.delete();
        rst_n <= 1'b1;
      end
      push_valid <= ($urandom_range(99) < push_percent);
      push_data  <= WIDTH'($urandom);
      pop_ready  <= ($urandom_range(99) < pop_percent);
      @(posedge clk);
    end
    push_valid <= 1'b0;
    pop_ready  <= 1'b1;
    repeat (DEPTH + 2) @(posedge clk);

    $display("%0d pushes, %0d pops, %0d cycles full", pushes, pops, full_cycles);
    if (pushes < CYCLES / 4 || full_cycles == 0 || !empty) begin
      $fatal(1, "traffic did not reach the corners or the FIFO did not drain");
    end
    if (errors != 0) begin
      $fatal(1, "%0d errors", errors);
    end
    $display("TEST PASSED");
    $finish;
  end

endmodule
