// Formal time base model
module hfg_formal_time
  import hfg_pkg::*;
#(
    // Drive the byte time of 25GbE (0.32 ns) instead of a free one
    parameter bit FIXED_BYTE_TIME = 1'b0,
    // Drive the nominal increment (2.353 ns) instead of a free one
    parameter bit FIXED_INCREMENT = 1'b0
) (
    input  logic                       clk,
    input  logic                       rst_n,
    input  incr_t                      free_increment,
    input  byte_time_t [NUM_PORTS-1:0] free_byte_time,
    output lt_t                        time_lt,
    output lt_t                        time_lt_next,
    output bt_t                        time_bt_now,
    output bt_t                        time_bt_next,
    output bt_t                        time_bt_setup,
    output bt_t                        time_bt_period,
    output lt_t                        time_step,
    output byte_time_t [NUM_PORTS-1:0] time_byte_time
);

  localparam byte_time_t BYTE_TIME_25G = byte_time_t'(40'd351843720889);
  localparam incr_t NOMINAL_INCREMENT = incr_t'({4'd2, 32'h5A5E_353F});

  incr_t                      increment_q;
  incr_t                      increment;
  byte_time_t [NUM_PORTS-1:0] byte_time_q;
  byte_time_t [NUM_PORTS-1:0] byte_time;
  lt_t                        lt_q;
  lt_t                        step;
  lt_t                        setup;

  // Hold the increment and byte times from the reset cycle on
  always_ff @(posedge clk) begin
    increment_q <= free_increment;
    byte_time_q <= free_byte_time;
  end

  always_comb begin
    if (rst_n) begin
      assume (free_increment == increment_q);
      assume (free_byte_time == byte_time_q);
    end
  end

  // Keep the increment near the nominal 2.353 ns, well inside any trim
  assign increment = FIXED_INCREMENT ? NOMINAL_INCREMENT : free_increment;

  always_comb begin
    assume (increment.ns == INCR_NS_W'(2));
  end

  // Keep each byte time between 0.25 and 1 ns, which covers 25GbE and the PON line
  assign byte_time = FIXED_BYTE_TIME ? {NUM_PORTS{BYTE_TIME_25G}} : free_byte_time;

  always_comb begin
    for (int unsigned port = 0; port < NUM_PORTS; port++) begin
      assume (byte_time[port][BYTE_TIME_W-1-:2] != 2'b00);
    end
  end

  // Start LT at zero, as the time base does, and advance it by the increment every cycle
  assign step  = lt_t'(increment);
  assign setup = lt_q + step + step + step;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      lt_q <= '0;
    end else begin
      lt_q <= lt_q + step;
    end
  end

  assign time_lt = lt_q;
  assign time_lt_next = lt_q + step;
  assign time_bt_now = lt_to_bt(lt_q);
  assign time_bt_next = lt_to_bt(time_lt_next);
  assign time_bt_setup = lt_to_bt(setup);
  assign time_bt_period = lt_to_bt(step);
  assign time_step = step;
  assign time_byte_time = byte_time;

endmodule
