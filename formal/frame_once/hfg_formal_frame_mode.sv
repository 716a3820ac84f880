// Mode selector outcome proof
module hfg_formal_frame_mode
  import hfg_pkg::*;
  import hfg_mode_pkg::*;
(
    input logic                                          clk,
    input config_t                                       free_config,
    input logic                                          free_pick,
    input logic                                          free_desc_valid,
    input ingress_desc_t                                 free_desc,
    input logic           [NUM_PORTS-1:0]                free_tail_valid,
    input tail_record_t   [NUM_PORTS-1:0]                free_tail,
    input logic           [NUM_PORTS-1:0]                free_tap_free,
    input cell_count_t                                   free_free_cells,
    input logic                                          free_result_valid,
    input header_result_t                                free_result,
    input logic           [NUM_PORTS-1:0]                free_tail_ready,
    input logic           [NUM_PORTS-1:0]                free_tail_drop,
    input logic           [NUM_PORTS-1:0][NUM_PORTS-1:0] free_tail_done,
    input logic                                          free_release_ready
);

  localparam int unsigned FLIGHT_W = $clog2(hfg_classifier_pkg::ADMIT_FRAMES + 1);

  logic                                           started_q = 1'b0;
  logic                                           rst_n;
  config_t                                        config_q;
  seq_t             [NUM_PORTS-1:0]               desc_seq_q;
  seq_t             [NUM_PORTS-1:0]               tail_seq_q;
  logic             [NUM_PORTS-1:0]               tail_held_q;
  tail_record_t     [NUM_PORTS-1:0]               tail_q;
  logic             [NUM_PORTS-1:0][FLIGHT_W-1:0] flight_q;
  logic             [NUM_PORTS-1:0]               request_taken_q;

  // Mode selector wires
  logic             [NUM_PORTS-1:0]               mode_buffer_tail_ready;
  logic             [NUM_PORTS-1:0]               mode_admit_context_free;
  logic             [NUM_PORTS-1:0]               mode_buffer_decision_valid;
  header_decision_t [NUM_PORTS-1:0]               mode_buffer_decision;
  logic                                           mode_booker_header_valid;
  book_req_t                                      mode_booker_header;
  logic             [NUM_PORTS-1:0]               mode_booker_tail_valid;
  book_req_t        [NUM_PORTS-1:0]               mode_booker_tail;
  logic                                           mode_buffer_release_valid;
  release_req_t                                   mode_buffer_release;
  mode_event_t      [NUM_PORTS-1:0]               mode_stats_event;

  // Reset in the first cycle only
  always_ff @(posedge clk) begin
    started_q <= 1'b1;
  end

  assign rst_n = started_q;

  // Hold the settings from the reset cycle on
  always_ff @(posedge clk) begin
    config_q <= free_config;
  end

  always_comb begin
    if (rst_n) begin
      assume (free_config == config_q);
    end
  end

  // Number the frames of each ingress port and count the ones holding an admission credit
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      desc_seq_q  <= '0;
      tail_seq_q  <= '0;
      tail_held_q <= '0;
      flight_q    <= '0;
    end else begin
      for (int unsigned port = 0; port < NUM_PORTS; port++) begin
        if (free_desc_valid && free_desc.ingress == port_t'(port)) begin
          desc_seq_q[port] <= desc_seq_q[port] + 1'b1;
        end
        if (free_tail_valid[port] && mode_buffer_tail_ready[port]) begin
          tail_seq_q[port] <= tail_seq_q[port] + 1'b1;
        end
        flight_q[port] <= flight_q[port] +
            FLIGHT_W'(free_desc_valid && free_desc.ingress == port_t'(port)) -
            FLIGHT_W'(mode_admit_context_free[port]);
      end
      tail_held_q <= free_tail_valid & ~mode_buffer_tail_ready;
    end
    request_taken_q <= rst_n ? mode_booker_tail_valid & free_tail_ready : '0;
    tail_q <= free_tail;
  end

  // Send descriptors in frame order while the classifier holds a credit
  always_comb begin
    if (!rst_n) begin
      assume (!free_desc_valid);
    end
    if (free_desc_valid) begin
      assume (32'(free_desc.ingress) < NUM_PORTS);
      assume (32'(free_desc.egress) < NUM_PORTS);
      assume (free_desc.seq == desc_seq_q[free_desc.ingress]);
      assume (32'(flight_q[free_desc.ingress]) < hfg_classifier_pkg::ADMIT_FRAMES);
    end
  end

  // Send tail records in frame order and hold them until taken
  always_comb begin
    for (int unsigned port = 0; port < NUM_PORTS; port++) begin
      if (!rst_n) begin
        assume (!free_tail_valid[port]);
      end
      if (tail_held_q[port]) begin
        assume (free_tail_valid[port] && free_tail[port] == tail_q[port]);
      end
      if (free_tail_valid[port]) begin
        assume (free_tail[port].ingress == port_t'(port));
        assume (free_tail[port].seq == tail_seq_q[port]);
      end
    end
  end

  hfg_mode_select mode_select (
      .clk                            (clk),
      .rst_n                          (rst_n),
      .class_mode_desc_valid          (free_desc_valid),
      .class_mode_desc                (free_desc),
      .buffer_mode_tail_valid         (free_tail_valid),
      .buffer_mode_tail               (free_tail),
      .mode_buffer_tail_ready         (mode_buffer_tail_ready),
      .mode_admit_context_free        (mode_admit_context_free),
      .buffer_mode_tap_free           (free_tap_free),
      .buffer_free_cells              (free_free_cells),
      .regs_mode_config               (free_config),
      .mode_buffer_decision_valid     (mode_buffer_decision_valid),
      .mode_buffer_decision           (mode_buffer_decision),
      .mode_booker_header_valid       (mode_booker_header_valid),
      .mode_booker_header             (mode_booker_header),
      .booker_mode_header_result_valid(free_result_valid),
      .booker_mode_header_result      (free_result),
      .mode_booker_tail_valid         (mode_booker_tail_valid),
      .mode_booker_tail               (mode_booker_tail),
      .booker_mode_tail_ready         (free_tail_ready),
      .booker_mode_tail_drop          (request_taken_q & free_tail_drop),
      .booker_mode_tail_done          (free_tail_done),
      .mode_buffer_release_valid      (mode_buffer_release_valid),
      .mode_buffer_release            (mode_buffer_release),
      .buffer_mode_release_ready      (free_release_ready),
      .mode_stats_event               (mode_stats_event)
  );

  // Pick one frame at its descriptor and watch it until its tail record is taken
  port_t watch_ingress_q;
  seq_t  watch_seq_q;
  logic  watching_q;
  logic  picked_q;
  logic  granted_q;
  logic  pick;
  logic  grant;
  logic  tail_take;
  logic  drop;
  logic  request;
  logic  cut_through_tail;

  assign pick = free_desc_valid && free_pick && !picked_q;
  assign grant = watching_q && mode_select.result_granted &&
      mode_select.result_stage.ingress == watch_ingress_q &&
      mode_select.result_stage.seq == watch_seq_q;
  assign tail_take = watching_q && free_tail_valid[watch_ingress_q] &&
      mode_buffer_tail_ready[watch_ingress_q] && free_tail[watch_ingress_q].seq == watch_seq_q;
  assign cut_through_tail = mode_select.tail_matched[watch_ingress_q] &&
      mode_select.head_cut_through[watch_ingress_q];
  assign request = tail_take && mode_select.tail_forward[watch_ingress_q];
  assign drop = tail_take && !mode_select.tail_forward[watch_ingress_q] && !cut_through_tail;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      picked_q   <= 1'b0;
      watching_q <= 1'b0;
      granted_q  <= 1'b0;
    end else begin
      if (pick) begin
        picked_q <= 1'b1;
        watching_q <= 1'b1;
        watch_ingress_q <= free_desc.ingress;
        watch_seq_q <= free_desc.seq;
      end
      if (grant) begin
        granted_q <= 1'b1;
      end
      if (tail_take) begin
        watching_q <= 1'b0;
      end
    end
  end

  // Lemmas on the context queues and the decision pipeline
  localparam int unsigned COUNT_W = CONTEXT_W + 1;

  for (genvar port = 0; port < NUM_PORTS; port++) begin : g_lemma
    logic  [      COUNT_W-1:0] count;
    slot_t                     read_slot;
    slot_t                     write_slot;
    logic  [CONTEXT_DEPTH-1:0] valid;
    logic  [CONTEXT_DEPTH-1:0] decided;
    logic  [CONTEXT_DEPTH-1:0] cut_through;
    seq_t  [CONTEXT_DEPTH-1:0] seq;
    seq_t                      watch_offset;
    slot_t                     watch_slot;

    assign count = mode_select.g_ingress[port].context_queue.count_q;
    assign read_slot = mode_select.g_ingress[port].context_queue.read_slot_q;
    assign write_slot = mode_select.g_ingress[port].context_queue.write_slot_q;
    assign valid = mode_select.g_ingress[port].context_queue.valid_q;
    assign decided = mode_select.g_ingress[port].context_queue.decided_q;
    assign cut_through = mode_select.g_ingress[port].context_queue.cut_through_q;
    assign watch_offset = watch_seq_q - tail_seq_q[port];
    assign watch_slot = read_slot + slot_t'(watch_offset);

    always_comb begin
      for (int unsigned slot = 0; slot < CONTEXT_DEPTH; slot++) begin
        seq[slot] = mode_select.g_ingress[port].context_queue.entry_q[slot].seq;
      end
    end

    always_comb begin
      if (rst_n) begin
        // Keep the contexts in frame order between the read and write pointers
        assert (32'(count) <= CONTEXT_DEPTH);
        assert (write_slot - read_slot == slot_t'(count));
        assert (32'(flight_q[port]) == 32'(count) + 32'(mode_select.context_free_q[port]));
        assert (desc_seq_q[port] - tail_seq_q[port] == seq_t'(count));
        for (int unsigned offset = 0; offset < CONTEXT_DEPTH; offset++) begin
          assert (valid[read_slot+slot_t'(offset)] == (offset < 32'(count)));
          if (offset < 32'(count)) begin
            assert (seq[read_slot+slot_t'(offset)] == tail_seq_q[port] + seq_t'(offset));
          end
        end

        // Keep a frame waiting for its header result on its own undecided context
        for (int unsigned stage = 1; stage <= RESULT_STAGE; stage++) begin
          if (mode_select.decision_valid_q[stage] && mode_select.decision_q[stage].cut_through &&
              mode_select.decision_q[stage].ingress == port_t'(port)) begin
            assert (valid[mode_select.decision_q[stage].slot]);
            assert (!decided[mode_select.decision_q[stage].slot]);
            assert (seq[mode_select.decision_q[stage].slot] == mode_select.decision_q[stage].seq);
            for (int unsigned later = stage + 1; later <= RESULT_STAGE; later++) begin
              if (mode_select.decision_valid_q[later] &&
                  mode_select.decision_q[later].cut_through &&
                  mode_select.decision_q[later].ingress == port_t'(port)) begin
                assert (mode_select.decision_q[later].slot != mode_select.decision_q[stage].slot);
              end
            end
          end
        end

        // Keep the watched frame in its context, marked cut-through once granted
        if (watching_q && watch_ingress_q == port_t'(port)) begin
          assert (32'(watch_offset) < 32'(count));
          assert (granted_q == (decided[watch_slot] && cut_through[watch_slot]));
        end
        for (int unsigned slot = 0; slot < CONTEXT_DEPTH; slot++) begin
          if (cut_through[slot]) begin
            assert (decided[slot]);
          end
        end
      end
    end
  end

  always_comb begin
    if (rst_n && !picked_q) begin
      assert (!watching_q && !granted_q);
    end
  end

  always_comb begin
    if (rst_n && watching_q) begin
      // A frame is granted cut-through at most once
      if (grant) begin
        assert (!granted_q);
      end

      // Its tail ends it in exactly one outcome: the tail of a granted frame is neither
      // requested nor dropped, and every other tail is requested or dropped
      if (tail_take) begin
        assert (!(request && drop));
        assert (granted_q == cut_through_tail);
        assert (granted_q != (request || drop));
        assert (!grant);
      end
    end
  end

endmodule
