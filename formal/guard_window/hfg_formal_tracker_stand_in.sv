// Window tracker stand-in
// The guard-window proof reads this module in place of the tracker. Its view of the windows is
// free within the contract that guard_window/tracker proves of the tracker.
module hfg_window_tracker
  import hfg_pkg::*;
  import hfg_booker_pkg::*;
#(
    parameter int unsigned BOOK_NS_W = BT_NS_W
) (
    input  logic            clk,
    input  logic            rst_n,
    input  logic            booker_tracker_read_slot,
    input  logic            regs_tracker_commit,
    input  window_ns_t      regs_tracker_cycle_time,
    input  window_count_t   regs_tracker_count,
    input  bt_t             regs_tracker_base,
    input  bt_t             booker_tracker_guard,
    input  bt_t             booker_tracker_guard_period,
    input  bt_t             booker_tracker_horizon,
    input  bt_t             calendar_tracker_next_free,
    output logic            tracker_table_read,
    output window_address_t tracker_table_address,
    input  window_entry_t   table_tracker_entry,
    output logic            tracker_table_admin_half,
    output logic            tracker_table_locked,
    output window_view_t    tracker_calendar_view,
    output logic            tracker_calendar_commit,
    output logic            tracker_stats_refused
);

  // Free view, commit, advance and table entries, driven from the harness's free inputs
  wire window_view_t                         free_view;
  wire logic                                 free_accept;
  wire logic                                 free_advance;
  wire window_entry_t [WINDOW_ENTRIES-1:0]  free_entries;

  hfg_formal_window_view #(
      .BOOK_NS_W(BOOK_NS_W),
      .CHECK    (1'b0)
  ) view_contract (
      .clk          (clk),
      .rst_n        (rst_n),
      .table_commit (regs_tracker_commit),
      .table_cycle  (regs_tracker_cycle_time),
      .table_count  (regs_tracker_count),
      .table_base   (regs_tracker_base),
      .table_entries(free_entries),
      .guard        (booker_tracker_guard),
      .guard_period (booker_tracker_guard_period),
      .horizon      (booker_tracker_horizon),
      .next_free    (calendar_tracker_next_free),
      .view         (free_view),
      .accept       (free_accept),
      .advance      (free_advance)
  );

  assign tracker_calendar_view = free_view;
  assign tracker_calendar_commit = free_accept;
  assign tracker_table_read = 1'b0;
  assign tracker_table_address = '0;
  assign tracker_table_admin_half = 1'b1;
  assign tracker_table_locked = 1'b0;
  assign tracker_stats_refused = 1'b0;

endmodule
