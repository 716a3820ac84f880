Design review
=============

The architecture was reviewed before the RTL was written, by reviewers who had not written it and
who worked concrete cases through it. A second reading of the plan added cases 11 to 15. Each row
gives the failing case, its severity, the fix now in the design (or the reason for none) and the
test or run that covers it. Test names are those of ``dv/tests.list``.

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
       booking ends after its window start minus the guard band
   * - 4
     - A Sync booked right after a 64-byte frame met a busy MAC, so its correction was 1.0 ns
       short, and a best-effort frame could run one period past its guard band.
     - serious
     - A PTP event frame starts at least one period plus a MAC margin after the previous booking
       ends. The best-effort window test subtracts one more period.
     - ``booker_unit`` (PTP start rule). The top-level test of back-to-back 64-byte frames each
       followed by a Sync at 95 % load is not built yet and is listed as a known issue.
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
     - ``regs_unit`` (scaled byte time after a frequency word change). The sweep at 95 % load is
       not built yet and is listed as a known issue.
   * - 8
     - Before an admin table switch the window test saw only old windows, so a best-effort jumbo
       booked just before the switch took part of the first new window.
     - serious
     - While a switch is pending the tracker presents old windows that start before the switch time,
       then new ones. A commit with too short a lead is refused with a sticky error.
     - ``booker_unit`` (admin table switch while frames are booked, a best-effort jumbo spanning
       the switch time, and a commit with too short a lead)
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
     - No fix yet. Readers borrowing unused bank slots and read-slot reservation at booking are the
       planned cure. The case is listed as a known issue.
     - ``cell_buffer_read_same_bank``, listed as a known failing test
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
     - Not run yet. ``top_ct_rates`` covers cut-through between ports of different byte times with
       spaced frames only. A test of a jumbo to a slower egress followed at once by a cut-through
       frame to another port is listed as a known issue.
   * - 15
     - Byte times rounded up to 2^-24 ns made every booking 0.164 ppm long, so a port at full line
       rate gained backlog until the buffer overflowed after about 17 minutes.
     - serious
     - Byte times are held at 2^-40 ns, durations are computed at 2^-40 ns, and next-free keeps the
       remainder below 2^-24 ns and carries it into the next back-to-back booking.
     - ``booker_unit`` (long back-to-back run checked against exact arithmetic)
