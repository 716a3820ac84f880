// RX admission checker
module hfg_classifier_admit_checker
  import hfg_pkg::*;
#(
    parameter int unsigned FRAME_LIMIT = 8,
    parameter int unsigned HOLD_CYCLES = 80,
    parameter int unsigned LATE_CYCLES = HOLD_CYCLES - 1
) (
    input logic                 clk,
    input logic                 rst_n,
    input logic [NUM_PORTS-1:0] rx_admit_valid,
    input logic [NUM_PORTS-1:0] rx_admit_last,
    input logic [NUM_PORTS-1:0] class_admit_runt,
    input logic [NUM_PORTS-1:0] mode_admit_context_free,
    input logic [NUM_PORTS-1:0] admit_credit,
    input logic [NUM_PORTS-1:0] admit_core_valid,
    input logic [NUM_PORTS-1:0] admit_class_drop
);

  // Check only after the first reset, because the design starts from unknown values
  bit reset_seen;
  always @(posedge clk or negedge rst_n) begin
    if (rst_n === 1'b0) reset_seen <= 1'b1;
  end

  // Frames in flight per port by the last-cycle table, and credits whose context is still held
  longint                 cycle_q;
  longint                 due_q        [NUM_PORTS] [$];
  longint                 held_q       [NUM_PORTS] [$];
  int                     early_q      [NUM_PORTS];
  int                     open_q       [NUM_PORTS];
  int                     waiting_q    [NUM_PORTS];
  int                     flight_q     [NUM_PORTS];
  int                     tail_total_q [NUM_PORTS];
  int                     freed_total_q[NUM_PORTS];
  longint                 late_worst_q [NUM_PORTS];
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
        held_q[port].delete();
        early_q[port]       <= 0;
        open_q[port]        <= 0;
        waiting_q[port]     <= 0;
        flight_q[port]      <= 0;
        tail_total_q[port]  <= 0;
        freed_total_q[port] <= 0;
      end
    end else begin
      cycle_q <= cycle_q + 1;
      for (int port = 0; port < NUM_PORTS; port++) begin
        logic first;
        logic tail;
        int   credits;
        int   early;
        int   freed_now;
        int   open_now;
        first = rx_admit_valid[port] && !in_frame_q[port];
        tail  = ended_q[port] && !class_admit_runt[port];
        refused_q[port] <= first && !admit_core_valid[port];
        ended_q[port]   <= admit_core_valid[port] && rx_admit_last[port];
        if (rx_admit_valid[port]) begin
          in_frame_q[port] <= !rx_admit_last[port];
          if (first) admitted_q[port] <= admit_core_valid[port];
        end

        // Hold each frame with a key until cycle L + H - 1, whatever its context does
        if (tail) due_q[port].push_back(cycle_q + longint'(HOLD_CYCLES) - 2);
        credits = 0;
        early   = early_q[port];
        while (due_q[port].size() > 0 && due_q[port][0] <= cycle_q) begin
          void'(due_q[port].pop_front());
          credits++;
          if (early > 0) early--;
          else held_q[port].push_back(cycle_q);
        end

        if (reset_seen) begin
          a_credit_at_hold_end :
          assert (int'(admit_credit[port]) == credits)
          else
            $error(
                "port %0d returns %0d credits where the hold ends for %0d frames",
                port,
                admit_credit[port],
                credits
            );
        end

        // Pair each freed context with the oldest credit, both in frame order
        if (mode_admit_context_free[port]) begin
          if (held_q[port].size() > 0) begin
            longint late;
            late = cycle_q - held_q[port].pop_front();
            if (late > late_worst_q[port]) late_worst_q[port] <= late;
          end else begin
            early++;
          end
        end
        early_q[port] <= early;

        // Flag a context still held past the bound once, then forget it
        if (reset_seen && held_q[port].size() > 0) begin
          a_context_bound :
          assert (held_q[port][0] + longint'(LATE_CYCLES) >= cycle_q)
          else begin
            $error("port %0d frame context held more than %0d cycles after its credit", port,
                   LATE_CYCLES);
            void'(held_q[port].pop_front());
          end
        end

        freed_now = freed_total_q[port] + int'(mode_admit_context_free[port]);
        if (reset_seen && freed_now > tail_total_q[port] + int'(tail)) begin
          $error("port %0d frees a context of no ended frame", port);
        end

        open_now = open_q[port] + int'(first && admit_core_valid[port]) - int'(ended_q[port]);
        open_q[port] <= open_now;
        waiting_q[port] <= waiting_q[port] + int'(tail) - credits;
        flight_q[port] <= open_now + waiting_q[port] + int'(tail) - credits;
        freed_total_q[port] <= freed_now;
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

  // Report the latest context seen after its credit
  final begin
    longint worst;
    worst = 0;
    for (int port = 0; port < NUM_PORTS; port++) begin
      if (late_worst_q[port] > worst) worst = late_worst_q[port];
    end
    $display("admission: latest context freed %0d cycles after its credit, bound %0d", worst,
             LATE_CYCLES);
  end

endmodule
