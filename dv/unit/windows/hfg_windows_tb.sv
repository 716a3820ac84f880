// Window table commit testbench
module hfg_windows_tb;
  import hfg_pkg::*;
  import hfg_booker_pkg::*;

  localparam int ENTRIES = WINDOW_ENTRIES;
  localparam int RANDOM_TABLES = 60;
  localparam longint GUARD_NS = 100;

  // Booking time of whole nanoseconds
  function automatic bt_t bt_of_ns(longint ns);
    return bt_t'(ns) << BT_FRAC_W;
  endfunction

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #1 clk = ~clk;

  logic            read_slot;
  logic            table_write;
  window_index_t   table_index;
  window_entry_t   table_entry;
  logic            commit;
  window_ns_t      commit_cycle_time;
  window_count_t   commit_count;
  bt_t             commit_base;
  bt_t             guard;
  bt_t             guard_period;
  bt_t             horizon;
  bt_t             next_free;
  logic            table_read;
  window_address_t table_address;
  window_entry_t   read_entry;
  logic            admin_half;
  logic            locked;
  window_view_t    view;
  logic            accepted;
  logic            refused;

  hfg_window_table window_table (
      .clk                     (clk),
      .rst_n                   (rst_n),
      .booker_table_read_slot  (read_slot),
      .regs_table_write        (table_write),
      .regs_table_index        (table_index),
      .regs_table_entry        (table_entry),
      .tracker_table_admin_half(admin_half),
      .tracker_table_locked    (locked),
      .tracker_table_read      (table_read),
      .tracker_table_address   (table_address),
      .table_tracker_entry     (read_entry)
  );

  hfg_window_tracker window_tracker (
      .clk                        (clk),
      .rst_n                      (rst_n),
      .booker_tracker_read_slot   (read_slot),
      .regs_tracker_commit        (commit),
      .regs_tracker_cycle_time    (commit_cycle_time),
      .regs_tracker_count         (commit_count),
      .regs_tracker_base          (commit_base),
      .booker_tracker_guard       (guard),
      .booker_tracker_guard_period(guard_period),
      .booker_tracker_horizon     (horizon),
      .calendar_tracker_next_free (next_free),
      .tracker_table_read         (table_read),
      .tracker_table_address      (table_address),
      .table_tracker_entry        (read_entry),
      .tracker_table_admin_half   (admin_half),
      .tracker_table_locked       (locked),
      .tracker_calendar_view      (view),
      .tracker_calendar_commit    (accepted),
      .tracker_stats_refused      (refused)
  );

  // Read slots every other cycle, as the booker gives them
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) read_slot <= 1'b0;
    else read_slot <= !read_slot;
  end

  // Table as software writes it
  typedef struct {
    longint start;
    longint stop;
  } window_s;

  window_s table_model[$];
  int errors = 0;
  int commits = 0;
  int refusals = 0;
  longint cycle = 0;

  always @(posedge clk) cycle <= cycle + 1;

  // Independent judgement of a table by the rules of the specification
  function automatic bit table_valid(window_s windows[$], int count, longint cycle_time);
    for (int index = 0; index < count; index++) begin
      if (windows[index].start >= windows[index].stop) return 0;
      if (windows[index].stop > cycle_time) return 0;
      if (index > 0 && windows[index].start < windows[index-1].stop) return 0;
    end
    return 1;
  endfunction

  task automatic write_entry(int index, longint start, longint stop);
    @(negedge clk);
    table_write = 1'b1;
    table_index = window_index_t'(index);
    table_entry.start = window_ns_t'(start);
    table_entry.stop = window_ns_t'(stop);
    @(negedge clk);
    table_write = 1'b0;
    @(negedge clk);
  endtask

  // Write the whole admin half, entries past the count too
  task automatic write_table(window_s windows[$]);
    foreach (windows[index]) write_entry(index, windows[index].start, windows[index].stop);
  endtask

  // Start from reset, so the oper half is empty and every commit is checked alone
  task automatic restart();
    @(negedge clk);
    rst_n = 1'b0;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    repeat (3) @(negedge clk);
  endtask

  // Commit a table and compare the answer and its time with the model
  task automatic commit_table(string name, window_s windows[$], int count, longint cycle_time,
                              bit lead_short);
    bit expect_accept;
    bit answered;
    bit was_accepted;
    int waited;
    int limit;
    bit admin_before;
    expect_accept = !lead_short && table_valid(windows, count, cycle_time);
    limit = 2 * ((count > 0) ? count : 1) + 2;
    admin_before = admin_half;
    @(negedge clk);
    commit = 1'b1;
    commit_cycle_time = window_ns_t'(cycle_time);
    commit_count = window_count_t'(count);
    commit_base = bt_of_ns(50_000);
    next_free = lead_short ? bt_of_ns(50_000 + windows[0].start) : bt_of_ns(1_000);

    // Sample at each clock edge, counting from the cycle of the commit pulse
    answered = 0;
    waited = 0;
    while (!answered && waited <= limit + 4) begin
      @(posedge clk);
      if (accepted || refused) begin
        answered = 1;
        was_accepted = accepted;
        if (accepted && refused) begin
          $error("%s: commit both accepted and refused", name);
          errors++;
        end
      end else begin
        waited++;
      end
      @(negedge clk);
      commit = 1'b0;
    end
    commits++;
    if (!answered) begin
      $error("%s: commit not answered within %0d cycles", name, limit + 4);
      errors++;
    end else if (waited > limit) begin
      $error("%s: commit answered after %0d cycles, more than %0d", name, waited, limit);
      errors++;
    end else if (was_accepted != expect_accept) begin
      $error("%s: commit %s, expected %s", name, was_accepted ? "accepted" : "refused",
             expect_accept ? "accepted" : "refused");
      errors++;
    end
    if (answered && !was_accepted) begin
      refusals++;
      repeat (2) @(negedge clk);
      if (locked || admin_half != admin_before || view.current.valid) begin
        $error("%s: a refused commit changed the tables", name);
        errors++;
      end
    end
    $display("[%0d] %s: %0d entries, %s after %0d cycles", cycle, name, count,
             !answered ? "no answer" : was_accepted ? "accepted" : "refused", waited);
  endtask

  // Tightly packed valid table
  function automatic void packed_table(ref window_s windows[$], input longint width,
                                       input longint gap);
    longint at;
    windows.delete();
    at = 0;
    for (int index = 0; index < ENTRIES; index++) begin
      windows.push_back('{start: at, stop: at + width});
      at += width + gap;
    end
  endfunction

  // One case of each rule, then random tables
  initial begin
    window_s windows[$];
    longint cycle_time;
    table_write = 1'b0;
    commit = 1'b0;
    table_index = '0;
    table_entry = '0;
    commit_cycle_time = '0;
    commit_count = '0;
    commit_base = '0;
    guard = bt_of_ns(GUARD_NS);
    guard_period = bt_of_ns(GUARD_NS) + bt_of_ns(3);
    horizon = '0;
    next_free = '0;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    repeat (3) @(negedge clk);

    $display("[%0d] tables that keep the rules", cycle);
    packed_table(windows, 200, 50);
    cycle_time = windows[ENTRIES-1].stop + 100;
    write_table(windows);
    commit_table("four windows", windows, 4, cycle_time, 0);
    restart();
    packed_table(windows, 200, 0);
    cycle_time = windows[ENTRIES-1].stop;
    write_table(windows);
    commit_table("full table, windows touching, last ends at the cycle time", windows, ENTRIES,
                 cycle_time, 0);
    restart();
    commit_table("empty table", windows, 0, 1000, 0);

    $display("[%0d] tables that break a rule", cycle);
    restart();
    packed_table(windows, 200, 50);
    cycle_time = windows[ENTRIES-1].stop;
    windows[1].start = windows[0].stop - 1;
    write_table(windows);
    commit_table("second window overlaps the first", windows, ENTRIES, cycle_time, 0);
    restart();
    packed_table(windows, 200, 50);
    windows[2] = '{start: 10, stop: 20};
    write_table(windows);
    commit_table("third window ahead of the second", windows, ENTRIES, cycle_time, 0);
    restart();
    packed_table(windows, 200, 50);
    write_table(windows);
    commit_table("last window past the cycle time", windows, ENTRIES, windows[ENTRIES-1].stop - 1,
                 0);
    restart();
    packed_table(windows, 200, 50);
    windows[ENTRIES/2].stop = windows[ENTRIES/2].start;
    write_table(windows);
    commit_table("window of no length", windows, ENTRIES, cycle_time, 0);
    restart();
    packed_table(windows, 200, 50);
    windows[3].stop = windows[3].start - 5;
    write_table(windows);
    commit_table("window ending before it starts", windows, ENTRIES, cycle_time, 0);

    $display("[%0d] entries past the count and the commit lead", cycle);
    restart();
    packed_table(windows, 200, 50);
    windows[5] = '{start: 7, stop: 3};
    write_table(windows);
    commit_table("broken entry past the count", windows, 5, windows[4].stop, 0);
    restart();
    packed_table(windows, 200, 50);
    write_table(windows);
    commit_table("first window too close to next-free", windows, 3, cycle_time, 1);

    $display("[%0d] random tables", cycle);
    for (int table_number = 0; table_number < RANDOM_TABLES; table_number++) begin
      int count;
      int fault;
      int victim;
      longint at;
      restart();
      windows.delete();
      at = $urandom_range(0, 30);
      for (int index = 0; index < ENTRIES; index++) begin
        longint width;
        width = $urandom_range(1, 400);
        windows.push_back('{start: at, stop: at + width});
        at += width + $urandom_range(0, 3) * $urandom_range(0, 60);
      end
      count = $urandom_range(1, ENTRIES);
      cycle_time = windows[count-1].stop + $urandom_range(0, 2) * $urandom_range(0, 50);
      fault = $urandom_range(0, 5);
      victim = $urandom_range(0, count - 1);
      case (fault)
        1: if (victim > 0) windows[victim].start = windows[victim-1].stop - $urandom_range(1, 20);
        2: windows[victim].stop = windows[victim].start;
        3: cycle_time = windows[count-1].stop - $urandom_range(1, windows[count-1].stop - 1);
        4: windows[victim].start = windows[victim].stop + $urandom_range(0, 20);
        default: ;
      endcase
      write_table(windows);
      commit_table($sformatf("random table %0d, rule %0d at entry %0d", table_number, fault, victim
                   ), windows, count, cycle_time, 0);
    end

    $display("%0d commits, %0d refused, %0d errors", commits, refusals, errors);
    if (errors != 0) $fatal(1, "window table test failed");
    $display("TEST PASSED");
    $finish;
  end

  initial begin
    #2000000;
    $fatal(1, "time-out");
  end

endmodule
