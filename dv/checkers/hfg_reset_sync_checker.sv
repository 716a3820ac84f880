// Reset synchronizer checker
module hfg_reset_sync_checker (
    input logic clk,
    input logic rst_n,
    input logic rst_sync_n
);

  // Check only after the first reset, because the design starts from unknown values
  bit reset_seen;
  always @(posedge clk or negedge rst_n) begin
    if (rst_n === 1'b0) reset_seen <= 1'b1;
  end

  held_in_reset :
  assert property (@(posedge clk) !rst_n |-> !rst_sync_n)
  else $error("synchronized reset released while the input is asserted");

  // Count edges since the last release, also after pulses shorter than a cycle
  int unsigned edges_since_release;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      edges_since_release <= 0;
    end else if (edges_since_release < 2) begin
      edges_since_release <= edges_since_release + 1;
    end
  end

  release_after_two :
  assert property (@(posedge clk) disable iff (!reset_seen) rst_sync_n == (edges_since_release == 2))
  else $error("synchronized reset not released exactly two edges after the input");

  no_early_release :
  assert property (@(posedge clk) disable iff (!reset_seen) $rose(
      rst_sync_n
  ) |-> $past(
      rst_n, 1
  ) && $past(
      rst_n, 2
  ))
  else $error("synchronized reset released early");

endmodule

bind hfg_reset_sync hfg_reset_sync_checker reset_sync_checker (
    .clk       (clk),
    .rst_n     (rst_n),
    .rst_sync_n(rst_sync_n)
);
