// Testbench interfaces

// Clock, reset and time seen by every model
interface tb_sys_if (
    input logic clk
);
  import hfg_pkg::*;

  logic   rst_n;
  ts_t    mac_lt;
  longint cycle;

  // Count cycles
  initial cycle = 0;
  always @(posedge clk) cycle <= cycle + 1;
endinterface

// One RX port, driven by the MAC model
interface tb_rx_if (
    input logic clk
);
  import hfg_pkg::*;

  logic                    tvalid;
  logic                    tready;
  logic [      BEAT_W-1:0] tdata;
  logic [      KEEP_W-1:0] tkeep;
  logic                    tlast;
  logic                    fcs_error;
  ts_t                     sfd_ts;

  // Take the SFD timestamp from the exported LT, less the MAC's own latency
  ts_t                     mac_lt;
  logic [TS_NS_W+TS_FRAC_W-1:0] ts_offset;
  logic                    first;
  assign sfd_ts = first ? ts_t'(mac_lt - ts_offset) : '0;
endinterface

// One TX port, sampled by the MAC model
interface tb_tx_if (
    input logic clk
);
  import hfg_pkg::*;

  logic              tvalid;
  logic              tready;
  logic [BEAT_W-1:0] tdata;
  logic [KEEP_W-1:0] tkeep;
  logic              tlast;
endinterface

// APB4 and the remaining block pins
interface tb_apb_if (
    input logic clk
);
  import hfg_pkg::*;

  logic                  psel;
  logic                  penable;
  logic                  pwrite;
  logic [APB_ADDR_W-1:0] paddr;
  logic [APB_DATA_W-1:0] pwdata;
  logic [           3:0] pstrb;
  logic [           2:0] pprot;
  logic [APB_DATA_W-1:0] prdata;
  logic                  pready;
  logic                  pslverr;
  logic                  irq;
  logic                  pon_req_valid;
  logic                  pon_req_ready;
  grant_req_t            pon_req;
endinterface
