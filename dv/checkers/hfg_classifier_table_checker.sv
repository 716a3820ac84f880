// Classifier flow table checker
module hfg_classifier_table_checker
  import hfg_pkg::*;
  import hfg_classifier_pkg::*;
(
    input logic            clk,
    input logic            rst_n,
    input logic            hit_s1,
    input flow_t           index_s1,
    input logic            copy_s1_q,
    input logic            active_q,
    input logic            maintain_enable,
    input flow_t           maintain_address,
    input logic      [1:0] ram_enable,
    input logic      [1:0] ram_write,
    input flow_t           ram_address     [2],
    input logic      [1:0] commit_state_q,
    input logic            commit_pending_q,
    input logic            commit_start,
    input logic            write_new,
    input logic            write_copy,
    input logic            sweep_start,
    input logic            rate_valid,
    input rate_tag_t       rate_tag,
    input logic            regs_table_write
);

  // Check only after the first reset, because the design starts from unknown values
  bit reset_seen;
  always @(posedge clk or negedge rst_n) begin
    if (rst_n === 1'b0) reset_seen <= 1'b1;
  end

  // Lookups and maintenance never share a result RAM copy
  a_copy_exclusive :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
                   hit_s1 && maintain_enable |-> copy_s1_q == active_q)
  else $error("lookup and maintenance meet on one result copy");

  a_lookup_read :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
                   hit_s1 |-> ram_enable[copy_s1_q] && !ram_write[copy_s1_q] &&
                   ram_address[copy_s1_q] == index_s1)
  else $error("lookup read not presented to its copy");

  a_maintain_inactive :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
                   maintain_enable |-> ram_enable[!active_q] &&
                   ram_address[!active_q] == maintain_address &&
                   ram_write[!active_q] == (write_new || write_copy))
  else $error("maintenance access not presented to the inactive copy");

  a_flip_quiet :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) write_new |=> !maintain_enable)
  else $error("maintenance in the cycle after a copy switch");

  // A commit writes one copy, waits a cycle, then writes the other
  a_commit_sequence :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) write_new |=> ##1 write_copy)
  else $error("second copy not written two cycles after the first");

  a_commit_result :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) rate_valid && rate_tag.commit |-> write_new)
  else $error("commit rate result outside its commit");

  a_commit_kept :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
                   regs_table_write |-> !commit_pending_q || commit_start)
  else $error("a waiting commit is overwritten");

  a_sweep_alone :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
                   sweep_start |-> commit_state_q == 2'd0 && !commit_start)
  else $error("sweep job during a commit");

endmodule
