// Cell ownership properties of the formal proofs
module hfg_formal_props_free_list
  import hfg_pkg::*;
  import hfg_build_pkg::*;
(
    input logic                        clk,
    input logic                        rst_n,
    input logic        [NUM_PORTS-1:0] writer_free_miss,
    input logic        [NUM_PORTS-1:0] free_writer_grant,
    input cell_t                       free_writer_cell,
    input logic        [NUM_PORTS-1:0] free_writer_refuse,
    input logic        [NUM_PORTS-1:0] reader_free_valid,
    input cell_t       [NUM_PORTS-1:0] reader_free_cell,
    input logic        [NUM_PORTS-1:0] free_reader_ready,
    input logic                        walker_free_valid,
    input cell_t                       walker_free_cell,
    input logic                        free_walker_ready,
    input cell_count_t                 free_cells,
    input logic                        offer_valid_q
);

  // A free cell reaches the offer register within this many cycles
  localparam int unsigned OFFER_WAIT = 8;

  logic        [NUM_CELLS-1:0] owned_q;
  logic        [NUM_CELLS-1:0] released;
  logic        [NUM_CELLS-1:0] released_twice;
  int unsigned                 wait_q;

  // Collect the cells released in this cycle
  always_comb begin
    released = '0;
    released_twice = '0;
    for (int unsigned port = 0; port < NUM_PORTS; port++) begin
      if (reader_free_valid[port] && free_reader_ready[port]) begin
        released_twice[reader_free_cell[port]] = released[reader_free_cell[port]];
        released[reader_free_cell[port]] = 1'b1;
      end
    end
    if (walker_free_valid && free_walker_ready) begin
      released_twice[walker_free_cell] = released[walker_free_cell];
      released[walker_free_cell] = 1'b1;
    end
  end

  // Follow which cells a writer, a frame list or a reader holds
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      owned_q <= '0;
    end else begin
      owned_q <= (owned_q & ~released) |
          ((|free_writer_grant) ? (NUM_CELLS'(1) << free_writer_cell) : '0);
    end
  end

  // Count the cycles a free cell waits without an offer
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wait_q <= 0;
    end else if (free_cells != '0 && !offer_valid_q) begin
      wait_q <= wait_q + 1;
    end else begin
      wait_q <= 0;
    end
  end

  // No cell is lost or duplicated
  cell_handed_out_once :
  assert property (@(posedge clk) disable iff (!rst_n)
      |free_writer_grant |-> !owned_q[free_writer_cell] && $countones(
      free_writer_grant
  ) == 1)
  else $error("cell %0d handed out while it is held", $sampled(free_writer_cell));

  cell_released_once :
  assert property (@(posedge clk) disable iff (!rst_n)
      (released & ~owned_q) == '0 && released_twice == '0)
  else $error("cells %h released while free or twice", $sampled(released & ~owned_q));

  free_count_matches :
  assert property (@(posedge clk) disable iff (!rst_n) 32'(free_cells) == NUM_CELLS - $countones(
      owned_q
  ))
  else
    $error(
        "free count %0d, but %0d cells are held",
        $sampled(
            free_cells
        ),
        $sampled(
            $countones(owned_q)
        )
    );

  free_cell_offered :
  assert property (@(posedge clk) disable iff (!rst_n) wait_q < OFFER_WAIT)
  else $error("a free cell waits %0d cycles for the offer register", $sampled(wait_q));

  // Follow the promises from the ports: a reported miss that got no cell and no refusal
  localparam int unsigned GRANT_LIMIT = 2 * ROTATION_POSITIONS - 3;

  logic        [NUM_PORTS-1:0] owed_q;
  int unsigned                 owed_age_q[NUM_PORTS];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      owed_q <= '0;
      owed_age_q <= '{default: 0};
    end else begin
      owed_q <= (owed_q | (writer_free_miss & ~free_writer_refuse)) & ~free_writer_grant;
      for (int port = 0; port < NUM_PORTS; port++) begin
        owed_age_q[port] <= owed_q[port] ? owed_age_q[port] + 1 : 0;
      end
    end
  end

  // Every promise is backed by a free cell and kept before the missed bank comes round again
  promise_backed :
  assert property (@(posedge clk) disable iff (!rst_n) $countones(owed_q) <= 32'(free_cells))
  else
    $error(
        "%0d writers are owed a cell, but only %0d cells are free",
        $sampled(
            $countones(owed_q)
        ),
        $sampled(
            free_cells
        )
    );

  for (genvar port = 0; port < NUM_PORTS; port++) begin : g_promise
    promise_kept :
    assert property (@(posedge clk) disable iff (!rst_n)
        owed_q[port] |-> owed_age_q[port] <= GRANT_LIMIT)
    else
      $error(
          "writer %0d is still owed a cell %0d cycles after its miss, limit %0d",
          port,
          $sampled(
              owed_age_q[port]
          ),
          GRANT_LIMIT
      );
  end

endmodule
