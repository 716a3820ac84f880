// Cut-through beat window
module hfg_tap_window
  import hfg_pkg::*;
  import hfg_launch_pkg::*;
(
    input  logic  clk,
    input  logic  rst_n,
    input  logic  buffer_window_valid,
    input  beat_t buffer_window_beat,
    input  logic  port_window_take,
    input  logic  port_window_pop,
    input  logic  port_window_flush,
    output logic  window_port_space,
    output logic  window_port_first_valid,
    output beat_t window_port_first,
    output logic  window_port_second_valid,
    output beat_t window_port_second
);

  localparam int unsigned INDEX_W = $clog2(TAP_SLOTS);
  localparam int unsigned COUNT_W = INDEX_W + 1;

  typedef logic [INDEX_W-1:0] index_t;
  typedef logic [COUNT_W-1:0] count_t;

  beat_t  [TAP_SLOTS-1:0] entry_q;
  index_t                 read_q;
  index_t                 read_d;
  index_t                 read_after_d;
  index_t                 write_q;
  count_t                 count_q;
  count_t                 count_d;
  logic   [TAP_SLOTS-1:0] first_pick_q;
  logic   [TAP_SLOTS-1:0] second_pick_q;
  logic                   empty_q;
  logic                   single_q;
  logic                   second_tap_q;
  logic                   full_q;
  logic                   arriving;
  logic                   push;
  logic                   pop;
  logic                   advance;
  beat_t                  first_held;
  beat_t                  second_held;

  // A beat arriving to an empty window can leave in the same cycle
  assign arriving = buffer_window_valid && port_window_take;
  assign pop = port_window_pop && window_port_first_valid;
  assign push = arriving && !(pop && empty_q);
  assign advance = pop && !empty_q;

  // Pick the two oldest held beats by one-hot flops
  // The fill level and the read position are kept decoded in flops, because they select every
  // bit of both beats and would else reach them through a decoder of high fan-out.
  always_comb begin
    first_held  = '0;
    second_held = '0;
    for (int unsigned slot = 0; slot < TAP_SLOTS; slot++) begin
      if (first_pick_q[slot]) first_held |= entry_q[slot];
      if (second_pick_q[slot]) second_held |= entry_q[slot];
    end
  end

  // Present the two oldest beats, the newest one straight from the tap
  assign window_port_first_valid = !empty_q || arriving;
  assign window_port_first = empty_q ? buffer_window_beat : first_held;
  assign window_port_second_valid = !empty_q && (!single_q || arriving);
  assign window_port_second = second_tap_q ? buffer_window_beat : second_held;
  assign window_port_space = !full_q;

  always_ff @(posedge clk) begin
    if (push) entry_q[write_q] <= buffer_window_beat;
  end

  // Count the beats held and move the read position
  // A flush empties the window, and the port takes no beat in that cycle.
  always_comb begin
    count_d = count_q;
    read_d  = read_q;
    if (port_window_flush) begin
      count_d = '0;
      read_d  = write_q;
    end else begin
      if (push && !advance) count_d = count_q + 1'b1;
      else if (advance && !push) count_d = count_q - 1'b1;
      if (advance) read_d = read_q + 1'b1;
    end
  end

  assign read_after_d = read_d + 1'b1;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_q        <= '0;
      write_q       <= '0;
      count_q       <= '0;
      first_pick_q  <= '0;
      second_pick_q <= '0;
      empty_q       <= 1'b1;
      single_q      <= 1'b0;
      second_tap_q  <= 1'b1;
      full_q        <= 1'b0;
    end else begin
      read_q        <= read_d;
      count_q       <= count_d;
      first_pick_q  <= (count_d != '0) ? TAP_SLOTS'(1) << read_d : '0;
      second_pick_q <= (count_d > count_t'(1)) ? TAP_SLOTS'(1) << read_after_d : '0;
      empty_q       <= count_d == '0;
      single_q      <= count_d == count_t'(1);
      second_tap_q  <= count_d <= count_t'(1);
      full_q        <= count_d == count_t'(TAP_SLOTS);
      if (push && !port_window_flush) write_q <= write_q + 1'b1;
    end
  end

endmodule
