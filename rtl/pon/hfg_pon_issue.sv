// PON grant request issue
module hfg_pon_issue
  import hfg_build_pkg::*;
  import hfg_pkg::*;
  import hfg_pon_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // LT nanoseconds of the next cycle, and LT of this cycle plus lead
    input lt_ns_t sched_issue_ns_next,
    input lt_ns_t sched_issue_late_limit,

    // Selected bursts
    input  logic   table_issue_valid,
    input  burst_t table_issue_burst,
    output logic   issue_table_ready,

    // Grant requests
    output logic       pon_req_valid,
    input  logic       pon_req_ready,
    output grant_req_t pon_req,

    // Statistics
    output logic pon_stats_late,
    output logic pon_stats_skip
);

  // Two-entry wait queue, head first
  logic   head_valid_q;
  burst_t head_q;
  logic   tail_valid_q;
  burst_t tail_q;

  // Request on the interface
  logic   request_valid_q;
  burst_t request_q;

  logic   handshake;
  logic   request_expire;
  logic   request_open;
  logic   head_expire;
  logic   head_skip;
  logic   head_move;
  logic   head_leave;
  logic   head_free;
  logic   late_q;
  logic   skip_q;
  logic   unused_index;

  // Withdraw a stalled request once LT of the next cycle reaches its start
  assign handshake = request_valid_q && pon_req_ready;
  assign request_expire = request_valid_q && !pon_req_ready && !ns_before(
      sched_issue_ns_next, request_q.start.ns
  );
  assign request_open = !request_valid_q || handshake;

  // Drop an expired head as a skip, but never in the cycle of a withdrawal
  assign head_expire = head_valid_q && !ns_before(sched_issue_ns_next, head_q.start.ns);
  assign head_skip = head_expire && !request_expire;
  assign head_move = head_valid_q && !head_expire && request_open;
  assign head_leave = head_skip || head_move;

  // The table sees a registered ready, so one more burst can always be taken
  assign issue_table_ready = !tail_valid_q;

  // Shift the wait queue
  assign head_free = !head_valid_q || head_leave;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      head_valid_q <= 1'b0;
      head_q       <= '0;
      tail_valid_q <= 1'b0;
      tail_q       <= '0;
    end else begin
      if (head_free) begin
        head_valid_q <= tail_valid_q || table_issue_valid;
      end
      if (head_free && (tail_valid_q || table_issue_valid)) begin
        head_q <= tail_valid_q ? tail_q : table_issue_burst;
      end
      tail_valid_q <= !head_free && (tail_valid_q || table_issue_valid);
      if (!head_free && !tail_valid_q && table_issue_valid) begin
        tail_q <= table_issue_burst;
      end
    end
  end

  // Load the request register
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      request_valid_q <= 1'b0;
      request_q       <= '0;
    end else begin
      if (head_move) begin
        request_valid_q <= 1'b1;
        request_q       <= head_q;
      end else if (handshake || request_expire) begin
        request_valid_q <= 1'b0;
      end
    end
  end

  assign pon_req_valid = request_valid_q;
  assign unused_index = ^request_q.index;
  assign pon_req = '{
          alloc_id: request_q.alloc_id,
          start: lt_to_ts(request_q.start),
          bytes: request_q.bytes
      };

  // Count a handshake after start minus lead as late
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      late_q <= 1'b0;
      skip_q <= 1'b0;
    end else begin
      late_q <= handshake && ns_before(request_q.start.ns, sched_issue_late_limit);
      skip_q <= request_expire || head_skip;
    end
  end

  assign pon_stats_late = late_q;
  assign pon_stats_skip = skip_q;

endmodule
