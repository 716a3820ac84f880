// Cell buffer cover points
module hfg_cell_buffer_cover
  import hfg_build_pkg::*;
  import hfg_pkg::*;
(
    input logic                 clk,
    input logic                 rst_n,
    input logic [NUM_PORTS-1:0] claim_promise,
    input logic [NUM_PORTS-1:0] free_writer_refuse,
    input logic [NUM_PORTS-1:0] promised_q
);

  default clocking @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  // Promises of the free list
  free_promise :
  cover property (claim_promise != '0);
  free_refuse :
  cover property (free_writer_refuse != '0);
  free_two_promised :
  cover property ($countones(promised_q) >= 2);

endmodule
