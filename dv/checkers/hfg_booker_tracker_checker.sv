// Window tracker checker
module hfg_booker_tracker_checker
  import hfg_pkg::*;
  import hfg_booker_pkg::*;
#(
    parameter int unsigned BOOK_NS_W = BT_NS_W
) (
    input logic                               clk,
    input logic                               rst_n,
    input logic                               booker_tracker_read_slot,
    input logic                               tracker_table_read,
    input window_address_t                    tracker_table_address,
    input logic                               tracker_table_admin_half,
    input logic                               tracker_table_locked,
    input logic                               commit_start,
    input logic                               commit_accept,
    input logic                               commit_refuse,
    input logic            [             1:0] commit_state_q,
    input logic                               armed_q,
    input window_count_t                      oper_count_q,
    input logic            [             1:0] filled_q,
    input bt_t             [WINDOW_SLOTS-1:0] slot_start,
    input bt_t             [WINDOW_SLOTS-1:0] slot_stop,
    input logic                               passed_valid_q,
    input bt_t                                passed_stop_q,
    input bt_t                                horizon_q,
    input window_view_t                       tracker_calendar_view
);

  localparam int unsigned BOOK_W = BOOK_NS_W + BT_FRAC_W;

  // Check only after the first reset, because the design starts from unknown values
  bit reset_seen;
  always @(posedge clk or negedge rst_n) begin
    if (rst_n === 1'b0) reset_seen <= 1'b1;
  end

  // The walk reads one admin entry every other cycle
  localparam int unsigned COMMIT_CYCLES = 2 * WINDOW_ENTRIES + 2;

  // Windows come in order and never overlap
  for (genvar slot = 0; slot + 1 < WINDOW_SLOTS; slot++) begin : g_order
    windows_in_order :
    assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) 32'(filled_q) > slot + 1 |-> !book_before(
        BOOK_W, slot_start[slot+1], slot_stop[slot]
    ))
    else
      $error(
          "window %0d starts at %h before window %0d ends at %h",
          slot + 1,
          $sampled(
              slot_start[slot+1]
          ),
          slot,
          $sampled(
              slot_stop[slot]
          )
      );
  end

  windows_open :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) filled_q != '0 |-> book_before(
      BOOK_W, slot_start[0], slot_stop[0]
  ))
  else $error("window at %h has no length", $sampled(slot_start[0]));

  passed_before_current :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      passed_valid_q && filled_q != '0 |-> !book_before(
      BOOK_W, slot_start[0], passed_stop_q
  ))
  else $error("current window starts before the end of the window passed");

  // The window passed lies behind the horizon, which never moves back
  passed_behind_horizon :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) passed_valid_q |-> !book_before(
      BOOK_W, horizon_q, passed_stop_q
  ))
  else
    $error(
        "window passed at %h ahead of the horizon %h", $sampled(passed_stop_q), $sampled(horizon_q)
    );

  // One table read per two cycles, in read slots
  reads_in_slots :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      tracker_table_read |-> booker_tracker_read_slot)
  else $error("tracker read outside a read slot");

  // Read the admin half only while it is closed to writes
  admin_read_locked :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      tracker_table_read && (tracker_table_address[WINDOW_ADDRESS_W-1] == tracker_table_admin_half)
      |-> tracker_table_locked)
  else $error("admin half read while it takes writes");

  // Commits are answered within a few cycles, and windows are withheld meanwhile
  commit_answered :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      commit_start |-> ##[1:COMMIT_CYCLES] (commit_accept || commit_refuse))
  else $error("commit not answered within %0d cycles", COMMIT_CYCLES);

  windows_withheld :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      commit_state_q != '0 |-> !tracker_calendar_view.ready)
  else $error("windows offered while a commit is checked");

  armed_has_windows :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) armed_q |-> oper_count_q != '0)
  else $error("switch pending on an empty table");

  view_known :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) !$isunknown(
      {
        tracker_calendar_view.ready,
        tracker_calendar_view.current.valid,
        tracker_calendar_view.next.valid,
        tracker_table_read
      }
  ))
  else $error("window tracker control unknown");

endmodule

bind hfg_window_tracker hfg_booker_tracker_checker #(
    .BOOK_NS_W(BOOK_NS_W)
) tracker_checker (
    .clk                     (clk),
    .rst_n                   (rst_n),
    .booker_tracker_read_slot(booker_tracker_read_slot),
    .tracker_table_read      (tracker_table_read),
    .tracker_table_address   (tracker_table_address),
    .tracker_table_admin_half(tracker_table_admin_half),
    .tracker_table_locked    (tracker_table_locked),
    .commit_start            (commit_start),
    .commit_accept           (commit_accept),
    .commit_refuse           (commit_refuse),
    .commit_state_q          (commit_state_q),
    .armed_q                 (armed_q),
    .oper_count_q            (oper_count_q),
    .filled_q                (filled_q),
    .slot_start              ({slot_q[2].start, slot_q[1].start, slot_q[0].start}),
    .slot_stop               ({slot_q[2].stop, slot_q[1].stop, slot_q[0].stop}),
    .passed_valid_q          (passed_valid_q),
    .passed_stop_q           (passed_stop_q),
    .horizon_q               (horizon_q),
    .tracker_calendar_view   (tracker_calendar_view)
);
