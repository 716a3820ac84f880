// One-port RAM model for the proofs
// The proofs read this model in place of the RAM wrapper, so a RAM of any size is a plain
// array with the wrapper's one-cycle registered read. The macro tiling is checked by the
// RAM wrapper's own tests.
module hfg_ram_sp #(
    parameter int unsigned WIDTH = 32,
    parameter int unsigned DEPTH = 128,
    localparam int unsigned ADDRESS_W = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input  logic                 clk,
    input  logic                 enable,
    input  logic                 write_enable,
    input  logic [ADDRESS_W-1:0] address,
    input  logic [    WIDTH-1:0] write_data,
    output logic [    WIDTH-1:0] read_data
);

  logic [WIDTH-1:0] memory[DEPTH];
  logic [WIDTH-1:0] read_data_q;

  // Write port
  always_ff @(posedge clk) begin
    if (enable && write_enable) begin
      memory[address] <= write_data;
    end
  end

  // Registered read, zeros past the last row
  always_ff @(posedge clk) begin
    if (enable && !write_enable) begin
      read_data_q <= (32'(address) < DEPTH) ? memory[address] : '0;
    end
  end

  assign read_data = read_data_q;

endmodule
