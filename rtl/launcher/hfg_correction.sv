// correctionField update
module hfg_correction
  import hfg_pkg::*;
  import hfg_launch_pkg::*;
(
    input  logic   clk,
    input  logic   rst_n,
    // Only nanosecond bits 31..0 and the top 16 fraction bits form the stamp.
    /* verilator lint_off UNUSEDSIGNAL */
    input  lt_t    time_correction_lt,
    input  lt_t    time_correction_lt_next,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic   port_correction_valid,
    input  stamp_t port_correction_offset,
    input  corr_t  port_correction_old,
    input  logic   port_correction_retire,
    input  logic   port_correction_launch,
    output logic   correction_port_valid,
    output corr_t  correction_port_value
);

  localparam int unsigned HALF_W = CORR_W / 2;

  logic                launched_q;
  stamp_t              launch_stamp_q;
  stamp_t              stamp_in;
  logic                sum_valid_q;
  logic                sum_ahead_q;
  stamp_t              sum_q;
  logic   [  HALF_W:0] low;
  logic   [HALF_W-1:0] high;
  logic   [HALF_W-1:0] high_carry;
  logic                candidate_good_q;
  corr_t               candidate_q;
  logic                hold_valid_q;
  corr_t               hold_q;

  // Capture the launch stamp
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      launched_q <= 1'b0;
    end else if (port_correction_retire || port_correction_launch) begin
      launched_q <= !port_correction_retire;
    end
  end

  always_ff @(posedge clk) begin
    if (port_correction_launch) launch_stamp_q <= lt_to_stamp(time_correction_lt);
  end

  // Sum the residence time, modulo 2^32 ns
  // Before launch the stage assumes a launch in the next cycle, and the second stage keeps
  // the result only if that launch happened.
  assign stamp_in = launched_q ? launch_stamp_q : lt_to_stamp(time_correction_lt_next);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sum_valid_q <= 1'b0;
      sum_ahead_q <= 1'b0;
    end else begin
      sum_valid_q <= port_correction_valid && !port_correction_retire;
      sum_ahead_q <= !launched_q;
    end
  end

  always_ff @(posedge clk) begin
    if (port_correction_valid) sum_q <= stamp_in + port_correction_offset;
  end

  // Add it to the old value, the upper half by carry select
  assign low = {1'b0, port_correction_old[HALF_W-1:0]} + {1'b0, sum_q[HALF_W-1:0]};
  assign high = port_correction_old[CORR_W-1:HALF_W] + HALF_W'(sum_q[STAMP_W-1:HALF_W]);
  assign high_carry = port_correction_old[CORR_W-1:HALF_W] +
      HALF_W'(sum_q[STAMP_W-1:HALF_W]) + 1'b1;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      candidate_good_q <= 1'b0;
    end else begin
      candidate_good_q <= sum_valid_q && !port_correction_retire &&
          (!sum_ahead_q || port_correction_launch);
    end
  end

  always_ff @(posedge clk) begin
    if (sum_valid_q) candidate_q <= {low[HALF_W] ? high_carry : high, low[HALF_W-1:0]};
  end

  // Hold the value for the later beats
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hold_valid_q <= 1'b0;
    end else if (port_correction_retire || (candidate_good_q && !hold_valid_q)) begin
      hold_valid_q <= !port_correction_retire;
    end
  end

  always_ff @(posedge clk) begin
    if (candidate_good_q && !hold_valid_q) hold_q <= candidate_q;
  end

  assign correction_port_valid = candidate_good_q || hold_valid_q;
  assign correction_port_value = candidate_good_q ? candidate_q : hold_q;

endmodule
