// Exact-match flow table
module hfg_flow_table
  import hfg_build_pkg::NUM_FLOWS;
  import hfg_pkg::*;
  import hfg_classifier_pkg::*;
(
    input  logic                         clk,
    input  logic                         rst_n,
    input  logic                         arbiter_table_valid,
    input  flow_key_t                    arbiter_table_key,
    output logic                         table_class_hit,
    output flow_t                        table_class_flow,
    output flow_result_t                 table_class_result,
    output logic                         table_class_rate,
    input  logic                         regs_table_write,
    input  flow_t                        regs_table_index,
    input  flow_entry_t                  regs_table_entry,
    input  byte_time_t   [NUM_PORTS-1:0] time_table_byte_time
);

  localparam int unsigned TREE_SIZE = 2 ** FLOW_W;
  localparam int unsigned RESULT_W = $bits(flow_result_t);
  localparam int unsigned COPIES = 2;
  localparam flow_t LAST_FLOW = flow_t'(NUM_FLOWS - 1);

  if (TREE_SIZE != NUM_FLOWS) begin : g_bad_flows
    $error("hfg_flow_table needs NUM_FLOWS to be a power of two");
  end

  typedef enum logic [1:0] {
    COMMIT_IDLE,
    COMMIT_RATE,
    COMMIT_HOLD,
    COMMIT_COPY
  } commit_state_e;

  // Lowest matching entry, as {hit, index}
  function automatic logic [FLOW_W:0] lowest_match(logic [TREE_SIZE-1:0] candidates);
    logic  [TREE_SIZE-1:0] any;
    flow_t                 index[TREE_SIZE];
    for (int unsigned leaf = 0; leaf < TREE_SIZE; leaf++) begin
      any[leaf]   = candidates[leaf];
      index[leaf] = flow_t'(leaf);
    end
    for (int unsigned level = 0; level < FLOW_W; level++) begin
      for (int unsigned node = 0; node < (TREE_SIZE >> (level + 1)); node++) begin
        index[node] = any[2*node] ? index[2*node] : index[2*node+1];
        any[node]   = any[2*node] || any[2*node+1];
      end
    end
    return {any[0], index[0]};
  endfunction

  // Entries
  logic          [NUM_FLOWS-1:0] entry_valid_q;
  flow_key_t     [NUM_FLOWS-1:0] entry_key_q;
  logic          [NUM_FLOWS-1:0] rate_q;
  logic                          active_q;

  // Compare stage
  logic          [NUM_FLOWS-1:0] match;

  // Encode stage
  logic                          lookup_s1_q;
  logic                          copy_s1_q;
  logic          [NUM_FLOWS-1:0] match_s1_q;
  logic                          hit_s1;
  flow_t                         index_s1;

  // Result stage
  logic                          hit_s2_q;
  flow_t                         index_s2_q;
  logic                          copy_s2_q;

  // Result RAM copies
  logic          [   COPIES-1:0] ram_enable;
  logic          [   COPIES-1:0] ram_write;
  flow_t                         ram_address            [COPIES];
  flow_result_t                  ram_read_data          [COPIES];
  flow_result_t                  ram_write_data;
  logic                          maintain_read;
  logic                          maintain_enable;
  flow_t                         maintain_address;

  // Commits
  logic                          commit_pending_q;
  flow_t                         commit_pending_index_q;
  flow_entry_t                   commit_pending_entry_q;
  commit_state_e                 commit_state_q;
  flow_t                         commit_index_q;
  flow_entry_t                   commit_entry_q;
  logic                          commit_rate_q;
  logic                          commit_start;
  logic                          write_new;
  logic                          write_copy;

  // Rate sweep
  byte_time_t    [NUM_PORTS-1:0] byte_time_q;
  logic                          byte_time_change;
  logic                          sweep_active_q;
  flow_t                         sweep_index_q;
  logic                          sweep_start;

  // Rate jobs
  logic                          job_valid_q;
  rate_tag_t                     job_tag_q;
  port_t                         job_ingress_q;
  logic                          job_copy_q;
  port_t                         job_egress;
  frame_len_t                    job_max_len;
  logic                          rate_valid;
  rate_tag_t                     rate_tag;
  logic                          rate_allowed;

  // Compare every entry with the key
  always_comb begin
    for (int unsigned flow = 0; flow < NUM_FLOWS; flow ++) begin
      match[flow] = entry_valid_q[flow] && (entry_key_q[flow] == arbiter_table_key);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lookup_s1_q <= 1'b0;
    end else begin
      lookup_s1_q <= arbiter_table_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (arbiter_table_valid) begin
      match_s1_q <= match;
      copy_s1_q  <= active_q;
    end
  end

  // Encode the lowest matching entry and read its result
  assign {hit_s1, index_s1} = lookup_s1_q ? lowest_match(match_s1_q) : '0;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hit_s2_q <= 1'b0;
    end else begin
      hit_s2_q <= hit_s1;
    end
  end

  always_ff @(posedge clk) begin
    if (hit_s1) begin
      index_s2_q <= index_s1;
      copy_s2_q  <= copy_s1_q;
    end
  end

  assign table_class_hit = hit_s2_q;
  assign table_class_flow = index_s2_q;
  assign table_class_result = ram_read_data[copy_s2_q];
  assign table_class_rate = rate_q[index_s2_q];

  // Share each copy between lookups and maintenance. Maintenance only uses the copy that
  // lookups did not read in the previous cycle, so the two never meet.
  assign maintain_read = sweep_start && entry_valid_q[sweep_index_q];
  assign maintain_enable = maintain_read || write_new || write_copy;
  assign maintain_address = maintain_read ? sweep_index_q : commit_index_q;
  always_comb begin
    ram_write_data.egress = commit_entry_q.egress;
    ram_write_data.traffic_class = commit_entry_q.traffic_class;
    ram_write_data.mode = commit_entry_q.mode;
    ram_write_data.max_len = commit_entry_q.max_len;
  end

  always_comb begin
    for (int unsigned copy = 0; copy < COPIES; copy++) begin
      logic lookup_here;
      logic maintain_here;
      lookup_here = hit_s1 && (copy_s1_q == 1'(copy));
      maintain_here = maintain_enable && (active_q != 1'(copy));
      ram_enable[copy] = lookup_here || maintain_here;
      ram_write[copy] = maintain_here && (write_new || write_copy);
      ram_address[copy] = lookup_here ? index_s1 : maintain_address;
    end
  end

  for (genvar copy = 0; copy < COPIES; copy++) begin : g_copy
    hfg_ram_sp #(
        .WIDTH(RESULT_W),
        .DEPTH(NUM_FLOWS)
    ) u_results (
        .clk         (clk),
        .enable      (ram_enable[copy]),
        .write_enable(ram_write[copy]),
        .address     (ram_address[copy]),
        .write_data  (ram_write_data),
        .read_data   (ram_read_data[copy])
    );
  end

  // Hold a commit until the previous one has finished
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      commit_pending_q <= 1'b0;
    end else if (regs_table_write || commit_start) begin
      commit_pending_q <= regs_table_write;
    end
  end

  always_ff @(posedge clk) begin
    if (regs_table_write) begin
      commit_pending_index_q <= regs_table_index;
      commit_pending_entry_q <= regs_table_entry;
    end
  end

  // Run a commit: rate bit, inactive copy with the keys, then the other copy
  assign commit_start = commit_pending_q && (commit_state_q == COMMIT_IDLE);
  assign write_new = (commit_state_q == COMMIT_RATE) && rate_valid && rate_tag.commit;
  assign write_copy = (commit_state_q == COMMIT_COPY);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      commit_state_q <= COMMIT_IDLE;
    end else begin
      case (commit_state_q)
        COMMIT_IDLE: begin
          if (commit_start) begin
            commit_state_q <= COMMIT_RATE;
          end
        end
        COMMIT_RATE: begin
          if (write_new) begin
            commit_state_q <= COMMIT_HOLD;
          end
        end
        COMMIT_HOLD: begin
          commit_state_q <= COMMIT_COPY;
        end
        COMMIT_COPY: begin
          commit_state_q <= COMMIT_IDLE;
        end
        default: begin
          commit_state_q <= COMMIT_IDLE;
        end
      endcase
    end
  end

  always_ff @(posedge clk) begin
    if (commit_start) begin
      commit_index_q <= commit_pending_index_q;
      commit_entry_q <= commit_pending_entry_q;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      commit_rate_q <= 1'b0;
    end else if (write_new) begin
      commit_rate_q <= commit_entry_q.valid && rate_allowed;
    end
  end

  // Switch lookups to the written copy in the same edge as the key update
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      active_q <= 1'b0;
    end else if (write_new) begin
      active_q <= !active_q;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      entry_valid_q <= '0;
    end else if (write_new) begin
      entry_valid_q[commit_index_q] <= commit_entry_q.valid;
    end
  end

  always_ff @(posedge clk) begin
    if (write_new) begin
      entry_key_q[commit_index_q] <= commit_entry_q.key;
    end
  end

  // Update rate bits. A committed entry takes its bit with the second copy, when no lookup
  // that compared the old key can still read the bit.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rate_q <= '0;
    end else if (write_copy) begin
      rate_q[commit_index_q] <= commit_rate_q;
    end else if (rate_valid && !rate_tag.commit) begin
      rate_q[rate_tag.index] <= rate_tag.entry_valid && rate_allowed;
    end
  end

  // Sweep every entry again after a byte time changes
  assign byte_time_change = (time_table_byte_time != byte_time_q);
  assign sweep_start = sweep_active_q && !commit_pending_q && (commit_state_q == COMMIT_IDLE);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      byte_time_q <= '0;
    end else if (byte_time_change) begin
      byte_time_q <= time_table_byte_time;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sweep_active_q <= 1'b0;
      sweep_index_q  <= '0;
    end else if (byte_time_change) begin
      sweep_active_q <= 1'b1;
      sweep_index_q  <= '0;
    end else if (sweep_start) begin
      sweep_active_q <= (sweep_index_q != LAST_FLOW);
      sweep_index_q  <= (sweep_index_q == LAST_FLOW) ? '0 : sweep_index_q + 1'b1;
    end
  end

  // Issue rate jobs
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      job_valid_q <= 1'b0;
    end else begin
      job_valid_q <= commit_start || sweep_start;
    end
  end

  always_ff @(posedge clk) begin
    if (commit_start || sweep_start) begin
      job_tag_q.commit <= commit_start;
      job_copy_q <= !active_q;
      if (commit_start) begin
        job_tag_q.index <= commit_pending_index_q;
        job_tag_q.entry_valid <= commit_pending_entry_q.valid;
        job_ingress_q <= commit_pending_entry_q.key.ingress;
      end else begin
        job_tag_q.index <= sweep_index_q;
        job_tag_q.entry_valid <= entry_valid_q[sweep_index_q];
        job_ingress_q <= entry_key_q[sweep_index_q].ingress;
      end
    end
  end

  // Take the commit's own fields, or the result read from the inactive copy
  always_comb begin
    job_egress  = ram_read_data[job_copy_q].egress;
    job_max_len = ram_read_data[job_copy_q].max_len;
    if (job_tag_q.commit) begin
      job_egress  = commit_entry_q.egress;
      job_max_len = commit_entry_q.max_len;
    end
  end

  hfg_flow_rate u_rate (
      .clk                (clk),
      .rst_n              (rst_n),
      .table_rate_valid   (job_valid_q),
      .table_rate_tag     (job_tag_q),
      .table_rate_ingress (job_ingress_q),
      .table_rate_egress  (job_egress),
      .table_rate_max_len (job_max_len),
      .time_rate_byte_time(time_table_byte_time),
      .rate_table_valid   (rate_valid),
      .rate_table_tag     (rate_tag),
      .rate_table_allowed (rate_allowed)
  );

endmodule
