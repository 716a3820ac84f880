// Mode selector
module hfg_mode_select
  import hfg_pkg::*;
  import hfg_mode_pkg::*;
(
    input  logic                                            clk,
    input  logic                                            rst_n,
    input  logic                                            class_mode_desc_valid,
    // The flow number and class are already folded into the status bits.
    /* verilator lint_off UNUSEDSIGNAL */
    input  ingress_desc_t                                   class_mode_desc,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic             [NUM_PORTS-1:0]                buffer_mode_tail_valid,
    input  tail_record_t     [NUM_PORTS-1:0]                buffer_mode_tail,
    output logic             [NUM_PORTS-1:0]                mode_buffer_tail_ready,
    output logic             [NUM_PORTS-1:0]                mode_admit_context_free,
    input  logic             [NUM_PORTS-1:0]                buffer_mode_tap_free,
    input  cell_count_t                                     buffer_free_cells,
    // Only enables, latencies and the protected reserve are used here.
    /* verilator lint_off UNUSEDSIGNAL */
    input  config_t                                         regs_mode_config,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic             [NUM_PORTS-1:0]                mode_buffer_decision_valid,
    output header_decision_t [NUM_PORTS-1:0]                mode_buffer_decision,
    output logic                                            mode_booker_header_valid,
    output book_req_t                                       mode_booker_header,
    input  logic                                            booker_mode_header_result_valid,
    input  header_result_t                                  booker_mode_header_result,
    output logic             [NUM_PORTS-1:0]                mode_booker_tail_valid,
    output book_req_t        [NUM_PORTS-1:0]                mode_booker_tail,
    input  logic             [NUM_PORTS-1:0]                booker_mode_tail_ready,
    input  logic             [NUM_PORTS-1:0]                booker_mode_tail_drop,
    input  logic             [NUM_PORTS-1:0][NUM_PORTS-1:0] booker_mode_tail_done,
    output logic                                            mode_buffer_release_valid,
    output release_req_t                                    mode_buffer_release,
    input  logic                                            buffer_mode_release_ready,
    output mode_event_t      [NUM_PORTS-1:0]                mode_stats_event
);

  localparam int unsigned CELL_SHIFT = $clog2(CELL_BYTES);

  // Stored frames of one ingress to one egress, from the descriptor to the booking or drop. The
  // bound covers every context, the request register, both calendar queues, the calendar intake
  // and step, and the reports still on their way back.
  localparam int unsigned STORED_MAX = CONTEXT_DEPTH + hfg_booker_pkg::PROTECTED_DEPTH +
      hfg_booker_pkg::BEST_EFFORT_DEPTH + 8;
  localparam int unsigned STORED_W = $clog2(STORED_MAX + 1);

  typedef logic [STORED_W-1:0] stored_count_t;

  // Descriptor stage
  port_t                                            desc_ingress;
  port_t                                            desc_egress;
  logic                                             egress_enabled;
  logic                                             below_reserve;
  head_outcome_e                                    desc_outcome;
  logic                                             desc_stored;
  logic                                             desc_waiting;
  logic                                             desc_outstanding;
  logic                                             ct_request;
  bt_t                                              ct_departure;
  context_t                                         desc_context;

  // Header request and decision pipeline
  logic                                             header_valid_q;
  book_req_t                                        header_q;
  logic          [DECISION_STAGES:1]                decision_valid_q;
  decision_t     [DECISION_STAGES:1]                decision_q;
  logic                                             result_valid;
  decision_t                                        result_stage;
  logic                                             result_granted;
  logic          [    NUM_PORTS-1:0]                outstanding;

  // Stored frames waiting for their booking
  logic                                             stored_valid_q;
  port_t                                            stored_ingress_q;
  port_t                                            stored_egress_q;
  port_t         [   RESULT_STAGE:1]                decision_egress_q;
  logic                                             granted_q;
  port_t                                            granted_ingress_q;
  port_t                                            granted_egress_q;
  logic          [    NUM_PORTS-1:0]                tail_drop;
  port_t         [    NUM_PORTS-1:0]                taken_egress_q;
  stored_count_t [    NUM_PORTS-1:0][NUM_PORTS-1:0] stored_count_q;
  stored_count_t [    NUM_PORTS-1:0][NUM_PORTS-1:0] stored_count_next;
  logic          [    NUM_PORTS-1:0][NUM_PORTS-1:0] stored_waiting_q;

  // Contexts
  logic          [    NUM_PORTS-1:0]                context_push;
  slot_t         [    NUM_PORTS-1:0]                context_slot;
  // Admission keeps every context queue below full, so only the checker reads the flags.
  /* verilator lint_off UNUSEDSIGNAL */
  logic          [    NUM_PORTS-1:0]                context_full;
  /* verilator lint_on UNUSEDSIGNAL */
  logic          [    NUM_PORTS-1:0]                context_decide;
  logic          [    NUM_PORTS-1:0]                head_valid;
  logic          [    NUM_PORTS-1:0]                head_decided;
  logic          [    NUM_PORTS-1:0]                head_cut_through;
  context_t      [    NUM_PORTS-1:0]                head_entry;
  logic          [    NUM_PORTS-1:0]                context_pop;
  logic          [    NUM_PORTS-1:0]                context_free_q;

  // Tail stage
  logic          [    NUM_PORTS-1:0]                tail_resolved;
  logic          [    NUM_PORTS-1:0]                tail_forward;
  logic          [    NUM_PORTS-1:0]                tail_release;
  logic          [    NUM_PORTS-1:0]                tail_matched;
  mode_event_t   [    NUM_PORTS-1:0]                tail_event;
  logic          [    NUM_PORTS-1:0]                request_free;
  logic          [    NUM_PORTS-1:0]                request_valid_q;
  book_req_t     [    NUM_PORTS-1:0]                request_q;
  book_req_t     [    NUM_PORTS-1:0]                request_next;

  // Dropped lists
  logic          [    NUM_PORTS-1:0]                tail_push;
  release_req_t  [    NUM_PORTS-1:0]                tail_list;
  release_req_t  [    NUM_PORTS-1:0]                taken_list_q;

  // Look up per-port settings of the descriptor
  assign desc_ingress = class_mode_desc.ingress;
  assign desc_egress  = class_mode_desc.egress;

  always_comb begin
    egress_enabled = 1'b0;
    desc_waiting = 1'b0;
    desc_outstanding = 1'b0;
    for (int unsigned port = 0; port < NUM_PORTS; port++) begin
      if (desc_egress == port_t'(port)) begin
        egress_enabled = regs_mode_config.port[port].enable;
      end
      if (desc_ingress == port_t'(port)) begin
        desc_outstanding = outstanding[port];
        for (int unsigned egress = 0; egress < NUM_PORTS; egress++) begin
          if (desc_egress == port_t'(egress)) begin
            desc_waiting = stored_waiting_q[port][egress];
          end
        end
      end
    end

    // The frame of the previous descriptor is not counted yet
    if (stored_valid_q && stored_ingress_q == desc_ingress && stored_egress_q == desc_egress) begin
      desc_waiting = 1'b1;
    end
  end

  // Classify the frame at its header
  assign below_reserve = buffer_free_cells < regs_mode_config.protected_reserve;

  always_comb begin
    if (!class_mode_desc.hit) begin
      desc_outcome = HEAD_MISS;
    end else if (class_mode_desc.mode == FWD_DROP || class_mode_desc.mode == FWD_RESERVED) begin
      desc_outcome = HEAD_FLOW_DROP;
    end else if (!egress_enabled) begin
      desc_outcome = HEAD_DISABLED;
    end else if (!class_mode_desc.status.protect && below_reserve) begin
      desc_outcome = HEAD_RESERVE;
    end else begin
      desc_outcome = HEAD_FORWARD;
    end
  end

  // Ask for cut-through only when nothing earlier can be overtaken
  always_comb begin
    ct_request = class_mode_desc_valid && desc_outcome == HEAD_FORWARD &&
        class_mode_desc.status.ct_allowed && !desc_waiting && !desc_outstanding;
    for (int unsigned port = 0; port < NUM_PORTS; port++) begin
      if (desc_ingress == port_t'(port)) begin
        ct_request = ct_request && buffer_mode_tap_free[port];
      end
    end
  end

  assign ct_departure = class_mode_desc.arrival + latency_to_bt(regs_mode_config.ct_latency);

  // Send the header request
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      header_valid_q <= 1'b0;
    end else begin
      header_valid_q <= ct_request;
    end
  end

  always_ff @(posedge clk) begin
    if (ct_request) begin
      header_q.header <= 1'b1;
      header_q.protect <= class_mode_desc.status.protect;
      header_q.ingress <= desc_ingress;
      header_q.egress <= desc_egress;
      header_q.seq <= class_mode_desc.seq;
      header_q.status <= class_mode_desc.status;
      header_q.head_cell <= '0;
      header_q.start_bank <= '0;
      header_q.length <= class_mode_desc.max_len;
      header_q.earliest <= ct_departure;
      header_q.sfd <= class_mode_desc.sfd;
      header_q.correction <= class_mode_desc.correction;
    end
  end

  assign mode_booker_header_valid = header_valid_q;
  assign mode_booker_header = header_q;

  // Carry every frame to the cycle of its header result
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      decision_valid_q <= '0;
    end else begin
      decision_valid_q <= {decision_valid_q[DECISION_STAGES-1:1], class_mode_desc_valid};
    end
  end

  always_ff @(posedge clk) begin
    if (class_mode_desc_valid) begin
      decision_q[1].cut_through <= ct_request;
      decision_q[1].ingress <= desc_ingress;
      decision_q[1].seq <= class_mode_desc.seq;
      for (int unsigned port = 0; port < NUM_PORTS; port++) begin
        if (desc_ingress == port_t'(port)) begin
          decision_q[1].slot <= context_slot[port];
        end
      end
    end
    for (int unsigned stage = 2; stage <= DECISION_STAGES; stage++) begin
      if (decision_valid_q[stage-1]) begin
        decision_q[stage] <= decision_q[stage-1];
      end
    end
  end

  // Ingress ports with a cut-through request not yet reflected in the tap state
  always_comb begin
    outstanding = '0;
    for (int unsigned stage = 1; stage <= DECISION_STAGES; stage++) begin
      for (int unsigned port = 0; port < NUM_PORTS; port++) begin
        if (decision_valid_q[stage] && decision_q[stage].cut_through &&
            decision_q[stage].ingress == port_t'(port)) begin
          outstanding[port] = 1'b1;
        end
      end
    end
  end

  // Decide every frame four cycles after its header request slot
  assign result_valid = decision_valid_q[RESULT_STAGE];
  assign result_stage = decision_q[RESULT_STAGE];
  assign result_granted = result_valid && result_stage.cut_through &&
      booker_mode_header_result_valid && booker_mode_header_result.granted &&
      booker_mode_header_result.ingress == result_stage.ingress &&
      booker_mode_header_result.seq == result_stage.seq;

  always_comb begin
    for (int unsigned port = 0; port < NUM_PORTS; port++) begin
      mode_buffer_decision_valid[port] = result_valid && result_stage.ingress == port_t'(port);
      mode_buffer_decision[port].seq = result_stage.seq;
      mode_buffer_decision[port].cut_through = result_granted;
      context_decide[port] = mode_buffer_decision_valid[port] && result_stage.cut_through;
    end
  end

  // Note a forwarded frame at its descriptor, to be counted in the next cycle
  assign desc_stored = class_mode_desc_valid && desc_outcome == HEAD_FORWARD;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stored_valid_q <= 1'b0;
    end else begin
      stored_valid_q <= desc_stored;
    end
  end

  always_ff @(posedge clk) begin
    if (desc_stored) begin
      stored_ingress_q <= desc_ingress;
      stored_egress_q  <= desc_egress;
    end
  end

  // Carry the egress of every frame to its header result
  always_ff @(posedge clk) begin
    if (class_mode_desc_valid) begin
      decision_egress_q[1] <= desc_egress;
    end
    for (int unsigned stage = 2; stage <= RESULT_STAGE; stage++) begin
      if (decision_valid_q[stage-1]) begin
        decision_egress_q[stage] <= decision_egress_q[stage-1];
      end
    end
  end

  // Register a grant before it leaves the count
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      granted_q <= 1'b0;
    end else begin
      granted_q <= result_granted;
    end
  end

  always_ff @(posedge clk) begin
    if (result_granted) begin
      granted_ingress_q <= result_stage.ingress;
      granted_egress_q  <= decision_egress_q[RESULT_STAGE];
    end
  end

  // Build the frame context
  always_comb begin
    desc_context.seq = class_mode_desc.seq;
    desc_context.outcome = desc_outcome;
    desc_context.egress = desc_egress;
    desc_context.status = class_mode_desc.status;
    desc_context.max_len = class_mode_desc.max_len;
    desc_context.sfd = class_mode_desc.sfd;
    desc_context.correction = class_mode_desc.correction;
  end

  // Frame contexts and tails, per ingress port
  for (genvar port = 0; port < NUM_PORTS; port++) begin : g_ingress
    // The ingress and sequence fields of a tail record repeat what its context holds.
    /* verilator lint_off UNUSEDSIGNAL */
    tail_record_t tail;
    context_t     head;
    /* verilator lint_on UNUSEDSIGNAL */
    logic         stored_drop;
    logic         oversize;

    assign context_push[port] = class_mode_desc_valid && desc_ingress == port_t'(port);

    hfg_mode_context context_queue (
        .clk                       (clk),
        .rst_n                     (rst_n),
        .select_context_push       (context_push[port]),
        .select_context_entry      (desc_context),
        .select_context_decided    (!ct_request),
        .context_select_slot       (context_slot[port]),
        .context_select_full       (context_full[port]),
        .select_context_decide     (context_decide[port]),
        .select_context_decide_slot(result_stage.slot),
        .select_context_cut_through(result_granted),
        .context_tail_valid        (head_valid[port]),
        .context_tail_decided      (head_decided[port]),
        .context_tail_cut_through  (head_cut_through[port]),
        .context_tail_entry        (head_entry[port]),
        .tail_context_pop          (context_pop[port])
    );

    // Pair the tail record with the oldest context, which holds the same frame because
    // both come in frame order and a context never overflows
    assign tail = buffer_mode_tail[port];
    assign head = head_entry[port];
    assign tail_matched[port] = buffer_mode_tail_valid[port] && head_valid[port];
    assign tail_resolved[port] = tail_matched[port] && head_decided[port];
    assign oversize = (tail.length > head.max_len) || (32'(tail.length) > MAX_FRAME_BYTES);

    // Choose the tail outcome, first reason first
    always_comb begin
      tail_event[port] = '0;
      stored_drop = 1'b1;
      if (head_cut_through[port]) begin
        stored_drop = 1'b1;
      end else if (head.outcome == HEAD_DISABLED) begin
        tail_event[port].disabled_drop = 1'b1;
      end else if (head.outcome == HEAD_RESERVE) begin
        tail_event[port].reserve_drop = 1'b1;
      end else if (head.outcome != HEAD_FORWARD) begin
        stored_drop = 1'b1;
      end else if (tail.fcs_error) begin
        tail_event[port].fcs_drop = 1'b1;
      end else if (32'(tail.length) < MIN_FRAME_BYTES) begin
        tail_event[port].runt_drop = 1'b1;
      end else if (oversize) begin
        tail_event[port].oversize_drop = 1'b1;
      end else if (tail.no_cell || tail.overflow) begin
        stored_drop = 1'b1;
      end else begin
        stored_drop = 1'b0;
      end
    end

    assign tail_forward[port] = !stored_drop;
    assign tail_release[port] = stored_drop && tail.stored;
    assign tail_drop[port] = tail_resolved[port] && stored_drop && !head_cut_through[port] &&
        head.outcome == HEAD_FORWARD;

    // Take a dropped tail record at once, a forwarded one once its request has room
    assign request_free[port] = !request_valid_q[port] || booker_mode_tail_ready[port];
    assign mode_buffer_tail_ready[port] = tail_resolved[port] &&
        (!tail_forward[port] || request_free[port]);
    assign context_pop[port] = mode_buffer_tail_ready[port];

    // Report each freed context to the admission checker
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        context_free_q[port] <= 1'b0;
      end else begin
        context_free_q[port] <= context_pop[port];
      end
    end

    assign mode_admit_context_free[port] = context_free_q[port];

    // Store-and-forward booking request
    always_comb begin
      request_next[port].header = 1'b0;
      request_next[port].protect = head.status.protect;
      request_next[port].ingress = port_t'(port);
      request_next[port].egress = head.egress;
      request_next[port].seq = tail.seq;
      request_next[port].status = head.status;
      request_next[port].head_cell = tail.head_cell;
      request_next[port].start_bank = tail.start_bank;
      request_next[port].length = tail.length;
      request_next[port].earliest = tail.tail + latency_to_bt(regs_mode_config.sf_latency);
      request_next[port].sfd = head.sfd;
      request_next[port].correction = head.correction;
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        request_valid_q[port] <= 1'b0;
      end else if (request_free[port]) begin
        request_valid_q[port] <= mode_buffer_tail_ready[port] && tail_forward[port];
      end
    end

    always_ff @(posedge clk) begin
      if (mode_buffer_tail_ready[port] && tail_forward[port]) begin
        request_q[port] <= request_next[port];
      end
    end

    assign mode_booker_tail_valid[port] = request_valid_q[port];
    assign mode_booker_tail[port] = request_q[port];

    // Keep the list and egress of the request the calendar took, in case it drops the frame
    always_ff @(posedge clk) begin
      if (request_valid_q[port] && booker_mode_tail_ready[port]) begin
        taken_list_q[port].head_cell <= request_q[port].head_cell;
        taken_list_q[port].length <= request_q[port].length;
        taken_egress_q[port] <= request_q[port].egress;
      end
    end

    // List of a dropped stored frame, or the cells written for a frame that is not stored
    assign tail_push[port] = tail_resolved[port] && !tail_forward[port] &&
        (tail_release[port] || tail.loose_cells != '0);
    assign tail_list[port].head_cell = tail.head_cell;
    assign tail_list[port].length = tail.stored ? tail.length :
        frame_len_t'(tail.loose_cells) << CELL_SHIFT;

    // Events of this ingress port
    always_comb begin
      mode_stats_event[port] = '0;
      if (mode_buffer_tail_ready[port]) begin
        mode_stats_event[port] = tail_event[port];
      end
      mode_stats_event[port].cut_through = result_granted && result_stage.ingress == port_t'(port);
      mode_stats_event[port].store_forward = request_valid_q[port] && booker_mode_tail_ready[port];
    end
  end

  // Count the forwarded frames of each ingress and egress until their cut-through grant, booking
  // or drop. A granted frame leaves a cycle late, while its ingress still has a request
  // outstanding, and a calendar reports a booking a cycle after it.
  always_comb begin
    for (int unsigned ingress = 0; ingress < NUM_PORTS; ingress++) begin
      for (int unsigned egress = 0; egress < NUM_PORTS; egress++) begin
        stored_count_next[ingress][egress] = stored_count_q[ingress][egress] +
            stored_count_t'(stored_valid_q && stored_ingress_q == port_t'(ingress) &&
                      stored_egress_q == port_t'(egress)) -
            stored_count_t'(granted_q && granted_ingress_q == port_t'(ingress) &&
                      granted_egress_q == port_t'(egress)) -
            stored_count_t'(tail_drop[ingress] && head_entry[ingress].egress == port_t'(egress)) -
            stored_count_t'(booker_mode_tail_drop[ingress] && taken_egress_q[ingress] == port_t'(egress)) -
            stored_count_t'(booker_mode_tail_done[egress][ingress]);
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stored_count_q   <= '0;
      stored_waiting_q <= '0;
    end else begin
      for (int unsigned ingress = 0; ingress < NUM_PORTS; ingress++) begin
        for (int unsigned egress = 0; egress < NUM_PORTS; egress++) begin
          stored_waiting_q[ingress][egress] <= stored_count_next[ingress][egress] != '0;
        end
      end
      stored_count_q <= stored_count_next;
    end
  end

  // Release every dropped list without holding its source
  hfg_mode_release release_queue (
      .clk                       (clk),
      .rst_n                     (rst_n),
      .select_release_queue_valid(booker_mode_tail_drop),
      .select_release_queue      (taken_list_q),
      .select_release_tail_valid (tail_push),
      .select_release_tail       (tail_list),
      .release_buffer_valid      (mode_buffer_release_valid),
      .release_buffer_list       (mode_buffer_release),
      .buffer_release_ready      (buffer_mode_release_ready)
  );

endmodule
