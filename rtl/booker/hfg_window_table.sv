// Window table of one port
module hfg_window_table
  import hfg_pkg::*;
  import hfg_booker_pkg::*;
(
    input  logic            clk,
    input  logic            rst_n,
    input  logic            booker_table_read_slot,
    input  logic            regs_table_write,
    input  window_index_t   regs_table_index,
    input  window_entry_t   regs_table_entry,
    input  logic            tracker_table_admin_half,
    input  logic            tracker_table_locked,
    input  logic            tracker_table_read,
    input  window_address_t tracker_table_address,
    output window_entry_t   table_tracker_entry
);

  logic            write_valid_q;
  window_index_t   write_index_q;
  window_entry_t   write_entry_q;
  logic            write;
  window_address_t address;

  // Hold a software write until the next cycle that is not a tracker read slot
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      write_valid_q <= 1'b0;
    end else if (regs_table_write && !tracker_table_locked) begin
      write_valid_q <= 1'b1;
    end else if (write) begin
      write_valid_q <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (regs_table_write && !tracker_table_locked) begin
      write_index_q <= regs_table_index;
      write_entry_q <= regs_table_entry;
    end
  end

  assign write   = write_valid_q && !booker_table_read_slot;
  assign address = write ? {tracker_table_admin_half, write_index_q} : tracker_table_address;

  // Both halves share one RAM, the tracker reading only in read slots
  hfg_ram_sp #(
      .WIDTH($bits(window_entry_t)),
      .DEPTH(2 * WINDOW_ENTRIES)
  ) storage (
      .clk         (clk),
      .enable      (write || tracker_table_read),
      .write_enable(write),
      .address     (address),
      .write_data  (write_entry_q),
      .read_data   (table_tracker_entry)
  );

endmodule
