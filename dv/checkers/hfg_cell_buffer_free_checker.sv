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
    input cell_count_t                     free_count_q,
    input logic        [    NUM_PORTS-1:0] writer_free_request,
    input logic        [    NUM_PORTS-1:0] writer_free_miss,
    input logic        [    NUM_PORTS-1:0] free_writer_grant,
    input logic        [    NUM_PORTS-1:0] free_writer_refuse,
    input logic        [    NUM_PORTS-1:0] promised_q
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

  // Promises to writers that missed a bank slot
  promises_counted :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) $countones(
      promised_q
  ) <= 32'(free_count_q))
  else
    $error(
        "%0d writers hold a promise, but the free list counts only %0d cells",
        $countones(
            promised_q
        ),
        free_count_q
    );

  promised_first :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      (free_writer_grant & ~promised_q) != '0 |-> promised_q == '0)
  else
    $error(
        "cell given to writers %b without a promise while writers %b hold one",
        free_writer_grant,
        promised_q
    );

  // Check each refusal against the claims of its cycle: the promises held, a cell taken by a
  // writer without a promise and the promises made, which show in the next cycle
  logic refused_q;
  int unsigned refused_count_q;
  int unsigned refused_claims_q;
  logic [NUM_PORTS-1:0] refused_promised_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      refused_q <= 1'b0;
    end else begin
      refused_q <= free_writer_refuse != '0;
      refused_count_q <= 32'(free_count_q);
      refused_claims_q <= $countones(promised_q) + 32'(take && promised_q == '0);
      refused_promised_q <= promised_q;
    end
  end

  refused_when_claimed :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      refused_q |-> refused_count_q <= refused_claims_q + $countones(
      promised_q & ~refused_promised_q
  ))
  else
    $error(
        "writer refused while the free list counted %0d cells against %0d claims",
        refused_count_q,
        refused_claims_q + $countones(
            promised_q & ~refused_promised_q
        )
    );

  for (genvar port = 0; port < NUM_PORTS; port++) begin : g_port
    refusal_of_miss :
    assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
        free_writer_refuse[port] |-> writer_free_miss[port] && !promised_q[port] &&
        !free_writer_grant[port])
    else $error("writer %0d refused with no miss to answer", port);

    miss_answered :
    assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
        writer_free_miss[port] && !promised_q[port] && !free_writer_grant[port] &&
        !free_writer_refuse[port] |=> promised_q[port])
    else $error("writer %0d missed a slot and got no cell, promise or refusal", port);

    promised_asks :
    assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
        promised_q[port] |-> writer_free_request[port])
    else $error("writer %0d holds a promise but asks for no cell", port);
  end

  // Grant a promised writer before its missed bank comes round again, 2P cycles after the miss
  localparam int unsigned GRANT_LIMIT = 2 * ROTATION_POSITIONS - 3;

  int unsigned promise_age_q[NUM_PORTS];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      promise_age_q <= '{default: 0};
    end else begin
      for (int port = 0; port < NUM_PORTS; port++) begin
        promise_age_q[port] <= promised_q[port] ? promise_age_q[port] + 1 : 0;
      end
    end
  end

  for (genvar port = 0; port < NUM_PORTS; port++) begin : g_grant
    promise_kept :
    assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
        promised_q[port] |-> promise_age_q[port] <= GRANT_LIMIT)
    else
      $error(
          "writer %0d still waits for its promised cell %0d cycles after the promise, limit %0d",
          port,
          promise_age_q[port],
          GRANT_LIMIT
      );
  end

endmodule
