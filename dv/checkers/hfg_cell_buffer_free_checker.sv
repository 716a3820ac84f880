// Free list checker
module hfg_cell_buffer_free_checker
  import hfg_pkg::*, hfg_build_pkg::*;
#(
    parameter int unsigned PACK = 4,
    parameter int unsigned CACHE = 8,
    parameter int unsigned WORDS = 4,
    parameter int unsigned CACHE_COUNT_W = 4,
    parameter int unsigned WORD_COUNT_W = 3
) (
    input logic                            clk,
    input logic                            rst_n,
    input logic        [CACHE_COUNT_W-1:0] head_count_q,
    input logic        [CACHE_COUNT_W-1:0] tail_count_q,
    input logic        [ WORD_COUNT_W-1:0] word_count_q,
    input logic                            head_pop,
    input logic                            bypass_pop,
    input logic                            read_issue,
    input logic                            read_busy_q,
    input logic                            spill,
    input logic                            release_accept,
    input logic                            take,
    input logic                            offer_valid_q,
    input cell_count_t                     fill_q,
    input cell_count_t                     free_count_q
);

  // Check only after the first reset, because the design starts from unknown values
  bit reset_seen;
  always @(posedge clk or negedge rst_n) begin
    if (rst_n === 1'b0) reset_seen <= 1'b1;
  end

  // Cache and RAM occupancy
  caches_in_range :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      32'(head_count_q) <= CACHE && 32'(tail_count_q) <= CACHE && 32'(word_count_q) <= WORDS)
  else
    $error(
        "free list occupancy out of range: head %0d tail %0d words %0d",
        head_count_q,
        tail_count_q,
        word_count_q
    );

  no_head_pop_when_empty :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) head_pop |-> head_count_q != '0)
  else $error("head cache popped while empty");

  no_bypass_with_words :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      bypass_pop |-> tail_count_q != '0 && word_count_q == '0)
  else $error("bypass taken with words in the RAM or an empty tail cache");

  one_ram_access :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) !(read_issue && spill))
  else $error("refill read and spill write in one cycle");

  no_read_when_empty :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) read_issue |-> word_count_q != '0)
  else $error("refill read from an empty RAM");

  no_spill_when_full :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      spill |-> 32'(word_count_q) < WORDS && 32'(tail_count_q) >= PACK)
  else $error("spill into a full RAM or from a short tail cache");

  no_push_when_full :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) release_accept |-> 32'(tail_count_q) < CACHE)
  else $error("release accepted into a full tail cache");

  take_needs_offer :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) take |-> offer_valid_q)
  else $error("allocation granted with no cell on offer");

  // Every free cell is somewhere in the list
  cells_accounted :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      32'(free_count_q) == NUM_CELLS - 32'(fill_q) + 32'(offer_valid_q) + 32'(head_count_q) +
      32'(tail_count_q) + PACK * (32'(word_count_q) + 32'(read_busy_q)))
  else $error("free count %0d disagrees with the list contents", free_count_q);

endmodule
