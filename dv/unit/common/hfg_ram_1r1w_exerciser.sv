// Random accesses to one two-port RAM
module hfg_ram_1r1w_exerciser #(
    parameter int unsigned WIDTH = 32,
    parameter int unsigned DEPTH = 128,
    parameter int unsigned ACCESSES = 4000
) (
    input  logic        clk,
    output logic        done,
    output int unsigned errors
);

  localparam int unsigned ADDRESS_W = (DEPTH > 1) ? $clog2(DEPTH) : 1;

  logic                 write_enable;
  logic [ADDRESS_W-1:0] write_address;
  logic [    WIDTH-1:0] write_data;
  logic                 read_enable;
  logic [ADDRESS_W-1:0] read_address;
  logic [    WIDTH-1:0] read_data;

  hfg_ram_1r1w #(
      .WIDTH(WIDTH),
      .DEPTH(DEPTH)
  ) dut (
      .clk          (clk),
      .write_enable (write_enable),
      .write_address(write_address),
      .write_data   (write_data),
      .read_enable  (read_enable),
      .read_address (read_address),
      .read_data    (read_data)
  );

  function automatic logic [WIDTH-1:0] random_word();
    logic [WIDTH-1:0] word;
    word = '0;
    for (int unsigned bit_index = 0; bit_index < WIDTH; bit_index += 32) begin
      word = WIDTH'({word, $urandom});
    end
    return word;
  endfunction

  // Write every row once, then read and write at once on different rows, with idle reads
  initial begin
    logic [WIDTH-1:0] model[DEPTH];
    logic [WIDTH-1:0] expected;
    logic check;
    int unsigned reads;

    done = 1'b0;
    errors = 0;
    reads = 0;
    check = 1'b0;
    write_enable = 1'b0;
    write_address = '0;
    write_data = '0;
    read_enable = 1'b0;
    read_address = '0;
    for (int unsigned step = 0; step < DEPTH + ACCESSES + 1; step++) begin
      @(negedge clk);
      if (check && read_data !== expected) begin
        $error("%0dx%0d: read %h, expected %h", DEPTH, WIDTH, read_data, expected);
        errors++;
      end
      read_enable   = (step >= DEPTH) && (step < DEPTH + ACCESSES) && ($urandom_range(3) != 0);
      read_address  = ADDRESS_W'($urandom_range(DEPTH - 1));
      write_enable  = (step < DEPTH) || ($urandom_range(1) == 0 && step < DEPTH + ACCESSES);
      write_address = (step < DEPTH) ? ADDRESS_W'(step) : ADDRESS_W'($urandom_range(DEPTH - 1));
      if (read_enable && write_enable && write_address == read_address) begin
        write_address = ADDRESS_W'((int'(read_address) + 1) % DEPTH);
      end
      write_data = random_word();
      if (read_enable) begin
        expected = model[read_address];
        check = 1'b1;
        reads++;
      end
      if (write_enable) begin
        model[write_address] = write_data;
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
