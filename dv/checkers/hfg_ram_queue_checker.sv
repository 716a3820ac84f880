// Calendar queue checker
module hfg_ram_queue_checker #(
    parameter  int unsigned WIDTH   = 32,
    parameter  int unsigned DEPTH   = 32,
    localparam int unsigned COUNT_W = $clog2(DEPTH) + 1
) (
    input logic               clk,
    input logic               rst_n,
    input logic               push_valid,
    input logic [  WIDTH-1:0] push_data,
    input logic               head_valid,
    input logic [  WIDTH-1:0] head,
    input logic               pop,
    input logic [COUNT_W-1:0] count
);

  // Check only after the first reset, because the design starts from unknown values
  bit reset_seen;
  always @(posedge clk or negedge rst_n) begin
    if (rst_n === 1'b0) reset_seen <= 1'b1;
  end

  logic [WIDTH-1:0] model[$];

  // Follow pushes and pops in order, and compare every head that leaves
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      model.delete();
    end else if (reset_seen) begin
      if (pop && model.size() > 0) begin
        if (head !== model[0]) begin
          $error("queue head %h leaves in place of %h", head, model[0]);
        end
        void'(model.pop_front());
      end
      if (push_valid) begin
        model.push_back(push_data);
      end
    end
  end

  // Handshakes and counts
  no_pop_when_empty :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) pop |-> head_valid)
  else $error("queue popped without a head");

  no_push_when_full :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      push_valid |-> 32'(count) < DEPTH)
  else $error("queue pushed while full");

  count_follows :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) 32'(count) == model.size())
  else $error("queue count %0d, %0d entries held", $sampled(count), model.size());

  head_held :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      head_valid && !pop |=> head_valid && $stable(
      head
  ))
  else $error("queue head changed before it was taken");

endmodule

bind hfg_ram_queue hfg_ram_queue_checker #(
    .WIDTH(WIDTH),
    .DEPTH(DEPTH)
) ram_queue_checker (
    .clk       (clk),
    .rst_n     (rst_n),
    .push_valid(push_valid),
    .push_data (push_data),
    .head_valid(head_valid),
    .head      (head),
    .pop       (pop),
    .count     (count)
);
