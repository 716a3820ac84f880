// APB4 master

class tb_apb;
  virtual tb_apb_if vif;
  virtual tb_sys_if sys;
  int timeout_cycles = 2000;
  int accesses = 0;
  bit last_slverr;
  bit quiet_errors = 0;

  // Cycle of the last PREADY, when the clock counter is known
  longint ready_cycle = -1;

  function new(virtual tb_apb_if vif);
    this.vif = vif;
  endfunction

  function void idle();
    vif.psel <= 1'b0;
    vif.penable <= 1'b0;
    vif.pwrite <= 1'b0;
    vif.paddr <= '0;
    vif.pwdata <= '0;
    vif.pstrb <= '0;
    vif.pprot <= '0;
  endfunction

  // One transfer: setup phase in the next cycle, access phase until pready
  task transfer(input bit write, input bit [15:0] address, input bit [31:0] wdata,
                input bit [3:0] strobe, output bit [31:0] rdata, output bit slverr);
    int waited = 0;
    vif.psel <= 1'b1;
    vif.penable <= 1'b0;
    vif.pwrite <= write;
    vif.paddr <= address;
    vif.pwdata <= write ? wdata : 32'h0;
    vif.pstrb <= write ? strobe : 4'h0;
    vif.pprot <= 3'b000;
    @(posedge vif.clk);
    vif.penable <= 1'b1;
    do begin
      @(posedge vif.clk);
      waited++;
      if (waited > timeout_cycles) begin
        tb_log::error($sformatf("regs: no pready %0d cycles after %s of %04h", timeout_cycles,
                                write ? "write" : "read", address));
        break;
      end
    end while (vif.pready !== 1'b1);
    rdata = vif.prdata;
    slverr = vif.pslverr;
    if (sys != null) ready_cycle = sys.cycle;
    last_slverr = slverr;
    accesses++;
    idle();
  endtask

  task write(input bit [15:0] address, input bit [31:0] data, input bit [3:0] strobe = 4'hF);
    bit [31:0] unused;
    bit slverr;
    transfer(1, address, data, strobe, unused, slverr);
    if (slverr && !quiet_errors) tb_log::error($sformatf("regs: PSLVERR on write of %08h to %04h", data, address));
  endtask

  task read(input bit [15:0] address, output bit [31:0] data);
    bit slverr;
    transfer(0, address, 32'h0, 4'h0, data, slverr);
    if (slverr) tb_log::error($sformatf("regs: PSLVERR on read of %04h", address));
  endtask

  // Access that is expected to fail
  task expect_error(input bit write, input bit [15:0] address);
    bit [31:0] data;
    bit slverr;
    transfer(write, address, 32'h0, 4'hF, data, slverr);
    if (!slverr)
      tb_log::error($sformatf("regs: no PSLVERR on %s of unmapped %04h", write ? "write" : "read",
                              address));
  endtask
endclass
