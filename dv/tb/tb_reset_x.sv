// Reset from an unknown state
module tb_reset_x;
  timeunit 1ns;
  timeprecision 1ps;

  import hfg_pkg::*;

  localparam int unsigned RESET_CYCLES = 8;
  // The block leaves reset on the second rising edge after rst_n rises
  localparam int unsigned KNOWN_AFTER = 2;
  localparam int unsigned CHECK_CYCLES = 1000;
  localparam logic [APB_ADDR_W-1:0] ADDR_SCRATCH = 16'h0010;
  localparam logic [APB_ADDR_W-1:0] ADDR_UNMAPPED = 16'hFFF0;

  logic                             clk = 1'b0;
  logic                             rst_n;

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
  logic                             pon_req_valid;
  logic                             pon_req_ready;
  grant_req_t                       pon_req;
  logic                             apb_psel;
  logic                             apb_penable;
  logic                             apb_pwrite;
  logic [APB_ADDR_W-1:0]            apb_paddr;
  logic [APB_DATA_W-1:0]            apb_pwdata;
  logic [           3:0]            apb_pstrb;
  logic [           2:0]            apb_pprot;
  logic [APB_DATA_W-1:0]            apb_prdata;
  logic                             apb_pready;
  logic                             apb_pslverr;
  logic                             irq;

  longint                           cycle = 0;
  longint                           release_cycle = -1;
  int                               errors = 0;
  int                               checked = 0;
  int                               reads = 0;

  // Clock at 425 MHz
  always #1.1765 clk = ~clk;

  hfg_top dut (
      .clk          (clk),
      .rst_n        (rst_n),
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
      .pon_req_valid(pon_req_valid),
      .pon_req_ready(pon_req_ready),
      .pon_req      (pon_req),
      .apb_psel     (apb_psel),
      .apb_penable  (apb_penable),
      .apb_pwrite   (apb_pwrite),
      .apb_paddr    (apb_paddr),
      .apb_pwdata   (apb_pwdata),
      .apb_pstrb    (apb_pstrb),
      .apb_pprot    (apb_pprot),
      .apb_prdata   (apb_prdata),
      .apb_pready   (apb_pready),
      .apb_pslverr  (apb_pslverr),
      .irq          (irq)
  );

  // Count cycles
  always @(posedge clk) cycle <= cycle + 1;

  task automatic fail(string what);
    errors++;
    if (errors <= 20) $display("reset_x: cycle %0d: %s", cycle, what);
  endtask

  // Check that every control output is 0 or 1 once the block has left reset
  always @(posedge clk) begin
    if (release_cycle >= 0 && cycle >= release_cycle + KNOWN_AFTER) begin
      checked++;
      if ($isunknown(rx_tready)) fail($sformatf("rx_tready %b", rx_tready));
      if ($isunknown(tx_tvalid)) fail($sformatf("tx_tvalid %b", tx_tvalid));
      if ($isunknown(pon_req_valid)) fail($sformatf("pon_req_valid %b", pon_req_valid));
      if ($isunknown(apb_pready)) fail($sformatf("apb_pready %b", apb_pready));
      if ($isunknown(apb_pslverr)) fail($sformatf("apb_pslverr %b", apb_pslverr));
      if ($isunknown(irq)) fail($sformatf("irq %b", irq));
      if ($isunknown(mac_lt)) fail($sformatf("mac_lt %h", mac_lt));

      // Check data only where its valid qualifies it
      for (int port = 0; port < NUM_PORTS; port++)
        if (tx_tvalid[port] === 1'b1 &&
            $isunknown({tx_tdata[port], tx_tkeep[port], tx_tlast[port]}))
          fail($sformatf("tx beat of port %0d unknown", port));
      if (pon_req_valid === 1'b1 && $isunknown(pon_req)) fail("pon_req unknown while valid");
      if (apb_psel === 1'b1 && apb_penable === 1'b1 && apb_pready === 1'b1 &&
          apb_pwrite === 1'b0 && $isunknown(apb_prdata))
        fail($sformatf("apb_prdata %h on a read of %h", apb_prdata, apb_paddr));
    end
  end

  // Check the outputs that the specification holds low in reset
  always @(posedge clk) begin
    if (release_cycle < 0 && cycle >= 1) begin
      if (rx_tready !== '0) fail($sformatf("rx_tready %b in reset", rx_tready));
      if (tx_tvalid !== '0) fail($sformatf("tx_tvalid %b in reset", tx_tvalid));
      if (pon_req_valid !== 1'b0) fail($sformatf("pon_req_valid %b in reset", pon_req_valid));
      if (apb_pready !== 1'b0) fail($sformatf("apb_pready %b in reset", apb_pready));
      if (irq !== 1'b0) fail($sformatf("irq %b in reset", irq));
    end
  end

  // Run one APB transfer, started in the middle of a cycle
  task automatic apb_transfer(input logic write, input logic [APB_ADDR_W-1:0] address,
                              input logic [APB_DATA_W-1:0] write_data,
                              output logic [APB_DATA_W-1:0] read_data,
                              output logic error);
    int wait_cycles = 0;
    @(posedge clk);
    #0.5;
    apb_psel = 1'b1;
    apb_pwrite = write;
    apb_paddr = address;
    apb_pwdata = write_data;
    apb_pstrb = 4'hF;
    @(posedge clk);
    #0.5;
    apb_penable = 1'b1;
    do begin
      @(posedge clk);
      wait_cycles++;
    end while (apb_pready !== 1'b1 && wait_cycles < 64);
    if (apb_pready !== 1'b1) fail($sformatf("no apb_pready for %h", address));
    read_data = apb_prdata;
    error = apb_pslverr;
    #0.5;
    apb_psel = 1'b0;
    apb_penable = 1'b0;
    reads += write ? 0 : 1;
  endtask

  initial begin
    logic [APB_DATA_W-1:0] read_data;
    logic                  error;

    // Hold the inputs idle and assert reset from time zero
    rst_n = 1'b0;
    rx_tvalid = '0;
    rx_tdata = '0;
    rx_tkeep = '0;
    rx_tlast = '0;
    rx_fcs_error = '0;
    rx_sfd_ts = '0;
    tx_tready = '1;
    pon_req_ready = 1'b1;
    apb_psel = 1'b0;
    apb_penable = 1'b0;
    apb_pwrite = 1'b0;
    apb_paddr = '0;
    apb_pwdata = '0;
    apb_pstrb = '0;
    apb_pprot = '0;
    $display("reset_x: %0d ports, reset held for %0d cycles", NUM_PORTS, RESET_CYCLES);

    // Release reset
    repeat (RESET_CYCLES) @(posedge clk);
    #0.5;
    rst_n = 1'b1;
    release_cycle = cycle;
    $display("reset_x: reset released in cycle %0d, outputs checked from cycle %0d", cycle,
             cycle + KNOWN_AFTER);

    // Access the registers a few times
    repeat (KNOWN_AFTER + 20) @(posedge clk);
    apb_transfer(1'b0, 16'h0000, '0, read_data, error);
    $display("reset_x: ID %h", read_data);
    apb_transfer(1'b1, ADDR_SCRATCH, 32'hA5C3_0F96, read_data, error);
    apb_transfer(1'b0, ADDR_SCRATCH, '0, read_data, error);
    if (read_data !== 32'hA5C3_0F96) fail($sformatf("scratch read back as %h", read_data));
    apb_transfer(1'b0, ADDR_UNMAPPED, '0, read_data, error);
    $display("reset_x: unmapped read, pslverr %b", error);

    // Let the block run
    while (cycle < release_cycle + KNOWN_AFTER + CHECK_CYCLES) @(posedge clk);
    $display("reset_x: %0d cycles checked, %0d reads, %0d errors", checked, reads, errors);
    if (errors != 0) $error("reset_x: %0d control outputs unknown or wrong", errors);
    else $display("TEST PASSED");
    $finish;
  end
endmodule
