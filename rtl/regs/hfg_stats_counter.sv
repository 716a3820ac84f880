// Statistics counter
module hfg_stats_counter #(
    parameter int unsigned COUNT_W  = 48,
    parameter int unsigned SPLIT_W  = 16,
    parameter int unsigned AMOUNT_W = 1
) (
    input  logic                clk,
    input  logic                rst_n,
    input  logic                event_count_valid,
    input  logic [AMOUNT_W-1:0] event_count_amount,
    output logic [ COUNT_W-1:0] count_base,
    output logic                count_carry
);

  logic [        SPLIT_W-1:0] low_q;
  logic                       carry_q;
  logic [COUNT_W-SPLIT_W-1:0] high_q;
  logic [          SPLIT_W:0] low_sum;

  // Add to the low part, carry into the high part a cycle later
  assign low_sum = {1'b0, low_q} + (SPLIT_W + 1)'(event_count_amount);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      low_q   <= '0;
      carry_q <= 1'b0;
    end else if (event_count_valid || carry_q) begin
      if (event_count_valid) begin
        low_q <= low_sum[SPLIT_W-1:0];
      end
      carry_q <= event_count_valid && low_sum[SPLIT_W];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      high_q <= '0;
    end else if (carry_q) begin
      high_q <= high_q + 1'b1;
    end
  end

  assign count_base  = {high_q, low_q};
  assign count_carry = carry_q;

endmodule
