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

  // Byte time and overhead that a booking is measured with
  typedef struct packed {
    byte_time_t            length_byte_time;
    logic [OVERHEAD_W-1:0] overhead;
    byte_time_t            overhead_byte_time;
  } rate_t;

  // Settings of the cycle before
  byte_time_t [NUM_PORTS-1:0] byte_time_q;
  logic [NUM_PORTS-1:0][OVERHEAD_W-1:0] overhead_q;

  // Header requests of the last cycles, for the cut-through starts
  logic      [HEADER_STAGES-1:0]      header_valid_q;
  book_req_t [HEADER_STAGES-1:0]      header_q;
  rate_t     [HEADER_STAGES-1:0]      header_rate_q;
  rate_t                              header_rate;

  // Tail requests taken in the cycle before, with the rate of the cycle after the take
  logic      [    NUM_PORTS-1:0]      taken_q;
  book_req_t [    NUM_PORTS-1:0]      taken_request_q;
  rate_t     [         TAGS-1:0]      tail_rate_q;
  logic      [         TAGS-1:0]      tail_mixed_q;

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

  // Keep the byte times and overheads of the cycle before
  always_ff @(posedge clk) begin
    byte_time_q <= time_booker_byte_time;
    for (int unsigned port = 0; port < NUM_PORTS; port++) begin
      overhead_q[port] <= regs_booker_config.port[port].overhead;
    end
  end

  // Take the length by the byte time of the arrival cycle, the overhead as of the cycle before
  always_comb begin
    header_rate = '0;
    for (int unsigned port = 0; port < NUM_PORTS; port++) begin
      if (mode_booker_header.egress == port_t'(port)) begin
        header_rate.length_byte_time = time_booker_byte_time[port];
        header_rate.overhead = overhead_q[port];
        header_rate.overhead_byte_time = byte_time_q[port];
      end
    end
  end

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
    header_rate_q <= {header_rate_q[HEADER_STAGES-2:0], header_rate};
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

  // Give each tail request the byte time and overhead of the cycle after its take
  // Two open requests with one tag that were taken at different rates leave the tag's rate
  // unknown, so such a tag is not measured until it closes.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      taken_q <= '0;
    end else begin
      taken_q <= tail_take;
    end
  end

  always_ff @(posedge clk) begin
    taken_request_q <= mode_booker_tail;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tail_mixed_q <= '0;
    end else begin
      for (int unsigned tag = 0; tag < TAGS; tag++) begin
        if (tail_open_q[tag] == '0) begin
          tail_mixed_q[tag] <= 1'b0;
        end
      end
      for (int unsigned port = 0; port < NUM_PORTS; port++) begin
        if (taken_q[port]) begin
          automatic tag_t tag = tag_of(taken_request_q[port].ingress, taken_request_q[port].seq);
          automatic port_t egress = taken_request_q[port].egress;
          automatic rate_t rate = '{
              length_byte_time: time_booker_byte_time[egress],
              overhead: regs_booker_config.port[egress].overhead,
              overhead_byte_time: time_booker_byte_time[egress]
          };
          tail_rate_q[tag] <= rate;
          if (tail_clash_q[tag] && tail_rate_q[tag] != rate) begin
            tail_mixed_q[tag] <= 1'b1;
          end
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
    rate_t                  rate;
    logic                   rate_known;
    logic       [END_W-1:0] frame_time;
    logic       [END_W-1:0] span;
    logic                   header_found;
    bt_t                    header_earliest;
    rate_t                  header_found_rate;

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

    // Measure the frame at the rate its request was taken with
    assign rate = book_tail ? tail_rate_q[tail_book_tag[port]] : header_found_rate;
    assign rate_known = book_tail ? !tail_mixed_q[tail_book_tag[port]] : header_found;
    assign frame_time = END_W'(END_W'(departure.length) * END_W'(rate.length_byte_time) +
                               END_W'(rate.overhead) * END_W'(rate.overhead_byte_time));

    // Measure the booking from its start, over the booking width only
    assign span = (finish - (END_W'(departure.start) << RESIDUE_W)) &
        ({END_W{1'b1}} >> (BT_W - BOOK_W));

    // Find the header request of a cut-through booking
    always_comb begin
      header_found = 1'b0;
      header_earliest = '0;
      header_found_rate = '0;
      for (int unsigned stage = 0; stage < HEADER_STAGES; stage++) begin
        if (header_valid_q[stage] && header_q[stage].ingress == departure.ingress &&
            header_q[stage].seq == departure.seq && header_q[stage].egress == port_t'(port)) begin
          header_found = 1'b1;
          header_earliest = header_q[stage].earliest;
          header_found_rate = header_rate_q[stage];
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
        push && rate_known |-> span >= frame_time &&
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
