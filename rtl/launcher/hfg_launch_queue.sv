// Launcher departure queue
module hfg_launch_queue
  import hfg_pkg::*;
  import hfg_launch_pkg::*;
#(
    parameter int unsigned BOOK_NS_W = BT_NS_W
) (
    input  logic                        clk,
    input  logic                        rst_n,
    // departures from the calendar
    input  logic                        booker_queue_valid,
    input  departure_t                  booker_queue_departure,
    output logic                        queue_booker_ready,
    input  latency_t    [NUM_PORTS-1:0] regs_queue_ingress_latency,
    input  latency_t                    regs_queue_egress_latency,
    input  bt_t                         time_queue_bt_next,
    // slot taken in this cycle
    output logic                        queue_port_intake,
    output slot_index_t                 queue_port_intake_index,
    // frame under launch
    output logic                        queue_port_head_valid,
    output slot_index_t                 queue_port_head_index,
    output slot_t                       queue_port_head,
    output logic                        queue_port_head_attached,
    input  logic                        port_queue_retire,
    // next-cycle head when the head stays and when it retires
    output bt_t                         queue_port_stay_start,
    output bt_t                         queue_port_stay_guard,
    output bt_t                         queue_port_move_start,
    output bt_t                         queue_port_move_guard,
    output logic                        queue_port_move_start_late,
    output logic                        queue_port_move_guard_late,
    // stored frame reads
    output logic                        launch_buffer_read_valid,
    output read_req_t                   launch_buffer_read,
    input  logic                        buffer_launch_read_ready,
    // tap attach
    input  logic                        port_queue_attach_enable,
    output logic                        queue_port_attach,
    output slot_index_t                 queue_port_attach_index,
    output port_t                       queue_port_attach_ingress,
    output seq_t                        queue_port_attach_seq
);

  localparam int unsigned PORT_CODES = 1 << PORT_W;
  localparam int unsigned BOOK_W = BOOK_NS_W + BT_FRAC_W;

  slot_t        [QUEUE_DEPTH-1:0] slot_q;
  slot_t                          head_slot_q;
  slot_t                          head_next;
  logic                           head_load;
  stamp_t                         egress_term;
  stamp_t                         ingress_term;
  stamp_t                         sfd_term;
  stamp_t                         offset_sum;
  stamp_t                         offset_carry;
  logic         [QUEUE_DEPTH-1:0] read_done_q;
  logic         [QUEUE_DEPTH-1:0] attach_done_q;
  slot_index_t                    head_q;
  slot_index_t                    tail_q;
  queue_count_t                   count_q;
  logic                           intake;
  slot_t                          intake_slot;
  slot_index_t                    after_head;
  logic                           read_found;
  slot_index_t                    read_index;
  logic                           read_take;
  logic                           attach_found;
  slot_index_t                    attach_index;
  logic                           attach_bypass;
  slot_index_t                    age_index;
  latency_t     [ PORT_CODES-1:0] ingress_latency;
  slot_index_t                    scan_q;
  logic         [QUEUE_DEPTH-1:0] start_late_q;
  logic         [QUEUE_DEPTH-1:0] guard_late_q;
  logic                           scan_start_late;
  logic                           scan_guard_late;

  // Strictly past over the booking width in use, as bt_past is over the whole booking time
  function automatic logic book_past(bt_t target, bt_t now);
    // Subtract by the prefix adder, because the departure reaches this compare late in the cycle
    /* verilator lint_off UNUSEDSIGNAL */
    word_t difference;
    /* verilator lint_on UNUSEDSIGNAL */
    difference = prefix_sum(word_t'(target), ~word_t'(now), 1'b1);
    return difference[BOOK_W-1:BOOK_W-2] != '0;
  endfunction

  // Accept while a slot is free
  assign queue_booker_ready = count_q != queue_count_t'(QUEUE_DEPTH);
  assign intake = booker_queue_valid && queue_booker_ready;
  assign queue_port_intake = intake;
  assign queue_port_intake_index = tail_q;

  // Pad the latency table to every port code, so no read passes its end
  always_comb begin
    ingress_latency = '0;
    for (int unsigned port = 0; port < NUM_PORTS; port++) begin
      ingress_latency[port] = regs_queue_ingress_latency[port];
    end
  end

  // Build the slot, with the correction offset (latencies less SFD, modulo 2^32 ns)
  always_comb begin
    intake_slot.cut_through = booker_queue_departure.cut_through;
    intake_slot.protect = booker_queue_departure.protect;
    intake_slot.ingress = booker_queue_departure.ingress;
    intake_slot.seq = booker_queue_departure.seq;
    intake_slot.ptp_event = booker_queue_departure.status.ptp_event;
    intake_slot.corr_beat = booker_queue_departure.status.corr_beat;
    intake_slot.corr_lane = booker_queue_departure.status.corr_lane;
    intake_slot.head_cell = booker_queue_departure.head_cell;
    intake_slot.start_bank = booker_queue_departure.start_bank;
    intake_slot.length = booker_queue_departure.length;
    intake_slot.last_beat = beat_index_t'((booker_queue_departure.length - 1'b1) >> LANE_W);
    intake_slot.tail_bytes = byte_count_t'(lane_t'(booker_queue_departure.length - 1'b1)) + 1'b1;
    intake_slot.start = booker_queue_departure.start;
    intake_slot.guard_limit = booker_queue_departure.guard_limit;
    intake_slot.guard_open =
        book_past(booker_queue_departure.guard_limit, booker_queue_departure.start);
    intake_slot.offset = stamp_t'(prefix_sum(word_t'(offset_sum), word_t'(offset_carry), 1'b1));
    intake_slot.correction = booker_queue_departure.correction;
  end

  // Reduce the three offset terms to two, so one prefix add finishes them
  assign egress_term = stamp_t'(regs_queue_egress_latency);
  assign ingress_term = stamp_t'(ingress_latency[booker_queue_departure.ingress]);
  assign sfd_term = ~stamp_t'(booker_queue_departure.sfd);
  assign offset_sum = egress_term ^ ingress_term ^ sfd_term;
  assign offset_carry = ((egress_term & ingress_term) | (egress_term & sfd_term) |
      (ingress_term & sfd_term)) << 1;

  // Store slots
  always_ff @(posedge clk) begin
    if (intake) slot_q[tail_q] <= intake_slot;
  end

  // Move pointers and fill level
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      head_q  <= '0;
      tail_q  <= '0;
      count_q <= '0;
    end else begin
      if (intake) tail_q <= tail_q + 1'b1;
      if (port_queue_retire) head_q <= head_q + 1'b1;
      if (intake != port_queue_retire) begin
        count_q <= intake ? count_q + 1'b1 : count_q - 1'b1;
      end
    end
  end

  // Copy the head slot into a register whenever the head moves or an empty queue fills
  // The launch decision and the correction then start from flops and not from the slot
  // multiplexer behind the head pointer. The copy always equals slot_q[head_q].
  assign after_head = head_q + 1'b1;
  assign head_load = port_queue_retire || (intake && count_q == '0);
  assign head_next = (count_q == '0 || (count_q == queue_count_t'(1) && intake)) ? intake_slot :
      slot_q[after_head];

  // The copy is reset only so that synthesis may duplicate its widely read bits.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) head_slot_q <= '0;
    else if (head_load) head_slot_q <= head_next;
  end

  // Show the head
  assign queue_port_head_valid = count_q != '0;
  assign queue_port_head_index = head_q;
  assign queue_port_head = head_slot_q;
  assign queue_port_head_attached = attach_done_q[head_q];

  // Offer the next cycle's head, which is the arriving departure when the queue is empty
  assign queue_port_stay_start = (count_q != '0) ? head_slot_q.start : intake_slot.start;
  assign queue_port_stay_guard = (count_q != '0) ? head_slot_q.guard_limit :
      intake_slot.guard_limit;
  assign queue_port_move_start = (count_q > queue_count_t'(1)) ? slot_q[after_head].start :
      intake_slot.start;
  assign queue_port_move_guard = (count_q > queue_count_t'(1)) ?
      slot_q[after_head].guard_limit : intake_slot.guard_limit;

  // Mark slots whose start or guard limit has passed, one slot per cycle
  // A slot behind the head is not compared every cycle, and after a long MAC stall its
  // wrapped compare would turn back to ahead, so each slot keeps a sticky flag from the scan.
  assign scan_start_late = book_past(slot_q[scan_q].start, time_queue_bt_next);
  assign scan_guard_late = book_past(slot_q[scan_q].guard_limit, time_queue_bt_next);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      scan_q       <= '0;
      start_late_q <= '0;
      guard_late_q <= '0;
    end else begin
      scan_q <= scan_q + 1'b1;
      if (scan_start_late) start_late_q[scan_q] <= 1'b1;
      if (scan_guard_late) guard_late_q[scan_q] <= 1'b1;
      if (intake) begin
        start_late_q[tail_q] <= 1'b0;
        guard_late_q[tail_q] <= 1'b0;
      end
    end
  end

  // Hand the flags of the next head to the compares
  assign queue_port_move_start_late = (count_q > queue_count_t'(1)) && start_late_q[after_head];
  assign queue_port_move_guard_late = (count_q > queue_count_t'(1)) && guard_late_q[after_head];

  // Find the oldest slot still to be read and the oldest still to be attached
  always_comb begin
    read_found   = 1'b0;
    read_index   = head_q;
    attach_found = 1'b0;
    attach_index = head_q;
    for (int unsigned age = 0; age < QUEUE_DEPTH; age++) begin
      age_index = head_q + slot_index_t'(age);
      if (queue_count_t'(age) < count_q) begin
        if (!read_found && !read_done_q[age_index]) begin
          read_found = 1'b1;
          read_index = age_index;
        end
        if (!attach_found && !attach_done_q[age_index]) begin
          attach_found = 1'b1;
          attach_index = age_index;
        end
      end
    end
  end

  // Request reads in queue order
  assign launch_buffer_read_valid = read_found;
  assign launch_buffer_read = '{
          head_cell: slot_q[read_index].head_cell,
          start_bank: slot_q[read_index].start_bank,
          length: slot_q[read_index].length
      };
  assign read_take = read_found && buffer_launch_read_ready;

  // Attach in queue order, and attach a departure at once when nothing older waits
  assign attach_bypass = !attach_found && intake && booker_queue_departure.cut_through;
  assign queue_port_attach = port_queue_attach_enable && (attach_found || attach_bypass);
  assign queue_port_attach_index = attach_found ? attach_index : tail_q;
  assign queue_port_attach_ingress = attach_found ? slot_q[attach_index].ingress :
      booker_queue_departure.ingress;
  assign queue_port_attach_seq = attach_found ? slot_q[attach_index].seq :
      booker_queue_departure.seq;

  // Record read and attach progress
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_done_q   <= '0;
      attach_done_q <= '0;
    end else begin
      if (intake) begin
        read_done_q[tail_q] <= booker_queue_departure.cut_through;
        attach_done_q[tail_q] <= !booker_queue_departure.cut_through ||
            (attach_bypass && port_queue_attach_enable);
      end
      if (read_take) read_done_q[read_index] <= 1'b1;
      if (queue_port_attach && attach_found) attach_done_q[attach_index] <= 1'b1;
    end
  end

endmodule
