// Time scale mutant miter
module hfg_miter_time_scale
  import hfg_pkg::*;
  import hfg_time_pkg::*;
(
    input logic                                clk,
    input logic                                rst_n,
    input logic                                convert_scale_valid,
    input logic signed [CONVERT_SECONDS_W-1:0] convert_scale_seconds
);

  logic               started_q = 1'b0;
  logic               original_convert_valid;
  logic               mutant_convert_valid;
  logic [LT_NS_W-1:0] original_convert_offset;
  logic [LT_NS_W-1:0] mutant_convert_offset;

  // Start in reset, which may come again at any time
  always_ff @(posedge clk) begin
    started_q <= 1'b1;
  end

  always_comb begin
    if (!started_q) begin
      assume (!rst_n);
    end
  end

  hfg_time_scale original (
      .clk                  (clk),
      .rst_n                (rst_n),
      .convert_scale_valid  (convert_scale_valid),
      .convert_scale_seconds(convert_scale_seconds),
      .scale_convert_valid  (original_convert_valid),
      .scale_convert_offset (original_convert_offset)
  );

  hfg_time_scale_mutant mutant (
      .clk                  (clk),
      .rst_n                (rst_n),
      .convert_scale_valid  (convert_scale_valid),
      .convert_scale_seconds(convert_scale_seconds),
      .scale_convert_valid  (mutant_convert_valid),
      .scale_convert_offset (mutant_convert_offset)
  );

  // Every output equal
  always_comb begin
    if (started_q) begin
      assert (original_convert_valid == mutant_convert_valid);
      assert (original_convert_offset == mutant_convert_offset);
    end
  end

`ifndef OUTPUTS_ONLY
  // Every register equal except the resolve counter, which the mutant runs backwards. These
  // make the induction step hold from any state, which the outputs alone would not.
  // A planted-fault run leaves them out, so that its counterexample shows on the outputs.
  always_comb begin
    if (started_q) begin
      assert (original.state_q == mutant.state_q);
      assert (original.pending_q == mutant.pending_q);
      assert (original.multiplicand_q == mutant.multiplicand_q);
      assert (original.multiplier_q == mutant.multiplier_q);
      assert (original.step_q == mutant.step_q);
      assert (original.sum_q == mutant.sum_q);
      assert (original.carry_q == mutant.carry_q);
      assert (original.resolve_carry_q == mutant.resolve_carry_q);
      assert (original.convert_valid_q == mutant.convert_valid_q);
      assert (original.convert_offset_q == mutant.convert_offset_q);
      assert (mutant.chunk_q == -original.chunk_q);
    end
  end
`endif

endmodule
