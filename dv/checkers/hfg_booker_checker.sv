// Booker checker
module hfg_booker_checker
  import hfg_pkg::*;
  import hfg_booker_pkg::*;
#(
    parameter int unsigned BOOK_NS_W = BT_NS_W
) (
    input logic                           clk,
    input logic                           rst_n,
    input logic                           mode_booker_header_valid,
    input book_req_t                      mode_booker_header,
    input logic                           booker_mode_header_result_valid,
    input header_result_t                 booker_mode_header_result,
    input logic           [NUM_PORTS-1:0] mode_booker_tail_valid,
    input book_req_t      [NUM_PORTS-1:0] mode_booker_tail,
    input logic           [NUM_PORTS-1:0] booker_mode_tail_ready,
    input bt_t                            time_booker_now,
    input bt_t                            time_booker_setup,
    input bt_t                            time_booker_period,
    input byte_time_t     [NUM_PORTS-1:0] time_booker_byte_time,
    input config_t                        regs_booker_config,
    input logic           [NUM_PORTS-1:0] booker_launch_valid,
    input departure_t     [NUM_PORTS-1:0] booker_launch_departure,
    input logic           [NUM_PORTS-1:0] launch_booker_ready,
    input logic                           booker_buffer_release_valid,
    input release_req_t                   booker_buffer_release,
    input logic                           buffer_booker_release_ready,
    input logic                           regs_booker_window_write,
    input window_write_t                  regs_booker_window_write_data,
    input logic                           regs_booker_window_commit,
    input window_commit_t                 regs_booker_window_commit_data,
    input bt_t                            horizon_q
);

  localparam int unsigned BOOK_W = BOOK_NS_W + BT_FRAC_W;

  // Departure without its start and guard limit
  function automatic departure_t held_fields(departure_t departure);
    departure_t fields;
    fields = departure;
    fields.start = '0;
    fields.guard_limit = '0;
    return fields;
  endfunction

  // Check only after the first reset, because the design starts from unknown values
  bit reset_seen;
  always @(posedge clk or negedge rst_n) begin
    if (rst_n === 1'b0) reset_seen <= 1'b1;
  end

  localparam int unsigned RESULT_LATENCY = 4;

  // Cycles since reset, for properties that look back
  int unsigned cycles_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cycles_q <= 0;
    end else if (cycles_q < 16) begin
      cycles_q <= cycles_q + 1;
    end
  end

  // Header requests
  header_answered :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      mode_booker_header_valid |-> ##RESULT_LATENCY (booker_mode_header_result_valid &&
      booker_mode_header_result.ingress == $past(
      mode_booker_header.ingress, RESULT_LATENCY
  ) && booker_mode_header_result.seq == $past(
      mode_booker_header.seq, RESULT_LATENCY
  )))
  else $error("header request not answered four cycles later");

  result_has_request :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      booker_mode_header_result_valid && cycles_q > RESULT_LATENCY |->
      $past(
      mode_booker_header_valid, RESULT_LATENCY
  ))
  else $error("header result without a request");

  header_port_exists :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      mode_booker_header_valid |-> 32'(mode_booker_header.egress) < NUM_PORTS)
  else $error("header request to port %0d", $sampled(mode_booker_header.egress));

  // The horizon is LT of the next cycle plus the minimum latency
  horizon_exact :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) cycles_q > 3 |-> horizon_q == $past(
      time_booker_setup, 2
  ) + latency_to_bt(
      $past(regs_booker_config.min_latency, 2)
  ))
  else $error("booking horizon %h off", $sampled(horizon_q));

  // Window writes and commits come at least two cycles apart
  window_access_spacing :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      regs_booker_window_write || regs_booker_window_commit |=>
      !regs_booker_window_write && !regs_booker_window_commit)
  else $error("window table accesses in consecutive cycles");

  window_access_one :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      !(regs_booker_window_write && regs_booker_window_commit))
  else $error("window write and commit in one cycle");

  window_write_port :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      regs_booker_window_write |-> 32'(regs_booker_window_write_data.port) < NUM_PORTS)
  else $error("window table write to a port that does not exist");

  window_commit_port :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      regs_booker_window_commit |-> 32'(regs_booker_window_commit_data.port) < NUM_PORTS)
  else $error("window commit to a port that does not exist");

  // Release handshake
  release_held :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      booker_buffer_release_valid && !buffer_booker_release_ready |=>
      booker_buffer_release_valid && $stable(
      booker_buffer_release
  ))
  else $error("release changed before it was taken");

  controls_known :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) !$isunknown(
      {
        mode_booker_header_valid,
        mode_booker_tail_valid,
        booker_mode_tail_ready,
        booker_launch_valid,
        launch_booker_ready,
        booker_buffer_release_valid,
        buffer_booker_release_ready,
        booker_mode_header_result_valid
      }
  ))
  else $error("booker handshake signal unknown");

  for (genvar port = 0; port < NUM_PORTS; port++) begin : g_port
    logic launch;

    // Tail request handshake
    tail_held :
    assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
        mode_booker_tail_valid[port] && !booker_mode_tail_ready[port] |=>
        mode_booker_tail_valid[port] && $stable(
        mode_booker_tail[port]
    ))
    else $error("tail request of ingress %0d changed before it was taken", port);

    tail_ready_with_valid :
    assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
        booker_mode_tail_ready[port] |-> mode_booker_tail_valid[port])
    else $error("tail ready without a request on ingress %0d", port);

    // The calendar checker follows the order and overlap of departures in unwrapped time
    assign launch = booker_launch_valid[port] && launch_booker_ready[port];

    // A best-effort departure limited by a window may launch a period late and still clear it
    best_effort_slack :
    assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
        launch && !booker_launch_departure[port].protect |-> !book_before(
        BOOK_W,
        booker_launch_departure[port].guard_limit,
        booker_launch_departure[port].start + time_booker_period
    ))
    else
      $error(
          "port %0d: best-effort departure at %h has guard limit %h",
          port,
          $sampled(
              booker_launch_departure[port].start
          ),
          $sampled(
              booker_launch_departure[port].guard_limit
          )
      );

    // An aged departure waits with its start following LT, always already passed
    departure_held :
    assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
        booker_launch_valid[port] && !launch_booker_ready[port] |=>
        booker_launch_valid[port] && (held_fields(
        booker_launch_departure[port]
    ) == $past(
        held_fields(booker_launch_departure[port])
    )) && ($stable(
        booker_launch_departure[port].start
    ) || book_before(
        BOOK_W, booker_launch_departure[port].start, time_booker_now
    )))
    else $error("port %0d: departure changed before it was taken", port);
  end

endmodule

bind hfg_booker hfg_booker_checker #(
    .BOOK_NS_W(BOOK_NS_W)
) booker_checker (
    .clk                            (clk),
    .rst_n                          (rst_n),
    .mode_booker_header_valid       (mode_booker_header_valid),
    .mode_booker_header             (mode_booker_header),
    .booker_mode_header_result_valid(booker_mode_header_result_valid),
    .booker_mode_header_result      (booker_mode_header_result),
    .mode_booker_tail_valid         (mode_booker_tail_valid),
    .mode_booker_tail               (mode_booker_tail),
    .booker_mode_tail_ready         (booker_mode_tail_ready),
    .time_booker_now                (time_booker_now),
    .time_booker_setup              (time_booker_setup),
    .time_booker_period             (time_booker_period),
    .time_booker_byte_time          (time_booker_byte_time),
    .regs_booker_config             (regs_booker_config),
    .booker_launch_valid            (booker_launch_valid),
    .booker_launch_departure        (booker_launch_departure),
    .launch_booker_ready            (launch_booker_ready),
    .booker_buffer_release_valid    (booker_buffer_release_valid),
    .booker_buffer_release          (booker_buffer_release),
    .buffer_booker_release_ready    (buffer_booker_release_ready),
    .regs_booker_window_write       (regs_booker_window_write),
    .regs_booker_window_write_data  (regs_booker_window_write_data),
    .regs_booker_window_commit      (regs_booker_window_commit),
    .regs_booker_window_commit_data (regs_booker_window_commit_data),
    .horizon_q                      (horizon_q)
);
