Design review
=============

The architecture was checked against concrete failing cases before the RTL was written. Cases 1 to
10 come from that check, cases 11 to 15 from a second reading of the plan, cases 16 to 25 from a
reading of the RTL, cases 26 to 30 from a reading of the time base, the aging and the testbench
model, case 31 from the tests written for the cover points, case 32 from the synthesis of the
small build, cases 33 to 36 from tests written from the specification and from a reading of the
layout constraints, cases 37 to 42 from bound checker assertions that fired on legal input, and
case 43 from a review of the fixes of cases 33 and 34. Each row gives the failing case, its severity, the fix now in the design (or the
reason for none) and the test or run that covers it. Test names are those of ``dv/tests.list``.

.. list-table::
   :header-rows: 1
   :widths: 5 35 8 32 20

   * - Case
     - Failing case
     - Severity
     - Fix
     - Covering test or run
   * - 1
     - Every frame started in bank 0. A port owns bank 0 once every 18 cycles, while 64-byte frames
       arrive every 11.4 cycles, so staging overflowed after about 15 frames and readers of
       back-to-back short frames launched late.
     - serious
     - A frame starts in the first bank its writer owns, and its start bank travels with it. Chunk i
       is in bank (start + i) mod 8. Readers keep a prefetch window over the head frames of their
       queue.
     - ``cell_buffer_line_rate``, ``cell_buffer_read_supply`` and ``cell_buffer_read_skew`` at
       64, 65, 128, 1,518 and 9,600 bytes on all ports with phase-aligned arrivals; ``top_line_rate``
   * - 2
     - Cut-through requests had no decision deadline. A best-effort request behind a deferred jumbo
       held its beats in staging and wedged the port, and with five requests to one egress in
       consecutive cycles a grant came one cycle before its departure and launched late.
     - serious
     - Header requests are decided on a fixed-latency path ahead of tail requests. A grant is given
       only if the decision cycle plus the launcher set-up time is at or before the departure.
       Best-effort cut-through is refused while a best-effort request is held, and any cut-through
       while a request of the same class is pending.
     - ``top_five_to_one``; ``booker_unit`` (five ports to one egress, headers in consecutive
       cycles, late headers); the launcher checker's assertion on late launches
   * - 3
     - A best-effort frame released after a window was booked inside the window and in the past,
       launched late and pushed the backlog into the next window.
     - serious
     - A booking starts at or after ``max(earliest, next-free, now + min_latency)``. A released
       request starts at or after the window's end, and the window test uses the window that
       contains the candidate start and the one after it.
     - ``booker_unit`` (jumbo best-effort frame just before a window with protected frames booked
       in it, backlog released after a window); the booker checker's assertion that no best-effort
       booking ends after its window start minus the guard band; ``top_window_jumbo``
   * - 4
     - A Sync booked right after a 64-byte frame met a busy MAC, so its correction was 1.0 ns
       short, and a best-effort frame could run one period past its guard band.
     - serious
     - A PTP event frame starts at least one period plus a MAC margin after the previous booking
       ends. The best-effort window test subtracts one more period.
     - ``booker_unit`` (PTP start rule); ``top_sync_load`` (back-to-back 64-byte frames each
       followed by a Sync at 95 % load on every port, every correction checked)
   * - 5
     - An unpaced cut-through follower drained the tap of a 25G-to-25G frame and stomped every
       frame over about 2 KB.
     - serious
     - The follower presents beat n no earlier than launch plus 8n egress byte times. Staging is
       sized for the slowest eligible egress.
     - ``top_ct_jumbo`` with a TX MAC that accepts every cycle and one paced at line rate;
       ``launcher_unit`` (pacing and the lag clamp)
   * - 6
     - A cut-through frame cut at its booked length, or dropped with a bad tail before launch, left
       its remaining beats in staging, which then filled and lost every later beat.
     - serious
     - The tap switches to discard mode when a cut-through frame is abandoned and releases the rest
       of the frame up to its last beat. The event is counted once.
     - ``top_ct_abandon``; ``cell_buffer_cut_through``
   * - 7
     - Durations ignored the frequency word, so bookings at +200 ppm were short and backlog slipped
       into the guard band.
     - serious
     - The time base keeps every port's byte time scaled by the frequency word, rounded up, and
       recomputes it when the frequency word or a byte time changes.
     - ``regs_unit`` (scaled byte time after a frequency word change); ``top_correction`` and
       ``small_correction`` (frequency word swept over +-200 ppm under 95 % load, every booked slot
       checked against the wire)
   * - 8
     - Before an admin table switch the window test saw only old windows, so a best-effort jumbo
       booked just before the switch took part of the first new window.
     - serious
     - While a switch is pending the tracker presents old windows that start before the switch time,
       then new ones. A commit with too short a lead is refused with a sticky error.
     - ``booker_unit`` (admin table switch while frames are booked, a best-effort jumbo spanning
       the switch time, and a commit with too short a lead); ``top_window_switch``;
       ``top_window_switch_booked`` (fourteen frames booked on one egress across the switch, a
       best-effort jumbo spanning it, and every held frame released on the cycle of its retry);
       ``top_window_switch_pending`` (both bounds of the end of a pending switch)
   * - 9
     - The cut-through rate rule was inverted, so a frame to a faster egress was stomped although
       store-and-forward would deliver it.
     - serious
     - A flow rate bit, computed when a flow entry or a byte time is committed, allows cut-through
       only if the rate difference over the flow's maximum length fits the staging slack (slower
       egress) or the tap content at launch (faster egress).
     - ``top_ct_rates``
   * - 10
     - With 16 PON patterns due in one cycle, the last request left short of its lead time without
       being counted.
     - minor
     - Patterns are armed early by the pattern count, and a request issued after its lead time is
       counted late.
     - ``pon_unit`` (all patterns due in the same cycle, with and without backpressure)
   * - 11
     - A port idle for longer than half the booking time range saw its old next-free time as a
       future time and booked the next frame milliseconds late.
     - serious
     - Next-free is advanced to the current time whenever it falls behind, on idle ports too.
     - ``booker_unit`` (idle port past half range)
   * - 12
     - Short frames from eight ports that all start in bank 0 need one read per 18 cycles each and
       cannot be read at the rate at which the calendar books them, so launches slip.
     - serious
     - A bank's read slot goes to its owner when the owner asks, and otherwise to the next asking
       reader in port order, so the rotation is only a priority (case 20).
     - ``cell_buffer_read_same_bank``, ``top_same_bank``
   * - 13
     - Best-effort header requests at 0.525 per cycle to one calendar starved a protected
       store-and-forward tail request.
     - serious
     - Requests are served protected headers first, then protected tails, then best-effort headers,
       then best-effort tails, and a header whose deadline has passed is refused without a calendar
       step.
     - ``booker_unit`` (six best-effort header streams and one protected tail)
   * - 14
     - A slow cut-through egress still held the single tap follower when the next frame of the same
       ingress was due to launch on another port, so it launched late.
     - serious
     - Each ingress has two tap readers with their own read pointers. A chunk is freed only when
       every reader of its frame and the writer are done with it. Cut-through is not requested when
       no tap reader of the ingress is free.
     - ``top_ct_second_tap`` (a 9,600-byte cut-through jumbo to a slower egress, followed at once
       by a cut-through frame of the same ingress to another port, 41 pairs); ``top_ct_rates``
   * - 15
     - Byte times rounded up to 2^-24 ns made every booking 0.164 ppm long, so a port at full line
       rate gained backlog until the buffer overflowed after about 17 minutes.
     - serious
     - Byte times are held at 2^-40 ns, durations are computed at 2^-40 ns, and next-free keeps the
       remainder below 2^-24 ns and carries it into the next back-to-back booking.
     - ``booker_unit`` (long back-to-back run checked against exact arithmetic)
   * - 16
     - At 80 % random load, or with one TX MAC holding ``tready`` low, a protected tail request
       that waited for a full protected queue behind a full departure queue held every later frame
       of its ingress, whatever their egress.
     - serious
     - A calendar takes every tail request within N - 1 cycles and drops a frame whose class queue
       already holds 32 requests, counted in ``QUEUE_FULL_DROP`` on the egress. A header request
       that finds the departure queue full is refused. The departure queue holds 128 bookings, and
       all three queues are in RAM.
     - ``top_random_2``, ``top_tx_stall`` (100 us stall at 80 % load), ``booker_unit`` (full queues
       behind a stalled launcher, other egress unaffected); the calendar checker's intake bound
   * - 17
     - Past eight frames of one ingress between descriptor and tail outcome, the mode selector's
       context queue overflowed and dropped frames without a count.
     - serious
     - RX admission admits a frame at its first beat only while its ingress has fewer than eight
       frames in flight. The mode selector returns a credit for every tail record it takes, so a
       context is always free. A refused frame is ignored whole and counted in ``ADMIT_DROP``.
     - ``top_random_2``, ``top_random_init``, ``top_runts``, ``rx_admit_unit``; the mode selector
       checker asserts that no context is pushed into a full queue
   * - 18
     - A queued or held best-effort request older than half the booking time range (134 ms, behind
       a stalled MAC) compared as a future time, was booked about 100 ms ahead and moved next-free
       there.
     - serious
     - Each queue entry carries age marks, so an earliest time once passed stays passed, and a late
       head is booked from LT. The window release and the no-gap deadline of a held request are
       sticky.
     - ``booker_unit`` (LT moved 168 ms with requests held; the age compare at a 16-bit time width
       past half the range)
   * - 19
     - After a TX stall of more than half the booking range, a held departure compared as up to 134
       ms in the future and waited again, and a best-effort frame whose guard limit had long passed
       would have been sent into a window.
     - serious
     - A time a quarter range or more ahead of LT counts as passed, and a start or guard limit once
       passed stays passed until its frame leaves. An open guard limit is marked at intake.
     - ``launcher_unit`` (the compare at 14 bits over more than a whole range, LT moved 250 ms
       while TX is held, a departure 150 ms old at intake)
   * - 20
     - Short frames that share a start bank were read at 0.64 of line rate, because a reader could
       read a bank only in its own step.
     - serious
     - Readers borrow read slots that the owner leaves idle and ask for one bank per step, with
       four-chunk bank queues and 64 reorder slots. A backlog of one-bank frames drained on more
       than five egress ports at once still reads below line rate, which the specification states.
     - ``cell_buffer_read_same_bank``, ``cell_buffer_read_bank_bound``, ``top_same_bank``,
       ``top_full_load``; ``cell_buffer_read_bank_backlog`` shows the stated limit and is listed as
       known failing
   * - 21
     - One-beat and short runts back to back at one beat per cycle each took a sequence number and
       a header record, outran the lookup slots, and past 63 waiting frames a descriptor was lost.
       The 16-frame staging limit was only asserted.
     - serious
     - A frame that ends before its flow key is complete is dropped at its last beat in classifier
       and staging alike, gets no sequence number and is counted in ``RUNT_DROP``. With admission,
       the header queue overflow count and the staging frame slots cannot overflow.
     - ``top_runts``, ``cell_buffer_runts``, ``rx_admit_unit``
   * - 22
     - With reset low from power-up and no falling edge, the cell readers' handshake outputs were
       active in the first cycle of reset.
     - minor
     - Every handshake output of a reader is held off by the reset.
     - ``cell_buffer_reset_at_start``, ``top_random_init``, ``top_resets``
   * - 23
     - A window table whose entries overlapped, were out of order or ended after the cycle time was
       accepted, because a commit read only entry 0.
     - serious
     - A commit reads every admin entry through the tracker's read slots and compares each with the
       cycle time and the entry before it. A bad table is refused with ``COMMIT_REFUSED`` and its
       sticky error, and the commit lead rule counts the walk.
     - ``windows_unit``, ``top_window_faults``
   * - 24
     - The testbench model allowed a set of outcomes for best-effort frames near protected windows
       instead of predicting one, so a frame sent into a guarded window or dropped for the wrong
       reason could pass.
     - serious
     - The model keeps the window tables, predicts holds, retries and no-gap drops, and checks
       every best-effort frame on the wire against every window less the guard band. Protected
       frames on a free calendar are checked on their exact departure cycle.
     - ``top_window_jumbo``, ``top_window_switch``, ``top_window_rollover``, ``top_window_step``,
       ``top_sync_load``
   * - 25
     - The large build had 338,240 registers, most of them in staging, reorder slots and queues.
     - moderate
     - Reorder slots and the protected, best-effort and departure queues moved into RAM, and the
       staging frame tables were halved. Staging data and flow keys stay in flops because they need
       more than one read per cycle.
     - ``make synth`` per unit, figures in the README
   * - 26
     - A write of ``TIME_FREQ`` reached LT after a delay that depended on the jobs queued on one
       shared multiplier, up to 13 x (N + 2) + 9 cycles. One cycle at 200 ppm is about 30 LSBs of
       a correction, so no model could predict a residence time that spans a change within one LSB.
     - serious
     - The increment has its own pipelined multiplier and takes effect exactly 11 cycles after the
       write's PREADY. The scaled byte times are recomputed in passes on a second pipelined
       multiplier, and every port switches N + 6 cycles after a pass starts. Conversions use the
       old multiplier alone.
     - ``regs_unit`` (LT, scaled byte times and update busy compared in every cycle, for single,
       back-to-back and conversion-overlapped writes); ``top_correction`` and
       ``small_correction`` (over 800 event messages whose residence spans a change)
   * - 27
     - A frame booked with the scaled byte time of one frequency word and sent after a rise of the
       word was longer on the wire than its booking, and the shortfall of back-to-back bookings
       added up until a PTP event frame met a busy MAC.
     - serious
     - Bookings use the byte time scaled by ``F + 2^29``, which covers any rise of ``F`` of up to
       2^29 (488 ppm) within half the booking range. The specification states that limit for
       software, which any sweep within +-200 ppm keeps.
     - ``top_correction`` and ``small_correction`` (every booked slot against the wire at the
       frequency in effect, every event frame checked to meet an idle MAC)
   * - 28
     - A departure that waited more than about 201 ms in the calendar's departure queue compared
       as up to 67 ms ahead when the launcher took it, so a port whose MAC had stalled for long
       then sat idle for up to 67 ms.
     - serious
     - The departure queue is aged like the request queues. A departure is marked once bit 25 of
       LT's nanoseconds has changed five times since its booking, and a marked departure reaches
       the launcher due at once. A test-only parameter of ``hfg_top`` narrows the booking time so
       that a simulation can stall a MAC past half the range.
     - ``booker_unit`` (six departures held while LT moves 235 ms); ``top_tx_stall_long`` (a TX MAC
       held for five sixths of the narrowed booking range, every held frame out within the
       minimum latency after the stall)
   * - 29
     - In the booker at 425 MHz and the slow corner, a calendar's push decision drove the departure
       queue's RAM write, address and fill count in one cycle and missed the clock by 23 ps.
     - moderate
     - The departure queue writes its RAM pair one cycle after the push, the calendar counts
       departures from the push and pop of the previous cycle, and the aging registers its head
       mark. The wide sums and differences of the booker are built from carry-select segments,
       and the queue room compares the count with each bound before choosing one.
     - ``make synth UNIT=hfg_booker`` (met with 46 ps to spare), ``make synth`` (the whole large
       build, 54 ps), ``make pnr`` (the formal-size booker, +127.5 ps at WC); the
       ``guard_window/arith`` proof of ``make formal`` (the segmented sums equal plain ones);
       ``booker_unit`` and the top-level tests
   * - 30
     - A frame's admission credit came back when the mode selector took its tail record, which
       depends on the lookup backlog, the booking handshake and the release order. A model written
       from the specification could only bound ``ADMIT_DROP``, and runts could be checked only as
       a sum per port.
     - moderate
     - A frame with a complete key stays in flight until exactly ``8 x N + 8`` cycles after its
       last beat, and a runt until one cycle after it. A context freed later holds the credit
       back, and the admission checker flags it. The specification gives each short frame exactly
       one counter.
     - ``rx_admit_unit`` (contexts freed late on purpose); ``top_admit_fill`` (every refused frame
       predicted); ``top_runts`` (each counter predicted per port)
   * - 31
     - When several ports drop jumbo frames at the full queue of a stalled egress at once, each
       dropped frame's context is freed only when its tail record is taken, after the release of
       the frames dropped before it. Admission credits came back up to 433 cycles after the
       ``8 x N + 8`` cycles that the specification states.
     - moderate
     - The tail stage takes a dropped tail record at once. Every dropped list (tail drops, cells
       written for frames that are not stored, and calendar intake drops, which the calendar now
       hands back to the ingress port) goes into a per-port list of 18 and then into one release
       queue of ``NUM_CELLS`` entries, both with a stated bound. The calendar intake and the
       writer no longer wait on releases, and staging can no longer overflow.
     - ``top_staging_overflow`` (no overflow, every credit on time) and ``top_dropped_burst``; the
       bound assertions of ``hfg_mode_release_checker`` and ``drop_taken_at_once`` in every
       top-level test
   * - 32
     - In the whole small build at 425 MHz and the slow corner, the path from a calendar's departure
       aging mark through the hand-over into the head register of an empty launcher queue missed
       the clock by 16 ps. The mark selects the start and guard limit of a late departure, and the
       launcher then subtracts the two to mark an open guard limit.
     - moderate
     - The launcher's past test, which marks an open guard limit and scans the queued slots, uses
       the prefix adder of the launcher's time compares. The cycle of every launch is unchanged.
     - ``make synth BUILD=small`` (met with 16 ps to spare, the latest path now in the time base);
       ``launcher_unit`` and the top-level launcher tests
   * - 33
     - A protected cut-through frame overtook an earlier best-effort frame of its ingress and
       egress. The mode selector saw the earlier frame only while its context or tail request
       register held it, and the calendar refused a header only while a tail request of the
       header's own class was pending. With ``CLASS_TABLE`` 0x8180, a 100-byte class 0 frame
       stored behind a booking left in cycle 5,200 while a 64-byte class 7 frame of the same
       ingress and egress, decided in cycle 5,137, left in cycle 5,155.
     - serious
     - The mode selector counts the forwarded frames of each ingress and egress from the
       descriptor to their grant, their drop, or the calendar's report that their tail request was
       booked or dropped for want of a gap, and offers cut-through only while the count is zero.
       The decision reads a registered flag.
     - ``top_ct_behind_stored``, ``small_ct_behind_stored``, ``top_tx_stall``; the assertion
       ``offer_behind_stored`` in every top-level test; ``frame_once/order``; ``booker_unit``
   * - 34
     - Formal build, protected traffic to a slow egress with the free list near empty. A last chunk
       missed its bank slot for want of a spare cell, so the frame's context, and with it the
       admission credit, came 16 cycles after ``L + H - 1``. A first beat that met eight counted
       frames would have been refused against the specification.
     - serious
     - The credit comes from the hold alone. A tail record is taken at most ``H - 2`` cycles
       after its frame leaves flight, so frame contexts and the staging frame table hold 16 frames
       per port and the dropped lists 25. The admission checker asserts the credit cycle and the
       bound.
     - ``formal_admit_hold``, ``top_admit_hold``, ``rx_admit_unit`` (contexts freed late on
       purpose), ``cell_buffer_late_tails``; the admission checker in every top-level test
   * - 35
     - ``TIME_INCR_FRAC`` written 0x0000_005D, 0x0000_5C00 and 0x005B_0000 with PSTRB 0001, 0010
       and 0100 after reset, then ``TIME_INCR_NS`` = 2, gave the increment 2 ns + 0x5A5B_5A5A
       instead of 0x5A5B_5C5D, because each write merged its bytes into the active value.
       ``PORT_BYTE_TIME_LO`` had the same fault.
     - moderate
     - A write of either held word merges its strobed bytes into the held word. No value of a held
       word is refused, so its enable skips the value checks.
     - ``regs_byte_lanes``; ``make synth UNIT=hfg_regs``
   * - 36
     - In layout each unit but the synchronizer takes ``rst_n`` from the synchronizer, yet the
       constraints made it a false path in every unit, so no routed run timed recovery or removal
       at any register with an asynchronous reset, nor the synchronous uses of the reset such as
       ``rx_tready``.
     - serious
     - ``rst_n`` is a false path only where it is the raw pin (``hfg_top`` and
       ``hfg_reset_sync``). Elsewhere it has the interface budget as an input, recovery and removal
       are timed from the clock tree on, and the layout check fails on a negative or missing
       recovery or removal figure at either corner.
     - ``make pnr`` for every unit (README layout table)
   * - 37
     - With ``TIME_INCR_NS`` = 15, ``TIME_INCR_FRAC`` = 0xFFFF_FFFF and ``TIME_FREQ`` = 1, the time
       base checker's bound on the LT advance fired, because a truncated advance reaches 2^36 at
       2^-32 ns once the increment exceeds 2^44 - 256 and the bits below carry.
     - moderate
     - The bound is 2^36, and LT must still advance in every cycle.
     - ``regs_incr_limit``
   * - 38
     - At +200 ppm a ToD load made the checker's comparison of the ToD and LT advances fire,
       because a load clears the ToD bits below 2^-32 ns while LT keeps its own.
     - moderate
     - The checker follows the offset between the low bits of LT and of the ToD, which a load sets
       and a step keeps, and demands equal advances while it is zero and one LSB at most otherwise.
     - ``regs_tod_load_trimmed``
   * - 39
     - ``booking_covers_frame`` fired in the cycle in which the scaled byte times switch, for a
       booking made with the previous ``B'``, and for a 71-byte frame booked with 20 bytes of
       overhead and measured with 24 after ``PORT_CTRL.overhead`` was rewritten. After the first
       byte time change it checked nothing more on that port.
     - moderate
     - The property measures each booking with ``B'`` and the overhead of the cycles that the
       specification gives under Booking rules, and still demands a booking at least that long.
     - ``top_booking_freq_change``, ``top_booking_overhead_change``, ``top_correction``
   * - 40
     - With an egress byte time of 0.884 x 0.32 ns, beat 1 of a cut-through frame can leave in the
       cycle after the launch, and ``a_pacing`` then compared it with a due time never written.
     - moderate
     - The checker follows the due time of every presented beat from the beat before it, with
       the byte time of the cycle before that beat was presented.
     - ``top_ct_fast_egress``
   * - 41
     - With ``CLASS_TABLE`` rewritten under cut-through traffic, ``a_status_class`` and
       ``a_status_rate`` compared a descriptor with the table of the descriptor cycle, while a
       frame takes the table of the cycle before.
     - moderate
     - Both assertions compare with the table of the cycle before the descriptor.
     - ``top_class_table_toggle``
   * - 42
     - ``GUARD_BAND`` raised from 0 to 300 ns 200 cycles after a commit of three windows, then a
       200-byte best-effort booking that ends 150 ns before the first window.
       ``best_effort_clear_of_windows`` judged it with the new band, although the calendar had
       read that window before the change.
     - moderate
     - The property notes the guard band and period of each window as the tracker reads it, and
       tests each window with its own. Windows read after a change, every window from the fourth
       on among them, are held to the new band.
     - ``top_guard_band_change``, ``top_window_switch``, ``top_window_jumbo``, ``windows_unit``
   * - 43
     - Formal build, buffer full. A writer whose last chunk opens a cell finds no spare at its bank
       slot while the free list counts one cell, and the round-robin grant gives that cell to the
       other port. At the next slot the same happens with a cell released one cycle before it. The
       tail record is then taken near ``L + 52``, past the ``L + 45`` that sizes the frame stores,
       and a port could come to hold 17 frames in stores of 16.
     - serious
     - A writer that misses a slot for want of a spare is promised a counted cell in the next cycle
       and served before writers without a promise, or refused, and the frame dropped, when every
       counted cell is promised or being taken. A writer thus misses at most one slot per cell in
       every build. The admission count of 16 held frames stays as a guard that the bound keeps
       from acting.
     - ``formal_free_race`` (the report's traffic); the promise assertions of the cell buffer
       checker and the admission checker in every top-level test; ``cell_ownership``
