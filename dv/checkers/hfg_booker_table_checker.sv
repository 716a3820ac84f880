// Window table checker
module hfg_booker_table_checker
  import hfg_pkg::*;
  import hfg_booker_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic booker_table_read_slot,
    input logic regs_table_write,
    input logic tracker_table_read,
    input logic write,
    input logic write_valid_q
);

  // Check only after the first reset, because the design starts from unknown values
  bit reset_seen;
  always @(posedge clk or negedge rst_n) begin
    if (rst_n === 1'b0) reset_seen <= 1'b1;
  end

  // Reads and writes keep to their own cycles
  read_in_read_slot :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      tracker_table_read |-> booker_table_read_slot)
  else $error("window table read outside a read slot");

  write_outside_read_slot :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) write |-> !booker_table_read_slot)
  else $error("window table write in a read slot");

  one_access :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) !(write && tracker_table_read))
  else $error("window table read and written in one cycle");

  // A held write leaves before the next can come
  write_not_lost :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) regs_table_write |-> !write_valid_q || write)
  else $error("window table write arrived while the one before was still held");

endmodule

bind hfg_window_table hfg_booker_table_checker table_checker (
    .clk                   (clk),
    .rst_n                 (rst_n),
    .booker_table_read_slot(booker_table_read_slot),
    .regs_table_write      (regs_table_write && !tracker_table_locked),
    .tracker_table_read    (tracker_table_read),
    .write                 (write),
    .write_valid_q         (write_valid_q)
);
