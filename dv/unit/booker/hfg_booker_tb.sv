// Booker unit testbench
module hfg_booker_tb;

  import hfg_build_pkg::*;
  import hfg_pkg::*;

  // Sizes the specification gives for every calendar
  localparam int unsigned BEST_EFFORT_QUEUE = 8;
  localparam int unsigned PROTECTED_QUEUE = 8;
  localparam int unsigned DEPARTURE_QUEUE = 8;
  localparam int RESULT_LATENCY = 4;

  // Time base: nominal period 2.353 ns at 2^-32 ns
  localparam longint unsigned INCREMENT_FRAC32 = 64'd10106058047;
  localparam int unsigned MIN_LATENCY_NS = 96;
  localparam int unsigned PTP_MARGIN_NS = 2;
  localparam int unsigned RANDOM_CYCLES = 30000;
  localparam int CYCLE_LIMIT = 400000;

  // Unwrapped time at 2^-40 ns
  typedef logic [95:0] fine_t;

  // One request as the testbench sees it
  typedef struct {
    int unsigned id;
    bit          header;
    bit          protect;
    bit          ptp;
    int unsigned ingress;
    int unsigned egress;
    int unsigned seq;
    int unsigned length;
    int unsigned head_cell;
    fine_t       earliest;
    longint      accepted;
    int unsigned best_effort_ahead;
    int          outcome;
    bit          resolved;
    bit          granted;
    bit          departed;
  } request_t;

  logic                           clk;
  logic                           rst_n;
  logic                           mode_booker_header_valid;
  book_req_t                      mode_booker_header;
  logic                           booker_mode_header_result_valid;
  header_result_t                 booker_mode_header_result;
  logic           [NUM_PORTS-1:0] mode_booker_tail_valid;
  book_req_t      [NUM_PORTS-1:0] mode_booker_tail;
  logic           [NUM_PORTS-1:0] booker_mode_tail_ready;
  bt_t                            time_booker_now;
  bt_t                            time_booker_setup;
  bt_t                            time_booker_period;
  byte_time_t     [NUM_PORTS-1:0] time_booker_byte_time;
  config_t                        regs_booker_config;
  logic           [NUM_PORTS-1:0] booker_launch_valid;
  departure_t     [NUM_PORTS-1:0] booker_launch_departure;
  logic           [NUM_PORTS-1:0] launch_booker_ready;
  logic                           booker_buffer_release_valid;
  release_req_t                   booker_buffer_release;
  logic                           buffer_booker_release_ready;
  booker_event_t  [NUM_PORTS-1:0] booker_stats_event;

  hfg_booker dut (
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
      .booker_stats_event             (booker_stats_event)
  );

  initial begin
    clk = 1'b0;
    forever #1ns clk = ~clk;
  end

  // Testbench state
  longint      cycle;
  int unsigned errors;
  fine_t       lt;
  fine_t       increment;
  fine_t       history               [        $];
  fine_t       byte_time             [NUM_PORTS];
  int unsigned overhead              [NUM_PORTS];
  fine_t       min_latency;
  fine_t       gap;
  int unsigned next_id;
  int unsigned next_seq              [NUM_PORTS];
  int unsigned next_cell;

  // Stimulus queues
  request_t    header_queue          [        $];
  longint      header_not_before     [        $];
  request_t    tail_queue            [NUM_PORTS]    [$];
  bit          launch_stall          [NUM_PORTS];
  int unsigned launch_ready_percent;
  int unsigned release_ready_percent;
  fine_t       jump;
  int unsigned jump_cycles;

  // Reference model
  fine_t       next_free             [NUM_PORTS];
  request_t    pending               [NUM_PORTS]    [$];
  request_t    headers               [        $];
  longint      header_entry          [        $];
  longint      departure_cycle       [int unsigned];
  longint      accept_cycle          [int unsigned];
  int unsigned drops;
  int unsigned bookings;
  int unsigned chained;
  int unsigned grants;
  int unsigned refusals;
  int unsigned accepted_count        [NUM_PORTS];
  int unsigned accepted_protected    [NUM_PORTS];

  // Booking time of an unwrapped time
  function automatic bt_t to_bt(fine_t value);
    return value[RESIDUE_W+:BT_W];
  endfunction

  // Unwrapped time on the booking grid
  function automatic fine_t grid(fine_t value);
    return {value[95:RESIDUE_W], RESIDUE_W'(0)};
  endfunction

  function automatic fine_t max_fine(fine_t a, fine_t b);
    return (a > b) ? a : b;
  endfunction

  function automatic fine_t ns(longint unsigned value);
    return fine_t'(value) << 40;
  endfunction

  function automatic fine_t duration(int unsigned port, int unsigned length);
    return fine_t'(length + overhead[port]) * byte_time[port];
  endfunction

  function automatic fine_t latency_fine(latency_t value);
    return fine_t'(value) << (40 - LATENCY_FRAC_W);
  endfunction

  task automatic fail(input string message);
    errors++;
    $display("ERROR cycle %0d: %s", cycle, message);
  endtask

  // Requests
  function automatic request_t make_request(bit header, bit protect, bit ptp, int unsigned ingress,
                                            int unsigned egress, int unsigned length,
                                            fine_t earliest);
    request_t request;
    request.id = next_id;
    next_id++;
    request.header = header;
    request.protect = protect;
    request.ptp = ptp;
    request.ingress = ingress % NUM_PORTS;
    request.egress = egress % NUM_PORTS;
    request.seq = next_seq[request.ingress];
    next_seq[request.ingress] = (next_seq[request.ingress] + 1) % (1 << SEQ_W);
    request.length = length;
    request.head_cell = next_cell;
    next_cell = (next_cell + 1) % NUM_CELLS;
    request.earliest = grid(earliest);
    request.accepted = -1;
    request.best_effort_ahead = 0;
    request.outcome = -1;
    request.resolved = 1'b0;
    request.granted = 1'b0;
    request.departed = 1'b0;
    return request;
  endfunction

  function automatic book_req_t to_book(request_t request);
    book_req_t book;
    book = '0;
    book.header = request.header;
    book.protect = request.protect;
    book.ingress = port_t'(request.ingress);
    book.egress = port_t'(request.egress);
    book.seq = seq_t'(request.seq);
    book.status.protect = request.protect;
    book.status.ct_allowed = request.header;
    book.status.ptp_event = request.ptp;
    book.status.corr_beat = 3'(request.id);
    book.status.corr_lane = 3'(request.id >> 3);
    book.head_cell = request.header ? '0 : cell_t'(request.head_cell);
    book.start_bank = request.header ? '0 : bank_t'(request.id);
    book.length = frame_len_t'(request.length);
    book.earliest = to_bt(request.earliest);
    book.sfd = ts_t'(request.id * 977);
    book.correction = corr_t'(request.id * 31337);
    return book;
  endfunction

  task automatic send_tail(input request_t request);
    tail_queue[request.ingress].push_back(request);
  endtask

  task automatic send_header(input request_t request, input longint not_before);
    header_queue.push_back(request);
    header_not_before.push_back(not_before);
  endtask

  // Drive time, requests and ready signals for the next cycle
  task automatic drive();
    book_req_t book;
    bit        sent;
    if (jump_cycles > 0) begin
      lt = lt + jump;
      jump_cycles--;
    end else begin
      lt = lt + increment;
    end
    history.push_back(lt);
    time_booker_now   <= to_bt(lt);
    time_booker_setup <= to_bt(lt + 3 * increment);

    // Header requests, one per cycle at most
    sent = 1'b0;
    if (header_queue.size() > 0 && header_not_before[0] <= cycle + 1) begin
      request_t request;
      request = header_queue.pop_front();
      void'(header_not_before.pop_front());
      request.accepted = cycle + 1;
      headers.push_back(request);
      header_entry.push_back(cycle + 1);
      mode_booker_header <= to_book(request);
      sent = 1'b1;
    end
    mode_booker_header_valid <= sent;

    // Tail requests hold valid until taken
    for (int unsigned ingress = 0; ingress < NUM_PORTS; ingress++) begin
      if (tail_queue[ingress].size() > 0) begin
        mode_booker_tail_valid[ingress] <= 1'b1;
        mode_booker_tail[ingress] <= to_book(tail_queue[ingress][0]);
      end else begin
        mode_booker_tail_valid[ingress] <= 1'b0;
        mode_booker_tail[ingress] <= '0;
      end
    end

    for (int unsigned port = 0; port < NUM_PORTS; port++) begin
      launch_booker_ready[port] <= !launch_stall[port] &&
          ($urandom_range(99) < launch_ready_percent);
    end
    buffer_booker_release_ready <= $urandom_range(99) < release_ready_percent;
  endtask

  // Take a tail request into the model
  task automatic accept_tail(input int unsigned ingress);
    request_t request;
    int unsigned ahead;
    request = tail_queue[ingress].pop_front();
    request.accepted = cycle;
    ahead = 0;
    for (int index = 0; index < pending[request.egress].size(); index++) begin
      if (!pending[request.egress][index].protect) begin
        ahead++;
      end
    end
    request.best_effort_ahead = ahead;
    pending[request.egress].push_back(request);
    accept_cycle[request.id] = cycle;
    accepted_count[request.egress]++;
    if (request.protect) begin
      accepted_protected[request.egress]++;
    end
  endtask

  // Check a store-and-forward departure against the model
  task automatic check_tail_departure(input int unsigned port, input departure_t departure);
    int found;
    request_t request;
    fine_t base;
    fine_t start;
    fine_t length_time;
    bit matched;
    found = -1;
    for (int index = 0; index < pending[port].size(); index++) begin
      if (found < 0 && pending[port][index].ingress == departure.ingress &&
          pending[port][index].seq == departure.seq) begin
        found = index;
      end
    end
    if (found < 0) begin
      fail($sformatf(
           "port %0d: departure of ingress %0d seq %0d without a request",
           port,
           departure.ingress,
           departure.seq
           ));
      return;
    end
    request = pending[port][found];
    pending[port].delete(found);
    if (departure.cut_through || departure.protect != request.protect ||
        departure.length != frame_len_t'(request.length) ||
        departure.head_cell != cell_t'(request.head_cell) ||
        departure.status.ptp_event != request.ptp || departure.sfd != ts_t'(request.id * 977) ||
        departure.correction != corr_t'(request.id * 31337)) begin
      fail($sformatf("port %0d: request %0d fields changed on the way", port, request.id));
    end

    // Some decision cycle between acceptance and departure must give this start
    length_time = duration(port, request.length);
    base = next_free[port] + (request.ptp ? gap : fine_t'(0));
    matched = 1'b0;
    start = '0;
    for (longint decision = request.accepted + 1; decision < cycle && !matched; decision++) begin
      fine_t candidate;
      candidate = max_fine(max_fine(request.earliest, base), grid(history[decision]) + min_latency);
      if (to_bt(candidate) == departure.start) begin
        matched = 1'b1;
        start   = candidate;
      end
    end
    if (!matched) begin
      fail($sformatf(
           "port %0d: request %0d starts at %h, model allows %h to %h (next-free %h, earliest %h)",
           port,
           request.id,
           departure.start,
           to_bt(
               max_fine(
                   max_fine(
                       request.earliest, base
                   ),
                   grid(
                       history[request.accepted+1]) + min_latency)
           ),
           to_bt(
               max_fine(max_fine(request.earliest, base), grid(history[cycle-1]) + min_latency)
           ),
           to_bt(
               next_free[port]
           ),
           to_bt(
               request.earliest
           )
           ));
      start = (fine_t'(departure.start) << RESIDUE_W) | (next_free[port] & 96'hffff);
    end
    if (start == base && next_free[port][RESIDUE_W-1:0] != '0) begin
      chained++;
    end
    if (departure.guard_limit != departure.start + bt_t'({1'b0, {(BT_W - 1) {1'b1}}})) begin
      fail($sformatf(
           "port %0d: guard limit %h for start %h", port, departure.guard_limit, departure.start));
    end
    next_free[port] = start + length_time;
    bookings++;
    departure_cycle[request.id] = cycle;
  endtask

  // Check a cut-through departure against the header it came from
  task automatic check_header_departure(input int unsigned port, input departure_t departure);
    int found;
    request_t request;
    fine_t base;
    found = -1;
    foreach (headers[index]) begin
      if (found < 0 && !headers[index].departed && headers[index].ingress == departure.ingress &&
          headers[index].seq == departure.seq && headers[index].egress == port &&
          !(headers[index].resolved && !headers[index].granted)) begin
        found = index;
      end
    end
    if (found < 0) begin
      fail($sformatf(
           "port %0d: cut-through departure of ingress %0d seq %0d without a header",
           port,
           departure.ingress,
           departure.seq
           ));
      return;
    end
    headers[found].departed = 1'b1;
    request = headers[found];
    if (departure.start != to_bt(request.earliest)) begin
      fail($sformatf(
           "port %0d: header %0d booked at %h, departure %h",
           port,
           request.id,
           departure.start,
           to_bt(
               request.earliest
           )
           ));
    end
    if (departure.length != frame_len_t'(request.length) ||
        departure.protect != request.protect || departure.status.ptp_event != request.ptp) begin
      fail($sformatf("port %0d: header %0d fields changed on the way", port, request.id));
    end

    // Grant rules
    base = next_free[port] + (request.ptp ? gap : fine_t'(0));
    if (request.earliest < base) begin
      fail($sformatf(
           "port %0d: header %0d granted at %h before next-free %h",
           port,
           request.id,
           to_bt(
               request.earliest
           ),
           to_bt(
               base
           )
           ));
    end
    if (history[request.accepted+2] + 3 * increment > request.earliest + fine_t'(16'hffff)) begin
      fail($sformatf("port %0d: header %0d granted too late for the launcher", port, request.id));
    end
    for (int index = 0; index < pending[port].size(); index++) begin
      if (pending[port][index].protect == request.protect &&
          pending[port][index].accepted < request.accepted &&
          pending[port][index].best_effort_ahead < BEST_EFFORT_QUEUE) begin
        fail($sformatf(
             "port %0d: header %0d granted while request %0d of its class waited",
             port,
             request.id,
             pending[port][index].id
             ));
      end
    end
    next_free[port] = request.earliest + duration(port, request.length);
    bookings++;
    departure_cycle[request.id] = cycle;
    if (request.resolved) begin
      headers.delete(found);
    end
  endtask

  // Header result, exactly four cycles after the request
  task automatic check_result();
    bit expected;
    expected = header_entry.size() > 0 && header_entry[0] + RESULT_LATENCY == cycle;
    if (booker_mode_header_result_valid !== expected) begin
      fail($sformatf(
           "header result valid %b, expected %b", booker_mode_header_result_valid, expected));
    end
    if (expected) begin
      int found;
      void'(header_entry.pop_front());
      found = -1;
      foreach (headers[index]) begin
        if (found < 0 && !headers[index].resolved &&
            headers[index].accepted + RESULT_LATENCY == cycle) begin
          found = index;
        end
      end
      if (found < 0) begin
        fail("header result without a header");
        return;
      end
      headers[found].resolved = 1'b1;
      headers[found].granted  = booker_mode_header_result.granted;
      if (booker_mode_header_result.ingress != port_t'(headers[found].ingress) ||
          booker_mode_header_result.seq != seq_t'(headers[found].seq)) begin
        fail($sformatf(
             "header result for ingress %0d seq %0d, expected %0d %0d",
             booker_mode_header_result.ingress,
             booker_mode_header_result.seq,
             headers[found].ingress,
             headers[found].seq
             ));
      end
      if (headers[found].outcome >= 0 &&
          booker_mode_header_result.granted != headers[found].outcome[0]) begin
        fail($sformatf(
             "header %0d %s, expected %s",
             headers[found].id,
             booker_mode_header_result.granted ? "granted" : "refused",
             headers[found].outcome != 0 ? "a grant" : "a refusal"
             ));
      end
      if (headers[found].departed && !booker_mode_header_result.granted) begin
        fail($sformatf("header %0d refused but booked", headers[found].id));
      end
      if (booker_mode_header_result.granted) begin
        grants++;
      end else begin
        refusals++;
      end
      if (headers[found].departed || !booker_mode_header_result.granted) begin
        headers.delete(found);
      end
    end
  endtask

  // Release of a dropped best-effort frame
  task automatic check_release();
    int found_port;
    int found;
    found_port = -1;
    found = -1;
    for (int unsigned port = 0; port < NUM_PORTS; port++) begin
      for (int index = 0; index < pending[port].size(); index++) begin
        if (found < 0 && cell_t'(pending[port][index].head_cell) ==
            booker_buffer_release.head_cell &&
            frame_len_t'(pending[port][index].length) == booker_buffer_release.length) begin
          found_port = port;
          found = index;
        end
      end
    end
    if (found < 0) begin
      fail($sformatf("release of cell %0d without a request", booker_buffer_release.head_cell));
      return;
    end
    if (pending[found_port][found].protect) begin
      fail($sformatf("protected request %0d dropped", pending[found_port][found].id));
    end else if (pending[found_port][found].best_effort_ahead < BEST_EFFORT_QUEUE) begin
      fail($sformatf(
           "request %0d dropped with %0d best-effort requests ahead",
           pending[found_port][found].id,
           pending[found_port][found].best_effort_ahead
           ));
    end
    pending[found_port].delete(found);
    drops++;
  endtask

  // Sample the outputs of the cycle that just ended, then drive the next one
  always @(posedge clk) begin
    if (rst_n) begin
      check_result();
      for (int unsigned port = 0; port < NUM_PORTS; port++) begin
        if (booker_launch_valid[port] && launch_booker_ready[port]) begin
          if (booker_launch_departure[port].cut_through) begin
            check_header_departure(port, booker_launch_departure[port]);
          end else begin
            check_tail_departure(port, booker_launch_departure[port]);
          end
        end
      end
      if (booker_buffer_release_valid && buffer_booker_release_ready) begin
        check_release();
      end
      for (int unsigned ingress = 0; ingress < NUM_PORTS; ingress++) begin
        if (mode_booker_tail_valid[ingress] && booker_mode_tail_ready[ingress]) begin
          accept_tail(ingress);
        end
      end
    end
    drive();
    cycle <= cycle + 1;
    if (cycle > CYCLE_LIMIT) begin
      $fatal(1, "watchdog: test did not finish in %0d cycles", CYCLE_LIMIT);
    end
  end

  // Helpers for the sequences
  // Sequences run between clock edges, so now() is LT of the cycle before a request is driven
  task automatic wait_cycles(input int unsigned count);
    repeat (count) @(negedge clk);
  endtask

  function automatic bit idle();
    bit quiet;
    quiet = header_queue.size() == 0 && header_entry.size() == 0;
    for (int unsigned port = 0; port < NUM_PORTS; port++) begin
      quiet = quiet && tail_queue[port].size() == 0 && pending[port].size() == 0 &&
          !booker_launch_valid[port];
    end
    foreach (headers[index]) begin
      quiet = quiet && !(headers[index].granted && !headers[index].departed);
    end
    return quiet && !booker_buffer_release_valid;
  endfunction

  task automatic drain(input string phase);
    int unsigned waited;
    waited = 0;
    while (!idle() && waited < 20000) begin
      @(negedge clk);
      waited++;
    end
    if (!idle()) begin
      fail($sformatf("%s: requests still outstanding after %0d cycles", phase, waited));
      for (int unsigned port = 0; port < NUM_PORTS; port++) begin
        for (int index = 0; index < pending[port].size(); index++) begin
          $display("  port %0d: request %0d from ingress %0d seq %0d taken in cycle %0d", port,
                   pending[port][index].id, pending[port][index].ingress, pending[port][index].seq,
                   pending[port][index].accepted);
        end
        if (tail_queue[port].size() > 0) begin
          $display("  ingress %0d: %0d requests not taken", port, tail_queue[port].size());
        end
      end
      foreach (headers[index]) begin
        $display("  header %0d to port %0d: resolved %b granted %b departed %b", headers[index].id,
                 headers[index].egress, headers[index].resolved, headers[index].granted,
                 headers[index].departed);
      end
    end
    $display("cycle %0d: %s done, %0d bookings, %0d grants, %0d refusals, %0d drops, %0d errors",
             cycle, phase, bookings, grants, refusals, drops, errors);
  endtask

  function automatic fine_t now();
    return lt;
  endfunction

  function automatic fine_t period();
    return increment;
  endfunction

  // Let the port's last booking end before a test that needs it free
  task automatic wait_free(input int unsigned port);
    while (next_free[port] + ns(
        20
    ) > now()) begin
      @(negedge clk);
    end
  endtask

  // Header with a fixed outcome
  task automatic expect_header(input bit protect, input int unsigned ingress,
                               input int unsigned egress, input int unsigned length,
                               input fine_t departure, input int outcome);
    request_t request;
    request = make_request(1'b1, protect, 1'b0, ingress, egress, length, departure);
    request.outcome = outcome;
    send_header(request, 0);
  endtask

  // Back-to-back chain with the residue carried
  task automatic test_chain();
    int unsigned port;
    port = 0;
    $display("cycle %0d: back-to-back chain on port %0d", cycle, port);
    for (int unsigned index = 0; index < 24; index++) begin
      send_tail(make_request(
                1'b0, index[0], 1'b0, 1 + index % 3, port, 64 + $urandom_range(1454), now() + ns(1)
                ));
    end
    drain("chain");
    if (chained == 0) begin
      fail("no back-to-back booking carried a residue");
    end
  endtask

  // PTP event frames after ordinary frames
  task automatic test_ptp();
    int unsigned port;
    port = 1 % NUM_PORTS;
    $display("cycle %0d: PTP event frames on port %0d", cycle, port);
    for (int unsigned index = 0; index < 12; index++) begin
      send_tail(make_request(
                1'b0, 1'b1, index[0], 2, port, index[0] ? 90 : 64 + index * 7, now() + ns(1)));
    end
    drain("ptp");
  endtask

  // Three protected headers in consecutive cycles: the third misses its step
  task automatic test_consecutive_headers();
    int unsigned port;
    fine_t base;
    port = 2 % NUM_PORTS;
    $display("cycle %0d: three consecutive headers to port %0d", cycle, port);
    wait_free(port);
    base = grid(now()) + 10 * period();
    for (int unsigned index = 0; index < 3; index++) begin
      expect_header(1'b1, index, port, 64, base + ns(200 * index), (index < 2) ? 1 : 0);
    end
    drain("consecutive headers");
  endtask

  // Five ports cutting through to one egress at once
  task automatic test_five_ports();
    int unsigned port;
    port = 5 % NUM_PORTS;
    $display("cycle %0d: five ports cut through to port %0d", cycle, port);
    wait_free(port);
    for (int unsigned index = 0; index < 5; index++) begin
      expect_header(1'b1, index, port, 1518, grid(now()) + (8 + index) * period(),
                    (index == 0) ? 1 : 0);
    end
    drain("five ports");
  endtask

  // Late headers are refused
  task automatic test_deadline();
    int unsigned port;
    port = 3 % NUM_PORTS;
    $display("cycle %0d: late headers to port %0d", cycle, port);
    wait_free(port);
    expect_header(1'b0, 1, port, 64, grid(now()) + 2 * period(), 0);
    wait_cycles(10);
    expect_header(1'b1, 2, port, 64, grid(now()) + 5 * period(), 0);
    wait_cycles(10);
    expect_header(1'b1, 3, port, 64, grid(now()) + 9 * period(), 1);
    drain("deadline");
  endtask

  // Six best-effort header streams must not starve a protected tail
  task automatic test_starvation();
    int unsigned port;
    fine_t base;
    fine_t spacing;
    longint accepted;
    request_t tail;
    port = 6 % NUM_PORTS;
    $display("cycle %0d: six best-effort header streams and one protected tail to port %0d", cycle,
             port);
    wait_free(port);
    base = grid(now()) + 12 * period();
    spacing = duration(port, 128) + ns(8);
    for (int unsigned index = 0; index < 60; index++) begin
      request_t request;
      request = make_request(1'b1, 1'b0, 1'b0, index % 6, port, 128,
                             base + spacing * index + index * period());
      send_header(request, 0);
    end
    wait_cycles(12);
    tail = make_request(1'b0, 1'b1, 1'b0, 7, port, 256, now());
    send_tail(tail);
    drain("starvation");
    if (!accept_cycle.exists(tail.id) || !departure_cycle.exists(tail.id)) begin
      fail("protected tail was never booked");
    end else if (departure_cycle[tail.id] - accept_cycle[tail.id] > 10) begin
      fail($sformatf(
           "protected tail waited %0d cycles behind best-effort headers",
           departure_cycle[tail.id] - accept_cycle[tail.id]
           ));
    end else begin
      $display("cycle %0d: protected tail booked %0d cycles after it was taken", cycle,
               departure_cycle[tail.id] - accept_cycle[tail.id]);
    end
  endtask

  // An idle port whose time has moved past half the booking range
  task automatic test_idle_wrap();
    int unsigned port;
    port = 7 % NUM_PORTS;
    $display("cycle %0d: idle port %0d while LT passes half the booking range", cycle, port);
    wait_free(port);
    send_tail(make_request(1'b0, 1'b0, 1'b0, 4, port, 1518, now() + ns(500)));
    drain("idle wrap booking");
    wait_cycles(20);
    jump = ns(1 << 25);
    jump_cycles = 6;
    wait_cycles(20);
    send_tail(make_request(1'b0, 1'b1, 1'b0, 4, port, 64, now() + ns(10)));
    drain("idle wrap tail");
    wait_free(port);
    expect_header(1'b1, 5, port, 64, grid(now()) + 10 * period(), 1);
    drain("idle wrap header");
  endtask

  // Full best-effort queue drops, a full protected queue holds
  task automatic test_queue_full();
    int unsigned port;
    int unsigned drops_before;
    port = 4 % NUM_PORTS;
    $display("cycle %0d: full queues on port %0d", cycle, port);
    drops_before = drops;
    accepted_protected[port] = 0;
    launch_stall[port] = 1'b1;
    for (int unsigned index = 0; index < DEPARTURE_QUEUE + BEST_EFFORT_QUEUE + 5; index++) begin
      send_tail(make_request(1'b0, 1'b0, 1'b0, index, port, 64 + index, now() + ns(100)));
    end
    wait_cycles(200);
    for (int unsigned index = 0; index < PROTECTED_QUEUE + 2; index++) begin
      send_tail(make_request(1'b0, 1'b1, 1'b0, index, port, 100 + index, now() + ns(100)));
    end
    wait_cycles(100);
    expect_header(1'b1, 6, port, 64, grid(now()) + 10 * period(), 0);
    expect_header(1'b0, 7, port, 64, grid(now()) + 400 * period(), 0);
    wait_cycles(50);
    if (drops - drops_before != 5) begin
      fail($sformatf("%0d best-effort drops with the queue full, expected 5", drops - drops_before
           ));
    end
    if (accepted_protected[port] != PROTECTED_QUEUE) begin
      fail($sformatf(
           "%0d protected requests taken with the queues full, expected %0d",
           accepted_protected[port],
           PROTECTED_QUEUE
           ));
    end
    launch_stall[port] = 1'b0;
    drain("queue full");
  endtask

  // A cut-through request must not pass a tail request of its own class
  task automatic test_pending();
    int unsigned port;
    port = 8 % NUM_PORTS;
    $display("cycle %0d: headers right behind tail requests on port %0d", cycle, port);
    wait_free(port);
    for (int unsigned round = 0; round < 3; round++) begin
      request_t request;
      wait_cycles(10);
      wait_free(port);
      send_tail(make_request(1'b0, round != 0, 1'b0, 1, port, 64, now() + ns(50)));
      request = make_request(1'b1, round == 1, 1'b0, 2, port, 64, grid(now()) + 9 * period());
      request.outcome = (round == 2) ? 1 : 0;
      send_header(request, cycle + 2);
      drain("pending");
    end
  endtask

  // Random traffic on every port
  task automatic test_random();
    $display("cycle %0d: random traffic for %0d cycles", cycle, RANDOM_CYCLES);
    launch_ready_percent  = 70;
    release_ready_percent = 60;
    for (int unsigned count = 0; count < RANDOM_CYCLES; count++) begin
      if ($urandom_range(99) < 18) begin
        int unsigned ingress;
        ingress = $urandom_range(NUM_PORTS - 1);
        if (tail_queue[ingress].size() < 4) begin
          send_tail(make_request(
                    1'b0,
                    1'($urandom_range(
                        1
                    )),
                    $urandom_range(
                        9
                    ) == 0,
                    ingress,
                    $urandom_range(
                        NUM_PORTS - 1
                    ),
                    ($urandom_range(
                        9
                    ) == 0) ? 1518 + $urandom_range(
                        8082
                    ) : 64 + $urandom_range(
                        400
                    ),
                    now() + ns(
                        $urandom_range(150))
                    ));
        end
      end
      if ($urandom_range(99) < 6 && header_queue.size() < 2) begin
        request_t request;
        request = make_request(
            1'b1,
            1'($urandom_range(
                1
            )),
            $urandom_range(
                7
            ) == 0,
            $urandom_range(
                NUM_PORTS - 1
            ),
            $urandom_range(
                NUM_PORTS - 1
            ),
            64 + $urandom_range(
                1454
            ),
            grid(
                now()
            ) + (3 + $urandom_range(
                12)) * period()
        );
        send_header(request, 0);
      end
      @(negedge clk);
    end
    launch_ready_percent  = 100;
    release_ready_percent = 100;
    drain("random");
  endtask

  // Sequence
  initial begin
    cycle = -1;
    errors = 0;
    next_id = 0;
    next_cell = 0;
    drops = 0;
    bookings = 0;
    chained = 0;
    grants = 0;
    refusals = 0;
    jump = '0;
    jump_cycles = 0;
    launch_ready_percent = 100;
    release_ready_percent = 100;
    increment = fine_t'(INCREMENT_FRAC32) << 8;
    lt = ns(1000) + fine_t'(40'h12_3456_789a);
    min_latency = ns(MIN_LATENCY_NS);
    for (int unsigned port = 0; port < NUM_PORTS; port++) begin
      byte_time[port] = fine_t'(40'd351843720888) + fine_t'(port * 7919 + 1);
      overhead[port] = 12 + port * 3;
      next_seq[port] = 0;
      next_free[port] = '0;
      launch_stall[port] = 1'b0;
      accepted_count[port] = 0;
      accepted_protected[port] = 0;
    end
    byte_time[NUM_PORTS-1] = fine_t'(40'd109951162777) + 3;

    // Configuration
    regs_booker_config = '0;
    regs_booker_config.min_latency = latency_t'(MIN_LATENCY_NS << LATENCY_FRAC_W);
    regs_booker_config.ptp_margin = latency_t'(PTP_MARGIN_NS << LATENCY_FRAC_W);
    for (int unsigned port = 0; port < NUM_PORTS; port++) begin
      regs_booker_config.port[port].enable = 1'b1;
      regs_booker_config.port[port].overhead = OVERHEAD_W'(overhead[port]);
      time_booker_byte_time[port] = byte_time_t'(byte_time[port]);
    end
    time_booker_period = to_bt(increment);
    gap = (fine_t'(to_bt(increment)) << RESIDUE_W) + latency_fine(regs_booker_config.ptp_margin);
    mode_booker_header_valid = 1'b0;
    mode_booker_header = '0;
    mode_booker_tail_valid = '0;
    mode_booker_tail = '0;
    launch_booker_ready = '0;
    buffer_booker_release_ready = 1'b0;
    time_booker_now = to_bt(lt);
    time_booker_setup = to_bt(lt + 3 * increment);

    // Reset
    rst_n = 1'b0;
    repeat (5) @(posedge clk);
    rst_n <= 1'b1;
    wait_cycles(10);

    test_chain();
    test_ptp();
    test_consecutive_headers();
    test_five_ports();
    test_deadline();
    test_starvation();
    test_idle_wrap();
    test_queue_full();
    test_pending();
    test_random();

    $display(
        "summary: %0d bookings, %0d back-to-back with a residue, %0d grants, %0d refusals, %0d drops",
        bookings, chained, grants, refusals, drops);
    if (errors == 0) begin
      $display("TEST PASSED");
      $finish;
    end else begin
      $fatal(1, "TEST FAILED with %0d errors", errors);
    end
  end

endmodule
