// Classifier header queue checker
module hfg_classifier_queue_checker
  import hfg_pkg::*;
  import hfg_classifier_pkg::*;
(
    input logic            clk,
    input logic            rst_n,
    input header_pointer_t push_pointer_q,
    input header_pointer_t issue_pointer_q,
    input header_pointer_t release_pointer_q,
    input overflow_count_t overflow_count_q,
    input logic            parser_queue_push,
    input logic            push_record,
    input logic            push_overflow,
    input logic            arbiter_queue_issue,
    input logic            class_queue_release
);

  // Check only after the first reset, because the design starts from unknown values
  bit reset_seen;
  always @(posedge clk or negedge rst_n) begin
    if (rst_n === 1'b0) reset_seen <= 1'b1;
  end

  header_pointer_t held;
  header_pointer_t waiting;

  assign held = push_pointer_q - release_pointer_q;
  assign waiting = push_pointer_q - issue_pointer_q;

  // Records are issued after they are pushed and released after they are issued
  a_pointer_order :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
                   held <= header_pointer_t'(HEADER_DEPTH) && waiting <= held)
  else $error("header queue pointers out of order");

  a_issue_has_request :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
                   arbiter_queue_issue |-> waiting != '0 || overflow_count_q != '0)
  else $error("issue without a waiting frame");

  a_release_issued :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) class_queue_release |-> held != waiting)
  else $error("release of a record that was not issued");

  // Every push lands somewhere, and overflow frames queue behind the records
  a_push_once :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
                   parser_queue_push |-> push_record != push_overflow)
  else $error("push neither recorded nor counted");

  a_overflow_room :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) push_overflow |-> overflow_count_q != '1)
  else $error("overflow count saturated, a descriptor is lost");

  a_overflow_behind :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) overflow_count_q != '0 |-> !push_record)
  else $error("record pushed ahead of waiting overflow frames");

endmodule
