// Egress launcher
module hfg_launcher
  import hfg_pkg::*;
#(
    parameter int unsigned BOOK_NS_W = BT_NS_W
) (
    input  logic                                        clk,
    input  logic                                        rst_n,
    input  logic            [NUM_PORTS-1:0]             booker_launch_valid,
    input  departure_t      [NUM_PORTS-1:0]             booker_launch_departure,
    output logic            [NUM_PORTS-1:0]             launch_booker_ready,
    output logic            [NUM_PORTS-1:0]             launch_buffer_read_valid,
    output read_req_t       [NUM_PORTS-1:0]             launch_buffer_read,
    input  logic            [NUM_PORTS-1:0]             buffer_launch_read_ready,
    input  logic            [NUM_PORTS-1:0]             buffer_launch_chunk_valid,
    input  read_chunk_t     [NUM_PORTS-1:0]             buffer_launch_chunk,
    output logic            [NUM_PORTS-1:0]             launch_buffer_chunk_ready,
    output logic            [NUM_PORTS-1:0]             launch_buffer_tap_attach,
    output port_t           [NUM_PORTS-1:0]             launch_buffer_tap_ingress,
    output seq_t            [NUM_PORTS-1:0]             launch_buffer_tap_seq,
    input  logic            [NUM_PORTS-1:0]             buffer_launch_tap_valid,
    input  beat_t           [NUM_PORTS-1:0]             buffer_launch_tap_beat,
    output logic            [NUM_PORTS-1:0]             launch_buffer_tap_ready,
    input  logic            [NUM_PORTS-1:0]             buffer_launch_tap_tail_seen,
    input  logic            [NUM_PORTS-1:0]             buffer_launch_tap_tail_bad,
    output logic            [NUM_PORTS-1:0]             launch_buffer_tap_discard,
    input  logic            [NUM_PORTS-1:0]             buffer_launch_tap_fault,
    input  lt_t                                         time_launch_lt,
    input  lt_t                                         time_launch_lt_next,
    input  bt_t                                         time_launch_bt_next,
    input  byte_time_t      [NUM_PORTS-1:0]             time_launch_byte_time,
    // Only the latency registers of each port are used here.
    /* verilator lint_off UNUSEDSIGNAL */
    input  config_t                                     regs_launch_config,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic            [NUM_PORTS-1:0]             launch_tx_tvalid,
    input  logic            [NUM_PORTS-1:0]             tx_launch_tready,
    output logic            [NUM_PORTS-1:0][BEAT_W-1:0] launch_tx_tdata,
    output logic            [NUM_PORTS-1:0][KEEP_W-1:0] launch_tx_tkeep,
    output logic            [NUM_PORTS-1:0]             launch_tx_tlast,
    output launcher_event_t [NUM_PORTS-1:0]             launch_stats_event
);

  latency_t        [NUM_PORTS-1:0] ingress_latency;
  launcher_event_t [NUM_PORTS-1:0] port_event;
  port_t           [NUM_PORTS-1:0] port_event_ingress;

  // Gather the ingress latencies
  always_comb begin
    for (int unsigned port = 0; port < NUM_PORTS; port++) begin
      ingress_latency[port] = regs_launch_config.port[port].ingress_latency;
    end
  end

  // One launcher per egress port
  for (genvar port = 0; port < NUM_PORTS; port++) begin : g_port
    hfg_launch_port #(
        .BOOK_NS_W(BOOK_NS_W)
    ) launch_port (
        .clk                        (clk),
        .rst_n                      (rst_n),
        .booker_launch_valid        (booker_launch_valid[port]),
        .booker_launch_departure    (booker_launch_departure[port]),
        .launch_booker_ready        (launch_booker_ready[port]),
        .launch_buffer_read_valid   (launch_buffer_read_valid[port]),
        .launch_buffer_read         (launch_buffer_read[port]),
        .buffer_launch_read_ready   (buffer_launch_read_ready[port]),
        .buffer_launch_chunk_valid  (buffer_launch_chunk_valid[port]),
        .buffer_launch_chunk        (buffer_launch_chunk[port]),
        .launch_buffer_chunk_ready  (launch_buffer_chunk_ready[port]),
        .launch_buffer_tap_attach   (launch_buffer_tap_attach[port]),
        .launch_buffer_tap_ingress  (launch_buffer_tap_ingress[port]),
        .launch_buffer_tap_seq      (launch_buffer_tap_seq[port]),
        .buffer_launch_tap_valid    (buffer_launch_tap_valid[port]),
        .buffer_launch_tap_beat     (buffer_launch_tap_beat[port]),
        .launch_buffer_tap_ready    (launch_buffer_tap_ready[port]),
        .buffer_launch_tap_tail_seen(buffer_launch_tap_tail_seen[port]),
        .buffer_launch_tap_tail_bad (buffer_launch_tap_tail_bad[port]),
        .launch_buffer_tap_discard  (launch_buffer_tap_discard[port]),
        .buffer_launch_tap_fault    (buffer_launch_tap_fault[port]),
        .time_launch_lt             (time_launch_lt),
        .time_launch_lt_next        (time_launch_lt_next),
        .time_launch_bt_next        (time_launch_bt_next),
        .time_launch_byte_time      (time_launch_byte_time[port]),
        .regs_launch_ingress_latency(ingress_latency),
        .regs_launch_egress_latency (regs_launch_config.port[port].egress_latency),
        .launch_tx_tvalid           (launch_tx_tvalid[port]),
        .tx_launch_tready           (tx_launch_tready[port]),
        .launch_tx_tdata            (launch_tx_tdata[port]),
        .launch_tx_tkeep            (launch_tx_tkeep[port]),
        .launch_tx_tlast            (launch_tx_tlast[port]),
        .launch_stats_event         (port_event[port]),
        .launch_stats_ingress       (port_event_ingress[port])
    );
  end

  // Report a bad-tail drop on the frame's ingress port and every other event on the egress
  always_comb begin
    launch_stats_event = port_event;
    for (int unsigned port = 0; port < NUM_PORTS; port++) begin
      launch_stats_event[port].ct_bad_tail_drop = 1'b0;
    end
    for (int unsigned egress = 0; egress < NUM_PORTS; egress++) begin
      if (port_event[egress].ct_bad_tail_drop && int'(port_event_ingress[egress]) < NUM_PORTS) begin
        launch_stats_event[port_event_ingress[egress]].ct_bad_tail_drop = 1'b1;
      end
    end
  end

endmodule
