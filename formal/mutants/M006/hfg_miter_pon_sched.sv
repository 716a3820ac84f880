// PON scheduler mutant miter
module hfg_miter_pon_sched
  import hfg_build_pkg::*;
  import hfg_pkg::*;
  import hfg_pon_pkg::*;
(
    input logic           clk,
    input logic           rst_n,
    input logic           regs_pon_pattern_write,
    input pattern_index_t regs_pon_pattern_index,
    input pon_pattern_t   regs_pon_pattern,
    input lead_t          regs_pon_lead,
    input logic           time_pon_convert_ready,
    input logic           time_pon_convert_valid,
    input lt_t            time_pon_convert_lt,
    input logic           time_pon_convert_error,
    input lt_t            time_pon_lt_next,
    input bt_t            time_pon_period,
    input logic           pon_req_ready
);

  // Outputs of one copy
  typedef struct packed {
    logic                        pattern_ready;
    logic                        commit_refused;
    logic [NUM_PON_PATTERNS-1:0] active;
    logic                        convert_valid;
    tod_t                        convert_tod;
    logic                        req_valid;
    grant_req_t                  req;
    logic                        stats_late;
    logic                        stats_skip;
  } sched_out_t;

  logic       started_q = 1'b0;
  sched_out_t original_out;
  sched_out_t mutant_out;

  // Start in reset, which may come again at any time
  always_ff @(posedge clk) begin
    started_q <= 1'b1;
  end

  always_comb begin
    if (!started_q) begin
      assume (!rst_n);
    end
  end

  hfg_pon_sched original (
      .clk                    (clk),
      .rst_n                  (rst_n),
      .regs_pon_pattern_write (regs_pon_pattern_write),
      .regs_pon_pattern_index (regs_pon_pattern_index),
      .regs_pon_pattern       (regs_pon_pattern),
      .pon_regs_pattern_ready (original_out.pattern_ready),
      .pon_regs_commit_refused(original_out.commit_refused),
      .pon_regs_active        (original_out.active),
      .regs_pon_lead          (regs_pon_lead),
      .pon_time_convert_valid (original_out.convert_valid),
      .pon_time_convert_tod   (original_out.convert_tod),
      .time_pon_convert_ready (time_pon_convert_ready),
      .time_pon_convert_valid (time_pon_convert_valid),
      .time_pon_convert_lt    (time_pon_convert_lt),
      .time_pon_convert_error (time_pon_convert_error),
      .time_pon_lt_next       (time_pon_lt_next),
      .time_pon_period        (time_pon_period),
      .pon_req_valid          (original_out.req_valid),
      .pon_req_ready          (pon_req_ready),
      .pon_req                (original_out.req),
      .pon_stats_late         (original_out.stats_late),
      .pon_stats_skip         (original_out.stats_skip)
  );

  hfg_pon_sched_mutant mutant (
      .clk                    (clk),
      .rst_n                  (rst_n),
      .regs_pon_pattern_write (regs_pon_pattern_write),
      .regs_pon_pattern_index (regs_pon_pattern_index),
      .regs_pon_pattern       (regs_pon_pattern),
      .pon_regs_pattern_ready (mutant_out.pattern_ready),
      .pon_regs_commit_refused(mutant_out.commit_refused),
      .pon_regs_active        (mutant_out.active),
      .regs_pon_lead          (regs_pon_lead),
      .pon_time_convert_valid (mutant_out.convert_valid),
      .pon_time_convert_tod   (mutant_out.convert_tod),
      .time_pon_convert_ready (time_pon_convert_ready),
      .time_pon_convert_valid (time_pon_convert_valid),
      .time_pon_convert_lt    (time_pon_convert_lt),
      .time_pon_convert_error (time_pon_convert_error),
      .time_pon_lt_next       (time_pon_lt_next),
      .time_pon_period        (time_pon_period),
      .pon_req_valid          (mutant_out.req_valid),
      .pon_req_ready          (pon_req_ready),
      .pon_req                (mutant_out.req),
      .pon_stats_late         (mutant_out.stats_late),
      .pon_stats_skip         (mutant_out.stats_skip)
  );

  // Every output equal
  always_comb begin
    if (started_q) begin
      assert (original_out == mutant_out);
    end
  end

`ifndef OUTPUTS_ONLY
  // Every register equal, except the arming limit in reset and in the cycle after it. These make
  // the induction step hold from any state, which the outputs alone would not.
  // A planted-fault run leaves them out, so that its counterexample shows on the outputs.
  logic reset_q;

  always_ff @(posedge clk) begin
    reset_q <= !rst_n;
  end

  always_comb begin
    if (started_q) begin
      assert (original.arm_product_q == mutant.arm_product_q);
      assert (original.lead_arm_q == mutant.lead_arm_q);
      assert (original.late_limit_q == mutant.late_limit_q);
      if (rst_n && !reset_q) begin
        assert (original.arm_limit_q == mutant.arm_limit_q);
      end

      // Nothing reads the limit in the cycle after reset
      if (reset_q) begin
        assert (!original.u_commit.commit_table_valid);
        assert (original.u_table.entry_q == '0);
      end

      assert (original.u_commit.state_q == mutant.u_commit.state_q);
      assert (original.u_commit.index_q == mutant.u_commit.index_q);
      assert (original.u_commit.pattern_q == mutant.u_commit.pattern_q);
      assert (original.u_commit.base_q == mutant.u_commit.base_q);
      assert (original.u_commit.entry_q == mutant.u_commit.entry_q);
      assert (original.u_commit.refused_q == mutant.u_commit.refused_q);

      assert (original.u_table.entry_q == mutant.u_table.entry_q);
      assert (original.u_table.armed_q == mutant.u_table.armed_q);
      assert (original.u_table.busy_q == mutant.u_table.busy_q);
      assert (original.u_table.first_q == mutant.u_table.first_q);
      assert (original.u_table.advance1_valid_q == mutant.u_table.advance1_valid_q);
      assert (original.u_table.advance1_index_q == mutant.u_table.advance1_index_q);
      assert (original.u_table.advance1_start_q == mutant.u_table.advance1_start_q);
      assert (original.u_table.advance1_period_q == mutant.u_table.advance1_period_q);
      assert (original.u_table.advance2_valid_q == mutant.u_table.advance2_valid_q);
      assert (original.u_table.advance2_index_q == mutant.u_table.advance2_index_q);
      assert (original.u_table.advance2_frac_q == mutant.u_table.advance2_frac_q);
      assert (original.u_table.advance2_frac_carry_q == mutant.u_table.advance2_frac_carry_q);
      assert (original.u_table.advance2_low_q == mutant.u_table.advance2_low_q);
      assert (original.u_table.advance2_low_carry_q == mutant.u_table.advance2_low_carry_q);
      assert (original.u_table.advance2_high_q == mutant.u_table.advance2_high_q);
      assert (original.u_table.update_valid_q == mutant.u_table.update_valid_q);
      assert (original.u_table.update_index_q == mutant.u_table.update_index_q);
      assert (original.u_table.update_start_q == mutant.u_table.update_start_q);

      assert (original.u_issue.head_valid_q == mutant.u_issue.head_valid_q);
      assert (original.u_issue.head_q == mutant.u_issue.head_q);
      assert (original.u_issue.tail_valid_q == mutant.u_issue.tail_valid_q);
      assert (original.u_issue.tail_q == mutant.u_issue.tail_q);
      assert (original.u_issue.request_valid_q == mutant.u_issue.request_valid_q);
      assert (original.u_issue.request_q == mutant.u_issue.request_q);
      assert (original.u_issue.late_q == mutant.u_issue.late_q);
      assert (original.u_issue.skip_q == mutant.u_issue.skip_q);
    end
  end
`endif

endmodule
