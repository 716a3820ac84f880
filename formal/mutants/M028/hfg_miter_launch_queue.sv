// Launch queue mutant miter
module hfg_miter_launch_queue
  import hfg_pkg::*;
  import hfg_launch_pkg::*;
(
    input logic                       clk,
    input logic                       rst_n,
    input logic                       booker_queue_valid,
    input departure_t                 booker_queue_departure,
    input latency_t   [NUM_PORTS-1:0] regs_queue_ingress_latency,
    input latency_t                   regs_queue_egress_latency,
    input bt_t                        time_queue_bt_next,
    input logic                       port_queue_retire,
    input logic                       buffer_launch_read_ready,
    input logic                       port_queue_attach_enable
);

  // Outputs of one copy
  typedef struct packed {
    logic        booker_ready;
    logic        intake;
    slot_index_t intake_index;
    logic        head_valid;
    slot_index_t head_index;
    slot_t       head;
    logic        head_attached;
    bt_t         stay_start;
    bt_t         stay_guard;
    bt_t         move_start;
    bt_t         move_guard;
    logic        move_start_late;
    logic        move_guard_late;
    logic        read_valid;
    read_req_t   read;
    logic        attach;
    slot_index_t attach_index;
    port_t       attach_ingress;
    seq_t        attach_seq;
  } queue_out_t;

  logic       started_q = 1'b0;
  queue_out_t original_out;
  queue_out_t mutant_out;

  // Start in reset, which may come again at any time
  always_ff @(posedge clk) begin
    started_q <= 1'b1;
  end

  always_comb begin
    if (!started_q) begin
      assume (!rst_n);
    end
  end

  // Start both copies with the same slot contents. The slots have no reset, and the solver
  // would otherwise give each copy its own power-up values.
  always_comb begin
    if (!started_q) begin
      assume (original.slot_q == mutant.slot_q);
    end
  end

  // Retire only a valid head, as the launch port does
  always_comb begin
    assume (!port_queue_retire || original_out.head_valid);
  end

  hfg_launch_queue original (
      .clk                       (clk),
      .rst_n                     (rst_n),
      .booker_queue_valid        (booker_queue_valid),
      .booker_queue_departure    (booker_queue_departure),
      .queue_booker_ready        (original_out.booker_ready),
      .regs_queue_ingress_latency(regs_queue_ingress_latency),
      .regs_queue_egress_latency (regs_queue_egress_latency),
      .time_queue_bt_next        (time_queue_bt_next),
      .queue_port_intake         (original_out.intake),
      .queue_port_intake_index   (original_out.intake_index),
      .queue_port_head_valid     (original_out.head_valid),
      .queue_port_head_index     (original_out.head_index),
      .queue_port_head           (original_out.head),
      .queue_port_head_attached  (original_out.head_attached),
      .port_queue_retire         (port_queue_retire),
      .queue_port_stay_start     (original_out.stay_start),
      .queue_port_stay_guard     (original_out.stay_guard),
      .queue_port_move_start     (original_out.move_start),
      .queue_port_move_guard     (original_out.move_guard),
      .queue_port_move_start_late(original_out.move_start_late),
      .queue_port_move_guard_late(original_out.move_guard_late),
      .launch_buffer_read_valid  (original_out.read_valid),
      .launch_buffer_read        (original_out.read),
      .buffer_launch_read_ready  (buffer_launch_read_ready),
      .port_queue_attach_enable  (port_queue_attach_enable),
      .queue_port_attach         (original_out.attach),
      .queue_port_attach_index   (original_out.attach_index),
      .queue_port_attach_ingress (original_out.attach_ingress),
      .queue_port_attach_seq     (original_out.attach_seq)
  );

  hfg_launch_queue_mutant mutant (
      .clk                       (clk),
      .rst_n                     (rst_n),
      .booker_queue_valid        (booker_queue_valid),
      .booker_queue_departure    (booker_queue_departure),
      .queue_booker_ready        (mutant_out.booker_ready),
      .regs_queue_ingress_latency(regs_queue_ingress_latency),
      .regs_queue_egress_latency (regs_queue_egress_latency),
      .time_queue_bt_next        (time_queue_bt_next),
      .queue_port_intake         (mutant_out.intake),
      .queue_port_intake_index   (mutant_out.intake_index),
      .queue_port_head_valid     (mutant_out.head_valid),
      .queue_port_head_index     (mutant_out.head_index),
      .queue_port_head           (mutant_out.head),
      .queue_port_head_attached  (mutant_out.head_attached),
      .port_queue_retire         (port_queue_retire),
      .queue_port_stay_start     (mutant_out.stay_start),
      .queue_port_stay_guard     (mutant_out.stay_guard),
      .queue_port_move_start     (mutant_out.move_start),
      .queue_port_move_guard     (mutant_out.move_guard),
      .queue_port_move_start_late(mutant_out.move_start_late),
      .queue_port_move_guard_late(mutant_out.move_guard_late),
      .launch_buffer_read_valid  (mutant_out.read_valid),
      .launch_buffer_read        (mutant_out.read),
      .buffer_launch_read_ready  (buffer_launch_read_ready),
      .port_queue_attach_enable  (port_queue_attach_enable),
      .queue_port_attach         (mutant_out.attach),
      .queue_port_attach_index   (mutant_out.attach_index),
      .queue_port_attach_ingress (mutant_out.attach_ingress),
      .queue_port_attach_seq     (mutant_out.attach_seq)
  );

  // Every output equal
  always_comb begin
    if (started_q) begin
      assert (original_out == mutant_out);
    end
  end

`ifndef OUTPUTS_ONLY
  // Every register equal, except that a guard flag may differ while its slot is free. These make
  // the induction step hold from any state, which the outputs alone would not.
  // A planted-fault run leaves them out, so that its counterexample shows on the outputs.
  logic [QUEUE_DEPTH-1:0] occupied;

  // Mark the slots from the head up to the fill level
  always_comb begin
    occupied = '0;
    for (int unsigned age = 0; age < QUEUE_DEPTH; age++) begin
      if (queue_count_t'(age) < original.count_q) begin
        occupied[original.head_q+slot_index_t'(age)] = 1'b1;
      end
    end
  end

  always_comb begin
    if (started_q) begin
      assert (original.slot_q == mutant.slot_q);
      assert (original.head_slot_q == mutant.head_slot_q);
      assert (original.read_done_q == mutant.read_done_q);
      assert (original.attach_done_q == mutant.attach_done_q);
      assert (original.head_q == mutant.head_q);
      assert (original.tail_q == mutant.tail_q);
      assert (original.count_q == mutant.count_q);
      assert (original.scan_q == mutant.scan_q);
      assert (original.start_late_q == mutant.start_late_q);
      assert (((original.guard_late_q ^ mutant.guard_late_q) & occupied) == '0);

      // Keep the fill level in range and the tail just past the last occupied slot
      assert (original.count_q <= queue_count_t'(QUEUE_DEPTH));
      assert (original.tail_q == original.head_q + slot_index_t'(original.count_q));
    end
  end
`endif

endmodule
