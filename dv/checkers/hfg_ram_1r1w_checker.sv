// Two-port RAM checker
module hfg_ram_1r1w_checker #(
    parameter int unsigned WIDTH = 32,
    parameter int unsigned DEPTH = 128,
    localparam int unsigned ADDRESS_W = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input logic                 clk,
    input logic                 write_enable,
    input logic [ADDRESS_W-1:0] write_address,
    input logic [    WIDTH-1:0] write_data,
    input logic                 read_enable,
    input logic [ADDRESS_W-1:0] read_address,
    input logic [    WIDTH-1:0] read_data
);

  logic [WIDTH-1:0] shadow[DEPTH];
  bit written[DEPTH];
  bit check_q;
  logic [WIDTH-1:0] expected_q;

  // Track written rows
  always @(posedge clk) begin
    check_q <= read_enable === 1'b1 && written[read_address];
    expected_q <= shadow[read_address];
    if (write_enable) begin
      shadow[write_address]  <= write_data;
      written[write_address] <= 1'b1;
    end
  end

  // Check controls once they are first known, because the design starts from unknown values
  bit enables_seen;
  always @(posedge clk) begin
    if (!$isunknown({write_enable, read_enable})) enables_seen <= 1'b1;
  end

  // Controls
  enables_known :
  assert property (@(posedge clk) enables_seen |-> !$isunknown({write_enable, read_enable}))
  else $error("enable is unknown");

  write_known :
  assert property (@(posedge clk) write_enable |-> !$isunknown(write_address))
  else $error("write address unknown");

  read_known :
  assert property (@(posedge clk) read_enable |-> !$isunknown(read_address))
  else $error("read address unknown");

  addresses_in_range :
  assert property (@(posedge clk)
      (write_enable |-> int'(write_address) < DEPTH) and (read_enable |-> int'(read_address) < DEPTH))
  else $error("address past depth %0d", DEPTH);

  // The macro returns undefined data when a row is read and written in one cycle
  no_collision :
  assert property (@(posedge clk) write_enable && read_enable |-> write_address != read_address)
  else $error("row %0d read and written in one cycle", read_address);

  // Data
  read_matches_write :
  assert property (@(posedge clk) check_q |-> read_data == expected_q)
  else $error("read data %h, expected %h", read_data, expected_q);

endmodule

bind hfg_ram_1r1w hfg_ram_1r1w_checker #(
    .WIDTH(WIDTH),
    .DEPTH(DEPTH)
) ram_1r1w_checker (
    .clk          (clk),
    .write_enable (write_enable),
    .write_address(write_address),
    .write_data   (write_data),
    .read_enable  (read_enable),
    .read_address (read_address),
    .read_data    (read_data)
);
