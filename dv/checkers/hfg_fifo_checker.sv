// FIFO checker
module hfg_fifo_checker #(
    parameter  int unsigned WIDTH   = 32,
    parameter  int unsigned DEPTH   = 4,
    localparam int unsigned COUNT_W = $clog2(DEPTH) + 1
) (
    input logic               clk,
    input logic               rst_n,
    input logic               push_valid,
    input logic               push_ready,
    input logic [  WIDTH-1:0] push_data,
    input logic               pop_valid,
    input logic               pop_ready,
    input logic [  WIDTH-1:0] pop_data,
    input logic [COUNT_W-1:0] count,
    input logic               full,
    input logic               empty
);

  // Check only after the first reset, because the design starts from unknown values
  bit reset_seen;
  always @(posedge clk or negedge rst_n) begin
    if (rst_n === 1'b0) reset_seen <= 1'b1;
  end

  logic [WIDTH-1:0] model[$];
  logic [WIDTH-1:0] model_front;
  int unsigned model_count;

  // Follow pushes and pops in order
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      model.delete();
    end else begin
      if (pop_valid && pop_ready && model.size() > 0) begin
        void'(model.pop_front());
      end
      if (push_valid && push_ready) begin
        model.push_back(push_data);
      end
    end
    model_count = model.size();
    model_front = (model.size() > 0) ? model[0] : '0;
  end

  // Handshakes
  no_push_when_full :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) push_valid && push_ready |-> !full)
  else $error("push accepted while full");

  no_pop_when_empty :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) pop_valid && pop_ready |-> !empty)
  else $error("pop taken while empty");

  pop_held :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      pop_valid && !pop_ready |=> pop_valid && $stable(
      pop_data
  ))
  else $error("head changed before it was taken");

  controls_known :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) !$isunknown(
      {push_valid, pop_ready}
  ))
  else $error("push valid or pop ready unknown");

  // Flags and contents
  flags_match_count :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      full == (count == COUNT_W'(DEPTH)) && empty == (count == '0) && count <= COUNT_W'(DEPTH))
  else $error("count %0d disagrees with full %b empty %b", count, full, empty);

  count_matches_model :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) count == model_count)
  else $error("count %0d, expected %0d", count, model_count);

  head_matches_model :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) pop_valid |-> pop_data == model_front)
  else $error("head %h, expected %h", pop_data, model_front);

endmodule

bind hfg_fifo hfg_fifo_checker #(
    .WIDTH(WIDTH),
    .DEPTH(DEPTH)
) fifo_checker (
    .clk       (clk),
    .rst_n     (rst_n),
    .push_valid(push_valid),
    .push_ready(push_ready),
    .push_data (push_data),
    .pop_valid (pop_valid),
    .pop_ready (pop_ready),
    .pop_data  (pop_data),
    .count     (count),
    .full      (full),
    .empty     (empty)
);
