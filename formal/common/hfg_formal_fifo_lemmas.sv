// FIFO invariants for induction
module hfg_formal_fifo_lemmas #(
    parameter int unsigned DEPTH = 4,
    localparam int unsigned POINTER_W = $clog2(DEPTH),
    localparam int unsigned COUNT_W = POINTER_W + 1
) (
    input logic                 rst_n,
    input logic [POINTER_W-1:0] write_pointer_q,
    input logic [POINTER_W-1:0] read_pointer_q,
    input logic [  COUNT_W-1:0] count_q
);

  // Keep the count within the depth and equal to the pointer distance
  always_comb begin
    if (rst_n) begin
      assert (32'(count_q) <= DEPTH);
      assert (write_pointer_q - read_pointer_q == POINTER_W'(count_q));
    end
  end

endmodule

bind hfg_fifo hfg_formal_fifo_lemmas #(
    .DEPTH(DEPTH)
) fifo_lemmas (
    .rst_n          (rst_n),
    .write_pointer_q(write_pointer_q),
    .read_pointer_q (read_pointer_q),
    .count_q        (count_q)
);
