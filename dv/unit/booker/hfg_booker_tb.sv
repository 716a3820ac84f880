// Booker unit testbench
module hfg_booker_tb;

  import hfg_build_pkg::*;
  import hfg_pkg::*;
  import hfg_booker_pkg::window_write_t;
  import hfg_booker_pkg::window_commit_t;
  import hfg_booker_pkg::window_ns_t;
  import hfg_booker_pkg::window_count_t;
  import hfg_booker_pkg::window_index_t;

  // Sizes the specification gives for every calendar
  localparam int unsigned BEST_EFFORT_QUEUE = 32;
  localparam int unsigned PROTECTED_QUEUE = 32;
  localparam int unsigned DEPARTURE_QUEUE = 128;
  localparam int RESULT_LATENCY = 4;

  // Time base: nominal period 2.353 ns at 2^-32 ns
  localparam longint unsigned INCREMENT_FRAC32 = 64'd10106058047;
  localparam int unsigned MIN_LATENCY_NS = 96;
  localparam int unsigned PTP_MARGIN_NS = 2;
  localparam int unsigned RANDOM_CYCLES = 30000;
  localparam int unsigned WINDOW_RANDOM_CYCLES = 20000;
  localparam int unsigned GUARD_BAND_NS = 100;
  localparam int unsigned SETUP_CYCLES = 3;

  // Cycles a commit may take to act, and a departure to reach the launcher after its booking
  localparam int COMMIT_SETTLE = 8;
  localparam int BOOKING_LAG = 12;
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
    int unsigned protected_ahead;
    int          outcome;
    bit          resolved;
    bit          granted;
    bit          departed;
    bit          exact;
    fine_t       expect_start;
    bit          bounded;
    fine_t       not_before;
    fine_t       not_after;
    bit          back_to_back;
  } request_t;

  // Window table write or commit as software issues it
  typedef struct {
    bit              commit;
    int unsigned     port;
    int unsigned     index;
    longint unsigned start;
    longint unsigned stop;
    longint unsigned cycle_time;
    int unsigned     count;
    fine_t           base;
  } window_op_t;

  // Protected windows of one port in unwrapped LT: the windows of an earlier sequence that start
  // before this table's base, then this table repeated from its base
  class window_sequence;
    window_sequence  earlier;
    fine_t           base;
    longint unsigned cycle_time;
    longint unsigned starts     [$];
    longint unsigned stops      [$];

    function new(window_sequence earlier, fine_t base, longint unsigned cycle_time);
      this.earlier = earlier;
      this.base = base;
      this.cycle_time = cycle_time;
    endfunction

    function fine_t at(longint unsigned repeat_index, longint unsigned offset);
      return base + ((fine_t'(repeat_index) * fine_t'(cycle_time) + fine_t'(offset)) << 40);
    endfunction

    function longint unsigned repeat_of(fine_t value);
      if (value <= base || cycle_time == 0) begin
        return 0;
      end
      return longint'((value - base) / (fine_t'(cycle_time) << 40));
    endfunction

    // First window of this table alone that ends after the time
    function bit table_first(fine_t value, output fine_t start, output fine_t stop);
      longint unsigned first;
      first = repeat_of(value);
      if (first > 0) begin
        first--;
      end
      for (longint unsigned index = first; index < first + 3; index++) begin
        foreach (starts[entry]) begin
          if (at(index, stops[entry]) > value) begin
            start = at(index, starts[entry]);
            stop  = at(index, stops[entry]);
            return 1'b1;
          end
        end
      end
      return 1'b0;
    endfunction

    // Last window of this table alone that ends at or before the time and starts before a limit
    function bit table_last(fine_t value, fine_t limit, output fine_t start, output fine_t stop);
      longint last;
      last = longint'(repeat_of((value < limit) ? value : limit)) + 1;
      for (longint index = last; index >= 0 && index >= last - 3; index--) begin
        for (int entry = starts.size() - 1; entry >= 0; entry--) begin
          if (at(
                  longint'(index), stops[entry]
              ) <= value && at(
                  longint'(index), starts[entry]
              ) < limit) begin
            start = at(longint'(index), starts[entry]);
            stop  = at(longint'(index), stops[entry]);
            return 1'b1;
          end
        end
      end
      return 1'b0;
    endfunction

    // First window of the whole sequence that ends after the time
    function bit first_after(fine_t value, output fine_t start, output fine_t stop);
      fine_t earlier_start;
      fine_t earlier_stop;
      if (earlier != null && earlier.first_after(
              value, earlier_start, earlier_stop
          ) && earlier_start < base) begin
        start = earlier_start;
        stop  = earlier_stop;
        return 1'b1;
      end
      return table_first(value, start, stop);
    endfunction

    // Last window of the whole sequence that ends at or before the time
    function bit last_before(fine_t value, fine_t limit, output fine_t start, output fine_t stop);
      if (table_last(value, limit, start, stop)) begin
        return 1'b1;
      end
      if (earlier != null) begin
        return earlier.last_before(value, (limit < base) ? limit : base, start, stop);
      end
      return 1'b0;
    endfunction
  endclass

  logic                                          clk;
  logic                                          rst_n;
  logic                                          mode_booker_header_valid;
  book_req_t                                     mode_booker_header;
  logic                                          booker_mode_header_result_valid;
  header_result_t                                booker_mode_header_result;
  logic           [NUM_PORTS-1:0]                mode_booker_tail_valid;
  book_req_t      [NUM_PORTS-1:0]                mode_booker_tail;
  logic           [NUM_PORTS-1:0]                booker_mode_tail_ready;
  logic           [NUM_PORTS-1:0]                booker_mode_tail_drop;
  logic           [NUM_PORTS-1:0][NUM_PORTS-1:0] booker_mode_tail_done;
  bt_t                                           time_booker_now;
  bt_t                                           time_booker_setup;
  bt_t                                           time_booker_period;
  byte_time_t     [NUM_PORTS-1:0]                time_booker_byte_time;
  config_t                                       regs_booker_config;
  logic                                          regs_booker_window_write;
  window_write_t                                 regs_booker_window_write_data;
  logic                                          regs_booker_window_commit;
  window_commit_t                                regs_booker_window_commit_data;
  logic           [NUM_PORTS-1:0]                booker_regs_window_pending;
  logic           [NUM_PORTS-1:0]                booker_launch_valid;
  departure_t     [NUM_PORTS-1:0]                booker_launch_departure;
  logic           [NUM_PORTS-1:0]                launch_booker_ready;
  logic                                          booker_buffer_release_valid;
  release_req_t                                  booker_buffer_release;
  logic                                          buffer_booker_release_ready;
  booker_event_t  [NUM_PORTS-1:0]                booker_stats_event;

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
      .booker_mode_tail_drop          (booker_mode_tail_drop),
      .booker_mode_tail_done          (booker_mode_tail_done),
      .time_booker_now                (time_booker_now),
      .time_booker_setup              (time_booker_setup),
      .time_booker_period             (time_booker_period),
      .time_booker_byte_time          (time_booker_byte_time),
      .regs_booker_config             (regs_booker_config),
      .regs_booker_window_write       (regs_booker_window_write),
      .regs_booker_window_write_data  (regs_booker_window_write_data),
      .regs_booker_window_commit      (regs_booker_window_commit),
      .regs_booker_window_commit_data (regs_booker_window_commit_data),
      .booker_regs_window_pending     (booker_regs_window_pending),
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

  // Queue age marks at a 16-bit time, where half the range passes in a few thousand cycles
  localparam int unsigned SMALL_TIME_W = 16;
  localparam int unsigned SMALL_TICK_BIT = 8;

  logic [SMALL_TIME_W-1:0] small_now;
  logic                    small_push;
  logic                    small_pop;
  logic                    small_late;

  hfg_queue_age #(
      .DEPTH   (4),
      .TIME_W  (SMALL_TIME_W),
      .TICK_BIT(SMALL_TICK_BIT)
  ) small_age (
      .clk      (clk),
      .rst_n    (rst_n),
      .now      (small_now),
      .push     (small_push),
      .pop      (small_pop),
      .head_late(small_late)
  );

  // Testbench state
  longint         cycle;
  int unsigned    errors;
  fine_t          lt;
  fine_t          increment;
  fine_t          history               [        $];
  fine_t          byte_time             [NUM_PORTS];
  int unsigned    overhead              [NUM_PORTS];
  fine_t          min_latency;
  fine_t          gap;
  int unsigned    next_id;
  int unsigned    next_seq              [NUM_PORTS];
  int unsigned    next_cell;

  // Stimulus queues
  request_t       header_queue          [        $];
  longint         header_not_before     [        $];
  request_t       tail_queue            [NUM_PORTS]    [        $];
  bit             launch_stall          [NUM_PORTS];
  int unsigned    launch_ready_percent;
  int unsigned    release_ready_percent;
  fine_t          jump;
  int unsigned    jump_cycles;

  // Reference model
  fine_t          next_free             [NUM_PORTS];
  request_t       pending               [NUM_PORTS]    [        $];
  request_t       headers               [        $];
  longint         header_entry          [        $];
  longint         departure_cycle       [int unsigned];
  longint         accept_cycle          [int unsigned];
  int unsigned    drops;
  bit             taken_last            [NUM_PORTS];
  cell_t          taken_head            [NUM_PORTS];
  frame_len_t     taken_length          [NUM_PORTS];
  port_t          taken_egress          [NUM_PORTS];
  int             open_requests         [NUM_PORTS]    [NUM_PORTS];
  int unsigned    reported_tails        [NUM_PORTS]    [NUM_PORTS];
  int unsigned    departed_tails        [NUM_PORTS]    [NUM_PORTS];
  int unsigned    bookings;
  int unsigned    chained;
  int unsigned    grants;
  int unsigned    refusals;
  int unsigned    accepted_count        [NUM_PORTS];
  int unsigned    accepted_protected    [NUM_PORTS];
  int unsigned    full_drop_events;
  int unsigned    marked_departures;
  int unsigned    presented_id          [NUM_PORTS];
  longint         presented_cycle       [NUM_PORTS];
  longint         intake_wait_max;

  // Window model
  window_op_t     window_ops            [        $];
  int unsigned    window_spacing;
  window_sequence sequences             [NUM_PORTS]    [        $];
  longint         sequence_from         [NUM_PORTS]    [        $];
  int unsigned    refused_expected      [NUM_PORTS];
  int unsigned    refused_seen          [NUM_PORTS];
  int unsigned    gap_events            [NUM_PORTS];
  int unsigned    gap_drops;
  int unsigned    deferred;
  int unsigned    window_limited;
  fine_t          guard_fine;
  fine_t          period_fine;
  bit             strict_gaps;
  bit             verbose;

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

  // A departure marked after a long wait starts a PTP gap behind LT, and a guard limit that can
  // fire sits at LT, both within a few cycles
  function automatic bit departure_marked(departure_t departure);
    bt_t start_behind;
    bt_t start_slack;
    bt_t start_high;
    bt_t guard_behind;
    start_behind = to_bt(lt) - departure.start;
    start_slack  = start_behind + to_bt(2 * increment);
    start_high   = to_bt(gap + 4 * increment);
    guard_behind = to_bt(lt) - departure.guard_limit;
    if (start_slack < to_bt(gap) || start_behind > start_high) begin
      return 1'b0;
    end
    return guard_open(departure) || guard_behind <= to_bt(4 * increment);
  endfunction

  // A guard limit a quarter of the range or more after the start never fires
  function automatic bit guard_open(departure_t departure);
    bt_t span;
    span = departure.guard_limit - departure.start;
    return span[BT_W-1:BT_W-2] != '0;
  endfunction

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
    request.protected_ahead = 0;
    request.outcome = -1;
    request.resolved = 1'b0;
    request.granted = 1'b0;
    request.departed = 1'b0;
    request.exact = 1'b0;
    request.expect_start = '0;
    request.bounded = 1'b0;
    request.not_before = '0;
    request.not_after = '0;
    request.back_to_back = 1'b0;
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
        if (presented_id[ingress] != tail_queue[ingress][0].id) begin
          presented_id[ingress] = tail_queue[ingress][0].id;
          presented_cycle[ingress] = cycle + 1;
        end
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

    // Window writes and commits, never in consecutive cycles
    regs_booker_window_write <= 1'b0;
    regs_booker_window_commit <= 1'b0;
    if (window_spacing > 0) begin
      window_spacing--;
    end else if (window_ops.size() > 0) begin
      window_op_t op;
      op = window_ops.pop_front();
      if (op.commit) begin
        regs_booker_window_commit <= 1'b1;
        regs_booker_window_commit_data.port <= port_t'(op.port);
        regs_booker_window_commit_data.cycle_time <= window_ns_t'(op.cycle_time);
        regs_booker_window_commit_data.count <= window_count_t'(op.count);
        regs_booker_window_commit_data.base <= to_bt(op.base);
      end else begin
        regs_booker_window_write <= 1'b1;
        regs_booker_window_write_data.port <= port_t'(op.port);
        regs_booker_window_write_data.index <= window_index_t'(op.index);
        regs_booker_window_write_data.entry.start <= window_ns_t'(op.start);
        regs_booker_window_write_data.entry.stop <= window_ns_t'(op.stop);
      end
      window_spacing = 1 + $urandom_range(2);
    end
  endtask

  // Window sequences that may have been in force at some time in the last few cycles
  function automatic void recent_sequences(input int unsigned port, input longint at_cycle,
                                           ref window_sequence found[$]);
    found.delete();
    for (int index = 0; index < sequences[port].size(); index++) begin
      bit later_started;
      later_started = index + 1 < sequences[port].size() &&
          sequence_from[port][index+1] + COMMIT_SETTLE <= at_cycle - BOOKING_LAG;
      if (sequence_from[port][index] <= at_cycle && !later_started) begin
        found.push_back(sequences[port][index]);
      end
    end
  endfunction

  // A best-effort booking must end a guard band and a period before the next window
  function automatic bit window_fits(window_sequence plan, fine_t start, fine_t finish);
    fine_t window_start;
    fine_t window_stop;
    if (!plan.first_after(start, window_start, window_stop)) begin
      return 1'b1;
    end
    return finish + guard_fine + period_fine <= window_start;
  endfunction

  function automatic bt_t expected_guard(window_sequence plan, fine_t start, fine_t length_time);
    fine_t window_start;
    fine_t window_stop;
    if (!plan.first_after(start, window_start, window_stop)) begin
      return to_bt(start) + bt_t'({1'b0, {(BT_W - 1) {1'b1}}});
    end
    return to_bt(window_start - guard_fine - length_time);
  endfunction

  // Window rules of a best-effort booking, with the decision cycle that gave its start
  task automatic check_best_effort_windows(
      input int unsigned port, input request_t request, input departure_t departure,
      input fine_t start, input fine_t length_time, input fine_t natural, input longint decision);
    window_sequence recent[$];
    bit fits;
    bit guard_matches;
    bit released;
    bit pushed_past;
    recent_sequences(port, cycle, recent);
    fits = 1'b0;
    guard_matches = 1'b0;
    released = 1'b1;
    pushed_past = 1'b0;
    foreach (recent[index]) begin
      fine_t window_start;
      fine_t window_stop;
      if (window_fits(recent[index], start, start + length_time)) begin
        fits = 1'b1;
      end
      if (expected_guard(recent[index], start, length_time) == departure.guard_limit) begin
        guard_matches = 1'b1;
      end
      // Pushed past a window: decided only once LT plus set-up reached its end
      if (recent[index].last_before(
              start, '1, window_start, window_stop
          ) && window_stop > natural) begin
        pushed_past = 1'b1;
        if (decision >= 0 && history[decision] + SETUP_CYCLES * increment < window_stop) begin
          released = 1'b0;
        end
      end
    end
    if (!fits) begin
      fail($sformatf(
           "port %0d: best-effort request %0d at %h reaches into a guarded window",
           port,
           request.id,
           departure.start
           ));
    end
    if (!guard_matches) begin
      fail($sformatf(
           "port %0d: request %0d guard limit %h for start %h",
           port,
           request.id,
           departure.guard_limit,
           departure.start
           ));
    end
    if (!released) begin
      fail($sformatf(
           "port %0d: request %0d booked past a window that could still take bookings",
           port,
           request.id
           ));
    end
    if (pushed_past) begin
      deferred++;
    end
    if (departure.guard_limit != departure.start + bt_t'({1'b0, {(BT_W - 1) {1'b1}}})) begin
      window_limited++;
    end
  endtask

  // Queue a table and its commit, and the model's view of what the commit does
  task automatic commit_windows(input int unsigned port, input longint unsigned cycle_time,
                                input longint unsigned starts[$], input longint unsigned stops[$],
                                input fine_t base, input bit expect_refused);
    window_sequence plan;
    window_op_t op;
    bit refused;
    for (int unsigned index = 0; index < starts.size(); index++) begin
      op = '{
          commit: 1'b0,
          port: port,
          index: index,
          start: starts[index],
          stop: stops[index],
          cycle_time: 0,
          count: 0,
          base: '0
      };
      window_ops.push_back(op);
    end
    op = '{
        commit: 1'b1,
        port: port,
        index: 0,
        start: 0,
        stop: 0,
        cycle_time: cycle_time,
        count: starts.size(),
        base: grid(base)
    };
    window_ops.push_back(op);
    while (window_ops.size() > 0) begin
      @(negedge clk);
    end

    // The commit is in the signals of the next cycle
    refused = starts.size() > 0 &&
        grid(base) + ns(starts[0]) < next_free[port] + guard_fine + period_fine;
    if (refused != expect_refused) begin
      fail($sformatf(
           "port %0d: the model %s the commit, the test meant it %s",
           port,
           refused ? "refuses" : "takes",
           expect_refused ? "refused" : "taken"
           ));
    end
    if (refused) begin
      refused_expected[port]++;
    end else begin
      plan = new(sequences[port][$], grid(base), cycle_time);
      plan.starts = starts;
      plan.stops = stops;
      sequences[port].push_back(plan);
      sequence_from[port].push_back(cycle);
    end
  endtask

  // Commit refused at once, as one made while another is pending
  task automatic commit_refused_now(input int unsigned port, input fine_t base);
    window_ops.push_back('{commit: 1'b1, port: port, index: 0, start: 0, stop: 0,
                         cycle_time: 1000, count: 0, base: grid(base)});
    while (window_ops.size() > 0) begin
      @(negedge clk);
    end
    refused_expected[port]++;
  endtask

  task automatic check_commits(input string phase);
    wait_cycles(2 * COMMIT_SETTLE);
    for (int unsigned port = 0; port < NUM_PORTS; port++) begin
      if (refused_seen[port] != refused_expected[port]) begin
        fail($sformatf(
             "%s: port %0d refused %0d commits, expected %0d",
             phase,
             port,
             refused_seen[port],
             refused_expected[port]
             ));
      end
    end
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
    request.protected_ahead   = pending[request.egress].size() - ahead;
    if (cycle - presented_cycle[ingress] > intake_wait_max) begin
      intake_wait_max = cycle - presented_cycle[ingress];
    end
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
    longint decided;
    found = -1;
    for (int index = 0; index < pending[port].size(); index++) begin
      // Sequence numbers wrap while best-effort frames wait out windows, so the cell decides too
      if (found < 0 && pending[port][index].ingress == departure.ingress &&
          pending[port][index].seq == departure.seq &&
          cell_t'(pending[port][index].head_cell) == departure.head_cell) begin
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

    // A departure that waited in the departure queue for more than half the booking range is
    // handed over already due, and its booked start is no longer known
    if (lt - history[request.accepted] > ns(4 << 25) && departure_marked(departure)) begin
      if (request.protect && !guard_open(departure)) begin
        fail($sformatf("port %0d: aged request %0d got a guard limit", port, request.id));
      end
      marked_departures++;
      bookings++;
      departure_cycle[request.id] = cycle;
      return;
    end

    // Some decision cycle between acceptance and departure must give this start
    length_time = duration(port, request.length);
    base = next_free[port] + (request.ptp ? gap : fine_t'(0));
    matched = 1'b0;
    start = '0;
    decided = -1;
    for (longint decision = request.accepted + 1; decision < cycle && !matched; decision++) begin
      fine_t candidate;
      candidate = max_fine(max_fine(request.earliest, base), grid(history[decision]) + min_latency);
      if (to_bt(candidate) == departure.start) begin
        matched = 1'b1;
        start   = candidate;
        decided = decision;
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
    if (request.protect) begin
      if (departure.guard_limit != departure.start + bt_t'({1'b0, {(BT_W - 1) {1'b1}}})) begin
        fail($sformatf(
             "port %0d: guard limit %h for protected start %h",
             port,
             departure.guard_limit,
             departure.start
             ));
      end
    end else begin
      check_best_effort_windows(
          port, request, departure, start, length_time, max_fine(
          max_fine(request.earliest, base), grid(history[request.accepted+1]) + min_latency),
          decided);
    end

    // Starts that a directed test knows
    if (request.exact && start != request.expect_start) begin
      fail($sformatf(
           "port %0d: %s request %0d starts at %h, expected %h",
           port,
           request.protect ? "protected" : "best-effort",
           request.id,
           to_bt(
               start
           ),
           to_bt(
               request.expect_start
           )
           ));
    end
    if (request.back_to_back && start != base) begin
      fail($sformatf(
           "port %0d: request %0d starts at %h, not right after the booking before (%h)",
           port,
           request.id,
           to_bt(
               start
           ),
           to_bt(
               base
           )
           ));
    end
    if (request.bounded && (start < request.not_before || start > request.not_after)) begin
      fail($sformatf(
           "port %0d: request %0d starts at %h, outside %h to %h",
           port,
           request.id,
           to_bt(
               start
           ),
           to_bt(
               request.not_before
           ),
           to_bt(
               request.not_after
           )
           ));
    end
    if (verbose) begin
      $display("cycle %0d: port %0d %s tail %0d length %0d starts %h earliest %h", cycle, port,
               request.protect ? "protected" : "best-effort", request.id, request.length, to_bt(
               start), to_bt(request.earliest));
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
    // A best-effort cut-through booking passes the window test at its full length
    if (!request.protect) begin
      window_sequence recent[$];
      bit fits;
      bit guard_matches;
      recent_sequences(port, cycle, recent);
      fits = 1'b0;
      guard_matches = 1'b0;
      foreach (recent[index]) begin
        if (window_fits(
                recent[index], request.earliest, request.earliest + duration(port, request.length)
            )) begin
          fits = 1'b1;
        end
        if (expected_guard(
                recent[index], request.earliest, duration(port, request.length)
            ) == departure.guard_limit) begin
          guard_matches = 1'b1;
        end
      end
      if (!fits) begin
        fail($sformatf(
             "port %0d: best-effort cut-through %0d reaches into a guarded window", port, request.id
             ));
      end
      if (!guard_matches) begin
        fail($sformatf(
             "port %0d: cut-through %0d guard limit %h for start %h",
             port,
             request.id,
             departure.guard_limit,
             departure.start
             ));
      end
    end else if (departure.guard_limit != departure.start + bt_t'({1'b0, {(BT_W - 1) {1'b1}}})) begin
      fail($sformatf(
           "port %0d: guard limit %h for protected cut-through", port, departure.guard_limit));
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

  // A no-gap drop is the oldest best-effort request of its port, and no gap of the schedule
  // around it takes its booking with room for the release delay
  task automatic check_gap_drop(input int unsigned port, input int index);
    fine_t first_start;
    fine_t first_stop;
    window_sequence recent[$];
    request_t request;
    fine_t need;
    bit room;
    request = pending[port][index];
    // Bookings still in the departure queue are pending here too, so the order is checked only
    // while the launcher takes every departure at once
    for (int other = 0; other < index && launch_ready_percent == 100; other++) begin
      if (!pending[port][other].protect) begin
        fail($sformatf(
             "port %0d: request %0d dropped for no gap ahead of request %0d",
             port,
             request.id,
             pending[port][other].id
             ));
      end
    end
    need = duration(port, request.length) + guard_fine + period_fine + min_latency + ns(40);
    room = 1'b0;
    recent_sequences(port, cycle, recent);

    // Under other traffic the gaps may be taken, but the request has met a window end at least
    if (!strict_gaps) begin
      foreach (recent[plan]) begin
        if (recent[plan].first_after(
                grid(history[request.accepted]), first_start, first_stop
            ) && now() + SETUP_CYCLES * increment < first_stop) begin
          room = 1'b1;
        end
      end
      if (room && recent.size() == 1) begin
        fail($sformatf("port %0d: request %0d dropped before a window ended", port, request.id));
      end
      gap_drops++;
      return;
    end
    foreach (recent[plan]) begin
      fine_t position;
      fine_t window_start;
      fine_t window_stop;
      fine_t next_start;
      fine_t next_stop;
      position = grid(history[request.accepted]);
      if (recent[plan].first_after(position, window_start, window_stop)) begin
        for (int count = 0; count < 2 * hfg_booker_pkg::WINDOW_ENTRIES + 2; count++) begin
          void'(recent[plan].first_after(window_stop, next_start, next_stop));
          if (next_start >= window_stop + need) begin
            room = 1'b1;
          end
          window_start = next_start;
          window_stop  = next_stop;
        end
      end else begin
        room = 1'b1;
      end
    end
    if (room) begin
      fail($sformatf("port %0d: request %0d dropped although a gap takes it", port, request.id));
    end
    gap_drops++;
  endtask

  // Drop of a request, told to its ingress or released by the booker
  task automatic check_release(input cell_t head_cell, input frame_len_t length);
    int found_port;
    int found;
    found_port = -1;
    found = -1;
    for (int unsigned port = 0; port < NUM_PORTS; port++) begin
      for (int index = 0; index < pending[port].size(); index++) begin
        if (found < 0 && cell_t'(pending[port][index].head_cell) == head_cell &&
            frame_len_t'(pending[port][index].length) == length) begin
          found_port = port;
          found = index;
        end
      end
    end
    if (found < 0) begin
      fail($sformatf("drop of cell %0d without a request", head_cell));
      return;
    end
    if (pending[found_port][found].protect) begin
      if (pending[found_port][found].protected_ahead < PROTECTED_QUEUE) begin
        fail($sformatf(
             "protected request %0d dropped with %0d protected requests ahead",
             pending[found_port][found].id,
             pending[found_port][found].protected_ahead
             ));
      end
    end else if (gap_events[found_port] > 0 &&
                 pending[found_port][found].best_effort_ahead < BEST_EFFORT_QUEUE) begin
      gap_events[found_port]--;
      check_gap_drop(found_port, found);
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
      check_tail_reports();
      for (int unsigned port = 0; port < NUM_PORTS; port++) begin
        if (booker_launch_valid[port] && launch_booker_ready[port]) begin
          if (booker_launch_departure[port].cut_through) begin
            check_header_departure(port, booker_launch_departure[port]);
          end else begin
            check_tail_departure(port, booker_launch_departure[port]);
            departed_tails[port][booker_launch_departure[port].ingress]++;
            if (departed_tails[port][booker_launch_departure[port].ingress] >
                reported_tails[port][booker_launch_departure[port].ingress]) begin
              fail($sformatf(
                   "port %0d: departure of ingress %0d seq %0d before its booking report",
                   port,
                   booker_launch_departure[port].ingress,
                   booker_launch_departure[port].seq
                   ));
            end
          end
        end
      end
      for (int unsigned port = 0; port < NUM_PORTS; port++) begin
        if (booker_stats_event[port].commit_refused) begin
          refused_seen[port]++;
        end
        if (booker_stats_event[port].no_gap_drop) begin
          gap_events[port]++;
        end
        if (booker_stats_event[port].queue_full_drop) begin
          full_drop_events++;
        end
      end
      if (booker_buffer_release_valid && buffer_booker_release_ready) begin
        check_release(booker_buffer_release.head_cell, booker_buffer_release.length);
      end
      for (int unsigned ingress = 0; ingress < NUM_PORTS; ingress++) begin
        if (booker_mode_tail_drop[ingress]) begin
          if (!taken_last[ingress]) begin
            fail($sformatf("ingress %0d told of a drop with no request taken", ingress));
          end else begin
            check_release(taken_head[ingress], taken_length[ingress]);
            open_requests[taken_egress[ingress]][ingress]--;
          end
        end
        taken_last[ingress] = mode_booker_tail_valid[ingress] && booker_mode_tail_ready[ingress];
        if (taken_last[ingress]) begin
          taken_head[ingress]   = mode_booker_tail[ingress].head_cell;
          taken_length[ingress] = mode_booker_tail[ingress].length;
          taken_egress[ingress] = mode_booker_tail[ingress].egress;
          open_requests[taken_egress[ingress]][ingress]++;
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

  // Every tail request taken ends in exactly one intake drop or one booking report, which carries
  // its ingress and comes from the calendar of its egress
  task automatic check_tail_reports();
    for (int unsigned port = 0; port < NUM_PORTS; port++) begin
      for (int unsigned ingress = 0; ingress < NUM_PORTS; ingress++) begin
        if (booker_mode_tail_done[port][ingress]) begin
          if (open_requests[port][ingress] <= 0) begin
            fail($sformatf(
                 "port %0d: booking report for ingress %0d with no request open", port, ingress));
          end
          open_requests[port][ingress]--;
          reported_tails[port][ingress]++;
        end
      end
    end
  endtask

  function automatic bit tail_reports_closed();
    bit closed;
    closed = 1'b1;
    for (int unsigned port = 0; port < NUM_PORTS; port++) begin
      for (int unsigned ingress = 0; ingress < NUM_PORTS; ingress++) begin
        closed = closed && open_requests[port][ingress] == 0;
      end
    end
    return closed;
  endfunction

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
    // Give the report of a booking made in the last cycle its turn
    for (int unsigned extra = 0; extra < 2 && idle() && !tail_reports_closed(); extra++) begin
      @(negedge clk);
    end
    if (idle() && !tail_reports_closed()) begin
      for (int unsigned port = 0; port < NUM_PORTS; port++) begin
        for (int unsigned ingress = 0; ingress < NUM_PORTS; ingress++) begin
          if (open_requests[port][ingress] != 0) begin
            fail($sformatf(
                 "%s: port %0d has %0d requests of ingress %0d without a report",
                 phase,
                 port,
                 open_requests[port][ingress],
                 ingress
                 ));
          end
        end
      end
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

  // Best-effort headers that wait for their second cycle, behind one of their class or a
  // protected one
  task automatic test_best_effort_headers();
    int unsigned port;
    fine_t base;
    port = 4 % NUM_PORTS;
    $display("cycle %0d: best-effort headers in their second cycle to port %0d", cycle, port);
    wait_free(port);
    base = grid(now()) + 10 * period();
    for (int unsigned index = 0; index < 3; index++) begin
      expect_header(1'b0, index, port, 64, base + ns(200 * index), (index < 2) ? 1 : 0);
    end
    drain("consecutive best-effort headers");

    wait_free(port);
    base = grid(now()) + 10 * period();
    expect_header(1'b1, 3, port, 64, base, 1);
    expect_header(1'b0, 4, port, 64, base + ns(200), 1);
    drain("best-effort header behind a protected one");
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

  // Full queues drop and count what they cannot hold, and never keep an ingress waiting
  task automatic test_queue_full();
    int unsigned port;
    int unsigned other;
    int unsigned drops_before;
    int unsigned events_before;
    request_t passing[$];
    port  = 4 % NUM_PORTS;
    other = 5 % NUM_PORTS;
    $display("cycle %0d: full queues on port %0d", cycle, port);
    drops_before = drops;
    events_before = full_drop_events;
    intake_wait_max = 0;
    accepted_protected[port] = 0;
    launch_stall[port] = 1'b1;

    // Fill the departure queue at a pace the steps keep up with
    for (int unsigned index = 0; index < DEPARTURE_QUEUE; index++) begin
      send_tail(make_request(1'b0, index[0], 1'b0, index, port, 64 + index % 200, now() + ns(100)));
      wait_cycles(4);
    end
    wait_cycles(40);

    // Then each request queue, and a few more of each class
    for (int unsigned index = 0; index < BEST_EFFORT_QUEUE + 5; index++) begin
      send_tail(make_request(1'b0, 1'b0, 1'b0, index, port, 64 + index, now() + ns(100)));
    end
    wait_cycles(100);
    for (int unsigned index = 0; index < PROTECTED_QUEUE + 2; index++) begin
      send_tail(make_request(1'b0, 1'b1, 1'b0, index, port, 100 + index, now() + ns(100)));
    end

    // Frames of the same ingress ports to another egress go on as if nothing were full
    for (int unsigned index = 0; index < 4; index++) begin
      request_t request;
      request = make_request(1'b0, index[0], 1'b0, index, other, 300, now() + ns(100));
      passing.push_back(request);
      send_tail(request);
    end
    wait_cycles(100);
    expect_header(1'b1, 6, port, 64, grid(now()) + 10 * period(), 0);
    expect_header(1'b0, 7, port, 64, grid(now()) + 400 * period(), 0);
    wait_cycles(50);
    $display("cycle %0d: %0d drops, %0d counted, longest intake wait %0d cycles", cycle,
             drops - drops_before, full_drop_events - events_before, intake_wait_max);
    if (drops - drops_before != 7) begin
      fail($sformatf(
           "%0d drops with the queues full, expected 5 best-effort and 2 protected",
           drops - drops_before
           ));
    end
    if (full_drop_events - events_before != 7) begin
      fail($sformatf("%0d queue-full drops counted, expected 7", full_drop_events - events_before));
    end
    if (accepted_protected[port] != DEPARTURE_QUEUE / 2 + PROTECTED_QUEUE + 2) begin
      fail($sformatf(
           "%0d protected requests taken with the queues full, expected %0d",
           accepted_protected[port],
           DEPARTURE_QUEUE / 2 + PROTECTED_QUEUE + 2
           ));
    end
    if (intake_wait_max > NUM_PORTS - 1) begin
      fail($sformatf(
           "a tail request waited %0d cycles to be taken, more than %0d",
           intake_wait_max,
           NUM_PORTS - 1
           ));
    end
    foreach (passing[index]) begin
      if (!departure_cycle.exists(passing[index].id)) begin
        fail($sformatf("request %0d to port %0d held behind the full port", passing[index].id, other
             ));
      end
    end
    launch_stall[port] = 1'b0;
    drain("queue full");
  endtask

  // Requests held in the queues while LT moves on by more than half the booking range
  task automatic test_aging();
    int unsigned port;
    port = 3 % NUM_PORTS;
    $display("cycle %0d: requests held on port %0d while LT passes half the booking range", cycle,
             port);
    wait_free(port);
    launch_stall[port] = 1'b1;
    for (int unsigned index = 0; index < DEPARTURE_QUEUE + 6; index++) begin
      send_tail(make_request(
                1'b0, index[0], index % 3 == 0, index, port, 200 + index % 100, now() + ns(300)));
      wait_cycles(4);
    end
    wait_cycles(100);

    // Step bit 16 of the nanoseconds with every jump, so the queues see time pass
    jump = ns((1 << 25) + (1 << 16));
    jump_cycles = 5;
    wait_cycles(20);
    launch_stall[port] = 1'b0;
    drain("aging");
  endtask

  // Departures held in the departure queue while LT passes three quarters of the booking range,
  // where the launcher alone would take their starts as 33 ms ahead
  task automatic test_departure_aging();
    int unsigned port;
    int unsigned marked_before;
    fine_t booked_at;
    port = 2 % NUM_PORTS;
    $display("cycle %0d: departures held on port %0d while LT passes 3/4 of the booking range",
             cycle, port);
    wait_free(port);
    launch_stall[port] = 1'b1;
    marked_before = marked_departures;
    for (int unsigned index = 0; index < 6; index++) begin
      send_tail(make_request(
                1'b0, index[0], index == 4, index + 1, port, 100 + index * 50, now() + ns(200)));
      wait_cycles(4);
    end
    wait_cycles(100);
    booked_at = now();

    // Cross bit 25 of the nanoseconds with every jump
    jump = ns((1 << 25) + (1 << 16));
    jump_cycles = 7;
    wait_cycles(20);
    $display("cycle %0d: LT moved on by %0d us, releasing the launcher", cycle,
             longint'((now() - booked_at) >> 40) / 1000);
    launch_stall[port] = 1'b0;
    drain("departure aging");
    if (marked_departures - marked_before != 6) begin
      fail($sformatf("%0d of 6 aged departures came due", marked_departures - marked_before));
    end
  endtask

  // Age marks of a 16-bit time: late only once the earliest time has passed, and still late
  // after half the range, where a plain wrap-aware compare calls the time future again
  task automatic test_age_compare();
    longint unsigned small_time;
    longint unsigned earliest[$];
    longint unsigned pushed;
    bit flipped;
    bit plain_future;
    logic [SMALL_TIME_W-1:0] difference;
    $display("cycle %0d: queue age marks at %0d-bit time", cycle, SMALL_TIME_W);
    small_time = 1000;
    flipped = 1'b0;
    pushed = 0;
    while (pushed < 3 || earliest.size() > 0) begin
      @(negedge clk);

      // Check the head against its unwrapped earliest time
      if (earliest.size() > 0) begin
        difference   = SMALL_TIME_W'(earliest[0]) - small_now;
        plain_future = !difference[SMALL_TIME_W-1] && difference != '0;
        if (small_late && small_time <= earliest[0]) begin
          fail($sformatf(
               "age mark set at %0d, before the earliest time %0d", small_time, earliest[0]));
        end
        if (!small_late && small_time > earliest[0] + 2 * (1 << SMALL_TICK_BIT)) begin
          fail($sformatf(
               "age mark still clear at %0d for the earliest time %0d", small_time, earliest[0]));
        end
        if (small_time > earliest[0] + (1 << (SMALL_TIME_W - 1)) && plain_future) begin
          flipped = 1'b1;
        end
      end

      // Push three entries, then pop each once it is well past half the range
      small_push = 1'b0;
      small_pop  = 1'b0;
      if (pushed < 3 && small_time >= 1000 + pushed * 9000) begin
        small_push = 1'b1;
        earliest.push_back(small_time + 200 + pushed * 20);
        pushed++;
      end else if (earliest.size() > 0 &&
                   small_time > earliest[0] + (1 << (SMALL_TIME_W - 1)) + 3000) begin
        small_pop = 1'b1;
        void'(earliest.pop_front());
      end
      small_time = small_time + 7;
      small_now  = SMALL_TIME_W'(small_time);
    end
    small_push = 1'b0;
    small_pop  = 1'b0;
    if (!flipped) begin
      fail("the plain compare never saw a passed time as future, so the test proved nothing");
    end
    $display("cycle %0d: age marks held past half the range, where the plain compare flipped",
             cycle);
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


  // Wait until LT reaches a time
  task automatic wait_until(input fine_t time_value);
    while (now() < time_value) begin
      @(negedge clk);
    end
  endtask

  // Protected tail that must start exactly at its earliest time
  task automatic send_protected_at(input int unsigned ingress, input int unsigned port,
                                   input int unsigned length, input fine_t earliest);
    request_t request;
    request = make_request(1'b0, 1'b1, 1'b0, ingress, port, length, earliest);
    request.exact = 1'b1;
    request.expect_start = grid(earliest);
    send_tail(request);
  endtask

  // Best-effort tail that must start in a span of time
  task automatic send_best_effort_within(input int unsigned ingress, input int unsigned port,
                                         input int unsigned length, input fine_t earliest,
                                         input fine_t not_before, input fine_t not_after);
    request_t request;
    request = make_request(1'b0, 1'b0, 1'b0, ingress, port, length, earliest);
    request.bounded = 1'b1;
    request.not_before = not_before;
    request.not_after = not_after;
    send_tail(request);
  endtask

  // A released request starts after the window, within one decision of the set-up rule
  function automatic fine_t release_bound(input fine_t window_stop);
    return window_stop + min_latency + 16 * period();
  endfunction

  // Jumbo best-effort frame just before a window with protected frames booked in it
  task automatic test_window_jumbo();
    int unsigned port;
    fine_t base;
    fine_t window_start;
    fine_t window_stop;
    port = 0;
    $display("cycle %0d: jumbo best-effort frame before a window on port %0d", cycle, port);
    wait_free(port);
    base = grid(now()) + ns(4000);
    commit_windows(port, 12000, '{3000}, '{7000}, base, 1'b0);
    window_start = base + ns(3000);
    window_stop  = base + ns(7000);
    wait_until(window_start - ns(1500));

    // Protected frames booked in the window first, offered one at a time to keep their order
    for (int unsigned index = 0; index < 3; index++) begin
      send_protected_at(1 + index, port, 200 + 400 * index, window_start + ns(300 + 900 * index));
      wait_cycles(10);
    end
    wait_cycles(20);

    // The jumbo cannot end a guard band ahead of the window, and the frame behind it waits too
    send_best_effort_within(5, port, 9600, now() + ns(200), window_stop, release_bound(window_stop
                            ));
    send_best_effort_within(6, port, 100, now() + ns(200), window_stop, release_bound(window_stop
                            ) + ns(3200));
    wait_cycles(100);

    // Protected frames arriving while the jumbo waits keep their times
    for (int unsigned index = 0; index < 2; index++) begin
      send_protected_at(7 + index, port, 300, window_start + ns(3000 + 400 * index));
      wait_cycles(10);
    end
    drain("window jumbo");
  endtask

  // Best-effort backlog built up in a window is booked back to back after it
  task automatic test_window_backlog();
    int unsigned port;
    int unsigned drops_before;
    fine_t window_start;
    fine_t window_stop;
    port = 0;
    $display("cycle %0d: best-effort backlog released after a window on port %0d", cycle, port);
    void'(sequences[port][$].first_after(now(), window_start, window_stop));
    if (window_start < now()) begin
      void'(sequences[port][$].first_after(window_stop, window_start, window_stop));
    end
    wait_until(window_start + ns(200));
    drops_before = drops;
    for (int unsigned index = 0; index < 24; index++) begin
      request_t request;
      request = make_request(1'b0, 1'b0, 1'b0, index, port, 400 + 4 * index, now() + ns(100));
      if (index == 0) begin
        request.bounded = 1'b1;
        request.not_before = window_stop;
        request.not_after = release_bound(window_stop);
      end else begin
        request.back_to_back = 1'b1;
      end
      send_tail(request);
      wait_cycles(40);
    end
    drain("window backlog");
    if (drops != drops_before) begin
      fail($sformatf("%0d best-effort frames dropped from the backlog", drops - drops_before));
    end
  endtask

  // A jumbo that fits no gap of the schedule is dropped after one cycle, smaller frames pass
  task automatic test_window_no_gap();
    int unsigned port;
    int unsigned drops_before;
    fine_t base;
    port = 1 % NUM_PORTS;
    $display("cycle %0d: best-effort jumbo with no fitting gap on port %0d", cycle, port);
    wait_free(port);
    base = grid(now()) + ns(3000);
    commit_windows(port, 10000, '{0, 5000}, '{3000, 8000}, base, 1'b0);
    wait_until(base + ns(1000));
    drops_before = gap_drops;
    send_tail(make_request(1'b0, 1'b0, 1'b0, 3, port, 9600, now() + ns(100)));
    wait_cycles(50);
    send_tail(make_request(1'b0, 1'b0, 1'b0, 4, port, 1000, now() + ns(100)));
    send_tail(make_request(1'b0, 1'b0, 1'b0, 5, port, 4000, now() + ns(100)));
    drain("window no gap");
    if (gap_drops - drops_before != 1) begin
      fail($sformatf("%0d no-gap drops, expected 1", gap_drops - drops_before));
    end
  endtask

  // Best-effort cut-through is granted only if its full length passes the window test
  task automatic test_window_cut_through();
    int unsigned port;
    fine_t window_start;
    fine_t window_stop;
    port = 1 % NUM_PORTS;
    $display("cycle %0d: best-effort cut-through around windows on port %0d", cycle, port);
    wait_free(port);
    void'(sequences[port][$].first_after(now() + ns(1000), window_start, window_stop));
    wait_until(window_start - ns(300));
    expect_header(1'b0, 2, port, 1500, grid(now()) + 10 * period(), 0);
    drain("cut-through into a window");
    wait_until(window_stop + ns(10));
    expect_header(1'b0, 3, port, 1000, grid(now()) + 10 * period(), 1);
    drain("cut-through after a window");
    wait_free(port);
    expect_header(1'b1, 4, port, 1500, grid(now()) + 10 * period(), 1);
    drain("protected cut-through");
  endtask

  // Admin table switch while frames are booked
  task automatic test_window_switch();
    int unsigned port;
    fine_t base;
    fine_t switch_time;
    longint unsigned old_cycles;
    request_t request;
    port = 2 % NUM_PORTS;
    $display("cycle %0d: admin table switch on port %0d", cycle, port);
    wait_free(port);
    base = grid(now()) + ns(3000);
    commit_windows(port, 4000, '{0}, '{1000}, base, 1'b0);
    wait_until(base + ns(500));

    // A commit whose first window lies before next-free is refused
    send_tail(make_request(1'b0, 1'b1, 1'b0, 1, port, 9600, now() + ns(400)));
    wait_cycles(40);
    commit_windows(port, 8000, '{500}, '{1500}, grid(now()) + ns(1500), 1'b1);
    check_commits("short lead");
    wait_free(port);

    // Switch in the middle of an old gap, far enough ahead that the tracker still holds it
    old_cycles  = longint'((now() - base + ns(20000)) / ns(4000));
    switch_time = base + ns(4000 * old_cycles + 2500);
    commit_windows(port, 8000, '{2000}, '{3000}, switch_time, 1'b0);
    wait_cycles(4);
    if (!booker_regs_window_pending[port]) begin
      fail("switch not pending after the commit");
    end
    commit_refused_now(port, switch_time);
    check_commits("commit while pending");

    // Old window before the switch, a jumbo spanning it, then the first new window
    wait_until(switch_time - ns(4000));
    send_protected_at(2, port, 200, switch_time - ns(2400));
    wait_until(switch_time - ns(2000));
    request = make_request(1'b0, 1'b0, 1'b0, 3, port, 9600, switch_time - ns(1400));
    request.exact = 1'b1;
    request.expect_start = grid(switch_time - ns(1400));
    send_tail(request);
    wait_until(switch_time - ns(1200));
    send_protected_at(4, port, 200, switch_time + ns(2100));
    wait_cycles(10);
    send_protected_at(5, port, 1000, switch_time + ns(2500));
    wait_until(switch_time - ns(600));
    send_best_effort_within(6, port, 9600, switch_time - ns(500), switch_time + ns(3000),
                            release_bound(switch_time + ns(3000)));
    drain("window switch");
    if (booker_regs_window_pending[port]) begin
      fail("switch still pending after its base time");
    end
  endtask

  // Random traffic with windows on the first ports
  task automatic test_window_random();
    $display("cycle %0d: random traffic with windows for %0d cycles", cycle, WINDOW_RANDOM_CYCLES);
    strict_gaps = 1'b0;
    launch_ready_percent = 70;
    release_ready_percent = 60;
    for (int unsigned count = 0; count < WINDOW_RANDOM_CYCLES; count++) begin
      // About half the line rate on each of the three ports
      if ($urandom_range(999) < 15) begin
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
                        2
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
      if ($urandom_range(999) < 8 && header_queue.size() < 2) begin
        send_header(make_request(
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
                        2
                    ),
                    64 + $urandom_range(
                        1454
                    ),
                    grid(
                        now()
                    ) + (3 + $urandom_range(
                        12)) * period()
                    ), 0);
      end
      @(negedge clk);
    end
    launch_ready_percent  = 100;
    release_ready_percent = 100;
    drain("window random");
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
    regs_booker_config.guard_band = latency_t'(GUARD_BAND_NS << LATENCY_FRAC_W);
    for (int unsigned port = 0; port < NUM_PORTS; port++) begin
      regs_booker_config.port[port].enable = 1'b1;
      regs_booker_config.port[port].overhead = OVERHEAD_W'(overhead[port]);
      time_booker_byte_time[port] = byte_time_t'(byte_time[port]);
    end
    time_booker_period = to_bt(increment);
    gap = (fine_t'(to_bt(increment)) << RESIDUE_W) + latency_fine(regs_booker_config.ptp_margin);
    guard_fine = latency_fine(regs_booker_config.guard_band);
    period_fine = fine_t'(to_bt(increment)) << RESIDUE_W;
    window_spacing = 0;
    strict_gaps = 1'b1;
    verbose = $test$plusargs("VERBOSE");
    gap_drops = 0;
    deferred = 0;
    window_limited = 0;
    for (int unsigned port = 0; port < NUM_PORTS; port++) begin
      window_sequence empty;
      empty = new(null, '0, 0);
      sequences[port].push_back(empty);
      sequence_from[port].push_back(0);
      refused_expected[port] = 0;
      refused_seen[port] = 0;
      gap_events[port] = 0;
    end
    regs_booker_window_write = 1'b0;
    regs_booker_window_write_data = '0;
    regs_booker_window_commit = 1'b0;
    regs_booker_window_commit_data = '0;
    mode_booker_header_valid = 1'b0;
    mode_booker_header = '0;
    mode_booker_tail_valid = '0;
    mode_booker_tail = '0;
    launch_booker_ready = '0;
    buffer_booker_release_ready = 1'b0;
    small_now = '0;
    small_push = 1'b0;
    small_pop = 1'b0;
    full_drop_events = 0;
    marked_departures = 0;
    intake_wait_max = 0;
    for (int unsigned port = 0; port < NUM_PORTS; port++) begin
      presented_id[port] = '1;
      presented_cycle[port] = 0;
    end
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
    test_aging();
    test_departure_aging();
    test_age_compare();
    test_pending();
    test_random();
    test_window_jumbo();
    test_window_backlog();
    test_window_no_gap();
    test_window_cut_through();
    test_window_switch();
    test_window_random();
    test_best_effort_headers();
    check_commits("end");

    $display(
        "summary: %0d bookings, %0d back-to-back with a residue, %0d grants, %0d refusals, %0d drops",
        bookings, chained, grants, refusals, drops);
    $display("windows: %0d bookings limited by a window, %0d deferred past one, %0d no-gap drops",
             window_limited, deferred, gap_drops);
    if (window_limited == 0 || deferred == 0 || gap_drops == 0) begin
      fail("the window tests booked nothing against a window");
    end
    if (errors == 0) begin
      $display("TEST PASSED");
      $finish;
    end else begin
      $fatal(1, "TEST FAILED with %0d errors", errors);
    end
  end

endmodule
