// Statistics checker
module hfg_stats_checker
  import hfg_pkg::*;
(
    input logic        clk,
    input logic        rst_n,
    input logic        regs_stats_read_valid,
    input logic        stats_regs_read_valid,
    input cell_count_t stats_regs_free_cells,
    input cell_count_t stats_regs_free_low
);

  // Check only after the first reset, because the design starts from unknown values
  bit reset_seen;
  always @(posedge clk or negedge rst_n) begin
    if (rst_n === 1'b0) reset_seen <= 1'b1;
  end

  // Every counter read returns exactly two cycles later
  a_read_latency :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
                   regs_stats_read_valid |-> ##2 stats_regs_read_valid);

  a_read_requested :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) stats_regs_read_valid |-> $past(
      regs_stats_read_valid, 2
  ));

  // The watermark follows the level a cycle late
  a_watermark :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) stats_regs_free_low <= $past(
      stats_regs_free_cells
  ));

endmodule
