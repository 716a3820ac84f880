// Conversion requester arbiter
module hfg_time_convert_arbiter
  import hfg_pkg::*;
(
    input  logic clk,
    input  logic rst_n,
    input  logic regs_time_convert_valid,
    input  tod_t regs_time_convert_tod,
    output logic time_regs_convert_ready,
    output logic time_regs_convert_valid,
    output lt_t  time_regs_convert_lt,
    output logic time_regs_convert_error,
    input  logic pon_time_convert_valid,
    input  tod_t pon_time_convert_tod,
    output logic time_pon_convert_ready,
    output logic time_pon_convert_valid,
    output lt_t  time_pon_convert_lt,
    output logic time_pon_convert_error,
    output logic arbiter_convert_valid,
    output tod_t arbiter_convert_tod,
    input  logic convert_arbiter_ready,
    input  logic convert_arbiter_valid,
    input  lt_t  convert_arbiter_lt,
    input  logic convert_arbiter_error
);

  logic pon_first_q;
  logic owner_pon_q;
  logic grant_pon;
  logic accept;

  // On a tie the requester that was not served last goes first
  assign grant_pon = pon_time_convert_valid && (!regs_time_convert_valid || pon_first_q);
  assign accept = convert_arbiter_ready && (regs_time_convert_valid || pon_time_convert_valid);

  // Remember who asked, so that the answer goes back to it
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pon_first_q <= 1'b0;
      owner_pon_q <= 1'b0;
    end else if (accept) begin
      pon_first_q <= !grant_pon;
      owner_pon_q <= grant_pon;
    end
  end

  // Requests to the converter
  assign arbiter_convert_valid = regs_time_convert_valid || pon_time_convert_valid;
  assign arbiter_convert_tod = grant_pon ? pon_time_convert_tod : regs_time_convert_tod;
  assign time_regs_convert_ready = convert_arbiter_ready && !grant_pon;
  assign time_pon_convert_ready = convert_arbiter_ready && grant_pon;

  // Answers to their requesters
  assign time_regs_convert_valid = convert_arbiter_valid && !owner_pon_q;
  assign time_regs_convert_lt = convert_arbiter_lt;
  assign time_regs_convert_error = convert_arbiter_error;
  assign time_pon_convert_valid = convert_arbiter_valid && owner_pon_q;
  assign time_pon_convert_lt = convert_arbiter_lt;
  assign time_pon_convert_error = convert_arbiter_error;

endmodule
