// PON burst scheduler
module hfg_pon_sched
  import hfg_build_pkg::*;
  import hfg_pkg::*;
  import hfg_pon_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Pattern commit and lead time
    input  logic                                  regs_pon_pattern_write,
    input  pattern_index_t                        regs_pon_pattern_index,
    input  pon_pattern_t                          regs_pon_pattern,
    output logic                                  pon_regs_pattern_ready,
    output logic                                  pon_regs_commit_refused,
    output logic           [NUM_PON_PATTERNS-1:0] pon_regs_active,
    input  lead_t                                 regs_pon_lead,

    // ToD to LT conversion
    output logic pon_time_convert_valid,
    output tod_t pon_time_convert_tod,
    input  logic time_pon_convert_ready,
    input  logic time_pon_convert_valid,
    input  lt_t  time_pon_convert_lt,
    input  logic time_pon_convert_error,

    // Time
    input lt_t time_pon_lt_next,
    input bt_t time_pon_period,

    // Grant requests to the OLT
    output logic       pon_req_valid,
    input  logic       pon_req_ready,
    output grant_req_t pon_req,

    // Statistics
    output logic pon_stats_late,
    output logic pon_stats_skip
);

  logic           [  PERIOD_BT_W-1:0] period_bt;
  logic           [ARM_PRODUCT_W-1:0] arm_product_q;
  logic           [     ARM_NS_W-1:0] arm_ns;
  logic           [         LEAD_W:0] lead_arm_q;
  lt_ns_t                             arm_limit_q;
  lt_ns_t                             late_limit_q;
  lt_ns_t                             ns_next;
  logic                               unused_time;

  logic                               commit_table_valid;
  pattern_index_t                     commit_table_index;
  pattern_entry_t                     commit_table_entry;
  logic                               table_commit_done;
  logic                               table_commit_refused;
  logic                               issue_table_ready;
  logic                               table_issue_valid;
  burst_t                             table_issue_burst;

  // Only the nanoseconds of LT, the low bits of the clock period and whole nanoseconds of the
  // arming product are used
  assign ns_next = time_pon_lt_next.ns;
  assign period_bt = time_pon_period[PERIOD_BT_W-1:0];
  assign unused_time = ^{
      time_pon_lt_next.frac, time_pon_period[BT_W-1:PERIOD_BT_W], arm_product_q[BT_FRAC_W-1:0]
  };

  // Arming distance: the period rounded up at 2^-24 ns, times the arming cycles, plus 1 ns
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      arm_product_q <= '0;
    end else begin
      arm_product_q <= (ARM_PRODUCT_W'(period_bt) + 1'b1) * ARM_CYCLES;
    end
  end

  assign arm_ns = arm_product_q[ARM_PRODUCT_W-1:BT_FRAC_W] + 1'b1;

  // Compare limits for the cycle ahead
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lead_arm_q   <= '0;
      arm_limit_q  <= '0;
      late_limit_q <= '0;
    end else begin
      lead_arm_q   <= (LEAD_W + 1)'(regs_pon_lead) + (LEAD_W + 1)'(arm_ns);
      arm_limit_q  <= ns_next + LT_NS_W'(lead_arm_q);
      late_limit_q <= ns_next + LT_NS_W'(regs_pon_lead);
    end
  end

  hfg_pon_commit u_commit (
      .clk                    (clk),
      .rst_n                  (rst_n),
      .regs_pon_pattern_write (regs_pon_pattern_write),
      .regs_pon_pattern_index (regs_pon_pattern_index),
      .regs_pon_pattern       (regs_pon_pattern),
      .pon_regs_pattern_ready (pon_regs_pattern_ready),
      .pon_regs_commit_refused(pon_regs_commit_refused),
      .pon_time_convert_valid (pon_time_convert_valid),
      .pon_time_convert_tod   (pon_time_convert_tod),
      .time_pon_convert_ready (time_pon_convert_ready),
      .time_pon_convert_valid (time_pon_convert_valid),
      .time_pon_convert_lt    (time_pon_convert_lt),
      .time_pon_convert_error (time_pon_convert_error),
      .commit_table_valid     (commit_table_valid),
      .commit_table_index     (commit_table_index),
      .commit_table_entry     (commit_table_entry),
      .table_commit_done      (table_commit_done),
      .table_commit_refused   (table_commit_refused)
  );

  hfg_pon_table u_table (
      .clk                  (clk),
      .rst_n                (rst_n),
      .sched_table_arm_limit(arm_limit_q),
      .commit_table_valid   (commit_table_valid),
      .commit_table_index   (commit_table_index),
      .commit_table_entry   (commit_table_entry),
      .table_commit_done    (table_commit_done),
      .table_commit_refused (table_commit_refused),
      .table_regs_active    (pon_regs_active),
      .issue_table_ready    (issue_table_ready),
      .table_issue_valid    (table_issue_valid),
      .table_issue_burst    (table_issue_burst)
  );

  hfg_pon_issue u_issue (
      .clk                   (clk),
      .rst_n                 (rst_n),
      .sched_issue_ns_next   (ns_next),
      .sched_issue_late_limit(late_limit_q),
      .table_issue_valid     (table_issue_valid),
      .table_issue_burst     (table_issue_burst),
      .issue_table_ready     (issue_table_ready),
      .pon_req_valid         (pon_req_valid),
      .pon_req_ready         (pon_req_ready),
      .pon_req               (pon_req),
      .pon_stats_late        (pon_stats_late),
      .pon_stats_skip        (pon_stats_skip)
  );

endmodule
