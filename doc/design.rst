Highlander-FHGW design
======================

The block runs on one clock at 425 MHz and has one reset domain. A frame's beats enter the staging
FIFO of the cell buffer manager and the header parser of the classifier in the same cycle. The
classifier looks the frame up in the shared flow table and sends one descriptor to the mode
selector. The mode selector asks the egress calendar for a cut-through booking at once, or for a
store-and-forward booking when the cell buffer reports the frame's tail. The calendar writes each
booking into its port's departure queue, and the port's launcher sends the frame at its booked
time, from the ingress tap or from the banks, with its correctionField and FCS rewritten.

Two practices come from the path-setup delay model in The Offset Cube, section 5. Status bits are
computed once at the source and carried in the header, so the classifier places protect,
cut-through allowed, PTP event, correctionField position and tag count in the descriptor and no
later unit parses the header again. Every candidate update is computed in parallel and then
selected, so the calendar forms every candidate start and end of a booking side by side and the
launcher keeps the correction for a launch in the next cycle ready before it knows whether the
launch happens.

Units
-----

.. list-table::
   :header-rows: 1

   * - Unit
     - Module
     - Job
     - State and RAMs
   * - ingress classifier
     - ``hfg_classifier``
     - per-port parser, header queues, lookup slots, flow table, rate bits, descriptors
     - flow keys in flops, flow results in two RAM copies
   * - cell buffer manager
     - ``hfg_cell_buffer``
     - staging, writers, bank rotation, taps, free list, links, drop walker, cell readers
     - 8 bank RAMs, link RAM, free-list RAM, staging in flops
   * - mode selector
     - ``hfg_mode_select``
     - admission, cut-through requests, header decisions, tail outcomes, tail requests, releases
     - eight frame contexts per ingress port
   * - egress slot booker
     - ``hfg_booker``
     - one calendar per port, window tables and trackers, release arbitration
     - window table RAM and best-effort queue RAM per port
   * - egress launcher
     - ``hfg_launcher``
     - one launch port per egress with timed start, pacing, correction, FCS, stomp and drop
     - queues in flops
   * - time base
     - ``hfg_time_base``
     - LT, ToD, increment, scaled byte times, load, step, conversion and its arbiter
     - counters in flops
   * - PON burst scheduler
     - ``hfg_pon_sched``
     - patterns, arming, selection, grant requests
     - patterns in flops
   * - registers and statistics
     - ``hfg_regs``, ``hfg_stats``
     - APB slave, configuration, flow, window and PON commits, time commands, counters, sticky
       errors
     - counters in flops

Every RAM sits behind ``hfg_ram_sp``, the one-port wrapper that keeps arrays of up to 4,096 bits
in flops and maps larger ones to macros. The shared package ``hfg_pkg`` holds the time formats,
the descriptor, the booking request and every record below.

What passes between units
-------------------------

.. list-table::
   :header-rows: 1

   * - From
     - To
     - Item
     - Rate and timing
   * - classifier
     - mode selector
     - descriptor (``ingress_desc_t``)
     - at most one per cycle for the whole block, 3 cycles after the lookup slot
   * - mode selector
     - booker
     - header request (``book_req_t``)
     - one cycle after the descriptor
   * - booker
     - mode selector
     - header result
     - exactly four cycles after the header request
   * - mode selector
     - cell buffer
     - header decision
     - one per frame, five cycles after the descriptor, in frame order per ingress
   * - cell buffer
     - mode selector
     - tail record
     - one per frame, valid and ready per ingress, in frame order
   * - mode selector
     - booker
     - tail request
     - valid and ready per ingress
   * - mode selector, booker
     - cell buffer
     - frame list to release
     - one release register each, valid and ready
   * - booker
     - launcher
     - departure (``departure_t``)
     - per-port FIFO head, in booking order
   * - launcher
     - cell reader
     - read request, then chunks in frame order
     - valid and ready per egress
   * - launcher
     - cell buffer
     - tap attach ``{ingress, seq}``, then beats
     - valid and ready per egress, discard and fault pulses
   * - time base
     - every unit
     - LT, LT of the next cycle, booking times, period, scaled byte times
     - every cycle, from registers
   * - registers
     - every unit
     - configuration (``config_t``), flow commit, time commands
     - quasi-static, commits and commands as one-cycle pulses
   * - registers
     - booker
     - window entry write (``window_write_t``), window commit (``window_commit_t``)
     - one-cycle pulses at least two cycles apart, base time already in booking time
   * - booker
     - registers
     - admin table pending, one bit per port
     - every cycle
   * - registers
     - PON scheduler
     - staged pattern and lead, commit pulse
     - the pattern every cycle, the commit only while the scheduler is ready
   * - registers, PON scheduler
     - time base
     - ToD to convert
     - valid and ready through the conversion arbiter, one result pulse per request
   * - every unit
     - statistics
     - event records per port, PON late and skip pulses
     - one-cycle pulses

The classifier and the cell buffer both number the frames of each ingress port from reset
(``seq``, five bits). A frame is the beats from the first accepted beat after reset or after a
``tlast`` beat, up to and including the next ``tlast`` beat, so both units give the same number to
the same frame without exchanging it.

Classifier
----------

Each port has a parser that reads the first beats of a frame, builds the key, decodes PTP and
captures the correctionField. Headers wait in a queue of four records per port until their lookup
slot. A slot counter gives port ``p`` every cycle ``c`` with ``c mod N = p``, and the arbiter
fetches the next owner's request one cycle early, so the compare starts from flops.

The flow table keeps every key in flops. A lookup compares all entries with the key in parallel,
encodes the lowest matching entry with a binary tree, reads its result from the result RAM and
registers the descriptor, three cycles after its slot. The result RAM is kept in two copies. A
lookup reads the active copy, and maintenance uses only the copy that lookups did not read in the
previous cycle, so the two never meet. In its 8 cycles a commit computes the entry's rate bit,
writes the inactive copy together with the keys, switches lookups to that copy on the same edge as
the key update, and then writes the other copy. The rate bit of the entry is updated with the
second copy, when no lookup that compared the old key can still read it.

The rate bit unit needs no divide. It selects the two scaled byte times, takes their difference
both ways, multiplies the maximum length by slices of the difference and the reference byte time by
its slack, sums the slices and compares. It takes one job per cycle, so a sweep after a byte time
change covers one entry per cycle.

Mode selector
-------------

The descriptor stage looks up the egress settings, classifies the frame (miss, flow drop, egress
disabled, below the protected reserve, forward) and decides whether to ask for cut-through. A
header request leaves one cycle later. Every frame, asked or not, then runs through a six-stage
decision pipeline that meets the header result at stage five, so every frame is decided exactly
five cycles after its descriptor and the cell buffer gets its header decisions in frame order.

Each ingress port keeps eight frame contexts from the descriptor to the tail record. A tail record
is paired with its context by ``seq``. The tail stage chooses the outcome, first reason first, and
either sends a tail request with the exact length and ``earliest = tail + sf_latency`` or releases
the frame's list through one release register, round-robin over ingress ports. The context queue
also records, per egress, whether an earlier frame still heads for a store-and-forward booking,
which blocks a cut-through request that could overtake it.

Cell buffer
-----------

A cell is one row across the eight banks and holds eight 32-byte chunks. Chunk ``i`` of a frame is
in bank ``(b0 + i) mod 8`` of cell ``i / 8`` of its list, where ``b0`` is the frame's start bank.
Each bank is a 256-bit one-port RAM with one row per cell. Writes are always whole chunks, because
the RAMs have no write mask, and the last chunk of a frame is padded with zeros.

Bank rotation
~~~~~~~~~~~~~

The banks are shared by a fixed rotation, so no two ports ever meet on a bank and no arbitration
is needed. The rotation has ``P = max(N, 8)`` positions and two phases. The phase toggles every
cycle, starting at 0 after reset, and the step ``k`` advances modulo ``P`` after every phase-1
cycle. In step ``k`` port ``p`` owns bank ``(p + k) mod P`` in each direction, and a position of 8
or more owns no bank.

.. list-table::
   :header-rows: 1

   * - Cycle of step ``k``
     - Write side
     - Read side
   * - phase 0
     - each writer presents at most one chunk for its bank, and the bank mux registers it
     - the bank performs the read sampled in the previous phase-1 cycle
   * - phase 1
     - the bank performs the registered write
     - each reader presents at most one cell number for its bank, and the bank mux registers it

The writer registers a chunk out of staging one cycle before its bank slot, and the bank mux
registers it again before the RAM, so neither the 32:1 staging mux nor the port mux shares a cycle
with a RAM access. Read data returns three cycles after the read-phase cycle that sampled the
request. Each port owns every bank once per ``2P`` cycles in each direction, which gives 256 bytes
per 18 cycles (48 Gb/s) in the large build against at most 8 bytes per cycle at the port. The wait
for one bank is at most ``2P - 1`` cycles.

Staging and writers
~~~~~~~~~~~~~~~~~~~

Each ingress port has a staging FIFO of 32 chunks in flops. RX is registered once and each beat is
written into its chunk as it arrives. Every frame starts in a new chunk. A chunk leaves staging, in
order and at most one per cycle, once it is full or holds the last beat, the writer has written or
skipped it, the frame's header decision has arrived and, for a cut-through frame, the tap has taken
all its beats or is discarding.

The writer starts a frame in the first bank it owns once the frame's first chunk is staged, and
then writes one chunk per step. It writes speculatively, before the header decision. It keeps one
spare cell allocated ahead of need, which becomes the head of the next frame or the next cell of
the current one, and writes the link from the previous cell when it takes it. A frame table of 16
entries per port holds each frame's result until its decision and tail are known, and the tail
record leaves once the writer's link writes are done. The writer stops storing a frame and has its
cells released on a cut-through decision, a staging overflow, an empty free list or a 301st chunk.

Taps
~~~~

Each ingress port has two tap readers. A cut-through header decision reserves an idle reader and
loads the frame's first beat into its two-beat output FIFO in the same cycle. A crossbar connects
the readers to the launchers. A launcher attaches with ``{ingress, seq}``, before, with or after the
decision, and an attach that finds no reserved reader is held for up to 32 cycles until the
reservation arrives, and then dropped. A reader fetches a beat only once the RX side has written it.
It faults when 31 of the 32 chunks are in use and the oldest waits only for its frame, or when its
frame overflowed, so a slow follower never stalls the ingress port. A discard pulse or a fault makes
the staging release the rest of the frame up to its last beat as it arrives.

Free list, links and drop walker
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The free list is a FIFO of cell numbers in a one-port RAM, four numbers to a word, with an
eight-entry head cache for allocations and an eight-entry tail cache for releases. After reset a
fill counter hands out cells 0 to ``NUM_CELLS - 1`` before any cell comes from the list, so nothing
depends on the RAM's initial contents. When the RAM holds no word, a release is handed out straight
from the tail cache. Allocations from the writers are served round-robin, as are releases from the
readers and the walker, and the list takes one of each per cycle. A refill read goes ahead of a
spill write.

Frames are linked through a one-port link RAM with one entry per cell. Writers and readers share
its port round-robin, and the drop walker takes every cycle they leave idle. A link request is
granted in the cycle it is presented, the RAM is accessed in the next cycle and the data returns in
the cycle after, in request order. The walker releases a list given as a head cell and a length
(``ceil(length / 256)`` cells). It follows up to four lists at once, reads each link before it frees
the cell, and takes no link read for a single-cell list.

Cell readers
~~~~~~~~~~~~

Each egress port has a cell reader. It takes read requests in departure order (a queue of two),
walks each frame's list up to two cells ahead of reading with one link read outstanding, and feeds
the chunks in frame order into a prefetch window. The window has a queue of two chunks per bank, of
which only the oldest can be read, and 16 reorder slots. A chunk enters the window only when its
bank queue has room and a slot is free, so the reader never reads a chunk it cannot hold. In the
write-phase cycle of each step the reader looks at the bank its port owns and registers a request
for the window chunk in that bank, which the bank sees in the read-phase cycle. Returned data fills
its slot, and the slots empty in frame order into one output register. A cell is released when its
last chunk moves into the output register, so releases follow list order. An idle reader presents
a frame's first chunk at most ``2P + 10`` cycles after it takes the request, which the minimum
latency covers.

RAM access budget
-----------------

.. list-table::
   :header-rows: 1

   * - RAM
     - Accesses
     - Budget
   * - each bank
     - one write in every phase-1 cycle and one read in every phase-0 cycle, owned by the rotation
     - exactly one access per cycle, no arbitration
   * - link RAM
     - one write per cell stored, one read per cell read after the first, one read per cell freed
       by the walker
     - at line rate on every port of the large build, writers and readers need about 0.26 accesses
       per cycle each, 0.56 at their peak, and the walker takes the rest
   * - free-list RAM
     - one word read per four allocations, one word write per four releases
     - at most 0.5 accesses per cycle at one allocation and one release per cycle
   * - flow result RAM, two copies
     - one lookup read per cycle on the active copy, commit and rate writes on the other
     - one access per copy per cycle, lookups never wait
   * - window table RAM, per port
     - one tracker read every two cycles in read slots, software writes in the other cycles
     - one access per cycle at most, and a software write waits at most one cycle
   * - best-effort queue RAM, per port
     - one pair written every second push, one pair read to refill the front
     - writes at most every other cycle, so a refill read always finds a free cycle, and a request
       is taken for a step at most every third cycle

Booker
------

Each egress port has a calendar. It keeps the next-free time at 2^-40 ns (booking time plus a
16-bit residue), two request queues and a departure queue, and its window table and tracker.

Calendar loop
~~~~~~~~~~~~~

The loop from the next-free time through candidate selection back to the next-free time does not
fit one cycle at 425 MHz, so a calendar takes one request every two cycles. In the candidate cycle
it forms every candidate start (from ``earliest``, from the next-free time and from
``now + min_latency``) with its end, the compares between them and the window compares of each
candidate, all side by side. In the selection cycle it selects one candidate, writes the departure
queue and updates the next-free time, pulling it up to now when it has fallen behind. A step starts
only when the departure queue has room counted at the start of the step, so a push never fails.

Tail requests pass a three-cycle intake before they are queued. Its stages are the round-robin
arbitration over ingress ports, the duration products with ``earliest`` moved ahead by the PTP gap,
and the duration sum. The duration is formed from the length times the byte time in three 14-bit
slices, plus the port's overhead times its byte time, which is precomputed per port. Header requests
have their end computed in two cycles beside the calendars and are offered in their first two
cycles, unless the launcher could no longer meet them. Every header is answered exactly four cycles
after it arrived, with a refusal when it was never taken.

The protected queue and the departure queue hold eight entries each in flops. The best-effort queue
holds 32 requests, two per word of a one-port RAM, with a two-entry front in flops, so its head is
ready without a RAM read. A calendar that must drop a best-effort frame takes the request only in a
cycle in which it holds the one release register that all calendars share round-robin.

Windows
~~~~~~~

The oper and admin halves of a port's window table share one RAM (128 x 50 bits in the large build,
flops in the small and formal builds). The tracker reads one entry every two cycles in read slots,
and software writes take the other cycles, so the one-port RAM never sees a read and a write
together. The tracker follows the calendar's horizon, ``max(now + min_latency, next-free)``, and
keeps the current window, the next one and one more read ahead, with the end of the last window it
passed. For each window it precomputes the start less the guard band and the start less the guard
band and one period, so the calendar loop only compares. A commit reads entry 0 of the admin half
and is checked only after every best-effort booking already under way has updated the next-free
time. The window check compares every candidate start with the current and the next window in the
candidate cycle. Its bounds are prepared one stage early with the PTP gap moved into them, which
keeps the adds off the next-free loop. A held best-effort request is retried once LT plus the
launcher set-up time reaches the end of the window that held it.

Launcher
--------

Each egress port has a launch port with a queue of four departures. At intake each slot precomputes
the correction offset, the port latencies less the SFD timestamp modulo 2^32 ns. Read requests for
stored frames leave in queue order as soon as a departure is queued, and tap attaches leave in queue
order as soon as the tap has finished with the previous cut-through frame. A departure that reaches
the head of the calendar's queue in cycle ``v`` can launch in cycle ``v + 2``, which the calendar's
three-cycle set-up rule covers.

The start compare runs a cycle ahead. The full-width order of the head's start and the next
departure's start against the next cycle's LT is registered, so the launch decision waits only for a
short compare of the low bits, which is exact while the target is less than 128 ns ahead. The guard
compare counts a limit as past only while it lies less than a quarter of the booking time range
behind LT. An open limit (start + 2^51 - 1) lies just under half a range after its start, so a plain
wrap-aware compare against an LT still before the start would take it for a past limit and drop the
frame. The pacer keeps the due times of the next two beats at 2^-40 ns, rounds them up to 2^-24 ns
and tests them against the next cycle's LT in the same way. The port buffers four stored chunks and
a window of four tap beats, of which it presents the two oldest, with the newest straight from the
tap.

The correction runs in two stages. The first sums the residence time as if the launch came in the
next cycle, and the second keeps that sum only if the launch happened. The sum is added to the old
value, the upper half by carry select, and held for the beats that carry the field. The FCS stage
writes the correctionField into its lanes, runs the CRC over the bytes ahead of the FCS, places the
FCS least significant byte first, inverts it for a stomp and holds the beat until the MAC takes it.
The frame state moves through wait, send, drain-stored (a dropped stored frame is still read, so
its cells are released) and drain-tap. A cut-through frame whose tap reports a bad tail or a fault
while the frame waits is dropped from the wait state, and a drop for a bad tail is reported as
``ct_bad_tail_drop`` on the egress port. The mode selector does not count these frames.

Time base
---------

LT is kept in an 88-bit lead counter (48 nanosecond bits and 40 fraction bits) split into a 44-bit
low part, which holds the whole increment, and a 44-bit high part. The low part adds in two 22-bit
segments. In every cycle the lower segment adds the low half of the increment and registers its
carry, the upper segment adds the high half of the previous cycle's increment and that carry and
registers its own, and the high part adds that carry. Each part is a cycle behind the one below it,
so the high part, the upper segment of the previous cycle and the lower segment of two cycles before
together hold the exact value, and no add is longer than 22 bits. The lead value runs three cycles
ahead of ``time_lt``. Two register stages delay it to ``time_lt_next`` and one more to ``time_lt``,
so the booker reads LT three cycles ahead (``time_bt_setup``) straight from the lead counter. At
reset the delay stages and the lead counter are preloaded, so LT advances by the reset increment
from the first cycle.

The ToD uses the same segments, with its seconds one stage above the nanoseconds. Because 10^9 is a
multiple of 16, a second ends exactly when the upper nanosecond count reaches 62,500,000, and the
low part is not touched by the rollover. The nanosecond part forms three candidates in parallel
(with the carry added, with one second subtracted and with one second added), selects the one
inside the second and registers the matching change of the seconds, which the seconds take a cycle
later. No rollover select therefore reaches the 48-bit seconds add. A load pulse in cycle ``p``
shows in ``time_tod`` in cycle ``p + 4``. A step adds the low 22 bits of the step with the
increment in cycle ``p + 1``, the next 22 bits in ``p + 2`` and the upper bits with the carry in
``p + 3``, the seconds take the correction in ``p + 4``, and the stepped time shows in cycle
``p + 5``. The step range of less than 10^9 - 16 ns keeps the correction to one second.

One shared multiplier computes the effective increment, every port's scaled byte time and the
seconds term of a conversion. It adds the copies selected by one radix-16 digit of the frequency
word to a carry-save pair in each of eight cycles, resolves the 84-bit pair in three 28-bit chunks
with a registered carry and needs 13 cycles from issue to result. Pending jobs are served
round-robin. A new increment reaches the step from ``time_lt`` to ``time_lt_next`` within seven
cycles of its result. The converter samples LT and ToD of one cycle, has the multiplier form the
seconds difference times 10^9 and adds the rest. It answers 19 cycles after it takes a request,
plus up to 13 cycles for every multiplier job served before its own.

``hfg_time_convert_arbiter`` shares the converter between ``hfg_regs`` and ``hfg_pon_sched``. It
offers ready to one requester at a time and only while the converter is idle, gives a tie to the
requester that was not served last (the register block on the first tie after reset) and returns
the result pulse only to the requester it accepted. The two ready outputs depend on the other
requester's valid, and they are the only time base outputs that are not registered.

PON burst scheduler
-------------------

Each pattern is kept in flops with the start of its next burst in LT. A compare stage holds one
48-bit arming compare per pattern. Selection uses an order matrix with one bit per pair of
patterns, updated for one pattern in the cycle after its start is written, so the selection itself
is a one-hot AND-OR of registered bits followed by the field multiplexer. Only one start is written
per cycle. The advance adds the period over two cycles (fraction and low nanoseconds, then the carry
into the upper bits), and a commit write waits for a cycle without an advance write. Selected
requests pass a two-entry wait queue, whose registered ready keeps the OLT's ready off the
selection path, and then the request register on the interface. For an enabled pattern the commit
converts the base time through the scheduler's side of the conversion arbiter before the write.

Registers and statistics
------------------------

The APB slave captures a transfer when PSEL is high and it is idle, decodes the address in the next
cycle and executes the access in the cycle after. A register is written at the end of the execute
cycle, and command and commit pulses come in the cycle after, together with PREADY. A counter read
goes on to ``hfg_stats``, which selects the counter and its pending carry in one cycle, resolves the
carry and returns the low word in the next, and latches the high word for a later HI read.

``hfg_regs_time``, ``hfg_regs_pon`` and ``hfg_regs_window`` hold the time, PON and window registers
and share the APB pipeline of ``hfg_regs``. A commit that its unit cannot take yet holds the execute
cycle, and PREADY with it. A flow commit waits until eight cycles have passed since the previous
flow write, because the classifier takes one commit per eight cycles and has no ready. A PON commit
is passed on in the first cycle, from the execute cycle on, in which the scheduler is ready, and
PREADY follows a cycle later. A window commit first lets a software conversion that waits or runs
finish, then converts its base time through the register block's side of the conversion arbiter,
and reaches the booker in the cycle of PREADY with the base truncated to booking time.

Each counter adds its events in a low part of 16 bits (24 bits for byte counters) and carries into
the high part one cycle later, so no add is longer than the low part. The 216 port counters and the
two PON counters of the large build (10,970 bits with their carries) are flops, because several
counters of one port advance in the same cycle and a one-port RAM could not take them. The error
pulses of all ports are ORed into the sticky error bits, where an event wins over a clear in the
same cycle, and ``irq`` is registered from the enabled bits.

Reset
-----

``rst_n`` enters a two-flop synchronizer that asserts at once and releases after two clock edges.
Every control flop is reset. Data flops and RAMs are not, and no logic relies on their initial
contents, because the free list starts from its fill counter, the flow table from its valid bits
and every queue from its count.
