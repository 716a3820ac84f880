Highlander-FHGW test plan
=========================

The block is verified at the top level by one testbench (``dv/tb``) that drives every MAC, APB and
PON port, predicts each frame's outcome, departure and counters with its transaction-level model,
and compares them with what leaves the block. The hardest units also have testbenches of their own
(``dv/unit``). Bound checker modules (``dv/checkers``) hold the assertions, and they are on in every
top-level test. The test names below are the rows of ``dv/tests.list``.

Running the tests
-----------------

``make test`` runs every row of ``dv/tests.list`` once in the simulator. ``make test SIM=listed``
runs the rows with a random start state (``random_init``) in the simulator and every other row in
Verilator, which also collects line, branch and cover point data. ``make coverage`` merges that
data when the test run of the same ``OUT`` left it, and runs the tests itself otherwise.

``make coverage`` fails when any of these holds:

* fewer than 90 % of the RTL's lines or fewer than 90 % of its branches are covered,
* a cover point below has no hit,
* a test that it counts did not pass or left no data.

It prints every cover point with its hit count. The testbenches, checkers and RAM models are
excluded in ``dv/coverage.vlt``, and every exclusion there gives its reason. Tests listed in
``dv/known_failing.list`` are not counted.

Features
--------

Each feature of the specification (Highlander-FHGW interface specification) is exercised by the
tests in its row. The cover points are described under Cover points.

.. list-table::
   :header-rows: 1
   :widths: 30 40 30

   * - Feature (specification section)
     - Tests
     - Cover points
   * - Store-and-forward, every frame kind and size (Store-and-forward)
     - ``top_sf_pair``, ``small_sf_pair``, ``top_random_1``, ``top_random_2``
     - ``outcome_sf``
   * - Cut-through and its first-byte latency (Cut-through)
     - ``top_ct_pair``, ``top_latency``, ``small_latency``, ``top_ct_rates``
     - ``outcome_ct``
   * - Cut-through of a jumbo frame with both TX MAC variants (Cut-through)
     - ``top_ct_jumbo``
     - ``outcome_ct``
   * - Two tap readers of one ingress (Cut-through)
     - ``top_ct_second_tap``
     - ``outcome_ct``
   * - Frame outcomes and their counters (Outcomes)
     - ``top_drops``, ``small_drops``, ``top_runts``, ``top_reserve``, ``top_no_cell``
     - ``drop_*``, ``outcome_*``
   * - Admission of at most eight frames in flight (Admission)
     - ``top_runts``, ``rx_admit_unit``, ``top_admit_fill``, ``top_drop_storm``,
       ``formal_admit_hold``, ``top_admit_hold``, ``formal_free_race``, ``cell_buffer_late_tails``
     - ``drop_admit``
   * - Parsing of tags, EtherType and PTP event messages (Parsing)
     - ``top_sf_pair``, ``top_correction``, ``top_sync_load``
     -
   * - Flow lookup and flow table rewrites under traffic (Flow lookup)
     - ``top_flow_commit``, ``top_flow_key_commit``, ``small_flow_commit``
     - ``drop_lookup_miss``
   * - Mode selection and the protected reserve (Mode selection)
     - ``top_reserve``, ``top_drops``, ``top_class_table_toggle``
     - ``drop_reserve``, ``drop_disabled``
   * - No cut-through offer behind a frame of the same ingress and egress that waits for its
       booking (Mode selection)
     - ``top_ct_behind_stored``, ``small_ct_behind_stored``, ``top_tx_stall``, every top-level test
       through ``offer_behind_stored``, ``booker_unit``
     -
   * - Booking rules, requests and grants (Booking)
     - ``booker_unit``, ``top_five_to_one``, ``top_random_1``, ``top_booking_freq_change``,
       ``top_booking_overhead_change``
     - ``ct_five_to_one``
   * - Request and departure queues (Queues)
     - ``top_tx_stall``, ``booker_unit``
     - ``full_*``, ``drop_queue_full``
   * - Protected windows, guard band and deferral (Protected windows)
     - ``top_window_jumbo``, ``top_latency_windows``, ``small_latency_windows``, ``windows_unit``,
       ``top_guard_band_change``
     - ``window_jumbo_deferred``, ``window_jumbo_dropped``, ``drop_no_gap``
   * - Window table commits and switches (Protected windows)
     - ``top_window_switch``, ``top_window_switch_booked``, ``top_window_switch_pending``,
       ``top_window_faults``
     - ``window_switch_booked``, ``window_commit_refused``, ``error_commit_refused``
   * - Line-rate reading from the banks (Line-rate reading)
     - ``top_line_rate``, ``top_same_bank``, ``top_full_load``, ``cell_buffer_line_rate``,
       ``cell_buffer_read_skew``, ``cell_buffer_read_same_bank``, ``cell_buffer_read_bank_bound``
     - ``read_slot_borrowed``
   * - Launch, pacing and late launches (Launch)
     - ``top_latency_variation``, ``top_tx_stall``, ``top_drop_late``, ``launcher_unit``,
       ``top_ct_fast_egress``
     - ``outcome_late_start``, ``drop_late``
   * - correctionField update (correctionField)
     - ``top_correction``, ``small_correction``, ``top_sync_load``
     -
   * - Time base, frequency word and scaled byte times (Time base)
     - ``top_correction``, ``regs_unit``, ``regs_incr_limit``, ``regs_tod_load_trimmed``
     - ``freq_top_in_flight``, ``freq_bottom_in_flight``
   * - ToD rollover, load and step (Time base)
     - ``top_window_rollover``, ``top_window_step``
     - ``booked_over_rollover``, ``booked_over_step``
   * - Snapshot and conversion (Time base)
     - ``top_window_rollover``, ``top_time_range``
     - ``error_convert_range``
   * - PON burst scheduler and grant requests (PON burst scheduler)
     - ``top_pon``, ``small_pon``, ``pon_unit``, ``pon_unit_one``
     - ``pon_late``, ``pon_skipped``, ``pon_held``
   * - PON commit of a base time out of range (Commit)
     - ``top_time_range``
     - ``pon_commit_refused``, ``error_pon_refused``
   * - Registers, strobes, PSLVERR and the interrupt (Registers)
     - ``top_regs``, ``small_regs``, ``regs_unit``, ``regs_unit_formal``, ``regs_byte_lanes``
     - ``error_apb``
   * - Reset in mid-traffic and the first cycle after reset (Clock and reset)
     - ``top_reset``, ``small_reset``, ``top_resets``, ``rx_admit_unit``
     - ``reset_mid_traffic``, ``apb_first_cycle``, ``rx_first_cycle``
   * - Random start state (Clock and reset)
     - ``top_random_init``, ``top_resets``
     -

Corner cases
------------

.. list-table::
   :header-rows: 1
   :widths: 40 30 30

   * - Case
     - Tests
     - Cover points
   * - A cut-through frame stomped after its head has left, on a bad FCS or a tap that runs dry
     - ``top_stomp``, ``top_ct_abandon``
     - ``ct_stomp_after_head``, ``outcome_stomp``
   * - A cut-through frame with a bad FCS dropped before its launch
     - ``top_ct_abandon``
     - ``drop_ct_bad_tail``
   * - A TX MAC that stops in the middle of traffic, so queues fill and the tap faults
     - ``top_tx_stall``
     - ``full_*``, ``outcome_tap_fault``, ``error_tap_fault``
   * - A cut-through jumbo frame whose TX MAC stops in mid-frame while its ingress keeps receiving,
       so the tap faults and the frame leaves cut short and stomped, then a cut-through frame from
       an ingress MAC that idles in most cycles, so the tap runs dry. Then twelve rounds in which
       the TX MAC holds a cut-through frame that is cut at its ``MAX_LEN``, so a long cut-through
       frame behind it attaches late and launches with its first beat while its tap faults. The
       stall grows by one cycle in each round, so the long frame is dropped, stomped after its
       first or second beat, or sent whole.
     - ``top_tap_fault``
     - ``outcome_tap_fault``, ``error_tap_fault``, ``outcome_stomp``, ``ct_stomp_tap_dry``,
       ``ct_stomp_tap_empty``
   * - A best-effort frame booked behind a launch that the TX MAC holds, until its guard limit before
       a window has passed
     - ``top_drop_late``
     - ``drop_late``, ``outcome_late_start``
   * - Jumbo and short best-effort frames from every port dropped at the full queue of a stopped TX
       MAC, faster than the cell buffer frees their cells, with every admission credit on time
     - ``top_dropped_burst``
     - ``release_backlog``, ``drop_queue_full``
   * - Protected jumbo frames to a stopped TX MAC until the buffer has no free cell
     - ``top_no_cell``
     - ``drop_no_cell``, ``error_no_cell``
   * - Short frames with a complete key back to back, so that good frames behind them overflow the
       header records and are counted as lookup misses
     - ``top_header_queue``
     - ``full_header_queue``, ``drop_lookup_miss``
   * - Jumbo frames from every port dropped together at a stopped TX MAC, with short frames and
       fragments behind them, and no frame overflowing staging
     - ``top_staging_overflow``
     - ``release_backlog``, ``drop_queue_full``
   * - Jumbo frames from every port dropped at once at the full queue of a stopped TX MAC, in rounds
       with more short frames dropped behind each, while 64-byte frames run between the other
       ports, with every refusal, drop and free-cell level predicted
     - ``top_drop_storm``, ``small_drop_storm``
     - ``release_backlog``, ``drop_queue_full``, ``drop_admit``
   * - A booking that spans a seconds rollover of the ToD
     - ``top_window_rollover``, ``top_tod_rollover``
     - ``booked_over_rollover``
   * - A booking that spans a phase step of the ToD
     - ``top_window_step``
     - ``booked_over_step``
   * - A jumbo best-effort frame just before a window, deferred past it and dropped for want of a gap
     - ``top_window_jumbo``
     - ``window_jumbo_deferred``, ``window_jumbo_dropped``
   * - Five ports cutting through to one egress at once
     - ``top_five_to_one``
     - ``ct_five_to_one``
   * - An admin-table switch with frames booked on both sides of it
     - ``top_window_switch``, ``top_window_switch_booked``
     - ``window_switch_booked``
   * - Eight ports to one egress with every frame in one start bank
     - ``top_same_bank``
     - ``read_slot_borrowed``
   * - The frequency word at both ends of its range with frames in flight
     - ``top_correction``
     - ``freq_top_in_flight``, ``freq_bottom_in_flight``
   * - A reset in mid-traffic, then an access on APB and on every RX port in the first cycle after it
     - ``top_reset``, ``top_resets``
     - ``reset_mid_traffic``, ``apb_first_cycle``, ``rx_first_cycle``
   * - Runts with and without a complete flow key, and runt bursts that fill admission
     - ``top_runts``, ``top_drops``
     - ``drop_runt_early``, ``drop_runt_tail``, ``drop_admit``
   * - PON requests that are late or skipped under OLT backpressure
     - ``top_pon``
     - ``pon_late``, ``pon_skipped``, ``pon_held``
   * - A protected cut-through frame behind a stored frame of its ingress and egress, across the
       span from that frame's tail to its booking, including a best-effort booking held by a window
     - ``top_ct_behind_stored``, ``small_ct_behind_stored``
     - ``outcome_sf``
   * - Formal build, a near-empty free list and frequency word changes, so last chunks wait for a
       cell after the hold, with every admission replayed
     - ``formal_admit_hold``, ``top_admit_hold``
     -
   * - Formal build, both ports storing 257- to 300-byte frames in step at line rate into an
       egress at 1.5 times the byte time, so the free list sits at zero or one cell and both
       writers miss the slots of their second cells for want of a spare, with every admission
       replayed and every context freed within its bound
     - ``formal_free_race``
     -
   * - Tail records held while a port stores 16 frames
     - ``cell_buffer_late_tails``
     -
   * - ``TIME_INCR_FRAC`` and ``PORT_BYTE_TIME_LO`` written one byte lane at a time, then taken
     - ``regs_byte_lanes``
     -
   * - The largest increment below saturation (``I`` = 2^44 - 240) and the saturated one
     - ``regs_incr_limit``
     -
   * - ToD loads and steps at +200 ppm, where a load clears the ToD bits below 2^-32 ns
     - ``regs_tod_load_trimmed``
     -
   * - An egress byte time of 0.884 x 0.32 ns, so beat 1 of a cut-through frame leaves in the cycle
       after the launch
     - ``top_ct_fast_egress``
     - ``outcome_ct``
   * - ``CLASS_TABLE`` written in the cycle in which a frame samples it and in the cycle before
     - ``top_class_table_toggle``
     - ``outcome_ct``, ``outcome_sf``
   * - Stored frames booked while the scaled byte times switch, and while ``PORT_CTRL.overhead``
       is rewritten between 20 and 24 bytes
     - ``top_booking_freq_change``, ``top_booking_overhead_change``
     -
   * - ``GUARD_BAND`` raised after a commit, with a best-effort booking just clear of a window
       read under the old band
     - ``top_guard_band_change``
     -

Cover points
------------

The cover points are ``cover property`` statements in ``hfg_top_cover``, which is bound to
``hfg_top`` and reads signals inside the units without driving any, and in ``hfg_cell_buffer_cover``,
which is bound to the free list. A point that several ports share is one point, hit when any port
meets it. The hit counts of the last full run are in the
output of ``make coverage``.

There is no point for a staging overflow in the block or for a full queue of dropped frames at a
calendar. Calendars keep no dropped frames, and staging cannot overflow because no tail record
waits for a release (see the design description, Release of dropped frames). The cell buffer testbench still
overflows staging on purpose, with a header decision held back for 400 cycles, in
``cell_buffer_errors``.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Cover point
     - Hit when
   * - ``drop_admit``, ``drop_lookup_miss``, ``drop_flow``, ``drop_runt_early``
     - the classifier reports that drop on any ingress port
   * - ``drop_runt_tail``, ``drop_fcs``, ``drop_oversize``, ``drop_reserve``, ``drop_disabled``
     - the mode selector reports that drop
   * - ``drop_no_cell``
     - the cell buffer runs out of cells for a frame
   * - ``free_promise``, ``free_refuse``, ``free_two_promised``
     - the free list promises a cell to a writer that missed its slot, refuses one, or has
       promises open to two writers at once
   * - ``drop_queue_full``, ``drop_no_gap``
     - a calendar drops a frame on a full request queue, or for want of a gap
   * - ``drop_late``, ``drop_ct_bad_tail``
     - a launch port drops a frame at its guard limit, or a cut-through frame with a bad tail
   * - ``outcome_ct``, ``outcome_sf``, ``outcome_stomp``, ``outcome_tap_fault``,
       ``outcome_late_start``
     - a frame is counted as cut-through, store-and-forward, stomped, tap fault or late launch
   * - ``error_late_launch``, ``error_commit_refused``, ``error_tap_fault``, ``error_no_cell``,
       ``error_apb``, ``error_convert_range``, ``error_pon_refused``
     - the register block sets that sticky error
   * - ``full_protected_requests``, ``full_best_effort_requests``
     - a calendar's request queue of that class, with its intake, holds 32 requests
   * - ``full_departures``
     - a calendar's departure queue has no room for the step in flight
   * - ``release_backlog``
     - the mode selector's release queue holds four or more dropped lists
   * - ``full_launcher``
     - a calendar offers a departure that the full launcher queue cannot take
   * - ``full_header_queue``
     - a frame becomes a header queue overflow frame
   * - ``ct_stomp_after_head``
     - a launch port sends the last beat of a stomped cut-through frame
   * - ``ct_stomp_tap_dry``, ``ct_stomp_tap_empty``
     - the same, because the tap ran dry or the beat due was missing altogether
   * - ``ct_five_to_one``
     - header requests of five ingress ports to one egress arrive within 16 cycles
   * - ``read_slot_borrowed``
     - a bank gives its read slot to a reader that does not own it
   * - ``window_jumbo_deferred``, ``window_jumbo_dropped``
     - a calendar defers past a window, or drops for want of a gap, a best-effort frame longer
       than 1,518 bytes
   * - ``window_switch_booked``
     - a calendar books a frame after an admin-table switch that found departures still booked
   * - ``window_commit_refused``, ``pon_commit_refused``
     - a calendar refuses a window commit, or the PON scheduler refuses a commit
   * - ``booked_over_rollover``, ``booked_over_step``
     - the ToD seconds roll over, or a step is applied, while departures are booked
   * - ``freq_top_in_flight``, ``freq_bottom_in_flight``
     - the frequency word is at +200 ppm or above, or at -200 ppm or below, while frames are in
       flight
   * - ``pon_late``, ``pon_skipped``, ``pon_held``
     - the PON scheduler counts a late or skipped burst, or the OLT holds a request
   * - ``reset_mid_traffic``
     - ``rst_n`` falls while frames are received, sent or booked
   * - ``apb_first_cycle``, ``rx_first_cycle``
     - ``apb_psel`` or an ``rx_tvalid`` is high in the first cycle after reset
