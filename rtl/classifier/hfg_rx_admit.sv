// RX frame admission
module hfg_rx_admit
  import hfg_pkg::*;
  import hfg_classifier_pkg::ADMIT_FRAMES;
  import hfg_classifier_pkg::ADMIT_HOLD_CYCLES;
#(
    parameter int unsigned FRAME_LIMIT = ADMIT_FRAMES,
    parameter int unsigned HOLD_CYCLES = ADMIT_HOLD_CYCLES,
    parameter int unsigned STORE_LIMIT = 2 * ADMIT_FRAMES
) (
    input  logic                 clk,
    input  logic                 rst_n,
    input  logic [NUM_PORTS-1:0] rx_admit_valid,
    input  logic [NUM_PORTS-1:0] rx_admit_last,
    input  logic [NUM_PORTS-1:0] rx_admit_fcs_error,
    input  logic [NUM_PORTS-1:0] class_admit_runt,
    input  logic [NUM_PORTS-1:0] mode_admit_context_free,
    output logic [NUM_PORTS-1:0] admit_rx_ready,
    output logic [NUM_PORTS-1:0] admit_class_rx_valid,
    output logic [NUM_PORTS-1:0] admit_core_valid,
    output logic [NUM_PORTS-1:0] admit_core_fcs_error,
    output logic [NUM_PORTS-1:0] admit_class_drop
);

  localparam int unsigned COUNT_W = $clog2(FRAME_LIMIT + 1);
  localparam int unsigned HELD_W = $clog2(STORE_LIMIT + 1);

  // The tail is known one cycle after the last beat and a credit acts one cycle after its pulse
  localparam int unsigned HOLD_STAGES = HOLD_CYCLES - 2;

  typedef logic [COUNT_W-1:0] count_t;
  typedef logic [HELD_W-1:0] held_t;

  if (HOLD_CYCLES < 4) begin : g_short_hold
    $error("hold of %0d cycles is shorter than the tail decision", HOLD_CYCLES);
  end

  // Accept no RX beat while the core is in reset
  assign admit_rx_ready = {NUM_PORTS{rst_n}};
  assign admit_class_rx_valid = rx_admit_valid & admit_rx_ready;

  // Keep the FCS error flag on last beats only
  assign admit_core_fcs_error = rx_admit_fcs_error & rx_admit_last;

  // Credits go to the bound checker only
  /* verilator lint_off UNUSEDSIGNAL */
  logic [NUM_PORTS-1:0] admit_credit;
  /* verilator lint_on UNUSEDSIGNAL */

  for (genvar port = 0; port < NUM_PORTS; port++) begin : g_port
    logic                     in_frame_q;
    logic                     admitted_q;
    logic                     room_q;
    logic                     store_room_q;
    logic                     admit;
    count_t                   flight_q;
    count_t                   flight_d;
    held_t                    held_q;
    held_t                    held_d;
    logic                     freed;
    logic                     first;
    logic                     take;
    logic                     drop_q;
    logic                     ended_q;
    logic                     tail_start;
    logic   [HOLD_STAGES-1:0] hold_q;
    logic                     credit;

    // Decide at the first beat from registered state only, so RX sees no extra logic depth
    assign first = admit_class_rx_valid[port] && !in_frame_q;
    assign admit = room_q && store_room_q;
    assign take = first && admit;
    assign admit_core_valid[port] = admit_class_rx_valid[port] && (in_frame_q ? admitted_q : admit);

    // Follow the frame boundaries of every accepted beat
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        in_frame_q <= 1'b0;
        admitted_q <= 1'b0;
      end else if (admit_class_rx_valid[port]) begin
        in_frame_q <= !rx_admit_last[port];
        if (first) begin
          admitted_q <= admit;
        end
      end
    end

    // Mark the end of every admitted frame
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        ended_q <= 1'b0;
      end else begin
        ended_q <= admit_core_valid[port] && rx_admit_last[port];
      end
    end

    // Delay each frame with a key by the fixed hold
    assign tail_start = ended_q && !class_admit_runt[port];

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        hold_q <= '0;
      end else begin
        hold_q <= {hold_q[HOLD_STAGES-2:0], tail_start};
      end
    end

    // Return the credit when the hold ends. The frame can still hold its context, staging slot
    // and tail record for a while after that, and those stores are sized for it.
    assign credit = hold_q[HOLD_STAGES-1];
    assign admit_credit[port] = credit;

    // Count frames from their first beat until their credit or runt returns
    always_comb begin
      flight_d = flight_q + count_t'(take) - count_t'(class_admit_runt[port]) - count_t'(credit);
    end

    // Count frames from their first beat until their context is freed or their runt returns
    assign freed = mode_admit_context_free[port];

    always_comb begin
      held_d = held_q + held_t'(take) - held_t'(class_admit_runt[port]) - held_t'(freed);
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        flight_q <= '0;
        room_q   <= 1'b1;
      end else if (take || class_admit_runt[port] || credit) begin
        flight_q <= flight_d;
        room_q   <= flight_d < count_t'(FRAME_LIMIT);
      end
    end

    // Refuse a frame rather than overwrite a frame store. The stores hold STORE_LIMIT frames,
    // which the bound on late tail records keeps out of reach, so this never acts in a frame
    // stream that keeps that bound.
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        held_q       <= '0;
        store_room_q <= 1'b1;
      end else if (take || class_admit_runt[port] || freed) begin
        held_q       <= held_d;
        store_room_q <= held_d < held_t'(STORE_LIMIT);
      end
    end

    // Report each refused frame once
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        drop_q <= 1'b0;
      end else begin
        drop_q <= first && !admit;
      end
    end

    assign admit_class_drop[port] = drop_q;
  end

endmodule
