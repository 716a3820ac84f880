// Synchronous FIFO on flops
module hfg_fifo #(
    parameter int unsigned WIDTH = 32,
    parameter int unsigned DEPTH = 4,
    localparam int unsigned POINTER_W = $clog2(DEPTH),
    localparam int unsigned COUNT_W = POINTER_W + 1
) (
    input  logic               clk,
    input  logic               rst_n,
    input  logic               push_valid,
    output logic               push_ready,
    input  logic [  WIDTH-1:0] push_data,
    output logic               pop_valid,
    input  logic               pop_ready,
    output logic [  WIDTH-1:0] pop_data,
    output logic [COUNT_W-1:0] count,
    output logic               full,
    output logic               empty
);

  if (DEPTH < 2 || (DEPTH & (DEPTH - 1)) != 0) begin : g_bad_depth
    $error("hfg_fifo DEPTH must be a power of two of at least 2");
  end

  logic [WIDTH-1:0] entries[DEPTH];
  logic [POINTER_W-1:0] write_pointer_q;
  logic [POINTER_W-1:0] read_pointer_q;
  logic [COUNT_W-1:0] count_q;
  logic push;
  logic pop;

  assign full = (count_q == COUNT_W'(DEPTH));
  assign empty = (count_q == '0);
  assign push_ready = !full;
  assign pop_valid = !empty;
  assign push = push_valid && push_ready;
  assign pop = pop_valid && pop_ready;

  // Store on push
  always_ff @(posedge clk) begin
    if (push) begin
      entries[write_pointer_q] <= push_data;
    end
  end

  // Advance pointers and count
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      write_pointer_q <= '0;
    end else if (push) begin
      write_pointer_q <= write_pointer_q + 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_pointer_q <= '0;
    end else if (pop) begin
      read_pointer_q <= read_pointer_q + 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      count_q <= '0;
    end else if (push != pop) begin
      count_q <= push ? count_q + 1'b1 : count_q - 1'b1;
    end
  end

  assign pop_data = entries[read_pointer_q];
  assign count = count_q;

endmodule
