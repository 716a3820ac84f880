// Dropped frame release checker
module hfg_mode_release_checker
  import hfg_pkg::*;
  import hfg_build_pkg::NUM_CELLS;
  import hfg_mode_pkg::*;
#(
    localparam int unsigned QUEUE_COUNT_W = $clog2(NUM_CELLS) + 1
) (
    input logic                             clk,
    input logic                             rst_n,
    input logic         [    NUM_PORTS-1:0] select_release_queue_valid,
    input release_req_t [    NUM_PORTS-1:0] select_release_queue,
    input logic         [    NUM_PORTS-1:0] select_release_tail_valid,
    input release_req_t [    NUM_PORTS-1:0] select_release_tail,
    input logic         [    NUM_PORTS-1:0] port_valid,
    input release_req_t [    NUM_PORTS-1:0] port_head,
    input logic         [    NUM_PORTS-1:0] merge_grant,
    input logic                             merge_valid_q,
    input logic         [QUEUE_COUNT_W-1:0] queue_count
);

  // The admission bound on the lists of one port, one below the depth
  localparam int unsigned PORT_BOUND = RELEASE_PORT_DEPTH - 1;

  // Check only after the first reset, because the design starts from unknown values
  bit reset_seen;
  always @(posedge clk or negedge rst_n) begin
    if (rst_n === 1'b0) reset_seen <= 1'b1;
  end

  // Follow the lists of each port in push order
  release_req_t model[NUM_PORTS][$];
  int unsigned model_size[NUM_PORTS];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int port = 0; port < NUM_PORTS; port++) begin
        model[port].delete();
      end
    end else if (reset_seen) begin
      for (int port = 0; port < NUM_PORTS; port++) begin
        if (merge_grant[port] && model[port].size() > 0) begin
          if (port_head[port] !== model[port][0]) begin
            $error("ingress %0d: list of cell %0d leaves in place of cell %0d", port,
                   port_head[port].head_cell, model[port][0].head_cell);
          end
          void'(model[port].pop_front());
        end
        if (select_release_queue_valid[port]) begin
          model[port].push_back(select_release_queue[port]);
        end
        if (select_release_tail_valid[port]) begin
          model[port].push_back(select_release_tail[port]);
        end
      end
    end
  end

  always_comb begin
    for (int port = 0; port < NUM_PORTS; port++) begin
      model_size[port] = model[port].size();
    end
  end

  for (genvar port = 0; port < NUM_PORTS; port++) begin : g_port
    port_bound :
    assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
        model_size[port] <= PORT_BOUND)
    else
      $error(
          "ingress %0d: %0d dropped lists waiting, over the bound of %0d",
          port,
          $sampled(
              model_size[port]
          ),
          PORT_BOUND
      );

    port_valid_follows :
    assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
        port_valid[port] == (model_size[port] != 0))
    else
      $error("ingress %0d: list valid disagrees with %0d lists", port, $sampled(model_size[port]));

    grant_only_waiting :
    assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
        merge_grant[port] |-> port_valid[port])
    else $error("ingress %0d: merge took an empty list", port);
  end

  // The merge moves one list per cycle and never finds the queue full
  one_merge :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) $onehot0(merge_grant))
  else $error("merge took more than one list");

  merge_when_waiting :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      port_valid != '0 |-> merge_grant != '0)
  else $error("merge idle while lists wait");

  queue_room :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      merge_valid_q |-> 32'(queue_count) < NUM_CELLS)
  else $error("release queue full with %0d lists", $sampled(queue_count));

endmodule

bind hfg_mode_release hfg_mode_release_checker mode_release_checker (
    .clk                       (clk),
    .rst_n                     (rst_n),
    .select_release_queue_valid(select_release_queue_valid),
    .select_release_queue      (select_release_queue),
    .select_release_tail_valid (select_release_tail_valid),
    .select_release_tail       (select_release_tail),
    .port_valid                (port_valid),
    .port_head                 (port_head),
    .merge_grant               (merge_grant),
    .merge_valid_q             (merge_valid_q),
    .queue_count               (queue_count)
);
