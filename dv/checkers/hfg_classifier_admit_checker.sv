// RX admission checker
module hfg_classifier_admit_checker
  import hfg_pkg::*;
#(
    parameter int unsigned FRAME_LIMIT      = 8,
    parameter int unsigned HOLD_CYCLES      = 80,
    parameter bit          CONTEXT_DEADLINE = 1'b1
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

  // Frames in flight per port, from the RX beats, the runt pulses and the freed contexts
  longint                 cycle_q;
  longint                 due_q         [NUM_PORTS] [$];
  int                     open_q        [NUM_PORTS];
  int                     waiting_q     [NUM_PORTS];
  int                     flight_q      [NUM_PORTS];
  int                     tail_total_q  [NUM_PORTS];
  int                     due_total_q   [NUM_PORTS];
  int                     freed_total_q [NUM_PORTS];
  int                     credit_total_q[NUM_PORTS];
  logic   [NUM_PORTS-1:0] in_frame_q;
  logic   [NUM_PORTS-1:0] admitted_q;
  logic   [NUM_PORTS-1:0] refused_q;
  logic   [NUM_PORTS-1:0] ended_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cycle_q    <= 0;
      in_frame_q <= '0;
      admitted_q <= '0;
      refused_q  <= '0;
      ended_q    <= '0;
      for (int port = 0; port < NUM_PORTS; port++) begin
        due_q[port].delete();
        open_q[port]         <= 0;
        waiting_q[port]      <= 0;
        flight_q[port]       <= 0;
        tail_total_q[port]   <= 0;
        due_total_q[port]    <= 0;
        freed_total_q[port]  <= 0;
        credit_total_q[port] <= 0;
      end
    end else begin
      cycle_q <= cycle_q + 1;
      for (int port = 0; port < NUM_PORTS; port++) begin
        logic first;
        logic tail;
        logic credit;
        int   due_now;
        int   freed_now;
        int   open_now;
        int   waiting_now;
        first = rx_admit_valid[port] && !in_frame_q[port];
        tail  = ended_q[port] && !class_admit_runt[port];
        refused_q[port] <= first && !admit_core_valid[port];
        ended_q[port]   <= admit_core_valid[port] && rx_admit_last[port];
        if (rx_admit_valid[port]) begin
          in_frame_q[port] <= !rx_admit_last[port];
          if (first) admitted_q[port] <= admit_core_valid[port];
        end

        // A frame that ended last cycle leaves now if it is a runt, else waits for its credit
        if (tail) due_q[port].push_back(cycle_q + longint'(HOLD_CYCLES) - 2);
        due_now = due_total_q[port];
        while (due_q[port].size() > 0 && due_q[port][0] <= cycle_q) begin
          void'(due_q[port].pop_front());
          due_now++;
        end
        freed_now = freed_total_q[port] + int'(mode_admit_context_free[port]);

        // Return one credit per cycle once both the hold and the context allow it
        credit = credit_total_q[port] < due_now && credit_total_q[port] < freed_now;
        if (CONTEXT_DEADLINE && reset_seen && due_now > freed_now) begin
          $error("port %0d frame context freed after its admission credit was due", port);
        end
        if (reset_seen && freed_now > tail_total_q[port] + int'(tail)) begin
          $error("port %0d frees a context of no ended frame", port);
        end

        open_now = open_q[port] + int'(first && admit_core_valid[port]) - int'(ended_q[port]);
        waiting_now = waiting_q[port] + int'(tail) - int'(credit);
        open_q[port] <= open_now;
        waiting_q[port] <= waiting_now;
        flight_q[port] <= open_now + waiting_now;
        due_total_q[port] <= due_now;
        freed_total_q[port] <= freed_now;
        credit_total_q[port] <= credit_total_q[port] + int'(credit);
        tail_total_q[port] <= tail_total_q[port] + int'(tail);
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
