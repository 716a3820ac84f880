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
  index_t                 write_q;
  count_t                 count_q;
  logic                   arriving;
  logic                   push;
  logic                   pop;

  // A beat arriving to an empty window can leave in the same cycle
  assign arriving = buffer_window_valid && port_window_take;
  assign pop = port_window_pop && window_port_first_valid;
  assign push = arriving && !(pop && count_q == '0);

  // Present the two oldest beats, the newest one straight from the tap
  assign window_port_first_valid = (count_q != '0) || arriving;
  assign window_port_first = (count_q != '0) ? entry_q[read_q] : buffer_window_beat;
  assign window_port_second_valid = (count_q > count_t'(1)) || (count_q == count_t'(1) && arriving);
  assign window_port_second = (count_q > count_t'(1)) ? entry_q[read_q+1'b1] : buffer_window_beat;
  assign window_port_space = count_q != count_t'(TAP_SLOTS);

  always_ff @(posedge clk) begin
    if (push) entry_q[write_q] <= buffer_window_beat;
  end

  // Empty the window on a flush, in which the port takes no beat
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_q  <= '0;
      write_q <= '0;
      count_q <= '0;
    end else if (port_window_flush) begin
      read_q  <= write_q;
      count_q <= '0;
    end else begin
      if (push) write_q <= write_q + 1'b1;
      if (pop && count_q != '0) read_q <= read_q + 1'b1;
      if (push != (pop && count_q != '0)) begin
        count_q <= push ? count_q + 1'b1 : count_q - 1'b1;
      end
    end
  end

endmodule
