// Random accesses to one one-port RAM
module hfg_ram_sp_exerciser #(
    parameter int unsigned WIDTH = 32,
    parameter int unsigned DEPTH = 128,
    parameter int unsigned ACCESSES = 4000
) (
    input  logic        clk,
    output logic        done,
    output int unsigned errors
);

  localparam int unsigned ADDRESS_W = (DEPTH > 1) ? $clog2(DEPTH) : 1;

  logic                 enable;
  logic                 write_enable;
  logic [ADDRESS_W-1:0] address;
  logic [    WIDTH-1:0] write_data;
  logic [    WIDTH-1:0] read_data;

  hfg_ram_sp #(
      .WIDTH(WIDTH),
      .DEPTH(DEPTH)
  ) dut (
      .clk         (clk),
      .enable      (enable),
      .write_enable(write_enable),
      .address     (address),
      .write_data  (write_data),
      .read_data   (read_data)
  );

  function automatic logic [WIDTH-1:0] random_word();
    logic [WIDTH-1:0] word;
    word = '0;
    for (int unsigned bit_index = 0; bit_index < WIDTH; bit_index += 32) begin
      word = WIDTH'({word, $urandom});
    end
    return word;
  endfunction

  // Write every row once, then mix reads, writes and idle cycles, which must hold read data
  initial begin
    logic [WIDTH-1:0] model[DEPTH];
    logic [WIDTH-1:0] expected;
    logic check;
    int unsigned reads;

    done = 1'b0;
    errors = 0;
    reads = 0;
    check = 1'b0;
    enable = 1'b0;
    write_enable = 1'b0;
    address = '0;
    write_data = '0;
    for (int unsigned step = 0; step < DEPTH + ACCESSES + 1; step++) begin
      @(negedge clk);
      if (check && read_data !== expected) begin
        $error("%0dx%0d: read %h, expected %h", DEPTH, WIDTH, read_data, expected);
        errors++;
      end
      enable = (step < DEPTH) || ($urandom_range(3) != 0);
      write_enable = (step < DEPTH) || ($urandom_range(1) == 0);
      address = (step < DEPTH) ? ADDRESS_W'(step) : ADDRESS_W'($urandom_range(DEPTH - 1));
      write_data = random_word();
      if (step == DEPTH + ACCESSES) begin
        enable = 1'b0;
      end
      if (enable && write_enable) begin
        model[address] = write_data;
        check = 1'b0;
      end else if (enable) begin
        expected = model[address];
        check = 1'b1;
        reads++;
      end
    end
    $display("%0dx%0d: %0d reads checked", DEPTH, WIDTH, reads);
    if (reads < ACCESSES / 4) begin
      $error("%0dx%0d: too few reads", DEPTH, WIDTH);
      errors++;
    end
    done = 1'b1;
  end

endmodule
