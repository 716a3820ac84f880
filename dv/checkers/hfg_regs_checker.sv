// APB slave checker
module hfg_regs_checker
  import hfg_pkg::*;
(
    input logic                  clk,
    input logic                  rst_n,
    input logic                  apb_psel,
    input logic                  apb_penable,
    input logic                  apb_pwrite,
    input logic [APB_ADDR_W-1:0] apb_paddr,
    input logic [APB_DATA_W-1:0] apb_pwdata,
    input logic [APB_DATA_W-1:0] apb_prdata,
    input logic                  apb_pready,
    input logic                  apb_pslverr,
    input logic                  irq,
    input logic                  regs_class_flow_write,
    input logic                  regs_time_tod_load,
    input logic                  regs_time_tod_step
);

  // Longest wait: a counter read takes six cycles after the setup phase
  localparam int unsigned MAX_WAIT = 8;

  // No transfer completes in reset
  a_ready_low_in_reset :
  assert property (@(posedge clk) !rst_n |-> !apb_pready);

  // Master: setup is followed by access, and the access holds until ready
  a_setup_then_access :
  assert property (@(posedge clk) disable iff (!rst_n)
                   apb_psel && !apb_penable |=> apb_psel && apb_penable);

  a_access_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
                   apb_psel && apb_penable && !apb_pready |=>
                   apb_psel && apb_penable && $stable(
      apb_paddr
  ) && $stable(
      apb_pwrite
  ) && $stable(
      apb_pwdata
  ));

  // Slave: ready only in an access phase, for one cycle, and in bounded time
  a_ready_in_access :
  assert property (@(posedge clk) disable iff (!rst_n) apb_pready |-> apb_psel && apb_penable);

  a_ready_single :
  assert property (@(posedge clk) disable iff (!rst_n) apb_pready |=> !apb_pready);

  a_ready_bounded :
  assert property (@(posedge clk) disable iff (!rst_n)
                   apb_psel && apb_penable |-> ##[0:MAX_WAIT] apb_pready);

  a_error_with_ready :
  assert property (@(posedge clk) disable iff (!rst_n) apb_pslverr |-> apb_pready);

  a_read_data_known :
  assert property (@(posedge clk) disable iff (!rst_n) apb_pready && !apb_pwrite |-> !$isunknown(
      apb_prdata
  ));

  // Outputs to the other units
  a_outputs_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
      {irq, regs_class_flow_write, regs_time_tod_load, regs_time_tod_step}
  ));

  a_flow_write_single :
  assert property (@(posedge clk) disable iff (!rst_n)
                   regs_class_flow_write |=> !regs_class_flow_write);

  a_load_step_apart :
  assert property (@(posedge clk) disable iff (!rst_n) !(regs_time_tod_load && regs_time_tod_step));

endmodule
