// Cell writer checker
module hfg_cell_writer_checker
  import hfg_pkg::*;
#(
    parameter int unsigned PORT = 0
) (
    input logic  clk,
    input logic  rst_n,
    input logic  miss,
    input logic  first_chunk,
    input logic  write,
    input logic  finish,
    input bank_t target_bank,
    input logic  writer_free_miss,
    input logic  free_writer_grant,
    input logic  free_writer_refuse
);

  // Check only after the first reset, because the design starts from unknown values
  bit reset_seen;
  always @(posedge clk or negedge rst_n) begin
    if (rst_n === 1'b0) reset_seen <= 1'b1;
  end

  // Follow the promise as the writer sees it: a reported miss that got no cell and no refusal
  logic owed_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      owed_q <= 1'b0;
    end else if (free_writer_grant) begin
      owed_q <= 1'b0;
    end else if (writer_free_miss && !free_writer_refuse) begin
      owed_q <= 1'b1;
    end
  end

  // A chunk after the first is bound to its bank, which comes round 2P cycles after the miss, and
  // the promised cell must be there by then. A first chunk takes any bank, so it keeps missing
  // until the cell comes.
  no_miss_while_owed :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      miss && !first_chunk |-> !owed_q)
  else
    $error(
        "writer %0d missed bank %0d for want of a spare while a cell is promised to it",
        PORT,
        target_bank
    );

  // Count the cycles since the first chunk of the frame first missed its slot
  localparam int unsigned FIRST_WAIT_LIMIT = 2 * ROTATION_POSITIONS - 2;

  int unsigned first_wait_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      first_wait_q <= 0;
    end else if (!first_chunk || write || finish) begin
      first_wait_q <= 0;
    end else if (miss || first_wait_q != 0) begin
      first_wait_q <= first_wait_q + 1;
    end
  end

  first_chunk_wait :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      miss && first_chunk |-> first_wait_q <= FIRST_WAIT_LIMIT)
  else
    $error(
        "writer %0d missed a slot for its first chunk %0d cycles after its first miss, limit %0d",
        PORT,
        first_wait_q,
        FIRST_WAIT_LIMIT
    );

endmodule
