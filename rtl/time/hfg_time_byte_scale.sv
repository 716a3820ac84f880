// Scaled byte time passes
module hfg_time_byte_scale
  import hfg_pkg::*;
  import hfg_time_pkg::*;
(
    input  logic                       clk,
    input  logic                       rst_n,
    input  byte_time_t [NUM_PORTS-1:0] regs_time_byte_time,
    input  logic       [NUM_PORTS-1:0] regs_time_byte_time_write,
    input  freq_t                      regs_time_freq,
    input  logic                       regs_time_freq_write,
    output byte_time_t [NUM_PORTS-1:0] time_byte_time,
    output logic                       byte_scale_busy
);

  // The last result of a pass leaves the multiplier in the pass's last cycle
  localparam int unsigned PASS_LAST = NUM_PORTS + PRODUCT_LATENCY - 1;
  localparam int unsigned PASS_STEP_W = $clog2(PASS_LAST + 1);

  logic                         write_any;
  logic                         pass_start;
  logic                         pass_active_q;
  logic                         pass_stale_q;
  logic       [PASS_STEP_W-1:0] pass_step_q;
  byte_time_t [  NUM_PORTS-1:0] pass_operand_q;
  freq_t                        pass_freq_q;
  byte_time_t                   product_result;
  byte_time_t [  NUM_PORTS-1:0] result_q;
  byte_time_t [  NUM_PORTS-1:0] scaled_q;

  assign write_any  = regs_time_freq_write || (|regs_time_byte_time_write);
  assign pass_start = (write_any || pass_stale_q) && !pass_active_q;

  // Run one pass at a time, and another after it if a write came during it
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pass_active_q <= 1'b0;
      pass_stale_q  <= 1'b0;
      pass_step_q   <= '0;
    end else begin
      if (pass_start) begin
        pass_active_q <= 1'b1;
        pass_step_q   <= '0;
      end else if (pass_active_q) begin
        pass_step_q <= pass_step_q + 1'b1;
        if (pass_step_q == PASS_STEP_W'(PASS_LAST)) begin
          pass_active_q <= 1'b0;
        end
      end
      if (pass_start) begin
        pass_stale_q <= 1'b0;
      end else if (pass_active_q && write_any) begin
        pass_stale_q <= 1'b1;
      end
    end
  end

  // Take every byte time at the start, then shift one port a cycle into the multiplier
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pass_operand_q <= {NUM_PORTS{DEFAULT_BYTE_TIME}};
      pass_freq_q    <= '0;
    end else if (pass_start) begin
      pass_operand_q <= regs_time_byte_time;
      pass_freq_q    <= regs_time_freq;
    end else if (pass_active_q) begin
      for (int unsigned port = 0; port + 1 < NUM_PORTS; port++) begin
        pass_operand_q[port] <= pass_operand_q[port+1];
      end
    end
  end

  hfg_time_product #(
      .OPERAND_W   (BYTE_TIME_W),
      .RESULT_LSB  (BYTE_TIME_FRAC_W),
      .RESULT_W    (BYTE_TIME_W),
      .ROUND_UP    (1'b1),
      .ADD_HEADROOM(1'b1),
      .RESET_RESULT(DEFAULT_SCALED_BYTE_TIME)
  ) u_product (
      .clk                 (clk),
      .rst_n               (rst_n),
      .time_product_operand(pass_operand_q[0]),
      .time_product_freq   (pass_freq_q),
      .product_time_result (product_result)
  );

  // Collect the results of the pass
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      result_q <= {NUM_PORTS{DEFAULT_SCALED_BYTE_TIME}};
    end else begin
      for (int unsigned port = 0; port < NUM_PORTS; port++) begin
        if (pass_active_q && pass_step_q == PASS_STEP_W'(port + PRODUCT_LATENCY)) begin
          result_q[port] <= product_result;
        end
      end
    end
  end

  // Switch every port in the same cycle
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      scaled_q <= {NUM_PORTS{DEFAULT_SCALED_BYTE_TIME}};
    end else if (pass_active_q && pass_step_q == PASS_STEP_W'(PASS_LAST)) begin
      for (int unsigned port = 0; port + 1 < NUM_PORTS; port++) begin
        scaled_q[port] <= result_q[port];
      end
      scaled_q[NUM_PORTS-1] <= product_result;
    end
  end

  assign time_byte_time  = scaled_q;
  assign byte_scale_busy = pass_start || pass_active_q;

endmodule
