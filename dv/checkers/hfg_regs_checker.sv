// APB slave checker
module hfg_regs_checker
  import hfg_pkg::*;
  import hfg_regs_pkg::*;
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
    input logic                  regs_time_tod_step,
    input logic                  regs_pon_pattern_write,
    input logic                  pon_regs_pattern_ready,
    input logic                  regs_booker_window_write,
    input logic                  regs_booker_window_commit
);

  // Check only after the first reset, because the design starts from unknown values
  bit reset_seen;
  always @(posedge clk or negedge rst_n) begin
    if (rst_n === 1'b0) reset_seen <= 1'b1;
  end

  // Longest wait: a counter read takes six cycles after the setup phase, a flow commit eight
  localparam int unsigned MAX_WAIT = 8;

  // A PON commit waits for the scheduler, which is busy for at most two conversions and its
  // table write, and a window commit for a software conversion and its own
  localparam int unsigned MAX_COMMIT_WAIT = 1024;

  logic [$clog2(MAX_COMMIT_WAIT+1):0] wait_count_q;
  logic                               commit_access;

  // No transfer completes in reset. From a random start state the synchronized reset can begin
  // low without an edge, so the flops clear only at the first clock edge and the check starts
  // once the reset has been seen.
  a_ready_low_in_reset :
  assert property (@(posedge clk) !rst_n && reset_seen |-> !apb_pready);

  // Master: setup is followed by access, and the access holds until ready
  a_setup_then_access :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
                   apb_psel && !apb_penable |=> apb_psel && apb_penable);

  a_access_stable :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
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
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) apb_pready |-> apb_psel && apb_penable);

  a_ready_single :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) apb_pready |=> !apb_pready);

  assign commit_access = apb_pwrite && (({apb_paddr[APB_ADDR_W-1:2], 2'b00} == ADDR_PON_COMMIT) ||
                                        ({apb_paddr[APB_ADDR_W-1:2], 2'b00} == ADDR_WINDOW_COMMIT));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wait_count_q <= '0;
    end else if (apb_psel && apb_penable && !apb_pready) begin
      wait_count_q <= wait_count_q + 1'b1;
    end else begin
      wait_count_q <= '0;
    end
  end

  a_ready_bounded :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
                   wait_count_q <= (commit_access ? MAX_COMMIT_WAIT : MAX_WAIT));

  a_error_with_ready :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) apb_pslverr |-> apb_pready);

  a_read_data_known :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) apb_pready && !apb_pwrite |-> !$isunknown(
      apb_prdata
  ));

  // Outputs to the other units
  a_outputs_known :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) !$isunknown(
      {
        irq,
        regs_class_flow_write,
        regs_time_tod_load,
        regs_time_tod_step,
        regs_pon_pattern_write,
        regs_booker_window_write,
        regs_booker_window_commit
      }
  ));

  // Flow commits are one cycle long and at least FLOW_COMMIT_SPACING cycles apart
  a_flow_write_spaced :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
                   regs_class_flow_write |=> !regs_class_flow_write [* FLOW_COMMIT_SPACING - 1]);

  // A PON commit is one cycle long and presented only while the scheduler is ready
  a_pon_write_ready :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
                   regs_pon_pattern_write |-> pon_regs_pattern_ready);

  a_pon_write_single :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
                   regs_pon_pattern_write |=> !regs_pon_pattern_write);

  // The booker takes window writes and commits at least two cycles apart
  a_window_apart :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
                   regs_booker_window_write || regs_booker_window_commit |=>
                   !(regs_booker_window_write || regs_booker_window_commit));

  a_load_step_apart :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) !(regs_time_tod_load && regs_time_tod_step));

endmodule
