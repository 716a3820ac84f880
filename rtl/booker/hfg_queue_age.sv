// Queue age marks
module hfg_queue_age #(
    parameter  int unsigned DEPTH    = 8,
    parameter  int unsigned TIME_W   = 52,
    parameter  int unsigned TICK_BIT = 40,
    parameter  int unsigned AGE_W    = 2,
    parameter  int unsigned LATE     = 2,
    localparam int unsigned SLOT_W   = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input  logic              clk,
    input  logic              rst_n,
    input  logic [TIME_W-1:0] now,
    input  logic              push,
    input  logic              pop,
    output logic              head_late
);

  typedef logic [AGE_W-1:0] age_t;

  // An entry is late after LATE ticks, which the owner sets beyond the longest lead of the time
  // it waits for
  localparam age_t LATE_AGE = age_t'(LATE);

  logic              tick_bit_q;
  logic              tick;
  age_t [ DEPTH-1:0] age_q;
  logic [SLOT_W-1:0] write_slot_q;
  logic [SLOT_W-1:0] read_slot_q;
  logic [SLOT_W-1:0] head_slot;
  logic              head_late_q;
  logic              clear_q;
  logic [SLOT_W-1:0] clear_slot_q;

  if (DEPTH < 2 || (DEPTH & (DEPTH - 1)) != 0) begin : g_bad_depth
    $error("hfg_queue_age DEPTH must be a power of two of at least 2");
  end

  if (LATE < 1 || LATE >= (1 << AGE_W)) begin : g_bad_late
    $error("hfg_queue_age LATE must fit AGE_W bits and be at least 1");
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

  // Clear the age of a pushed slot a cycle later, to keep the push off the wide fan-out
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      clear_q <= 1'b0;
    end else begin
      clear_q <= push;
    end
  end

  always_ff @(posedge clk) begin
    if (push) begin
      clear_slot_q <= write_slot_q;
    end
  end

  // Count ticks per slot, saturating once late
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      age_q <= '0;
    end else begin
      for (int unsigned slot = 0; slot < DEPTH; slot++) begin
        if (clear_q && clear_slot_q == SLOT_W'(slot)) begin
          age_q[slot] <= '0;
        end else if (tick && age_q[slot] != LATE_AGE) begin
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

  // Register the mark of the next head, so the slot multiplexer stays off the users' paths
  // A slot pushed in this or the previous cycle still holds the age of its last entry. A tick
  // that makes the head late shows a cycle later, which the margin of LATE covers.
  assign head_slot = pop ? read_slot_q + 1'b1 : read_slot_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      head_late_q <= 1'b0;
    end else begin
      head_late_q <= age_q[head_slot] == LATE_AGE && !(push && write_slot_q == head_slot) &&
          !(clear_q && clear_slot_q == head_slot);
    end
  end

  assign head_late = head_late_q;

endmodule
