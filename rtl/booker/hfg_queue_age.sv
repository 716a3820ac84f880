// Request queue age marks
module hfg_queue_age #(
    parameter  int unsigned DEPTH    = 8,
    parameter  int unsigned TIME_W   = 52,
    parameter  int unsigned TICK_BIT = 40,
    localparam int unsigned SLOT_W   = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input  logic              clk,
    input  logic              rst_n,
    input  logic [TIME_W-1:0] now,
    input  logic              push,
    input  logic              pop,
    output logic              head_late
);

  typedef logic [1:0] age_t;

  // A request is late after two ticks, because its earliest time lies less than one tick
  // beyond its push
  localparam age_t LATE = 2'd2;

  logic              tick_bit_q;
  logic              tick;
  age_t [ DEPTH-1:0] age_q;
  logic [SLOT_W-1:0] write_slot_q;
  logic [SLOT_W-1:0] read_slot_q;

  if (DEPTH < 2 || (DEPTH & (DEPTH - 1)) != 0) begin : g_bad_depth
    $error("hfg_queue_age DEPTH must be a power of two of at least 2");
  end

  // Tick whenever the watched time bit changes
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tick_bit_q <= 1'b0;
    end else begin
      tick_bit_q <= now[TICK_BIT];
    end
  end

  assign tick = now[TICK_BIT] != tick_bit_q;

  // Count ticks per slot, saturating once late
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      age_q <= '0;
    end else begin
      for (int unsigned slot = 0; slot < DEPTH; slot++) begin
        if (push && write_slot_q == SLOT_W'(slot)) begin
          age_q[slot] <= '0;
        end else if (tick && age_q[slot] != LATE) begin
          age_q[slot] <= age_q[slot] + 1'b1;
        end
      end
    end
  end

  // Follow the queue's own order
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      write_slot_q <= '0;
    end else if (push) begin
      write_slot_q <= write_slot_q + 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_slot_q <= '0;
    end else if (pop) begin
      read_slot_q <= read_slot_q + 1'b1;
    end
  end

  assign head_late = age_q[read_slot_q] == LATE;

endmodule
