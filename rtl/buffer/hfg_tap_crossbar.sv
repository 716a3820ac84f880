// Tap crossbar
module hfg_tap_crossbar
  import hfg_pkg::*;
(
    input  logic                                   clk,
    input  logic                                   rst_n,
    // tap readers of every ingress port
    input  logic  [NUM_PORTS-1:0][TAP_READERS-1:0] tap_crossbar_busy,
    input  seq_t  [NUM_PORTS-1:0][TAP_READERS-1:0] tap_crossbar_seq,
    input  logic  [NUM_PORTS-1:0][TAP_READERS-1:0] tap_crossbar_attached,
    input  port_t [NUM_PORTS-1:0][TAP_READERS-1:0] tap_crossbar_egress,
    input  logic  [NUM_PORTS-1:0][TAP_READERS-1:0] tap_crossbar_reserve,
    input  seq_t  [NUM_PORTS-1:0]                  tap_crossbar_reserve_seq,
    input  logic  [NUM_PORTS-1:0][TAP_READERS-1:0] tap_crossbar_valid,
    input  beat_t [NUM_PORTS-1:0][TAP_READERS-1:0] tap_crossbar_beat,
    input  logic  [NUM_PORTS-1:0][TAP_READERS-1:0] tap_crossbar_tail_seen,
    input  logic  [NUM_PORTS-1:0][TAP_READERS-1:0] tap_crossbar_tail_bad,
    input  logic  [NUM_PORTS-1:0][TAP_READERS-1:0] tap_crossbar_fault,
    output logic  [NUM_PORTS-1:0][TAP_READERS-1:0] crossbar_tap_attach,
    output port_t [NUM_PORTS-1:0][TAP_READERS-1:0] crossbar_tap_attach_egress,
    output logic  [NUM_PORTS-1:0][TAP_READERS-1:0] crossbar_tap_ready,
    output logic  [NUM_PORTS-1:0][TAP_READERS-1:0] crossbar_tap_discard,
    // launchers
    input  logic  [NUM_PORTS-1:0]                  launch_buffer_tap_attach,
    input  port_t [NUM_PORTS-1:0]                  launch_buffer_tap_ingress,
    input  seq_t  [NUM_PORTS-1:0]                  launch_buffer_tap_seq,
    output logic  [NUM_PORTS-1:0]                  buffer_launch_tap_valid,
    output beat_t [NUM_PORTS-1:0]                  buffer_launch_tap_beat,
    input  logic  [NUM_PORTS-1:0]                  launch_buffer_tap_ready,
    output logic  [NUM_PORTS-1:0]                  buffer_launch_tap_tail_seen,
    output logic  [NUM_PORTS-1:0]                  buffer_launch_tap_tail_bad,
    input  logic  [NUM_PORTS-1:0]                  launch_buffer_tap_discard,
    output logic  [NUM_PORTS-1:0]                  buffer_launch_tap_fault
);

  localparam int unsigned WANT_CYCLES = 32;
  localparam int unsigned WANT_AGE_W = $clog2(WANT_CYCLES);

  // An attach that found no reader yet, kept until its reservation arrives. Drop it after
  // WANT_CYCLES so that it can never match a later frame with the same sequence number.
  logic [NUM_PORTS-1:0] want_valid_q;
  logic [NUM_PORTS-1:0][WANT_AGE_W-1:0] want_age_q;
  port_t [NUM_PORTS-1:0] want_ingress_q;
  seq_t [NUM_PORTS-1:0] want_seq_q;
  logic [NUM_PORTS-1:0] want_discard_q;

  logic [NUM_PORTS-1:0] candidate_valid;
  port_t [NUM_PORTS-1:0] candidate_ingress;
  seq_t [NUM_PORTS-1:0] candidate_seq;
  logic [NUM_PORTS-1:0] candidate_discard;
  logic [NUM_PORTS-1:0] connected;
  logic [NUM_PORTS-1:0] matched;

  always_comb begin
    for (int unsigned egress = 0; egress < NUM_PORTS; egress++) begin
      candidate_valid[egress] = launch_buffer_tap_attach[egress] || want_valid_q[egress];
      candidate_ingress[egress] = launch_buffer_tap_attach[egress] ?
          launch_buffer_tap_ingress[egress] : want_ingress_q[egress];
      candidate_seq[egress] = launch_buffer_tap_attach[egress] ? launch_buffer_tap_seq[egress] :
          want_seq_q[egress];
      candidate_discard[egress] = !launch_buffer_tap_attach[egress] && want_discard_q[egress];
    end
  end

  // Match each candidate with a reserved reader of the same frame
  logic [NUM_PORTS-1:0][TAP_READERS-1:0] attach_discard;

  always_comb begin
    matched = '0;
    crossbar_tap_attach = '0;
    crossbar_tap_attach_egress = '0;
    attach_discard = '0;
    for (int unsigned ingress = 0; ingress < NUM_PORTS; ingress++) begin
      for (int unsigned reader = 0; reader < TAP_READERS; reader++) begin
        logic eligible;
        seq_t reader_seq;
        eligible = tap_crossbar_reserve[ingress][reader] ||
            (tap_crossbar_busy[ingress][reader] && !tap_crossbar_attached[ingress][reader]);
        reader_seq = tap_crossbar_busy[ingress][reader] ? tap_crossbar_seq[ingress][reader] :
            tap_crossbar_reserve_seq[ingress];
        for (int egress = NUM_PORTS - 1; egress >= 0; egress--) begin
          if (eligible && candidate_valid[egress] && candidate_seq[egress] == reader_seq &&
              32'(candidate_ingress[egress]) == ingress) begin
            crossbar_tap_attach[ingress][reader] = 1'b1;
            crossbar_tap_attach_egress[ingress][reader] = port_t'(egress);
            attach_discard[ingress][reader] =
                candidate_discard[egress] || launch_buffer_tap_discard[egress];
          end
        end
        for (int unsigned egress = 0; egress < NUM_PORTS; egress++) begin
          if (crossbar_tap_attach[ingress][reader] &&
              32'(crossbar_tap_attach_egress[ingress][reader]) == egress) begin
            matched[egress] = 1'b1;
          end
        end
      end
    end
  end

  // Route data, tail flags and faults of attached readers to their egress
  always_comb begin
    connected = '0;
    buffer_launch_tap_valid = '0;
    buffer_launch_tap_beat = '0;
    buffer_launch_tap_tail_seen = '0;
    buffer_launch_tap_tail_bad = '0;
    buffer_launch_tap_fault = '0;
    crossbar_tap_ready = '0;
    crossbar_tap_discard = '0;
    for (int unsigned ingress = 0; ingress < NUM_PORTS; ingress++) begin
      for (int unsigned reader = 0; reader < TAP_READERS; reader++) begin
        for (int unsigned egress = 0; egress < NUM_PORTS; egress++) begin
          if (tap_crossbar_attached[ingress][reader] &&
              32'(tap_crossbar_egress[ingress][reader]) == egress) begin
            connected[egress] = 1'b1;
            buffer_launch_tap_valid[egress] = tap_crossbar_valid[ingress][reader];
            buffer_launch_tap_beat[egress] = tap_crossbar_beat[ingress][reader];
            buffer_launch_tap_tail_seen[egress] = tap_crossbar_tail_seen[ingress][reader];
            buffer_launch_tap_tail_bad[egress] = tap_crossbar_tail_bad[ingress][reader];
            buffer_launch_tap_fault[egress] = tap_crossbar_fault[ingress][reader];
            crossbar_tap_ready[ingress][reader] = launch_buffer_tap_ready[egress];
            crossbar_tap_discard[ingress][reader] = launch_buffer_tap_discard[egress];
          end
        end
        if (crossbar_tap_attach[ingress][reader]) begin
          crossbar_tap_discard[ingress][reader] = attach_discard[ingress][reader];
        end
      end
    end
  end

  // Keep unmatched attaches, and a discard that came before the match
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      want_valid_q <= '0;
      want_age_q <= '0;
      want_ingress_q <= '0;
      want_seq_q <= '0;
      want_discard_q <= '0;
    end else begin
      for (int unsigned egress = 0; egress < NUM_PORTS; egress++) begin
        if (matched[egress] || (want_valid_q[egress] && !launch_buffer_tap_attach[egress] &&
                                want_age_q[egress] == WANT_AGE_W'(WANT_CYCLES - 1))) begin
          want_valid_q[egress]   <= 1'b0;
          want_discard_q[egress] <= 1'b0;
        end else if (launch_buffer_tap_attach[egress]) begin
          want_valid_q[egress] <= 1'b1;
          want_age_q[egress] <= '0;
          want_ingress_q[egress] <= launch_buffer_tap_ingress[egress];
          want_seq_q[egress] <= launch_buffer_tap_seq[egress];
          want_discard_q[egress] <= launch_buffer_tap_discard[egress];
        end else if (want_valid_q[egress]) begin
          want_age_q[egress] <= want_age_q[egress] + 1'b1;
          if (launch_buffer_tap_discard[egress] && !connected[egress]) begin
            want_discard_q[egress] <= 1'b1;
          end
        end
      end
    end
  end

endmodule
