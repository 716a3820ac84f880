// Formal register settings
module hfg_formal_config
  import hfg_pkg::*;
#(
    // Hold the latencies and overheads at their reset values instead of free ones
    parameter bit FIXED_SETTINGS = 1'b0
) (
    input  logic    clk,
    input  logic    rst_n,
    input  config_t free_config,
    input  bt_t     time_bt_period,
    output config_t regs_config
);

  localparam int unsigned CT_MIN_PERIODS = 22;

  config_t settings_q;
  config_t settings;

  // Hold the settings from the reset cycle on
  always_ff @(posedge clk) begin
    settings_q <= free_config;
  end

  always_comb begin
    if (rst_n) begin
      assume (free_config == settings_q);
    end
  end

  // Reset values of the booking section
  always_comb begin
    settings = free_config;
    if (FIXED_SETTINGS) begin
      settings.ct_latency  = latency_t'(32'h0036_1BB1);
      settings.sf_latency  = latency_t'(32'h00C0_0000);
      settings.min_latency = latency_t'(32'h0060_0000);
      settings.ptp_margin  = latency_t'(32'h0002_0000);
      for (int unsigned port = 0; port < NUM_PORTS; port++) begin
        settings.port[port].overhead = OVERHEAD_W'(20);
      end
    end
  end

  // Hold the settings to the rules of the booking section
  always_comb begin
    assume (latency_to_bt(settings.ptp_margin) < time_bt_period + time_bt_period);
    assume (latency_to_bt(
        settings.min_latency
    ) >= time_bt_period + latency_to_bt(
        settings.ptp_margin
    ));
    assume (settings.sf_latency >= settings.min_latency);
    assume (latency_to_bt(settings.ct_latency) >= bt_t'(CT_MIN_PERIODS) * time_bt_period);
  end

  assign regs_config = settings;

endmodule
