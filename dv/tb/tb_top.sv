// Top-level testbench
module tb_top;
  timeunit 1ns;
  timeprecision 1fs;

  import hfg_pkg::*;
  import tb_pkg::*;

  localparam int unsigned LIBRARY_WORDS = 1 << 18;

  // Booking time width, narrowed by the long-stall build only
`ifdef TB_BOOK_NS_W
  localparam int unsigned BOOK_NS_W = `TB_BOOK_NS_W;
`else
  localparam int unsigned BOOK_NS_W = BT_NS_W;
`endif

  logic clk = 1'b0;

  // Clock at 425 MHz
  always #1.1765 clk = ~clk;

  tb_sys_if sys (.clk(clk));
  tb_apb_if apb (.clk(clk));

  logic [NUM_PORTS-1:0]             rx_tvalid;
  logic [NUM_PORTS-1:0]             rx_tready;
  logic [NUM_PORTS-1:0][BEAT_W-1:0] rx_tdata;
  logic [NUM_PORTS-1:0][KEEP_W-1:0] rx_tkeep;
  logic [NUM_PORTS-1:0]             rx_tlast;
  logic [NUM_PORTS-1:0]             rx_fcs_error;
  ts_t  [NUM_PORTS-1:0]             rx_sfd_ts;
  logic [NUM_PORTS-1:0]             tx_tvalid;
  logic [NUM_PORTS-1:0]             tx_tready;
  logic [NUM_PORTS-1:0][BEAT_W-1:0] tx_tdata;
  logic [NUM_PORTS-1:0][KEEP_W-1:0] tx_tkeep;
  logic [NUM_PORTS-1:0]             tx_tlast;
  ts_t                              mac_lt;

  // PON RX and grant ready from the OLT model, in the tests that ask for it
  bit                               olt_mode = 1'b0;
  logic                             olt_ready;
  logic                             olt_tvalid;
  logic [BEAT_W-1:0]                olt_tdata;
  logic [KEEP_W-1:0]                olt_tkeep;
  logic                             olt_tlast;
  logic                             olt_fcs_error;
  ts_t                              olt_sfd_ts;
  tb_env                            env;
  tb_frame                          olt_frame;

  // A netlist has no parameters and is synthesized at the default booking time width
  hfg_top
`ifndef TB_NETLIST
  #(
      .BOOK_NS_W(BOOK_NS_W)
  )
`endif
  dut (
      .clk          (clk),
      .rst_n        (sys.rst_n),
      .rx_tvalid    (rx_tvalid),
      .rx_tready    (rx_tready),
      .rx_tdata     (rx_tdata),
      .rx_tkeep     (rx_tkeep),
      .rx_tlast     (rx_tlast),
      .rx_fcs_error (rx_fcs_error),
      .rx_sfd_ts    (rx_sfd_ts),
      .tx_tvalid    (tx_tvalid),
      .tx_tready    (tx_tready),
      .tx_tdata     (tx_tdata),
      .tx_tkeep     (tx_tkeep),
      .tx_tlast     (tx_tlast),
      .mac_lt       (mac_lt),
      .pon_req_valid(apb.pon_req_valid),
      .pon_req_ready(apb.pon_req_ready),
      .pon_req      (apb.pon_req),
      .apb_psel     (apb.psel),
      .apb_penable  (apb.penable),
      .apb_pwrite   (apb.pwrite),
      .apb_paddr    (apb.paddr),
      .apb_pwdata   (apb.pwdata),
      .apb_pstrb    (apb.pstrb),
      .apb_pprot    (apb.pprot),
      .apb_prdata   (apb.prdata),
      .apb_pready   (apb.pready),
      .apb_pslverr  (apb.pslverr),
      .irq          (apb.irq)
  );

  assign sys.mac_lt = mac_lt;

  hfg_olt_model olt (
      .clk          (clk),
      .rst_n        (sys.rst_n),
      .pon_req_valid(apb.pon_req_valid),
      .pon_req_ready(olt_ready),
      .pon_req      (apb.pon_req),
      .mac_lt       (mac_lt),
      .rx_tvalid    (olt_tvalid),
      .rx_tready    (rx_tready[PON_PORT]),
      .rx_tdata     (olt_tdata),
      .rx_tkeep     (olt_tkeep),
      .rx_tlast     (olt_tlast),
      .rx_fcs_error (olt_fcs_error),
      .rx_sfd_ts    (olt_sfd_ts)
  );

  assign apb.pon_req_ready = olt_mode ? olt_ready : 1'b1;

  // Pass frames and backpressure to the OLT model, and watch its requests and RX beats
  always @(posedge clk) begin
    if (olt_mode && env != null) begin
      while (env.olt.outbox.size() != 0) begin
        olt_frame = env.olt.outbox.pop_front();
        olt.push_frame(env.olt.outbox_alloc.pop_front(), olt_frame.data, olt_frame.fcs_error);
      end
      olt.set_ready_percent(env.olt.ready_percent);
      if (env.olt.hold) olt.hold_until(tb_time::to_ts(env.olt.hold_lt));
      else olt.release_hold();
      if (!env.time_model.in_reset(sys.cycle) && sys.rst_n === 1'b1) begin
        env.olt.request_cycle(sys.cycle, apb.pon_req_valid === 1'b1, apb.pon_req_ready === 1'b1,
                              apb.pon_req);
        if (rx_tvalid[PON_PORT] === 1'b1 && rx_tready[PON_PORT] === 1'b1)
          env.olt.rx_beat(sys.cycle, olt.current.alloc_id, rx_tdata[PON_PORT],
                          rx_tkeep[PON_PORT], rx_tlast[PON_PORT], rx_sfd_ts[PON_PORT]);
      end
    end
  end

  // Port interfaces
  for (genvar p = 0; p < NUM_PORTS; p++) begin : port
    tb_rx_if rx (.clk(clk));
    tb_tx_if tx (.clk(clk));

    if (p == PON_PORT) begin : pon
      assign rx_tvalid[p]    = olt_mode ? olt_tvalid : rx.tvalid;
      assign rx_tdata[p]     = olt_mode ? olt_tdata : rx.tdata;
      assign rx_tkeep[p]     = olt_mode ? olt_tkeep : rx.tkeep;
      assign rx_tlast[p]     = olt_mode ? olt_tlast : rx.tlast;
      assign rx_fcs_error[p] = olt_mode ? olt_fcs_error : rx.fcs_error;
      assign rx_sfd_ts[p]    = olt_mode ? olt_sfd_ts : rx.sfd_ts;
    end else begin : eth
      assign rx_tvalid[p]    = rx.tvalid;
      assign rx_tdata[p]     = rx.tdata;
      assign rx_tkeep[p]     = rx.tkeep;
      assign rx_tlast[p]     = rx.tlast;
      assign rx_fcs_error[p] = rx.fcs_error;
      assign rx_sfd_ts[p]    = rx.sfd_ts;
    end
    assign rx.tready       = rx_tready[p];
    assign rx.mac_lt       = mac_lt;

    assign tx.tvalid       = tx_tvalid[p];
    assign tx.tdata        = tx_tdata[p];
    assign tx.tkeep        = tx_tkeep[p];
    assign tx.tlast        = tx_tlast[p];
    assign tx_tready[p]    = tx.tready;

    initial begin
      tb_pkg::rx_vifs[p] = rx;
      tb_pkg::tx_vifs[p] = tx;
    end
  end

  // Frame templates
  logic [63:0] library_words[LIBRARY_WORDS];
  bit   [63:0] library_queue[$];

  task automatic load_library(string path);
    int at = 0;
    foreach (library_words[i]) library_words[i] = '0;
    $readmemh(path, library_words);
    while (at < LIBRARY_WORDS && library_words[at][63:56] == 8'hF5)
      at += 1 + (int'(library_words[at][15:0]) + 7) / 8;
    for (int i = 0; i < at; i++) library_queue.push_back(library_words[i]);
  endtask

  // Reset state of the remaining pins
  // Start rst_n high, so the reset that the environment asserts at once is an edge
  initial begin
    sys.rst_n = 1'b1;
    apb.psel = 1'b0;
    apb.penable = 1'b0;
    olt_mode = $test$plusargs("PON_OLT");
  end

  initial begin
    tb_tests tests;
    string   test_name;
    string   frames_file;
    longint  max_cycles;

    #0.001;
    test_name = "sf_pair";
    frames_file = "dv/tests/cases/frames.hex";
    void'($value$plusargs("TEST=%s", test_name));
    void'($value$plusargs("FRAMES_FILE=%s", frames_file));
    load_library(frames_file);
    env = new(sys, apb);
    if (olt_mode) olt.enable_bursts(1'b1);
    env.catalog.add(library_queue);
    env.catalog.self_check();
    if ($value$plusargs("MAX_CYCLES=%d", max_cycles)) env.max_cycles = max_cycles;
    for (int p = 0; p < NUM_PORTS; p++) begin
      env.attach_rx(p, tb_pkg::rx_vifs[p]);
      env.attach_tx(p, tb_pkg::tx_vifs[p]);
    end
    env.start();
    fork
      pin_checks(env);
    join_none
    tests = new(env);
    tests.run(test_name);
  end

  // Pins that must stay low while the block is in reset
  task automatic pin_checks(tb_env env);
    forever begin
      @(posedge clk);
      // No test enables an interrupt
      if (apb.irq !== 1'b0 && !env.irq_allowed && env.time_model.active &&
          !env.time_model.in_reset(sys.cycle))
        tb_log::error($sformatf("irq high in cycle %0d with no interrupt enabled", sys.cycle));
      if (env.time_model.checked_reset(sys.cycle)) begin
        if (rx_tready !== '0)
          tb_log::error($sformatf("rx_tready %0h in reset, cycle %0d", rx_tready, sys.cycle));
        if (tx_tvalid !== '0)
          tb_log::error($sformatf("tx_tvalid %0h in reset, cycle %0d", tx_tvalid, sys.cycle));
        if (apb.pready !== 1'b0)
          tb_log::error($sformatf("apb_pready high in reset, cycle %0d", sys.cycle));
        if (apb.irq !== 1'b0) tb_log::error($sformatf("irq high in reset, cycle %0d", sys.cycle));
        if (apb.pon_req_valid !== 1'b0)
          tb_log::error($sformatf("pon_req_valid high in reset, cycle %0d", sys.cycle));
      end
    end
  endtask
endmodule
