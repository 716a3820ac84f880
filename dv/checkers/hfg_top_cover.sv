// Top-level cover points
module hfg_top_cover
  import hfg_pkg::*;
  import hfg_regs_pkg::*;
(
    input logic                              clk,
    input logic                              rst_n,
    input logic                              reset_core_n,
    input logic              [NUM_PORTS-1:0] rx_tvalid,
    input logic              [NUM_PORTS-1:0] tx_tvalid,
    input logic                              apb_psel,
    input logic                              pon_req_valid,
    input logic                              pon_req_ready,
    input classifier_event_t [NUM_PORTS-1:0] class_stats_event,
    input buffer_event_t     [NUM_PORTS-1:0] buffer_stats_event,
    input mode_event_t       [NUM_PORTS-1:0] mode_stats_event,
    input booker_event_t     [NUM_PORTS-1:0] booker_stats_event,
    input launcher_event_t   [NUM_PORTS-1:0] launch_stats_event,
    input logic                              mode_booker_header_valid,
    input book_req_t                         mode_booker_header,
    input logic              [NUM_PORTS-1:0] booker_launch_valid,
    input logic              [NUM_PORTS-1:0] launch_booker_ready,
    input logic                              regs_time_tod_step,
    input logic                              regs_time_tod_load,
    input freq_t                             regs_time_freq,
    input tod_t                              time_tod,
    input logic                              pon_stats_late,
    input logic                              pon_stats_skip,
    input logic                              pon_regs_commit_refused,
    input error_bits_t                       error_set
);

  localparam freq_t FREQ_PLUS_200_PPM = freq_t'(219_902_326);
  localparam int unsigned JUMBO_BYTES = 1519;
  localparam int unsigned CT_SENDERS = 5;
  localparam int unsigned CT_ROUND_CYCLES = 16;

  // Collect the per-port state that the design keeps inside its units
  logic [NUM_PORTS-1:0] launch_waiting;
  logic [NUM_PORTS-1:0] launch_stomp_sent;
  logic [NUM_PORTS-1:0] launch_stomp_dry;
  logic [NUM_PORTS-1:0] launch_stomp_empty;
  logic [NUM_PORTS-1:0] protected_queue_full;
  logic [NUM_PORTS-1:0] best_effort_queue_full;
  logic [NUM_PORTS-1:0] departure_queue_full;
  logic [NUM_PORTS-1:0] header_queue_overflow;
  logic [NUM_PORTS-1:0] jumbo_deferred;
  logic [NUM_PORTS-1:0] jumbo_dropped;
  logic [NUM_PORTS-1:0] table_switch;
  logic [NUM_PORTS-1:0] booking_push;

  for (genvar port = 0; port < NUM_PORTS; port++) begin : g_port
    assign launch_waiting[port] = u_launcher.g_port[port].launch_port.head_valid;
    // Take the last and stomp marks from the output stage, because a beat that ends a dry or
    // empty tap gets both marks there and not in the launch port's own beat.
    assign launch_stomp_sent[port] = u_launcher.g_port[port].launch_port.go &&
        u_launcher.g_port[port].launch_port.insert.last_out &&
        u_launcher.g_port[port].launch_port.insert.stomp_out;
    assign launch_stomp_dry[port] = u_launcher.g_port[port].launch_port.go_dry;
    assign launch_stomp_empty[port] = u_launcher.g_port[port].launch_port.go_empty;
    assign protected_queue_full[port] = !u_booker.g_calendar[port].calendar.protected_space;
    assign best_effort_queue_full[port] = !u_booker.g_calendar[port].calendar.best_effort_space;
    assign departure_queue_full[port] = !u_booker.g_calendar[port].calendar.departure_space;
    assign header_queue_overflow[port] = u_classifier.g_port[port].u_queue.push_overflow;
    assign jumbo_deferred[port] = u_booker.g_calendar[port].calendar.tail_hold &&
        u_booker.g_calendar[port].calendar.payload_q.length >= frame_len_t'(JUMBO_BYTES);
    assign jumbo_dropped[port] = u_booker.g_calendar[port].calendar.gap_drop &&
        u_booker.g_calendar[port].calendar.payload_q.length >= frame_len_t'(JUMBO_BYTES);
    assign table_switch[port] = u_booker.g_calendar[port].window_tracker.switch_now ||
        u_booker.g_calendar[port].window_tracker.fetch_switch;
    assign booking_push[port] = u_booker.g_calendar[port].calendar.push;
  end

  // Mark a read slot given to a reader that does not own the bank
  logic [NUM_BANKS-1:0] slot_borrowed;

  for (genvar bank = 0; bank < NUM_BANKS; bank++) begin : g_bank
    logic [NUM_PORTS-1:0] priority_mask;
    logic [NUM_PORTS-1:0] owner_mask;
    assign priority_mask = u_cell_buffer.u_banks.priority_q[bank];
    assign owner_mask = priority_mask & (~priority_mask + 1'b1);
    assign slot_borrowed[bank] = u_cell_buffer.u_banks.phase_q &&
        u_cell_buffer.u_banks.read_valid[bank] &&
        ((u_cell_buffer.u_banks.read_choice[bank] & ~owner_mask) != '0);
  end

  // Follow booked departures across a table switch
  logic [NUM_PORTS-1:0] switched_with_bookings_q;

  always_ff @(posedge clk or negedge reset_core_n) begin
    if (!reset_core_n) begin
      switched_with_bookings_q <= '0;
    end else begin
      switched_with_bookings_q <= switched_with_bookings_q |
          (table_switch & (booker_launch_valid | launch_waiting));
    end
  end

  // Count the ingress ports that asked one egress for cut-through in the last round
  logic [NUM_PORTS-1:0][NUM_PORTS-1:0] ct_recent_q;
  logic [NUM_PORTS-1:0][NUM_PORTS-1:0][$clog2(CT_ROUND_CYCLES+1)-1:0] ct_age_q;
  int unsigned ct_senders[NUM_PORTS];

  always_ff @(posedge clk or negedge reset_core_n) begin
    if (!reset_core_n) begin
      ct_recent_q <= '0;
      ct_age_q <= '0;
    end else begin
      for (int egress = 0; egress < NUM_PORTS; egress++) begin
        for (int ingress = 0; ingress < NUM_PORTS; ingress++) begin
          if (mode_booker_header_valid && mode_booker_header.header &&
              mode_booker_header.egress == port_t'(egress) &&
              mode_booker_header.ingress == port_t'(ingress)) begin
            ct_recent_q[egress][ingress] <= 1'b1;
            ct_age_q[egress][ingress] <= '0;
          end else if (ct_recent_q[egress][ingress]) begin
            ct_age_q[egress][ingress] <= ct_age_q[egress][ingress] + 1'b1;
            if (ct_age_q[egress][ingress] == CT_ROUND_CYCLES - 1)
              ct_recent_q[egress][ingress] <= 1'b0;
          end
        end
      end
    end
  end

  always_comb begin
    for (int egress = 0; egress < NUM_PORTS; egress++)
    ct_senders[egress] = $countones(ct_recent_q[egress]);
  end

  logic five_ct_to_one;

  always_comb begin
    five_ct_to_one = 1'b0;
    for (int egress = 0; egress < NUM_PORTS; egress++)
    if (ct_senders[egress] >= CT_SENDERS) five_ct_to_one = 1'b1;
  end

  // Sum the per-port events
  classifier_event_t class_any;
  buffer_event_t     buffer_any;
  mode_event_t       mode_any;
  booker_event_t     booker_any;
  launcher_event_t   launch_any;

  always_comb begin
    class_any  = '0;
    buffer_any = '0;
    mode_any   = '0;
    booker_any = '0;
    launch_any = '0;
    for (int port = 0; port < NUM_PORTS; port++) begin
      class_any  = class_any | class_stats_event[port];
      buffer_any = buffer_any | buffer_stats_event[port];
      mode_any   = mode_any | mode_stats_event[port];
      booker_any = booker_any | booker_stats_event[port];
      launch_any = launch_any | launch_stats_event[port];
    end
  end

  logic traffic;
  logic booked;

  assign traffic = (rx_tvalid != '0) || (tx_tvalid != '0) || (booker_launch_valid != '0);
  assign booked  = (booker_launch_valid != '0) || (launch_waiting != '0);

  // Outcomes and drop reasons
  default clocking @(posedge clk);
  endclocking
  default disable iff (!reset_core_n); drop_admit :
  cover property (class_any.admit_drop);
  drop_lookup_miss :
  cover property (class_any.lookup_miss);
  drop_flow :
  cover property (class_any.flow_drop);
  drop_runt_early :
  cover property (class_any.runt_drop);
  drop_runt_tail :
  cover property (mode_any.runt_drop);
  drop_fcs :
  cover property (mode_any.fcs_drop);
  drop_oversize :
  cover property (mode_any.oversize_drop);
  drop_reserve :
  cover property (mode_any.reserve_drop);
  drop_disabled :
  cover property (mode_any.disabled_drop);
  drop_no_cell :
  cover property (buffer_any.no_cell_drop);
  drop_queue_full :
  cover property (booker_any.queue_full_drop);
  drop_no_gap :
  cover property (booker_any.no_gap_drop);
  drop_late :
  cover property (launch_any.late_drop);
  drop_ct_bad_tail :
  cover property (launch_any.ct_bad_tail_drop);
  outcome_ct :
  cover property (mode_any.cut_through);
  outcome_sf :
  cover property (mode_any.store_forward);
  outcome_stomp :
  cover property (launch_any.stomp);
  outcome_tap_fault :
  cover property (buffer_any.tap_fault);
  outcome_late_start :
  cover property (launch_any.late_launch);

  // Sticky errors
  error_late_launch :
  cover property (error_set.late_launch);
  error_commit_refused :
  cover property (error_set.commit_refused);
  error_tap_fault :
  cover property (error_set.tap_fault);
  error_no_cell :
  cover property (error_set.no_cell);
  error_apb :
  cover property (error_set.apb_error);
  error_convert_range :
  cover property (error_set.convert_range);
  error_pon_refused :
  cover property (error_set.pon_commit_refused);

  // Queues full
  full_protected_requests :
  cover property (protected_queue_full != '0);
  full_best_effort_requests :
  cover property (best_effort_queue_full != '0);
  full_departures :
  cover property (departure_queue_full != '0);
  release_backlog :
  cover property (u_mode_select.release_queue.queue_count >= 4);
  full_launcher :
  cover property ((booker_launch_valid & ~launch_booker_ready) != '0);
  full_header_queue :
  cover property (header_queue_overflow != '0);

  // Cut-through
  ct_stomp_after_head :
  cover property (launch_stomp_sent != '0);
  ct_stomp_tap_dry :
  cover property ((launch_stomp_sent & launch_stomp_dry) != '0);
  ct_stomp_tap_empty :
  cover property ((launch_stomp_sent & launch_stomp_empty) != '0);
  ct_five_to_one :
  cover property (five_ct_to_one);
  read_slot_borrowed :
  cover property (slot_borrowed != '0);

  // Windows and commits
  window_jumbo_deferred :
  cover property (jumbo_deferred != '0);
  window_jumbo_dropped :
  cover property (jumbo_dropped != '0);
  window_switch_booked :
  cover property ((switched_with_bookings_q & booking_push) != '0);
  window_commit_refused :
  cover property (booker_any.commit_refused);
  pon_commit_refused :
  cover property (pon_regs_commit_refused);

  // Time
  booked_over_rollover :
  cover property (booked && time_tod.sec == $past(
      time_tod.sec
  ) + 1'b1 && !$past(
      regs_time_tod_load
  ) && !$past(
      regs_time_tod_step
  ));
  booked_over_step :
  cover property (regs_time_tod_step && booked);
  freq_top_in_flight :
  cover property (regs_time_freq >= FREQ_PLUS_200_PPM && traffic);
  freq_bottom_in_flight :
  cover property (regs_time_freq <= -FREQ_PLUS_200_PPM && traffic);

  // PON requests
  pon_late :
  cover property (pon_stats_late);
  pon_skipped :
  cover property (pon_stats_skip);
  pon_held :
  cover property (pon_req_valid && !pon_req_ready);

  // Reset
  reset_mid_traffic :
  cover property (@(posedge clk) disable iff (1'b0) !rst_n && $past(rst_n) && $past(traffic));
  apb_first_cycle :
  cover property (@(posedge clk) disable iff (1'b0) reset_core_n && !$past(
      reset_core_n
  ) && apb_psel);
  rx_first_cycle :
  cover property (@(posedge clk) disable iff (1'b0) reset_core_n && !$past(
      reset_core_n
  ) && rx_tvalid != '0);

endmodule
