// One-port RAM checker
module hfg_ram_sp_checker #(
    parameter int unsigned WIDTH = 32,
    parameter int unsigned DEPTH = 128,
    localparam int unsigned ADDRESS_W = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input logic                 clk,
    input logic                 enable,
    input logic                 write_enable,
    input logic [ADDRESS_W-1:0] address,
    input logic [    WIDTH-1:0] write_data,
    input logic [    WIDTH-1:0] read_data
);

  logic [WIDTH-1:0] shadow[DEPTH];
  bit written[DEPTH];
  bit check_q;
  logic [WIDTH-1:0] expected_q;

  // Track written rows
  always @(posedge clk) begin
    check_q <= enable === 1'b1 && write_enable === 1'b0 && written[address];
    expected_q <= shadow[address];
    if (enable && write_enable) begin
      shadow[address]  <= write_data;
      written[address] <= 1'b1;
    end
  end

  // Check controls once they are first known, because the design starts from unknown values
  bit enable_seen;
  always @(posedge clk) begin
    if (!$isunknown(enable)) enable_seen <= 1'b1;
  end

  // Controls
  enable_known :
  assert property (@(posedge clk) enable_seen |-> !$isunknown(enable))
  else $error("enable is unknown");

  access_known :
  assert property (@(posedge clk) enable |-> !$isunknown({write_enable, address}))
  else $error("write enable or address unknown during an access");

  address_in_range :
  assert property (@(posedge clk) enable |-> int'(address) < DEPTH)
  else $error("address %0d past depth %0d", address, DEPTH);

  // Data
  read_matches_write :
  assert property (@(posedge clk) check_q |-> read_data == expected_q)
  else $error("read data %h, expected %h", read_data, expected_q);

endmodule

bind hfg_ram_sp hfg_ram_sp_checker #(
    .WIDTH(WIDTH),
    .DEPTH(DEPTH)
) ram_sp_checker (
    .clk         (clk),
    .enable      (enable),
    .write_enable(write_enable),
    .address     (address),
    .write_data  (write_data),
    .read_data   (read_data)
);
