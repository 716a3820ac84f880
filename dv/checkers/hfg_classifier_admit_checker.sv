// RX admission checker
module hfg_classifier_admit_checker
  import hfg_pkg::*;
#(
    parameter int unsigned FRAME_LIMIT = 8
) (
    input logic                 clk,
    input logic                 rst_n,
    input logic [NUM_PORTS-1:0] rx_admit_valid,
    input logic [NUM_PORTS-1:0] rx_admit_last,
    input logic [NUM_PORTS-1:0] class_admit_runt,
    input logic [NUM_PORTS-1:0] mode_admit_context_free,
    input logic [NUM_PORTS-1:0] admit_core_valid,
    input logic [NUM_PORTS-1:0] admit_class_drop
);

  // Check only after the first reset, because the design starts from unknown values
  bit reset_seen;
  always @(posedge clk or negedge rst_n) begin
    if (rst_n === 1'b0) reset_seen <= 1'b1;
  end

  // Frames in flight per port, counted from the ports
  int             flight_q   [NUM_PORTS];
  logic [NUM_PORTS-1:0] in_frame_q;
  logic [NUM_PORTS-1:0] admitted_q;
  logic [NUM_PORTS-1:0] refused_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      in_frame_q <= '0;
      admitted_q <= '0;
      refused_q  <= '0;
      for (int port = 0; port < NUM_PORTS; port++) flight_q[port] <= 0;
    end else begin
      for (int port = 0; port < NUM_PORTS; port++) begin
        logic first;
        first = rx_admit_valid[port] && !in_frame_q[port];
        refused_q[port] <= first && !admit_core_valid[port];
        if (rx_admit_valid[port]) begin
          in_frame_q[port] <= !rx_admit_last[port];
          if (first) admitted_q[port] <= admit_core_valid[port];
        end
        flight_q[port] <= flight_q[port] + int'(first && admit_core_valid[port]) -
            int'(class_admit_runt[port]) - int'(mode_admit_context_free[port]);
      end
    end
  end

  for (genvar port = 0; port < NUM_PORTS; port++) begin : g_port
    // Admit exactly while fewer than the limit are in flight
    a_admit_below_limit :
    assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
                     rx_admit_valid[port] && !in_frame_q[port] |->
                     admit_core_valid[port] == (flight_q[port] < int'(FRAME_LIMIT)))
    else $error("port %0d admission with %0d frames in flight", port, flight_q[port]);

    a_whole_frame :
    assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
                     in_frame_q[port] |->
                     admit_core_valid[port] == (rx_admit_valid[port] && admitted_q[port]))
    else $error("port %0d admission changed inside a frame", port);

    a_valid_accepted :
    assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
                     admit_core_valid[port] |-> rx_admit_valid[port])
    else $error("port %0d admitted a beat that RX did not accept", port);

    // Every credit returned was taken
    a_no_underflow :
    assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
                     int'(class_admit_runt[port]) + int'(mode_admit_context_free[port]) <=
                     flight_q[port])
    else $error("port %0d returns a credit it never took", port);

    a_drop_once :
    assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
                     admit_class_drop[port] == refused_q[port])
    else $error("port %0d admission drop event differs", port);
  end

  // Reset
  a_known :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) !$isunknown(
      {admit_core_valid, admit_class_drop}
  ))
  else $error("unknown admission output");

endmodule
