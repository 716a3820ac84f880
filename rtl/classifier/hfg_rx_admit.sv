// RX frame admission
module hfg_rx_admit
  import hfg_pkg::*;
  import hfg_classifier_pkg::ADMIT_FRAMES;
#(
    parameter int unsigned FRAME_LIMIT = ADMIT_FRAMES
) (
    input  logic                 clk,
    input  logic                 rst_n,
    input  logic [NUM_PORTS-1:0] rx_admit_valid,
    input  logic [NUM_PORTS-1:0] rx_admit_last,
    input  logic [NUM_PORTS-1:0] class_admit_runt,
    input  logic [NUM_PORTS-1:0] mode_admit_context_free,
    output logic [NUM_PORTS-1:0] admit_core_valid,
    output logic [NUM_PORTS-1:0] admit_class_drop
);

  localparam int unsigned COUNT_W = $clog2(FRAME_LIMIT + 1);

  typedef logic [COUNT_W-1:0] count_t;

  for (genvar port = 0; port < NUM_PORTS; port++) begin : g_port
    logic   in_frame_q;
    logic   admitted_q;
    logic   room_q;
    count_t flight_q;
    count_t flight_d;
    logic   first;
    logic   take;
    logic   drop_q;

    // Decide at the first beat from registered state only, so RX sees no extra logic depth
    assign first = rx_admit_valid[port] && !in_frame_q;
    assign take = first && room_q;
    assign admit_core_valid[port] = rx_admit_valid[port] && (in_frame_q ? admitted_q : room_q);

    // Follow the frame boundaries of every accepted beat
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        in_frame_q <= 1'b0;
        admitted_q <= 1'b0;
      end else if (rx_admit_valid[port]) begin
        in_frame_q <= !rx_admit_last[port];
        if (first) begin
          admitted_q <= room_q;
        end
      end
    end

    // Count frames from their first beat until their context or runt is freed
    always_comb begin
      flight_d = flight_q + count_t'(take) - count_t'(class_admit_runt[port]) -
          count_t'(mode_admit_context_free[port]);
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        flight_q <= '0;
        room_q   <= 1'b1;
      end else if (take || class_admit_runt[port] || mode_admit_context_free[port]) begin
        flight_q <= flight_d;
        room_q   <= flight_d < count_t'(FRAME_LIMIT);
      end
    end

    // Report each refused frame once
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        drop_q <= 1'b0;
      end else begin
        drop_q <= first && !room_q;
      end
    end

    assign admit_class_drop[port] = drop_q;
  end

endmodule
