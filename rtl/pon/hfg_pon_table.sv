// PON pattern table and burst selection
module hfg_pon_table
  import hfg_build_pkg::*;
  import hfg_pkg::*;
  import hfg_pon_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // LT of this cycle plus lead and arming distance
    input lt_ns_t sched_table_arm_limit,

    // Commit of one pattern
    input  logic                                  commit_table_valid,
    input  pattern_index_t                        commit_table_index,
    input  pattern_entry_t                        commit_table_entry,
    output logic                                  table_commit_done,
    output logic                                  table_commit_refused,
    output logic           [NUM_PON_PATTERNS-1:0] table_regs_active,

    // Selected burst to the issue stage
    input  logic   issue_table_ready,
    output logic   table_issue_valid,
    output burst_t table_issue_burst
);

  localparam int unsigned N = NUM_PON_PATTERNS;

  // Pattern state
  pattern_entry_t [N-1:0] entry_q;
  logic [N-1:0] armed_q;
  logic [N-1:0] busy_q;
  logic [N-1:0][N-1:0] first_q;

  // Selection
  logic [N-1:0] candidate;
  logic [N-1:0] select_onehot;
  logic select_fire;
  pattern_entry_t select_entry;
  pattern_index_t select_index;

  // Advance adder stages
  logic advance1_valid_q;
  pattern_index_t advance1_index_q;
  lt_t advance1_start_q;
  period_t advance1_period_q;
  logic advance2_valid_q;
  pattern_index_t advance2_index_q;
  logic [FRAC_W-1:0] advance2_frac_q;
  logic advance2_frac_carry_q;
  logic [LOW_NS_W-1:0] advance2_low_q;
  logic advance2_low_carry_q;
  logic [HIGH_NS_W-1:0] advance2_high_q;
  logic [LOW_NS_W-1:0] advance_low;
  logic advance_low_carry;
  logic [HIGH_NS_W-1:0] advance_high;
  lt_t advance_start;

  // Commit write
  logic [N-1:0] commit_target;
  logic commit_target_busy;
  logic commit_fire;
  logic commit_too_close;
  logic commit_apply;

  // Order update
  logic update_valid_q;
  pattern_index_t update_index_q;
  lt_ns_t update_start_q;
  logic [N-1:0] update_first;
  logic [N-1:0] busy_set;
  logic [N-1:0] busy_clear;

  // Arm every pattern whose burst start minus lead lies within the arming distance
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      armed_q <= '0;
    end else begin
      for (int unsigned index = 0; index < N; index++) begin
        armed_q[index] <= entry_q[index].enable &&
            !ns_before(sched_table_arm_limit, entry_q[index].start.ns);
      end
    end
  end

  // Pick the candidate that goes before every other candidate
  assign candidate = armed_q & ~busy_q;

  always_comb begin
    for (int unsigned index = 0; index < N; index++) begin
      select_onehot[index] = candidate[index] && &(first_q[index] | ~candidate | (N'(1) << index));
    end
  end

  assign select_fire = issue_table_ready && (candidate != '0);

  always_comb begin
    select_entry = '0;
    select_index = '0;
    for (int unsigned index = 0; index < N; index++) begin
      if (select_onehot[index]) begin
        select_entry = select_entry | entry_q[index];
        select_index = select_index | PATTERN_W'(index);
      end
    end
  end

  assign table_issue_valid = select_fire;
  assign table_issue_burst = '{
          index: select_index,
          alloc_id: select_entry.alloc_id,
          start: select_entry.start,
          bytes: select_entry.bytes
      };

  // Add the period to the selected start over two cycles
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      advance1_valid_q  <= 1'b0;
      advance1_index_q  <= '0;
      advance1_start_q  <= '0;
      advance1_period_q <= '0;
    end else begin
      advance1_valid_q <= select_fire;
      if (select_fire) begin
        advance1_index_q  <= select_index;
        advance1_start_q  <= select_entry.start;
        advance1_period_q <= select_entry.period;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      advance2_valid_q      <= 1'b0;
      advance2_index_q      <= '0;
      advance2_frac_q       <= '0;
      advance2_frac_carry_q <= 1'b0;
      advance2_low_q        <= '0;
      advance2_low_carry_q  <= 1'b0;
      advance2_high_q       <= '0;
    end else begin
      advance2_valid_q <= advance1_valid_q;
      if (advance1_valid_q) begin
        advance2_index_q <= advance1_index_q;
        {advance2_frac_carry_q, advance2_frac_q} <=
            {1'b0, advance1_start_q.frac} + {1'b0, advance1_period_q.frac};
        {advance2_low_carry_q, advance2_low_q} <=
            {1'b0, advance1_start_q.ns[LOW_NS_W-1:0]} + {1'b0, advance1_period_q.ns};
        advance2_high_q <= advance1_start_q.ns[LT_NS_W-1:LOW_NS_W];
      end
    end
  end

  assign {advance_low_carry, advance_low} = {1'b0, advance2_low_q} + (LOW_NS_W + 1)'(advance2_frac_carry_q);
  assign advance_high = advance2_high_q + HIGH_NS_W'(advance2_low_carry_q) +
      HIGH_NS_W'(advance_low_carry);
  assign advance_start = '{ns: {advance_high, advance_low}, frac: advance2_frac_q};

  // Apply a commit in a cycle without an advance write, never to a pattern in flight
  always_comb begin
    for (int unsigned index = 0; index < N; index++) begin
      commit_target[index] = (commit_table_index == PATTERN_W'(index));
    end
  end

  assign commit_target_busy = ((busy_q | (select_fire ? select_onehot : '0)) & commit_target) != '0;
  assign commit_fire = commit_table_valid && !advance2_valid_q && !commit_target_busy;

  // Refuse a pattern that would already be armed in the cycle after the write
  assign commit_too_close = commit_table_entry.enable && !ns_before(
      sched_table_arm_limit, commit_table_entry.start.ns
  );
  assign commit_apply = commit_fire && !commit_too_close;

  assign table_commit_done = commit_fire;
  assign table_commit_refused = commit_fire && commit_too_close;

  // Write pattern state
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      entry_q <= '0;
    end else begin
      if (advance2_valid_q) begin
        entry_q[advance2_index_q].start <= advance_start;
      end
      if (commit_apply) begin
        entry_q[commit_table_index] <= commit_table_entry;
      end
    end
  end

  // Order the rewritten start against every other pattern in the next cycle
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      update_valid_q <= 1'b0;
      update_index_q <= '0;
      update_start_q <= '0;
    end else begin
      update_valid_q <= advance2_valid_q || commit_apply;
      if (advance2_valid_q) begin
        update_index_q <= advance2_index_q;
        update_start_q <= advance_start.ns;
      end else if (commit_apply) begin
        update_index_q <= commit_table_index;
        update_start_q <= commit_table_entry.start.ns;
      end
    end
  end

  always_comb begin
    for (int unsigned index = 0; index < N; index++) begin
      update_first[index] = ns_before(update_start_q, entry_q[index].start.ns) ||
          ((update_start_q == entry_q[index].start.ns) && (PATTERN_W'(index) > update_index_q));
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int unsigned row = 0; row < N; row++) begin
        for (int unsigned column = 0; column < N; column++) begin
          first_q[row][column] <= (row < column);
        end
      end
    end else if (update_valid_q) begin
      for (int unsigned index = 0; index < N; index++) begin
        if (PATTERN_W'(index) != update_index_q) begin
          first_q[update_index_q][index] <= update_first[index];
          first_q[index][update_index_q] <= !update_first[index];
        end
      end
    end
  end

  // Hold a pattern out of selection from its selection or commit until its order is updated
  always_comb begin
    busy_set   = '0;
    busy_clear = '0;
    if (select_fire) begin
      busy_set = busy_set | select_onehot;
    end
    if (commit_apply) begin
      busy_set[commit_table_index] = 1'b1;
    end
    if (update_valid_q) begin
      busy_clear[update_index_q] = 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      busy_q <= '0;
    end else if ((busy_set | busy_clear) != '0) begin
      busy_q <= (busy_q & ~busy_clear) | busy_set;
    end
  end

  always_comb begin
    for (int unsigned index = 0; index < N; index++) begin
      table_regs_active[index] = entry_q[index].enable;
    end
  end

endmodule
