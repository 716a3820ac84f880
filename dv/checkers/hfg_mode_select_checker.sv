// Mode selector checker
module hfg_mode_select_checker
  import hfg_pkg::*;
  import hfg_mode_pkg::*;
(
    input logic                                            clk,
    input logic                                            rst_n,
    input logic                                            class_mode_desc_valid,
    input ingress_desc_t                                   class_mode_desc,
    input logic             [NUM_PORTS-1:0]                buffer_mode_tail_valid,
    input tail_record_t     [NUM_PORTS-1:0]                buffer_mode_tail,
    input logic             [NUM_PORTS-1:0]                mode_buffer_tail_ready,
    input logic             [NUM_PORTS-1:0]                mode_admit_context_free,
    input config_t                                         regs_mode_config,
    input logic             [NUM_PORTS-1:0]                mode_buffer_decision_valid,
    input header_decision_t [NUM_PORTS-1:0]                mode_buffer_decision,
    input logic                                            mode_booker_header_valid,
    input book_req_t                                       mode_booker_header,
    input logic                                            booker_mode_header_result_valid,
    input header_result_t                                  booker_mode_header_result,
    input logic             [NUM_PORTS-1:0]                mode_booker_tail_valid,
    input book_req_t        [NUM_PORTS-1:0]                mode_booker_tail,
    input logic             [NUM_PORTS-1:0]                booker_mode_tail_ready,
    input logic             [NUM_PORTS-1:0]                booker_mode_tail_drop,
    input logic             [NUM_PORTS-1:0][NUM_PORTS-1:0] booker_mode_tail_done,
    input cell_count_t                                     buffer_free_cells,
    input logic                                            mode_buffer_release_valid,
    input release_req_t                                    mode_buffer_release,
    input logic                                            buffer_mode_release_ready,
    input logic             [NUM_PORTS-1:0]                tail_matched,
    input logic             [NUM_PORTS-1:0]                tail_resolved,
    input logic             [NUM_PORTS-1:0]                tail_forward,
    input logic             [NUM_PORTS-1:0]                head_cut_through,
    input logic             [NUM_PORTS-1:0]                head_valid,
    input context_t         [NUM_PORTS-1:0]                head_entry,
    input logic             [NUM_PORTS-1:0]                context_push,
    input logic             [NUM_PORTS-1:0]                context_full
);

  // Check only after the first reset, because the design starts from unknown values
  bit reset_seen;
  always @(posedge clk or negedge rst_n) begin
    if (rst_n === 1'b0) reset_seen <= 1'b1;
  end

  localparam int unsigned DECISION_LATENCY = 5;
  localparam int unsigned RESULT_LATENCY = 4;

  // Cycles since reset, for properties that look back
  int unsigned cycles_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cycles_q <= 0;
    end else if (cycles_q < 16) begin
      cycles_q <= cycles_q + 1;
    end
  end

  // One decision per cycle at most
  one_decision_per_cycle :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) $onehot0(
      mode_buffer_decision_valid
  ))
  else $error("several header decisions in one cycle");

  // Header requests
  header_from_descriptor :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) mode_booker_header_valid |-> $past(
      class_mode_desc_valid
  ) && $past(
      class_mode_desc.status.ct_allowed
  ) && mode_booker_header.seq == $past(
      class_mode_desc.seq
  ) && mode_booker_header.ingress == $past(
      class_mode_desc.ingress
  ) && mode_booker_header.earliest == $past(
      class_mode_desc.arrival + latency_to_bt(regs_mode_config.ct_latency)
  ))
  else $error("header request does not match the descriptor before it");

  header_answered :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      mode_booker_header_valid |-> ##RESULT_LATENCY booker_mode_header_result_valid)
  else $error("header result missing");

  // Release handshake
  release_held :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      mode_buffer_release_valid && !buffer_mode_release_ready |=>
      mode_buffer_release_valid && $stable(
      mode_buffer_release
  ))
  else $error("release changed before it was taken");

  controls_known :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) !$isunknown(
      {
        class_mode_desc_valid,
        buffer_mode_tail_valid,
        mode_buffer_tail_ready,
        mode_buffer_decision_valid,
        mode_booker_header_valid,
        mode_booker_tail_valid,
        booker_mode_tail_ready,
        mode_buffer_release_valid,
        buffer_mode_release_ready
      }
  ))
  else $error("mode selector handshake signal unknown");

  // Model the forwarded frames that wait for their booking, from the ports alone. A frame counts
  // from its descriptor until its cut-through grant, until its tail record is taken without a
  // request, or until the calendar drops or books its request.
  localparam int unsigned TAGS = 1 << (PORT_W + SEQ_W);

  typedef logic [PORT_W+SEQ_W-1:0] tag_t;

  logic  [     TAGS-1:0] stored_tag_q;
  port_t [     TAGS-1:0] stored_egress_q;
  int                    stored_count_q         [NUM_PORTS][NUM_PORTS];
  int                    stored_settled         [NUM_PORTS][NUM_PORTS];
  int                    stored_count_next      [NUM_PORTS][NUM_PORTS];
  logic                  desc_forward;
  tag_t                  desc_tag;
  logic  [NUM_PORTS-1:0] tail_taken_q;
  seq_t  [NUM_PORTS-1:0] tail_taken_seq_q;
  port_t [NUM_PORTS-1:0] tail_taken_egress_q;
  logic  [NUM_PORTS-1:0] tail_dropped;
  port_t [NUM_PORTS-1:0] request_taken_egress_q;
  logic                  desc_blocked_q;
  logic                  grant_unstored;

  // Classify the descriptor as the specification's outcome rules do
  assign desc_tag = {class_mode_desc.ingress, class_mode_desc.seq};

  always_comb begin
    desc_forward = class_mode_desc.hit && 32'(class_mode_desc.egress) < NUM_PORTS &&
        (class_mode_desc.mode == FWD_CUT_THROUGH || class_mode_desc.mode == FWD_STORE);
    if (desc_forward) begin
      desc_forward = regs_mode_config.port[class_mode_desc.egress].enable &&
          (class_mode_desc.status.protect ||
           buffer_free_cells >= regs_mode_config.protected_reserve);
    end
  end

  // A tail record taken without a request in the next cycle was dropped at its tail
  always_comb begin
    for (int unsigned port = 0; port < NUM_PORTS; port++) begin
      tail_dropped[port] = tail_taken_q[port] && !(mode_booker_tail_valid[port] &&
          mode_booker_tail[port].seq == tail_taken_seq_q[port]);
    end
  end

  // Settle the counts of the previous cycle, then apply this cycle's events
  always_comb begin
    grant_unstored = 1'b0;
    for (int unsigned ingress = 0; ingress < NUM_PORTS; ingress++) begin
      for (int unsigned egress = 0; egress < NUM_PORTS; egress++) begin
        stored_settled[ingress][egress] = stored_count_q[ingress][egress] -
            int'(tail_dropped[ingress] && tail_taken_egress_q[ingress] == port_t'(egress));
        stored_count_next[ingress][egress] = stored_settled[ingress][egress] -
            int'(booker_mode_tail_drop[ingress] &&
                 request_taken_egress_q[ingress] == port_t'(egress)) -
            int'(booker_mode_tail_done[egress][ingress]);
      end
    end
    if (class_mode_desc_valid && desc_forward) begin
      stored_count_next[class_mode_desc.ingress][class_mode_desc.egress] += 1;
    end
    for (int unsigned port = 0; port < NUM_PORTS; port++) begin
      tag_t tag;
      tag = {port_t'(port), mode_buffer_decision[port].seq};
      if (mode_buffer_decision_valid[port] && mode_buffer_decision[port].cut_through) begin
        if (stored_tag_q[tag]) begin
          stored_count_next[port][stored_egress_q[tag]] -= 1;
        end else begin
          grant_unstored = 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stored_tag_q   <= '0;
      tail_taken_q   <= '0;
      desc_blocked_q <= 1'b0;
      for (int unsigned ingress = 0; ingress < NUM_PORTS; ingress++) begin
        for (int unsigned egress = 0; egress < NUM_PORTS; egress++) begin
          stored_count_q[ingress][egress] <= 0;
        end
      end
    end else begin
      stored_count_q <= stored_count_next;
      desc_blocked_q <= class_mode_desc_valid &&
          stored_settled[class_mode_desc.ingress][class_mode_desc.egress] != 0;
      for (int unsigned port = 0; port < NUM_PORTS; port++) begin
        tag_t tag;
        tag = {port_t'(port), buffer_mode_tail[port].seq};
        tail_taken_q[port] <= buffer_mode_tail_valid[port] && mode_buffer_tail_ready[port] &&
            stored_tag_q[tag];
        tail_taken_seq_q[port] <= buffer_mode_tail[port].seq;
        tail_taken_egress_q[port] <= stored_egress_q[tag];
        if (buffer_mode_tail_valid[port] && mode_buffer_tail_ready[port]) begin
          stored_tag_q[tag] <= 1'b0;
        end
        if (mode_buffer_decision_valid[port] && mode_buffer_decision[port].cut_through) begin
          stored_tag_q[{port_t'(port), mode_buffer_decision[port].seq}] <= 1'b0;
        end
        if (mode_booker_tail_valid[port] && booker_mode_tail_ready[port]) begin
          request_taken_egress_q[port] <= mode_booker_tail[port].egress;
        end
      end
      if (class_mode_desc_valid && desc_forward) begin
        stored_tag_q[desc_tag] <= 1'b1;
        stored_egress_q[desc_tag] <= class_mode_desc.egress;
      end
    end
  end

  // No cut-through offer while an earlier frame of the ingress to that egress waits
  offer_behind_stored :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      mode_booker_header_valid |-> !desc_blocked_q)
  else
    $error(
        "ingress %0d: cut-through offer of frame %0d to egress %0d while an earlier frame waits for its booking",
        $sampled(
            mode_booker_header.ingress
        ),
        $sampled(
            mode_booker_header.seq
        ),
        $sampled(
            mode_booker_header.egress
        )
    );

  grant_of_forwarded :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) !grant_unstored)
  else $error("cut-through grant of a frame that is not forwarded at its header");

  // Every drop or booking report belongs to a waiting frame
  always_ff @(posedge clk) begin
    if (rst_n && reset_seen) begin
      for (int unsigned ingress = 0; ingress < NUM_PORTS; ingress++) begin
        for (int unsigned egress = 0; egress < NUM_PORTS; egress++) begin
          stored_count_kept :
          assert (stored_count_next[ingress][egress] >= 0)
          else
            $error(
                "ingress %0d egress %0d: booking or drop reported without a waiting frame",
                ingress,
                egress
            );
        end
      end
    end
  end

  for (genvar port = 0; port < NUM_PORTS; port++) begin : g_port
    // Every frame gets exactly one header decision, a fixed time after its descriptor
    decision_follows :
    assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
        class_mode_desc_valid && class_mode_desc.ingress == port_t'(port) |->
        ##DECISION_LATENCY (mode_buffer_decision_valid[port] &&
        mode_buffer_decision[port].seq == $past(
        class_mode_desc.seq, DECISION_LATENCY
    )))
    else $error("ingress %0d: frame without a header decision", port);

    decision_has_frame :
    assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
        mode_buffer_decision_valid[port] && cycles_q > DECISION_LATENCY |->
        $past(
        class_mode_desc_valid && class_mode_desc.ingress == port_t'(port), DECISION_LATENCY
    ))
    else $error("ingress %0d: header decision without a frame", port);

    cut_through_granted :
    assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
        mode_buffer_decision_valid[port] && mode_buffer_decision[port].cut_through |->
        booker_mode_header_result_valid && booker_mode_header_result.granted &&
        booker_mode_header_result.ingress == port_t'(port) &&
        booker_mode_header_result.seq == mode_buffer_decision[port].seq)
    else $error("ingress %0d: cut-through without a grant", port);

    // Contexts never overflow, because admission holds each ingress below their count
    context_kept :
    assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
        context_push[port] |-> !context_full[port])
    else $error("ingress %0d: frame context pushed into a full queue", port);

    tail_pairs_context :
    assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
        buffer_mode_tail_valid[port] && head_valid[port] |->
        head_entry[port].seq == buffer_mode_tail[port].seq)
    else
      $error(
          "ingress %0d: tail record %0d meets the context of frame %0d",
          port,
          $sampled(
              buffer_mode_tail[port].seq
          ),
          $sampled(
              head_entry[port].seq
          )
      );

    context_credit :
    assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
        mode_admit_context_free[port] == $past(
        buffer_mode_tail_valid[port] && mode_buffer_tail_ready[port]
    ))
    else $error("ingress %0d: admission credit not returned once per tail record", port);

    // Tail records and requests
    tail_held :
    assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
        buffer_mode_tail_valid[port] && !mode_buffer_tail_ready[port] |=>
        buffer_mode_tail_valid[port] && $stable(
        buffer_mode_tail[port]
    ))
    else $error("ingress %0d: tail record changed before it was taken", port);

    // Nothing on the release path can hold a dropped tail record
    drop_taken_at_once :
    assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
        tail_resolved[port] && !tail_forward[port] |-> mode_buffer_tail_ready[port])
    else $error("ingress %0d: dropped tail record held", port);

    // Only a stored frame is forwarded, so no loose cell is left behind
    forward_stored :
    assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
        tail_resolved[port] && tail_forward[port] |-> buffer_mode_tail[port].stored &&
        buffer_mode_tail[port].loose_cells == '0)
    else $error("ingress %0d: forwarded tail record not stored", port);

    tail_ready_with_valid :
    assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
        mode_buffer_tail_ready[port] |-> buffer_mode_tail_valid[port])
    else $error("ingress %0d: tail ready without a record", port);

    cut_through_not_stored :
    assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
        mode_buffer_tail_ready[port] && tail_matched[port] && head_cut_through[port] |->
        !buffer_mode_tail[port].stored)
    else $error("ingress %0d: cut-through frame came back stored", port);

    request_held :
    assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
        mode_booker_tail_valid[port] && !booker_mode_tail_ready[port] |=>
        mode_booker_tail_valid[port] && $stable(
        mode_booker_tail[port]
    ))
    else $error("ingress %0d: tail request changed before it was taken", port);

    request_from_port :
    assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
        mode_booker_tail_valid[port] |-> mode_booker_tail[port].ingress == port_t'(port) &&
        !mode_booker_tail[port].header && 32'(mode_booker_tail[port].length) >= MIN_FRAME_BYTES)
    else $error("ingress %0d: malformed tail request", port);
  end

endmodule

bind hfg_mode_select hfg_mode_select_checker mode_select_checker (
    .clk                            (clk),
    .rst_n                          (rst_n),
    .class_mode_desc_valid          (class_mode_desc_valid),
    .class_mode_desc                (class_mode_desc),
    .buffer_mode_tail_valid         (buffer_mode_tail_valid),
    .buffer_mode_tail               (buffer_mode_tail),
    .mode_buffer_tail_ready         (mode_buffer_tail_ready),
    .mode_admit_context_free        (mode_admit_context_free),
    .regs_mode_config               (regs_mode_config),
    .mode_buffer_decision_valid     (mode_buffer_decision_valid),
    .mode_buffer_decision           (mode_buffer_decision),
    .mode_booker_header_valid       (mode_booker_header_valid),
    .mode_booker_header             (mode_booker_header),
    .booker_mode_header_result_valid(booker_mode_header_result_valid),
    .booker_mode_header_result      (booker_mode_header_result),
    .mode_booker_tail_valid         (mode_booker_tail_valid),
    .mode_booker_tail               (mode_booker_tail),
    .booker_mode_tail_ready         (booker_mode_tail_ready),
    .booker_mode_tail_drop          (booker_mode_tail_drop),
    .booker_mode_tail_done          (booker_mode_tail_done),
    .buffer_free_cells              (buffer_free_cells),
    .mode_buffer_release_valid      (mode_buffer_release_valid),
    .mode_buffer_release            (mode_buffer_release),
    .buffer_mode_release_ready      (buffer_mode_release_ready),
    .tail_matched                   (tail_matched),
    .tail_resolved                  (tail_resolved),
    .tail_forward                   (tail_forward),
    .head_cut_through               (head_cut_through),
    .head_valid                     (head_valid),
    .head_entry                     (head_entry),
    .context_push                   (context_push),
    .context_full                   (context_full)
);
