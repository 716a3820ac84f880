// PON pattern table order checker
module hfg_pon_sched_order_checker
  import hfg_build_pkg::*;
  import hfg_pkg::*;
  import hfg_pon_pkg::*;
(
    input logic                                                        clk,
    input logic                                                        rst_n,
    input pattern_entry_t [NUM_PON_PATTERNS-1:0]                       entry_q,
    input logic           [NUM_PON_PATTERNS-1:0]                       candidate,
    input logic           [NUM_PON_PATTERNS-1:0]                       select_onehot,
    input logic                                                        select_fire,
    input logic           [NUM_PON_PATTERNS-1:0][NUM_PON_PATTERNS-1:0] first_q,
    input logic                                                        commit_apply,
    input pattern_index_t                                              commit_table_index,
    input logic                                                        advance2_valid_q,
    input pattern_index_t                                              advance2_index_q,
    input lt_t                                                         advance_start
);

  // Check only after the first reset, because the design starts from unknown values
  bit reset_seen;
  always @(posedge clk or negedge rst_n) begin
    if (rst_n === 1'b0) reset_seen <= 1'b1;
  end

  localparam int unsigned N = NUM_PON_PATTERNS;
  localparam int unsigned LT_W = LT_NS_W + FRAC_W;

  logic [N-1:0] seen_q;
  lt_ns_t [N-1:0] last_start_q;
  int unsigned winner;
  logic earliest;
  logic after_last;
  logic antisymmetric;
  lt_t advance_expected;

  // Order key of two patterns: start nanoseconds, then index
  function automatic logic goes_first(int unsigned a, int unsigned b);
    if (entry_q[a].start.ns != entry_q[b].start.ns) begin
      return ns_before(entry_q[a].start.ns, entry_q[b].start.ns);
    end
    return a < b;
  endfunction

  // Recompute the winner's order against every other candidate
  always_comb begin
    winner = 0;
    for (int unsigned index = 0; index < N; index++) begin
      if (select_onehot[index]) begin
        winner = index;
      end
    end
    earliest = 1'b1;
    for (int unsigned index = 0; index < N; index++) begin
      if (candidate[index] && index != winner && !goes_first(winner, index)) begin
        earliest = 1'b0;
      end
    end
    after_last = !seen_q[winner] || ns_before(last_start_q[winner], entry_q[winner].start.ns);
    antisymmetric = 1'b1;
    for (int unsigned row = 0; row < N; row++) begin
      for (int unsigned column = 0; column < N; column++) begin
        if (row != column && first_q[row][column] == first_q[column][row]) begin
          antisymmetric = 1'b0;
        end
      end
    end
    advance_expected = lt_t'(LT_W'(entry_q[advance2_index_q].start) +
                             LT_W'(entry_q[advance2_index_q].period));
  end

  // Last selected start of each pattern since its commit
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      seen_q       <= '0;
      last_start_q <= '0;
    end else begin
      if (select_fire) begin
        seen_q[winner]       <= 1'b1;
        last_start_q[winner] <= entry_q[winner].start.ns;
      end
      if (commit_apply) begin
        seen_q[commit_table_index] <= 1'b0;
      end
    end
  end

  a_select_onehot :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) $onehot0(select_onehot))
  else $error("selection is not one-hot: %b", select_onehot);

  a_select_winner :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) select_fire |-> select_onehot != '0)
  else $error("candidates but no winner");

  a_select_earliest :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) select_fire |-> earliest)
  else $error("pattern %0d selected ahead of an earlier candidate", winner);

  a_pattern_order :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) select_fire |-> after_last)
  else $error("pattern %0d selected with a start not after its previous one", winner);

  a_order_antisymmetric :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) antisymmetric)
  else $error("order matrix is not antisymmetric");

  a_one_write :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) !(commit_apply && advance2_valid_q))
  else $error("commit and advance write in one cycle");

  a_advance_exact :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      advance2_valid_q |-> advance_start == advance_expected)
  else
    $error(
        "pattern %0d advanced to %h, expected %h", advance2_index_q, advance_start, advance_expected
    );

endmodule
