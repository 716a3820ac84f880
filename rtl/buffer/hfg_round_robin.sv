// Round-robin arbiter
module hfg_round_robin #(
    parameter  int unsigned COUNT   = 4,
    localparam int unsigned INDEX_W = (COUNT > 1) ? $clog2(COUNT) : 1
) (
    input  logic               clk,
    input  logic               rst_n,
    input  logic [  COUNT-1:0] request,
    input  logic               advance,
    output logic [  COUNT-1:0] grant,
    output logic               grant_valid,
    output logic [INDEX_W-1:0] grant_index
);

  logic [COUNT-1:0] above_q;
  logic [COUNT-1:0] masked;
  logic [COUNT-1:0] candidates;

  // Prefer requests above the last winner
  assign masked = request & above_q;
  assign candidates = (|masked) ? masked : request;
  assign grant_valid = |request;

  // Pick the lowest candidate
  always_comb begin
    grant = '0;
    grant_index = '0;
    for (int index = COUNT - 1; index >= 0; index--) begin
      if (candidates[index]) begin
        grant = '0;
        grant[index] = 1'b1;
        grant_index = INDEX_W'(index);
      end
    end
  end

  // Move the pointer past the winner
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      above_q <= '0;
    end else if (advance && grant_valid) begin
      for (int unsigned index = 0; index < COUNT; index++) begin
        above_q[index] <= (index > 32'(grant_index));
      end
    end
  end

endmodule
