// Tap crossbar mutant miter
module hfg_miter_tap_crossbar
  import hfg_pkg::*;
(
    input logic                                   clk,
    input logic                                   rst_n,
    input logic  [NUM_PORTS-1:0][TAP_READERS-1:0] tap_crossbar_busy,
    input seq_t  [NUM_PORTS-1:0][TAP_READERS-1:0] tap_crossbar_seq,
    input logic  [NUM_PORTS-1:0][TAP_READERS-1:0] tap_crossbar_attached,
    input port_t [NUM_PORTS-1:0][TAP_READERS-1:0] tap_crossbar_egress,
    input logic  [NUM_PORTS-1:0][TAP_READERS-1:0] tap_crossbar_reserve,
    input seq_t  [NUM_PORTS-1:0]                  tap_crossbar_reserve_seq,
    input logic  [NUM_PORTS-1:0][TAP_READERS-1:0] tap_crossbar_valid,
    input beat_t [NUM_PORTS-1:0][TAP_READERS-1:0] tap_crossbar_beat,
    input logic  [NUM_PORTS-1:0][TAP_READERS-1:0] tap_crossbar_tail_seen,
    input logic  [NUM_PORTS-1:0][TAP_READERS-1:0] tap_crossbar_tail_bad,
    input logic  [NUM_PORTS-1:0][TAP_READERS-1:0] tap_crossbar_fault,
    input logic  [NUM_PORTS-1:0]                  launch_buffer_tap_attach,
    input port_t [NUM_PORTS-1:0]                  launch_buffer_tap_ingress,
    input seq_t  [NUM_PORTS-1:0]                  launch_buffer_tap_seq,
    input logic  [NUM_PORTS-1:0]                  launch_buffer_tap_ready,
    input logic  [NUM_PORTS-1:0]                  launch_buffer_tap_discard
);

  // Outputs of one copy
  typedef struct packed {
    logic [NUM_PORTS-1:0][TAP_READERS-1:0]  tap_attach;
    port_t [NUM_PORTS-1:0][TAP_READERS-1:0] tap_attach_egress;
    logic [NUM_PORTS-1:0][TAP_READERS-1:0]  tap_ready;
    logic [NUM_PORTS-1:0][TAP_READERS-1:0]  tap_discard;
    logic [NUM_PORTS-1:0]                   launch_valid;
    beat_t [NUM_PORTS-1:0]                  launch_beat;
    logic [NUM_PORTS-1:0]                   launch_tail_seen;
    logic [NUM_PORTS-1:0]                   launch_tail_bad;
    logic [NUM_PORTS-1:0]                   launch_fault;
  } crossbar_out_t;

  logic          started_q = 1'b0;
  crossbar_out_t original_out;
  crossbar_out_t mutant_out;

  // Start in reset, which may come again at any time
  always_ff @(posedge clk) begin
    started_q <= 1'b1;
  end

  always_comb begin
    if (!started_q) begin
      assume (!rst_n);
    end
  end

  hfg_tap_crossbar original (
      .clk                        (clk),
      .rst_n                      (rst_n),
      .tap_crossbar_busy          (tap_crossbar_busy),
      .tap_crossbar_seq           (tap_crossbar_seq),
      .tap_crossbar_attached      (tap_crossbar_attached),
      .tap_crossbar_egress        (tap_crossbar_egress),
      .tap_crossbar_reserve       (tap_crossbar_reserve),
      .tap_crossbar_reserve_seq   (tap_crossbar_reserve_seq),
      .tap_crossbar_valid         (tap_crossbar_valid),
      .tap_crossbar_beat          (tap_crossbar_beat),
      .tap_crossbar_tail_seen     (tap_crossbar_tail_seen),
      .tap_crossbar_tail_bad      (tap_crossbar_tail_bad),
      .tap_crossbar_fault         (tap_crossbar_fault),
      .crossbar_tap_attach        (original_out.tap_attach),
      .crossbar_tap_attach_egress (original_out.tap_attach_egress),
      .crossbar_tap_ready         (original_out.tap_ready),
      .crossbar_tap_discard       (original_out.tap_discard),
      .launch_buffer_tap_attach   (launch_buffer_tap_attach),
      .launch_buffer_tap_ingress  (launch_buffer_tap_ingress),
      .launch_buffer_tap_seq      (launch_buffer_tap_seq),
      .buffer_launch_tap_valid    (original_out.launch_valid),
      .buffer_launch_tap_beat     (original_out.launch_beat),
      .launch_buffer_tap_ready    (launch_buffer_tap_ready),
      .buffer_launch_tap_tail_seen(original_out.launch_tail_seen),
      .buffer_launch_tap_tail_bad (original_out.launch_tail_bad),
      .launch_buffer_tap_discard  (launch_buffer_tap_discard),
      .buffer_launch_tap_fault    (original_out.launch_fault)
  );

  hfg_tap_crossbar_mutant mutant (
      .clk                        (clk),
      .rst_n                      (rst_n),
      .tap_crossbar_busy          (tap_crossbar_busy),
      .tap_crossbar_seq           (tap_crossbar_seq),
      .tap_crossbar_attached      (tap_crossbar_attached),
      .tap_crossbar_egress        (tap_crossbar_egress),
      .tap_crossbar_reserve       (tap_crossbar_reserve),
      .tap_crossbar_reserve_seq   (tap_crossbar_reserve_seq),
      .tap_crossbar_valid         (tap_crossbar_valid),
      .tap_crossbar_beat          (tap_crossbar_beat),
      .tap_crossbar_tail_seen     (tap_crossbar_tail_seen),
      .tap_crossbar_tail_bad      (tap_crossbar_tail_bad),
      .tap_crossbar_fault         (tap_crossbar_fault),
      .crossbar_tap_attach        (mutant_out.tap_attach),
      .crossbar_tap_attach_egress (mutant_out.tap_attach_egress),
      .crossbar_tap_ready         (mutant_out.tap_ready),
      .crossbar_tap_discard       (mutant_out.tap_discard),
      .launch_buffer_tap_attach   (launch_buffer_tap_attach),
      .launch_buffer_tap_ingress  (launch_buffer_tap_ingress),
      .launch_buffer_tap_seq      (launch_buffer_tap_seq),
      .buffer_launch_tap_valid    (mutant_out.launch_valid),
      .buffer_launch_tap_beat     (mutant_out.launch_beat),
      .launch_buffer_tap_ready    (launch_buffer_tap_ready),
      .buffer_launch_tap_tail_seen(mutant_out.launch_tail_seen),
      .buffer_launch_tap_tail_bad (mutant_out.launch_tail_bad),
      .launch_buffer_tap_discard  (launch_buffer_tap_discard),
      .buffer_launch_tap_fault    (mutant_out.launch_fault)
  );

  // Every output equal
  always_comb begin
    if (started_q) begin
      assert (original_out == mutant_out);
    end
  end

`ifndef OUTPUTS_ONLY
  // Every register equal, except that a discard flag may differ while its attach is not held.
  // These make the induction step hold from any state, which the outputs alone would not.
  // A planted-fault run leaves them out, so that its counterexample shows on the outputs.
  always_comb begin
    if (started_q) begin
      assert (original.want_valid_q == mutant.want_valid_q);
      assert (original.want_age_q == mutant.want_age_q);
      assert (original.want_ingress_q == mutant.want_ingress_q);
      assert (original.want_seq_q == mutant.want_seq_q);
      assert (((original.want_discard_q ^ mutant.want_discard_q) & original.want_valid_q) == '0);
    end
  end
`endif

endmodule
