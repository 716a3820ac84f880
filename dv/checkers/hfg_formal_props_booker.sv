// Booking properties of the formal proofs
module hfg_formal_props_booker
  import hfg_pkg::*;
  import hfg_booker_pkg::*;
#(
    parameter int unsigned BOOK_NS_W = BT_NS_W
) (
    input logic                       clk,
    input logic                       rst_n,
    input logic                       mode_booker_header_valid,
    input book_req_t                  mode_booker_header,
    input logic       [NUM_PORTS-1:0] mode_booker_tail_valid,
    input book_req_t  [NUM_PORTS-1:0] mode_booker_tail,
    input logic       [NUM_PORTS-1:0] booker_mode_tail_ready,
    input bt_t                        time_booker_now,
    input bt_t                        time_booker_setup,
    input byte_time_t [NUM_PORTS-1:0] time_booker_byte_time,
    input config_t                    regs_booker_config
);

  localparam int unsigned TAGS = 1 << (PORT_W + SEQ_W);
  localparam int unsigned HEADER_STAGES = 4;
  localparam int unsigned END_W = BT_W + RESIDUE_W;
  localparam int unsigned BOOK_W = BOOK_NS_W + BT_FRAC_W;

  typedef logic [PORT_W+SEQ_W-1:0] tag_t;

  // Header requests of the last cycles, for the cut-through starts
  logic      [HEADER_STAGES-1:0]      header_valid_q;
  book_req_t [HEADER_STAGES-1:0]      header_q;

  // Tail requests taken and not yet booked or dropped, counted by tag because a unit testbench
  // may reuse a sequence number while an earlier request with it is still open
  logic      [         TAGS-1:0][2:0] tail_open_q;
  logic      [         TAGS-1:0]      tail_clash_q;
  bt_t       [         TAGS-1:0]      tail_earliest_q;
  logic      [         TAGS-1:0][2:0] tail_open_next;
  logic      [         TAGS-1:0]      tail_clash_next;
  logic      [    NUM_PORTS-1:0]      tail_take;
  logic      [    NUM_PORTS-1:0]      tail_book_close;
  tag_t      [    NUM_PORTS-1:0]      tail_book_tag;
  logic      [    NUM_PORTS-1:0]      tail_drop_close;
  tag_t      [    NUM_PORTS-1:0]      tail_drop_tag;

  function automatic tag_t tag_of(port_t ingress, seq_t seq);
    return {ingress, seq};
  endfunction

  // Shift the header requests along
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      header_valid_q <= '0;
    end else begin
      header_valid_q <= {header_valid_q[HEADER_STAGES-2:0], mode_booker_header_valid};
    end
  end

  always_ff @(posedge clk) begin
    header_q <= {header_q[HEADER_STAGES-2:0], mode_booker_header};
  end

  // Open and close tail requests by ingress port and sequence number
  assign tail_take = mode_booker_tail_valid & booker_mode_tail_ready;

  always_comb begin
    tail_open_next  = tail_open_q;
    tail_clash_next = tail_clash_q;
    for (int unsigned port = 0; port < NUM_PORTS; port++) begin
      if (tail_take[port]) begin
        if (tail_open_next[tag_of(
                mode_booker_tail[port].ingress, mode_booker_tail[port].seq
            )] != '0) begin
          tail_clash_next[tag_of(mode_booker_tail[port].ingress, mode_booker_tail[port].seq)] =
              1'b1;
        end
        tail_open_next[tag_of(mode_booker_tail[port].ingress, mode_booker_tail[port].seq)] =
            tail_open_next[tag_of(mode_booker_tail[port].ingress, mode_booker_tail[port].seq)] +
            1'b1;
      end
    end
    for (int unsigned port = 0; port < NUM_PORTS; port++) begin
      if (tail_book_close[port] && tail_open_next[tail_book_tag[port]] != '0) begin
        tail_open_next[tail_book_tag[port]] = tail_open_next[tail_book_tag[port]] - 1'b1;
      end
      if (tail_drop_close[port] && tail_open_next[tail_drop_tag[port]] != '0) begin
        tail_open_next[tail_drop_tag[port]] = tail_open_next[tail_drop_tag[port]] - 1'b1;
      end
    end
    for (int unsigned tag = 0; tag < TAGS; tag++) begin
      if (tail_open_next[tag] == '0) begin
        tail_clash_next[tag] = 1'b0;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tail_open_q  <= '0;
      tail_clash_q <= '0;
    end else begin
      tail_open_q  <= tail_open_next;
      tail_clash_q <= tail_clash_next;
      for (int unsigned port = 0; port < NUM_PORTS; port++) begin
        if (tail_take[port]) begin
          tail_earliest_q[tag_of(mode_booker_tail[port].ingress, mode_booker_tail[port].seq)] <=
              mode_booker_tail[port].earliest;
        end
      end
    end
  end

  // Bookings of each egress port, taken where the calendar writes its departure queue
  for (genvar port = 0; port < NUM_PORTS; port++) begin : g_port
    logic                   push;
    logic                   book_tail;
    logic                   drop;
    logic                   gap_drop;
    departure_t             departure;
    fine_t                  finish;
    book_req_t              dropped;
    logic                   booked_q;
    bt_t                    end_q;
    logic                   byte_time_moved_q;
    logic       [END_W-1:0] frame_time;
    logic       [END_W-1:0] span;
    logic                   header_found;
    bt_t                    header_earliest;

    assign push = g_calendar[port].calendar.push;
    assign book_tail = g_calendar[port].calendar.book_tail;
    assign drop = g_calendar[port].calendar.drop;
    assign gap_drop = g_calendar[port].calendar.gap_drop;
    assign departure = g_calendar[port].calendar.departure;
    assign dropped = g_calendar[port].calendar.picked_request;
    assign finish = book_tail ? g_calendar[port].calendar.tail_finish :
        g_calendar[port].calendar.header_finish;

    // Close the tail requests of frames booked, dropped at a window or dropped on intake
    // A queue-full drop comes with the take of its own request and can fall in the cycle of a
    // booking, so the two are closed by their own tags.
    assign tail_book_close[port] = (push && book_tail) || gap_drop;
    assign tail_book_tag[port] = tag_of(departure.ingress, departure.seq);
    assign tail_drop_close[port] = drop;
    assign tail_drop_tag[port] = tag_of(dropped.ingress, dropped.seq);

    // Remember where the last booking ends, and let it go once it lies in the past
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        booked_q <= 1'b0;
        end_q <= '0;
      end else if (push) begin
        booked_q <= 1'b1;
        end_q <= finish[FINE_W-1-:BT_W];
      end else if (book_before(BOOK_W, end_q, time_booker_now)) begin
        end_q <= time_booker_now;
      end
    end

    // Note a byte time change, after which the duration of a queued request is not known here
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        byte_time_moved_q <= 1'b0;
      end else if (time_booker_byte_time[port] != $past(time_booker_byte_time[port])) begin
        byte_time_moved_q <= 1'b1;
      end
    end

    assign frame_time = END_W'((END_W'(departure.length) + END_W'(
        regs_booker_config.port[port].overhead)) * END_W'(time_booker_byte_time[port]));

    // Measure the booking from its start, over the booking width only
    assign span = (finish - (END_W'(departure.start) << RESIDUE_W)) &
        ({END_W{1'b1}} >> (BT_W - BOOK_W));

    // Find the header request of a cut-through booking
    always_comb begin
      header_found = 1'b0;
      header_earliest = '0;
      for (int unsigned stage = 0; stage < HEADER_STAGES; stage++) begin
        if (header_valid_q[stage] && header_q[stage].ingress == departure.ingress &&
            header_q[stage].seq == departure.seq && header_q[stage].egress == port_t'(port)) begin
          header_found = 1'b1;
          header_earliest = header_q[stage].earliest;
        end
      end
    end

    // No two bookings on a port overlap
    booking_after_last :
    assert property (@(posedge clk) disable iff (!rst_n) push && booked_q |-> !book_before(
        BOOK_W, departure.start, end_q
    ))
    else
      $error(
          "port %0d: booking at %h overlaps the one ending at %h",
          port,
          $sampled(
              departure.start
          ),
          $sampled(
              end_q
          )
      );

    booking_covers_frame :
    assert property (@(posedge clk) disable iff (!rst_n)
        push && !byte_time_moved_q |-> span >= frame_time &&
        span < frame_time + (END_W'(1) << RESIDUE_W))
    else $error("port %0d: booking end %h does not cover its frame", port, $sampled(finish));

    // Nothing departs before its arrival time plus the minimum latency
    store_forward_not_early :
    assert property (@(posedge clk) disable iff (!rst_n) push && book_tail |-> !book_before(
        BOOK_W, departure.start, time_booker_now + latency_to_bt(regs_booker_config.min_latency)
    ) && (tail_clash_q[tail_book_tag[port]] || !book_before(
        BOOK_W, departure.start, tail_earliest_q[tail_book_tag[port]]
    )))
    else
      $error(
          "port %0d: store-and-forward booking at %h before now plus the minimum latency",
          port,
          $sampled(
              departure.start
          )
      );

    cut_through_on_arrival :
    assert property (@(posedge clk) disable iff (!rst_n)
        push && !book_tail |-> header_found && departure.start == header_earliest &&
        !book_before(
        BOOK_W, departure.start, time_booker_setup
    ))
    else
      $error(
          "port %0d: cut-through booking at %h is not its arrival plus the cut-through latency",
          port,
          $sampled(
              departure.start
          )
      );

    // Every frame taken leaves as one booking or one drop
    booked_once :
    assert property (@(posedge clk) disable iff (!rst_n)
        (!tail_book_close[port] || tail_open_q[tail_book_tag[port]] != '0) && (!drop ||
        tail_open_q[tail_drop_tag[port]] != '0 || (tail_take[dropped.ingress] &&
        mode_booker_tail[dropped.ingress].seq == dropped.seq)))
    else $error("port %0d: frame booked or dropped without an open request", port);
  end

endmodule
