// Guarded window property of the formal proofs
module hfg_formal_props_windows
  import hfg_pkg::*;
  import hfg_booker_pkg::*;
#(
    parameter int unsigned BOOK_NS_W = BT_NS_W
) (
    input logic           clk,
    input logic           rst_n,
    input bt_t            time_booker_period,
    input config_t        regs_booker_config,
    input logic           regs_booker_window_write,
    input window_write_t  regs_booker_window_write_data,
    input logic           regs_booker_window_commit,
    input window_commit_t regs_booker_window_commit_data
);

  localparam longint unsigned BT_NS = longint'(1) << BT_FRAC_W;

  // Table as the checker keeps it: base and cycle in booking time units
  typedef struct {
    bit            valid;
    longint        base;
    longint        cycle;
    int unsigned   count;
    window_entry_t entry[WINDOW_ENTRIES];
  } table_t;

  localparam int unsigned BOOK_W = BOOK_NS_W + BT_FRAC_W;

  // Windows read last, each with the guard band and period it was read with: the three the
  // tracker holds and one it may have passed while a step was under way
  localparam int unsigned READS = 4;

  typedef struct {
    bit     valid[READS];
    bt_t    start[READS];
    longint guard[READS];
  } reads_t;

  // Return the guard of the window starting at a time: the one it was read with, or the one
  // in force when it was not read lately
  function automatic longint guard_of(reads_t reads, bt_t start, longint guard_now);
    for (int unsigned index = 0; index < READS; index++) begin
      if (reads.valid[index] && distance(reads.start[index], start) == 0) begin
        return reads.guard[index];
      end
    end
    return guard_now;
  endfunction

  // Signed distance from b to a in booking time, wrap-aware over the booking width
  function automatic longint distance(bt_t a, bt_t b);
    longint difference;
    difference = longint'(a - b) << (64 - BOOK_W);
    return difference >>> (64 - BOOK_W);
  endfunction

  // Floor division for a signed numerator and a positive divisor
  function automatic longint floor_div(longint numerator, longint divisor);
    longint quotient;
    quotient = numerator / divisor;
    if (numerator < 0 && quotient * divisor != numerator) begin
      quotient = quotient - 1;
    end
    return quotient;
  endfunction

  // Return 1 when the booking [start, finish) keeps clear of every window of the table that
  // counts: all of them, or those starting before the switch time when limit is set
  function automatic bit clear_of(table_t windows, bt_t start, bt_t finish, reads_t reads,
                                  longint guard_now, bit limit, bt_t switch_time);
    longint offset;
    longint first;
    longint window_start;
    longint window_stop;
    longint start_at;
    longint finish_at;
    longint guard;
    if (!windows.valid || windows.count == 0 || windows.cycle == 0) begin
      return 1'b1;
    end
    start_at = distance(start, bt_t'(windows.base));
    finish_at = distance(finish, bt_t'(windows.base));
    first = floor_div(start_at, windows.cycle);
    for (longint cycle = first - 1; cycle <= first + 1; cycle++) begin
      for (int unsigned index = 0; index < windows.count; index++) begin
        if (cycle >= 0) begin
          offset = cycle * windows.cycle;
          window_start = offset + longint'(windows.entry[index].start) * BT_NS;
          window_stop = offset + longint'(windows.entry[index].stop) * BT_NS;
          guard = guard_of(reads, bt_t'(windows.base + window_start), guard_now);
          if (!limit || window_start < distance(switch_time, bt_t'(windows.base))) begin
            if (!(finish_at <= window_start - guard || start_at >= window_stop)) begin
              return 1'b0;
            end
          end
        end
      end
    end
    return 1'b1;
  endfunction

  for (genvar port = 0; port < NUM_PORTS; port++) begin : g_port
    window_entry_t admin_q     [WINDOW_ENTRIES];
    table_t        asked_q;
    table_t        old_q;
    table_t        new_q;
    logic          push;
    logic          best_effort;
    departure_t    departure;
    fine_t         finish;
    bt_t           finish_bt;
    longint        guard;
    longint        guard_q;
    longint        guard_read_q;
    reads_t        reads_q;
    bit            clear;

    // Keep the admin entries, the table asked for and the tables in force
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        old_q.valid   <= 1'b0;
        new_q.valid   <= 1'b0;
        asked_q.valid <= 1'b0;
      end else begin
        if (regs_booker_window_write && regs_booker_window_write_data.port == port_t'(port)) begin
          admin_q[regs_booker_window_write_data.index] <= regs_booker_window_write_data.entry;
        end
        if (regs_booker_window_commit && regs_booker_window_commit_data.port == port_t'(port)) begin
          asked_q.valid <= 1'b1;
          asked_q.base  <= longint'(regs_booker_window_commit_data.base);
          asked_q.cycle <= longint'(regs_booker_window_commit_data.cycle_time) * BT_NS;
          asked_q.count <= int'(regs_booker_window_commit_data.count);
          asked_q.entry <= admin_q;
        end
        if (g_calendar[port].committed) begin
          old_q <= new_q;
          new_q <= asked_q;
        end
      end
    end

    assign push = g_calendar[port].calendar.push;
    assign departure = g_calendar[port].calendar.departure;
    assign best_effort = !departure.protect;
    assign finish = g_calendar[port].calendar.book_tail ? g_calendar[port].calendar.tail_finish :
        g_calendar[port].calendar.header_finish;
    assign finish_bt = finish[FINE_W-1-:BT_W] + bt_t'(finish[RESIDUE_W-1:0] != '0);
    assign guard = longint'(latency_to_bt(
        regs_booker_config.guard_band
    )) + longint'(time_booker_period);

    // Note the guard band and period of each window as the tracker reads it, which it takes
    // from the settings of two cycles before the entry arrives
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        guard_q <= 0;
        guard_read_q <= 0;
        for (int unsigned index = 0; index < READS; index++) begin
          reads_q.valid[index] <= 1'b0;
        end
      end else begin
        guard_q <= guard;
        guard_read_q <= guard_q;
        if (g_calendar[port].window_tracker.fetch_keep) begin
          for (int unsigned index = 1; index < READS; index++) begin
            reads_q.valid[index] <= reads_q.valid[index-1];
            reads_q.start[index] <= reads_q.start[index-1];
            reads_q.guard[index] <= reads_q.guard[index-1];
          end
          reads_q.valid[0] <= 1'b1;
          reads_q.start[0] <= g_calendar[port].window_tracker.fetched.start;
          reads_q.guard[0] <= guard_read_q;
        end
      end
    end

    assign clear = clear_of(
        new_q, departure.start, finish_bt, reads_q, guard, 1'b0, '0
    ) && clear_of(
        old_q, departure.start, finish_bt, reads_q, guard, new_q.valid, bt_t'(new_q.base)
    );

    // No best-effort frame enters a guarded window
    best_effort_clear_of_windows :
    assert property (@(posedge clk) disable iff (!rst_n) push && best_effort |-> clear)
    else
      $error(
          "port %0d: best-effort booking %h to %h enters a guarded window",
          port,
          $sampled(
              departure.start
          ),
          $sampled(
              finish_bt
          )
      );
  end

endmodule
