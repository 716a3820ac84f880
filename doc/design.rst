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
   * - RX admission
     - ``hfg_rx_admit``
     - whole frames admitted per ingress port while fewer than eight are in flight
     - a count and two flags per port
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
     - 16 frame contexts and 25 dropped lists per ingress port, release queue RAM
   * - egress slot booker
     - ``hfg_booker``
     - one calendar per port, window tables and trackers, release arbitration
     - window table RAM and two request queue RAMs per port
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
   * - booker
     - mode selector
     - tail request dropped at the intake
     - one pulse per ingress, the cycle after the request is taken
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

The classifier and the cell buffer both number the admitted frames of each ingress port from reset
(``seq``, five bits). A frame is the beats from the first accepted beat after reset or after a
``tlast`` beat, up to and including the next ``tlast`` beat. Admission passes or blocks whole
frames, so both units see the same beats. A runt takes no number. The parser finds it at its last
beat and raises ``class_buffer_runt`` in the next cycle, which is the cycle in which staging sees
that beat from its RX register. Both units therefore skip the same frames and give the same number
to the same frame without exchanging it.

RX admission
------------

``hfg_rx_admit`` sits between the RX ports and both the classifier and the cell buffer. For each
port it follows the frame boundaries of the accepted beats and counts the frames in flight. At a
first beat it admits the frame if fewer than eight are in flight, and that decision holds for every
beat of the frame. The count rises with an admitted first beat. It falls with the credit, which a
shift register of the unit gives ``H - 1`` cycles after the last beat of a frame with a key whatever
the buffer does, and with ``class_buffer_runt``. A second count follows the same frames until
``mode_admit_context_free`` or the runt, and a first beat is also refused while it holds 16. With
every tail record within its bound that count never reaches 16, and the admission checker fails any
refusal below eight frames in flight, so the guard only keeps the frame stores intact should a tail
record ever come late. The decision reads only a registered room flag, so admission adds a gate and
no register to the RX path, and the cut-through latency stays at 23 cycles (``make test
TESTS=top_latency``). A refused frame is reported as ``admit_drop`` one cycle after its first beat.
The parser still sees its beats for ``RX_FRAMES``, ``RX_BYTES`` and ``FCS_ERRORS``.

The unit also owns the RX handshake. It holds ``rx_tready`` low and takes no beat while the core
reset is asserted, and it clears the FCS error flag of every beat but the last before the
classifier and the cell buffer see it. ``hfg_top`` therefore holds only instances and wiring, and
every gate of the block is in a unit that layout places and routes.

A frame can still wait for its last cell or its tail record after it leaves flight. Its last chunk
is staged two cycles after the last beat and written in its bank's next slot, at most ``2P`` cycles
later, or one slot later still when the spare cell is missing at that slot and the free list
promises one (see the cell writer below). The link write takes up to two cycles more, and the
result, the tail record and its take follow within three. The record also waits for the frame's
decision, five cycles after a descriptor that comes at most ``8 x N + 1`` cycles after the last
beat, and at most ``N - 1`` cycles for the request ahead of it. That is at most 89, 53 and 40 cycles
after the last beat in the large, small and formal builds, within the ``2H - 3`` (157, 93 and 45)
that the specification states. A frame that left flight in cycle ``c`` and still holds a store in
cycle ``t`` was in flight in cycle ``t - H + 1``, so at most eight such frames share a port's stores
with the eight in flight:

.. list-table::
   :header-rows: 1

   * - Store
     - Holds a frame
     - Depth
   * - mode selector frame contexts
     - from descriptor to tail record taken
     - 16
   * - staging frame table and writer results
     - from first beat to tail record
     - 16
   * - header records and waiting overflow frames
     - from key to descriptor (record) or lookup slot (overflow frame)
     - 4 records, overflow count up to 15

The header queue can still fill when frames with a complete key arrive faster than one per ``N``
cycles on a port. Such a frame becomes an overflow frame and gets a descriptor without a hit, which
is a counted drop, so the queue needs no credit of its own. The overflow count never passes eight,
and no descriptor is lost.

Classifier
----------

Each port has a parser that reads the first beats of a frame, builds the key, decodes PTP and
captures the correctionField. Headers wait in a queue of four records per port. A record is read
and freed in the cycle before its descriptor, which is when the descriptor stage needs its arrival,
SFD and correction fields. A frame whose key beat finds four records, or overflow frames still
waiting, only raises an overflow count, which its lookup slot lowers again, and its descriptor
carries no hit. A slot counter gives port ``p`` every cycle ``c`` with ``c mod N = p``, and the arbiter
fetches the next owner's request one cycle early, so the compare starts from flops.

The parser pushes a header record only with the beat that completes the key. A frame whose last
beat comes first is a runt. It gets no record and no ``seq``, and the parser pulses ``runt_drop``
and ``class_buffer_runt`` in the next cycle. Frames that admission refuses reach the parser only
for their byte and frame counts.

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

Each ingress port keeps 16 frame contexts from the descriptor to the tail record, which covers the
eight frames in flight and the eight that can still wait for their tail record (see RX admission),
and the checker asserts that no descriptor finds its queue full.
Descriptors and tail records of a port both come in frame order, so a tail record is paired with
the oldest context without a compare, and the checker asserts that their ``seq`` values agree. In
the cycle after a tail record is taken, ``mode_admit_context_free`` pulses. Admission counts it in its
store count and does not wait for it with the credit, and its bound checker asserts that the pulse
comes at most ``H - 1`` cycles after the frame's credit.

The tail stage chooses the outcome, first reason first, and either sends a tail request with the
exact length and ``earliest = tail + sf_latency`` or drops the frame. Each port has one tail
request register. The booker takes every request within one round of the ingress ports and drops a
frame itself when its queue is full, so a frame held for a full or stalled egress never holds the
frames behind it. The mode selector counts the forwarded frames of each ingress to each egress from the descriptor
until their cut-through grant, their drop at the tail or at the calendar's intake, or the
calendar's report that their tail request was booked or dropped for want of a gap. A cut-through
request is sent only while the count of its ingress and egress is zero. Each count is a 7-bit
register, and the decision reads a registered flag that the count is not zero plus a compare with
the frame of the previous descriptor, which is counted a cycle later. A granted frame leaves the
count one cycle after its result, while its ingress still has a request outstanding, and each
calendar registers its report, so a booking ends the wait two cycles after it is made, when the
calendar's next-free time already holds it.

Release of dropped frames
~~~~~~~~~~~~~~~~~~~~~~~~~

A dropped tail record is taken in the cycle it is resolved, and a forwarded one as soon as its
request register is free, so nothing on the release path can hold a tail record. Every list that
must go back to the free list passes through ``hfg_mode_release``:

* the list of a stored frame that the tail stage drops,
* the cells that the writer stored for a frame it did not keep (cut-through, overflow, no cell or
  301st chunk), which the tail record carries as a cell count and which go out as a length of
  256 bytes per cell,
* the list of a frame that a calendar drops at its intake. The calendar tells the ingress port in
  the cycle after it took the request, and the mode selector releases the list that it kept from
  that request.

Each ingress port has its own list of 25 entries in flops, which takes up to two lists per cycle
(an intake drop ahead of a tail drop). A merge moves one list per cycle, round-robin over the
ports, into one release queue, and a release register hands the oldest list to the drop walker.
The calendars keep no dropped frames, and their intake never stops. Only a no-gap drop goes
through the booker's release register, and while it waits there it holds nothing but the
best-effort queue of its own calendar.

The release queue is an ``hfg_ram_queue`` of ``NUM_CELLS`` entries (1,024 words of two 25-bit
lists in the large build). Every list in it belongs to a distinct frame that holds at least its
head cell, so the queue can never hold more lists than there are cells, and the merge needs no
ready. The checker asserts that the merge never finds the queue full.

The per-port lists are sized by admission. A frame of a port pushes at most one list, at its tail
record, at most ``H - 2`` cycles after it leaves flight, or at most ``N + 1`` cycles later at the
calendar intake. A frame that pushes in a window of ``W`` cycles is therefore in flight somewhere
in the ``W + N + H - 1`` cycles that end with the window. At most eight frames are in flight at the
start of those cycles, and admission lets at most eight frames start in any ``H = 8 x N + 8``
cycles, so the port pushes at most ``8 + 8 x ceil((W + N + H - 1) / H)`` lists in the window. The
merge takes a list of a waiting port at least every ``N`` cycles, and the largest backlog over all
``W`` is 24 lists in every build. The checker follows each port's lists in a model and asserts the
bound of 24.

The walker takes lists from this register and from the booker's, round-robin. The free list takes
one release per cycle, round-robin over the cell readers and the walker, so a walker that has a
cell to free is served at least once every ``N + 1`` cycles. Its link reads take cycles that
writers and readers leave idle. A writer asks for a link once per cell after the first of a frame,
which is at most once in 32 cycles, and a reader once per cell it reads after the first, at most
once in 16 cycles. So in any 32 cycles at least ``32 - 3 x N`` link cycles are idle (5 in the large
build, 17 in the small one), and each gives the walker the link of one cell. The walker follows
four lists at once and needs three cycles from a link read to the release, so neither limit holds
it below one cell every ``N + 1`` cycles over a run of lists, which gives the release bound of the
specification. The bound adds 64 cycles for the merge, the queue, the registers and the first link
read. It is argued and not checked by a tool or a test.

The free list can run dry while releases wait. Cells that wait for release are not free, so when
the cells held by stored frames and the cells waiting for release together reach ``NUM_CELLS``, a
writer that needs a cell finds none and the frame is dropped and counted in ``NO_CELL_DROP``, as at
any other time. Best-effort frames meet ``PROTECTED_RESERVE`` first, because waiting cells lower
the free level that it is compared with. The release wait never lets a writer stall, so staging
does not fill because of it.

Staging cannot overflow in the block. A chunk waits in staging only for its header decision, for
the writer and, in a cut-through frame, for the tap. The descriptor of a frame comes at most
``8 x N + 8`` cycles after its first beat, behind at most seven earlier frames of its port in their
lookup slots, and its decision five cycles later, which is before its 120th beat in every build.
The writer waits only for its bank in the rotation, one link grant per cell and one cell grant per
cell, each bounded by ``2P`` cycles, and it never waits for a tail record, whose stage takes it
within ``N - 1`` cycles. A tap that trails by 30 chunks faults and discards. This is argued and not
checked by a tool. ``top_staging_overflow`` drops jumbo frames from every port together at a
stalled egress, with short frames and fragments behind them, and checks that no port counts an
``OVERFLOW_DROP``.

Cell buffer
-----------

A cell is one row across the eight banks and holds eight 32-byte chunks. Chunk ``i`` of a frame is
in bank ``(b0 + i) mod 8`` of cell ``i / 8`` of its list, where ``b0`` is the frame's start bank.
Each bank is a 256-bit one-port RAM with one row per cell. Writes are always whole chunks, because
the RAMs have no write mask, and the last chunk of a frame is padded with zeros.

Bank rotation
~~~~~~~~~~~~~

Writes to the banks follow a fixed rotation, so no two writers ever meet on a bank. Reads are
granted step by step, with the owner of the rotation first. The rotation has ``P = max(N, 8)``
positions and two phases. The phase toggles every cycle, starting at 0 after reset, and the step
``k`` advances modulo ``P`` after every phase-1 cycle. In step ``k`` port ``p`` owns bank
``(p + k) mod P`` in each direction, and a position of 8 or more owns no bank.

.. list-table::
   :header-rows: 1

   * - Cycle of step ``k``
     - Write side
     - Read side
   * - phase 0
     - each writer presents at most one chunk for its bank, and the bank mux registers it
     - the bank performs the read chosen in the previous phase-1 cycle, and each reader sees
       whether its request won
   * - phase 1
     - the bank performs the registered write
     - each reader holds one request (bank and cell), and the bank array chooses one request per
       bank and registers it

A bank gives its read slot to its owner whenever the owner asks for it, and otherwise to the first
reader that asks in port order from the owner on. The priority mask of every bank for the next step
is registered at the step change, so the choice starts from flops. A reader asks for one bank per
step and therefore wins at most one. The winning port travels with the read, and the data returns
to that reader in the write-phase cycle of the next step, two cycles after its grant.

The writer registers a chunk out of staging one cycle before its bank slot, and the bank mux
registers it again before the RAM, so neither the 32:1 staging mux nor the port mux shares a cycle
with a RAM access. Each port owns every bank once per ``2P`` cycles in each direction, which gives
256 bytes per 18 cycles (48 Gb/s) in the large build against at most 8 bytes per cycle at the port.
The wait of a writer for one bank is at most ``2P - 1`` cycles. A reader reads at most one chunk
per step (16 bytes per cycle), from its own bank or from any bank whose owner does not ask for it.

Staging and writers
~~~~~~~~~~~~~~~~~~~

Each ingress port has a staging FIFO of 32 chunks in flops. Staging stays in flops because in one
cycle it can take an RX beat write, the writer's chunk read and a beat read by each of the two tap
readers, all at different chunks, and the ASAP7 macros have at most one read port. Its 8,192 data
bits per port make 73,728 flops in the large build. RX is registered once and each beat is
written into its chunk as it arrives. Every frame starts in a new chunk. A chunk leaves staging, in
order and at most one per cycle, once it is full or holds the last beat, the writer has written or
skipped it, the frame's header decision has arrived and, for a cut-through frame, the tap has taken
all its beats or is discarding.

The writer starts a frame in the first bank it owns once the frame's first chunk is staged, and
then writes one chunk per step. It writes speculatively, before the header decision. It keeps one
spare cell allocated ahead of need, which becomes the head of the next frame or the next cell of
the current one, and writes the link from the previous cell when it takes it.

A writer that needs a new cell at a bank slot and holds no spare misses that slot, unless the free
list hands it a cell in the same cycle. It reports the miss (``writer_free_miss``) in the next
cycle, which is a read cycle, and the free list answers in that cycle with a promise or a refusal
(``free_writer_refuse``). A writer that already holds a promise gets no new answer.

The free list promises a cell when its free count exceeds the cells already claimed, that is the
open promises, the cell that a writer without a promise takes in that cycle, and the misses of lower
ports in the same cycle. Otherwise it refuses, and the writer stops storing the frame as on an empty
free list, so its tail record carries ``no_cell``. A promise stays open until the writer is granted
a cell. While any promise is open, the allocation arbiter serves only promised writers, round-robin
among them, so the free count never falls below the open promises.

A chunk after the first of a frame is bound to its bank, which comes round again ``2P`` cycles after
the miss. A promised writer is granted a cell within ``2P - 3`` cycles of the promise, so it holds a
spare at that slot, and a writer misses at most one slot per cell, which the bound on tail records
above assumes. A first chunk can go to any bank, so a writer that waits for its first cell misses
one slot in every step until the cell comes, at most ``2P - 2`` cycles from its first miss to its
last. Note that the offer register is not refilled in every cycle. A spill moves four released cells
from the tail cache into the RAM, and when the head cache then runs empty the offer stays empty for
two cycles while the word is read back, so with many promises open and few free cells these gaps add
to the round-robin wait.

A frame table of 16 entries per port holds each frame's result until its decision and tail are
known, and the tail record leaves once the writer's link writes are done. The writer stops storing a
frame on a cut-through decision, a refusal of the free list, a staging overflow or a 301st chunk,
and its tail record then carries the head cell and the number of cells written, which the mode
selector releases.

A runt has at most three beats, so it lies inside its first chunk, which is the newest in staging.
When ``class_buffer_runt`` arrives with its last beat, staging drops that beat, invalidates the
chunk, steps the allocation pointer back and frees the frame slot, and ``seq`` does not advance.
The writer never takes the runt's chunk, because it is neither full nor last. A writer closes a
frame that overflowed staging only after the frame's last beat, so it never moves past a frame that
then turns out to be a runt.

Taps
~~~~

Each ingress port has two tap readers. A cut-through header decision reserves an idle reader and
loads the frame's first beat into its two-beat output FIFO in the same cycle. A crossbar connects
the readers to the launchers. A launcher attaches with ``{ingress, seq}``, before, with or after the
decision, and an attach that finds no reserved reader is held for up to 32 cycles until the
reservation arrives, and then dropped. A reader fetches a beat only once the RX side has written it.
It faults when 31 of the 32 chunks are in use and the oldest waits only for its frame, or when its
frame overflowed, so a slow follower never stalls the ingress port. A discard pulse or a fault makes
the staging release the rest of the frame up to its last beat as it arrives. A runt never reaches a
tap reader, because it gets no header decision.

Free list, links and drop walker
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The free list is a FIFO of cell numbers in a one-port RAM, four numbers to a word, with an
eight-entry head cache for allocations and an eight-entry tail cache for releases. After reset a
fill counter hands out cells 0 to ``NUM_CELLS - 1`` before any cell comes from the list, so nothing
depends on the RAM's initial contents. When the RAM holds no word, a release is handed out straight
from the tail cache. Allocations from the writers are served round-robin, promised writers first,
and releases from the readers and the walker round-robin, and the list takes one of each per cycle.
A refill read goes ahead of a spill write.

Frames are linked through a one-port link RAM with one entry per cell. Writers and readers share
its port round-robin, and the drop walker takes every cycle they leave idle. A link request is
granted in the cycle it is presented, the RAM is accessed in the next cycle and the data returns in
the cycle after, in request order. The walker releases a list given as a head cell and a length
(``ceil(length / 256)`` cells), from the mode selector or the booker. It follows up to four lists
at once, reads each link before it frees the cell, and takes no link read for a single-cell list.

Cell readers
~~~~~~~~~~~~

Each egress port has a cell reader. It takes read requests in departure order (a queue of two),
walks each frame's list up to two cells ahead of reading with one link read outstanding, and feeds
the chunks in frame order into a prefetch window. The window has a queue of four chunks per bank
and 64 reorder slots. A chunk enters the window only when its bank queue has room and a slot is
free, so the reader never reads a chunk it cannot hold.

In every read-phase cycle the reader prepares its request for the next step twice, once for a win
of its pending request and once for a loss, and registers both. The answer arrives in the
write-phase cycle and selects one of them. The reader asks for the bank it will own if that bank
queue holds a chunk, because the owner always wins. Otherwise it asks for the oldest chunk at the
head of a bank queue, found by comparing the slot numbers of the eight heads, which carry the
pointer's wrap bit for this. After a win the reader asks for the same bank again only when no other
bank queue holds a chunk. A request is always the head of its bank queue, because only a won
request pops a queue.

Returned data is written into the reorder slots in write-phase cycles, and the slots are read in
frame order in read-phase cycles, so the 64 slots of 256 bits are a one-port RAM. A slot is read
only when the output register is free or is being emptied, and the data is loaded into the
register in the following write-phase cycle. A cell is released when its last chunk is read from
the slots, so releases follow list order. The oldest chunk in the window reaches its slot at most
``2P + 6`` cycles after it becomes the oldest, because the reader asks for it at the latest in the
next step that owns its bank. An idle reader therefore presents a frame's first chunk at most
``2P + 14`` cycles after it takes the request (32 cycles in the large build), which the minimum
latency covers.

The bank queues (576 bits), the slot tags (832 bits) and the full flags stay in flops. The choice
reads the head and the next entry of all eight bank queues in the same cycle, and the delivery
reads the tag at the delivery pointer while insertion writes another, which a one-port RAM could
not serve. Every handshake output of the reader is also gated by the reset, because a reset that is
low from power-up reaches the flops only at the first clock edge and the outputs must be quiet
before it.

RAM access budget
-----------------

.. list-table::
   :header-rows: 1

   * - RAM
     - Accesses
     - Budget
   * - each bank
     - one write in every phase-1 cycle, owned by the rotation, and one read in every phase-0
       cycle, chosen per step with the owner first
     - exactly one access per cycle
   * - reorder slots, per reader
     - one write per returned chunk in phase-0 cycles, one read per delivered chunk in phase-1
       cycles
     - one access per cycle, writes and reads never in the same cycle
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
   * - request and departure queue RAMs, three per port
     - one pair written every second push, one pair read to refill the front
     - writes at most every other cycle, so a refill read always finds a free cycle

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
The push decision comes late in the selection cycle, so the calendar counts its departures in a
register of its own from the push and pop of the previous cycle, and the departure queue (built
with ``STAGED`` set) writes the RAM a cycle after the push that completes a pair. Neither changes
when the queue counts as full.

Tail requests pass a three-cycle intake before they are queued. Its stages are the round-robin
arbitration over ingress ports, the duration products with ``earliest`` moved ahead by the PTP gap,
and the duration sum. The duration is formed from the length times the byte time in three 14-bit
slices, plus the port's overhead times its byte time, which is precomputed per port. Header requests
have their end computed in two cycles beside the calendars and are offered in their first two
cycles, unless the launcher could no longer meet them. Every header is answered exactly four cycles
after it arrived, with a refusal when it was never taken.

The two request queues (32 each) and the departure queue (128) are instances of ``hfg_ram_queue``.
It holds its entries two per word of a one-port RAM, with a two-entry front in flops, so its head
is ready without a RAM read. It writes a pair on every second push and refills the front with one
read when the front runs empty, so the head of a busy queue is missing for one cycle in every two
entries. While protected requests are queued but their head is still on its way from the RAM, the
calendar starts nothing, so a best-effort request or a protected header never passes a protected
tail in that cycle. The departure queue is deep enough to book every frame when its tail arrives,
even behind a 9,600-byte frame at full load, so the request queues fill only when the launcher
stops taking departures or a window holds the best-effort head.

The intake takes a request whatever the queues hold, so no ingress ever waits for a full queue. It
counts the requests already in the two intake stages with the queued ones, and drops the arriving
request when its class has no room. It tells the ingress port of the drop in the next cycle, and
the mode selector releases the frame's list. The intake never stops. A no-gap drop is released
through the one release register that all calendars share round-robin.

Late requests
~~~~~~~~~~~~~

Booking times are 52 bits over 2^28 ns and are compared wrap-aware, so a queued request whose
``earliest`` lies more than 134 ms in the past would compare as future. Each request queue has an
``hfg_queue_age`` beside it, which keeps two bits per entry in queue order and counts the changes
of bit 16 of the LT nanoseconds since the push, up to two. The earliest time of a request lies
less than 2^16 ns after its push, because ``SF_LATENCY`` is below 2^16 ns, so after two changes it
has surely passed. A step that takes a late head uses LT of the previous cycle, less the PTP gap
where it applies, in place of ``earliest``, which gives the same booking as the true value. The
window release of a held best-effort request and its no-gap deadline are kept as sticky flags, set
when LT first passes them.

A departure can wait in the departure queue for as long as the MAC holds TX, and the launcher's
own compares hold for three quarters of the range only. The departure queue therefore has an
``hfg_queue_age`` too, with three bits per entry that count the changes of bit 25 of the LT
nanoseconds up to five. Every start lies less than a quarter range after its push and every guard
limit that can fire less than a quarter range after its start, so after five changes both have
passed. The head of the queue is then handed over with its start set to LT of the previous cycle
less the PTP gap and a guard limit that can fire set to that LT. An open guard limit stays open
because it is placed half a range from the new start, and the queue entry carries one extra bit
that says which kind it is. Each ``hfg_queue_age`` registers its head mark, and clears the age of a
pushed slot a cycle after the push, so neither the slot multiplexer nor the push drives a wide path.

Every booking time compare in the booker and the launcher reads only the low ``BOOK_NS_W + 24``
bits of the difference, and equality only those bits. With the default width this is the whole
booking time. A narrower test width leaves the adders as they are, since the low bits of a sum
depend only on the low bits of its terms.

The booker testbench checks ``hfg_queue_age`` at a 16-bit time, where half the range passes in a
few thousand cycles, and runs the calendars across more than half the range with requests held
and across three quarters of the range with departures held.

Flops and RAMs
~~~~~~~~~~~~~~

Every array of the booker and the mode selector that is larger than 4,096 bits and needs one read
and one write per cycle is a RAM behind ``hfg_ram_sp``: the two request queues of each calendar
(16 words of 640 bits each), its departure queue (64 words of 534 bits), the window table and the
mode selector's release queue (1,024 words of 50 bits).
These arrays stay in flops (widths of the large build):

.. list-table::
   :header-rows: 1

   * - Array
     - Bits
     - Reason
   * - frame contexts, per ingress port
     - 16 x 149
     - below 4,096 bits, and the head entry is read in every cycle without a RAM access
   * - front and waiting entry of each request queue, and with the pair to write of each
       departure queue
     - 3 x 320, or 5 x 267
     - the head is read in every cycle without a RAM access, and an entry waits for its partner
       before a pair is written
   * - dropped lists, per ingress port
     - 25 x 25
     - below 4,096 bits, and two lists can be written in one cycle
   * - age marks, per request queue
     - 32 x 2
     - every entry advances in the same cycle
   * - age marks, per departure queue
     - 128 x 3
     - every entry advances in the same cycle

Windows
~~~~~~~

The oper and admin halves of a port's window table share one RAM (128 x 50 bits in the large build,
flops in the small and formal builds). The tracker reads one entry every two cycles in read slots,
and software writes take the other cycles, so the one-port RAM never sees a read and a write
together. The tracker follows the calendar's horizon, ``max(now + min_latency, next-free)``, and
keeps the current window, the next one and one more read ahead, with the end of the last window it
passed. For each window it precomputes the start less the guard band and the start less the guard
band and one period, so the calendar loop only compares.

A commit walks the admin half through the read slots, one entry per slot, so the walk needs no
RAM port of its own and no search. The data of each read is compared in the next cycle with the
cycle time and with the stop of the entry before it, and a failure sets a flag that refuses the
commit at the end of the walk. Entry 0 also gives the first new window for the lead check, which
runs in the cycle after the last data and therefore after every best-effort booking already under
way has updated the next-free time. The tracker fetches no oper entry during the walk and offers
the calendar no windows, so best-effort requests wait. A full table of 64 entries takes
129 cycles.

The window check compares every candidate start with the current and the next window in the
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
short compare of the low bits, which is exact while the target is less than 128 ns ahead. A target
counts as ahead only while it lies less than a quarter of the booking time range ahead, and as past
otherwise. The guard limit goes through the same compare.

Lateness is sticky, because the wrapped compare turns a departure that waits through a long MAC
stall back into a future one after three quarters of the range. The compare keeps a flag for the
head that holds it past until it retires. A scan visits one queue slot per cycle, compares its
start and guard limit with LT and sets a sticky flag per slot, and the next head brings its flags
into the compare when it moves up. Every slot is visited within four cycles, far inside the quarter
range. A departure that waited longer than that in the calendar's queue arrives already due (see
Late requests). At intake the launcher marks a guard limit that lies a quarter range or more after its start
as open (the calendar writes start + 2^51 - 1 when no window lies ahead), and an open limit never
drops a frame.

The pacer keeps the due times of the next two beats at 2^-40 ns, rounds them up to 2^-24 ns and
tests them against the next cycle's LT in the same way. The port buffers four stored chunks and
a window of four tap beats, of which it presents the two oldest, with the newest straight from the
tap.

A frame ends in a beat that holds the FCS alone only when the beat due after its first one is missing
altogether. The tap reader holds the first two beats before the attach, so this takes a tap that
faults in the cycle in which it presents the first beat, and a launch with that beat before the
fault flag reaches the drop decision two cycles later. A frame that attaches after its start,
because the frame ahead released the tap only when it retired, can launch inside that window.

Each launch port keeps its four departure slots (1,112 bits in the large build), four stored chunks
(1,028 bits) and four tap beats (296 bits) in flops. None of them reaches the 4,096 bits from which
the RAM wrapper maps to a macro, and the departure slots are read in five places in every cycle
(head copy, next head, read request, attach and scan), which a one-port RAM could not serve.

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

The effective increment and the scaled byte times each have a pipelined multiplier of their own
(``hfg_time_product``), so their timing never depends on other traffic. The unit flips the sign bit
of the frequency word, which makes every partial product unsigned, forms the 16 by 16-bit digit
products in the first stage, compresses them with the operand shifted up by 40 bits, the negative
bias that undoes the sign flip, the byte time headroom and the rounding constant into a carry-save
pair in the second, adds the part below the result's LSB in the third and the rest with that carry
in the fourth, and saturates in the fifth. The increment unit recomputes the increment from the
registers in every cycle. Its result reaches the lead counter five cycles after the write's PREADY
and ``time_lt`` six cycles later, so LT takes a write exactly 11 cycles after its PREADY, and
writes in quick succession take effect in the order and spacing of their PREADYs.

``hfg_time_byte_scale`` runs the byte time unit in passes. A pass copies every byte time and the
frequency word in its start cycle, shifts one port per cycle into the multiplier, collects the
results and switches every port in the same cycle, ``N + 6`` cycles after the start. A byte time or
frequency write during a pass marks the values stale, and the next pass starts as soon as the
current one ends. The copy keeps every port of a pass on the same inputs, so a write never leaves
ports on a mixture of old and new values. Update busy covers a written increment until LT takes it
and every pass from its start to its switch.

The conversion multiplier (``hfg_time_scale``) serves only the converter. It adds the copies
selected by one radix-16 digit of the seconds difference to a carry-save pair in each of eight
cycles, resolves the 84-bit pair in three 28-bit chunks with a registered carry and needs 13 cycles
from issue to result. The converter samples LT and ToD of one cycle, has the multiplier form the
seconds difference times 10^9 and adds the rest. It answers exactly 19 cycles after it takes a
request.

``hfg_time_convert_arbiter`` shares the converter between ``hfg_regs`` and ``hfg_pon_sched``. It
offers ready to one requester at a time and only while the converter is idle, gives a tie to the
requester that was not served last (the register block on the first tie after reset) and returns
the result pulse only to the requester it accepted. The two ready outputs depend on the other
requester's valid, and they are the only time base outputs that are not registered.

PON burst scheduler
-------------------

Each pattern is kept in flops with the start of its next burst in LT (2,960 bits in the large
build). The flops stay, because every pattern is compared in every cycle, and the table is under
the 4,096 bits at which arrays go behind the RAM wrapper. A compare stage holds one 48-bit arming
compare per pattern. Selection uses an order matrix with one bit per pair of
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
the high part one cycle later, so no add is longer than the low part. ``RUNT_DROP`` takes a runt
from the classifier and one from the mode selector in the same cycle, so its counter adds two. The
225 port counters and the two PON counters of the large build (11,411 bits with their carries) are
flops, because several counters of one port advance in the same cycle and a one-port RAM could not
take them. The error
pulses of all ports are ORed into the sticky error bits, where an event wins over a clear in the
same cycle, and ``irq`` is registered from the enabled bits.

Reset
-----

``rst_n`` enters a two-flop synchronizer that asserts at once and releases after two clock edges.
Every control flop is reset. Data flops and RAMs are not, and no logic relies on their initial
contents, because the free list starts from its fill counter, the flow table from its valid bits
and every queue from its count. Admission clears its counts and frame state, so the first accepted
beat after reset starts an admitted frame.

Formal proofs
-------------

The proofs run in SymbiYosys on the formal build (``rtl/hfg_formal.f``), which has two ports, 16
cells and four windows. Each property has its own folder in ``formal/`` with a ``.sby`` file and a
harness that drives the units at their ports, and ``formal/common/`` holds the parts that several
harnesses share, such as the time base and register models. ``make formal`` runs every proof in
parallel, at most 540 s each, and prints one line per proof with its result, whether it is
unbounded or bounded to a depth, and its run time. The target fails when a proof fails, times out,
ends undecided or with an error, or when a property has no proof. A proof listed with its reason in
``formal/known_failing.list`` still runs and is reported as ``KNOWN FAIL``, but does not fail the
target. ``make formal-faults`` applies the test bug of each row of ``formal/faults.tsv`` to a copy
of the sources, runs that proof as a bounded check to the depth in the row, and fails unless every
proof fails on its bug. The rows of the induction proofs that run only with ``--long`` are checked
only by ``formal/run.py --faults --long``.

Every property is also written as concurrent SVA in ``dv/checkers/hfg_formal_props_*.sv``. Each
of these checkers is bound to its unit by its own bind file, and ``dv/checkers.f`` lists both, so
every top-level test checks the properties at the large and small sizes.

.. list-table::
   :header-rows: 1

   * - Proof
     - Property
     - Kind
     - Engine
     - Seconds
   * - ``cell_ownership``
     - No cell is lost or duplicated, and the free count covers every open promise
     - Unbounded, 1-induction
     - smtbmc bitwuzla
     - 35
   * - ``cell_ownership/promise``
     - A promised writer is granted a cell within ``2P - 3`` (13) cycles of the promise
     - Unbounded, 5-induction
     - smtbmc bitwuzla
     - 30
   * - ``no_overlap``
     - No two bookings on a port overlap
     - Bounded, 12 cycles from reset
     - smtbmc yices
     - 142
   * - ``no_overlap/no_overlap_induction``
     - No two bookings on a port overlap (``--long`` only)
     - Unbounded, 2-induction
     - smtbmc bitwuzla
     - 776
   * - ``no_overlap/queue``
     - A calendar queue keeps every request on its PTP adjustment
     - Unbounded, 1-induction
     - smtbmc bitwuzla
     - 268
   * - ``min_latency/booking``
     - Nothing is booked before its arrival plus the minimum latency
     - Bounded, 11 cycles from reset
     - smtbmc bitwuzla
     - 231
   * - ``min_latency/booking_induction``
     - Nothing is booked before its arrival plus the minimum latency (``--long`` only)
     - Unbounded, 2-induction
     - smtbmc bitwuzla
     - 712
   * - ``min_latency/launch``
     - No frame starts on TX before its booked start
     - Unbounded, 1-induction
     - smtbmc bitwuzla
     - 95
   * - ``guard_window``
     - No best-effort frame enters a guarded window (booker against the tracker contract)
     - Bounded, 9 cycles from reset
     - smtbmc yices
     - 155
   * - ``guard_window/table``
     - The windows tested are those of the table (booker against the tracker contract)
     - Bounded, 9 cycles from reset
     - smtbmc yices
     - 301
   * - ``guard_window/place``
     - The windows tested and the booking lie near now (booker against the tracker contract)
     - Bounded, 9 cycles from reset
     - smtbmc yices
     - 128
   * - ``guard_window/tracker``
     - The window tracker keeps the window view contract
     - Unbounded, 3-induction
     - smtbmc bitwuzla
     - 129
   * - ``guard_window/arith``
     - The booker's segmented and split adders equal plain sums
     - Unbounded, combinational
     - smtbmc bitwuzla
     - 20
   * - ``guard_window/join``
     - The facts of the three booking proofs keep a best-effort booking clear of every window
     - Unbounded, 1-induction over six stages
     - smtbmc bitwuzla
     - 104
   * - ``frame_once/mode``
     - Every frame is forwarded or dropped exactly once (mode selector)
     - Unbounded, 2-induction
     - smtbmc bitwuzla
     - 21
   * - ``frame_once``
     - Every frame is forwarded or dropped exactly once (mode selector and booker)
     - Bounded, 15 cycles from reset
     - smtbmc yices
     - 94
   * - ``frame_once/order``
     - No cut-through offer while an earlier frame of the ingress and egress waits for its booking
       (mode selector and booker)
     - Bounded, 15 cycles from reset
     - smtbmc yices
     - 186

The seconds are those of ``make formal`` with eight proofs at a time on the build machine with
little other load. Under full load from other jobs the same proofs took two to five times as long.
The three bounded guard-window rows were measured with ``formal/run.py --only`` on those proofs
alone, three at a time, and ``guard_window/join`` on its own, while other jobs kept the load of the
eight-core machine above 40. The tracker and adder proofs were not run again. The
``no_overlap/queue`` row was measured with ``formal/run.py --only`` on that proof alone, while other
jobs kept the load average near 50, and took 135 s of processor time. The two induction rows were
measured with SymbiYosys on each proof alone, two at a time, at a load average between 15 and 20.

Free list
~~~~~~~~~

The harness drives ``hfg_free_list`` with free allocation requests and releases. A release names a
cell that the releasing side holds, no cell is released by two sides in one cycle, and a release
is held until it is taken. The harness follows which cells are held and asserts that no cell is
handed out while it is held, that every handout goes to exactly one writer, and that the free count
equals the number of cells nobody holds. The lemmas place every free cell in exactly one place of
the list (the offer register, the head or tail cache, a RAM word or the read in flight) or above
the fill counter, and tie the cache and RAM pointers to their counts. With them the proof closes by
1-induction, so it holds for every reachable state.

The harness also drives the writers' misses as free inputs. A request holds until it is granted, a
miss comes only in the cycle after a write cycle in which the writer asked for a cell and got none,
and no miss comes during reset. The proof asserts that the free count never falls below the open
promises and that a promised writer keeps its request. ``cell_ownership/promise`` adds a counter per
writer and proves by 5-induction that a promise is granted within ``2P - 3`` cycles (13 at two
ports). Larger builds are not proved. The simulator checks the same bound in the large and small
builds (``promise_kept`` in the free list checker).

Launch time
~~~~~~~~~~~

Nothing departs before its arrival time plus the minimum latency. The booking proofs show that the
calendar books no start earlier than that, and this proof shows that the launcher never shows the
first beat of a frame on TX before its booked start. The harness drives ``hfg_launcher`` with free
departures, chunks, tap beats and MAC ready, and checks port 0 while the other port stays idle.
Every launch port is the same module with the same parameters and the checked port has a free byte
time, so the proof holds for every port. A departure reaches the launcher less
than 2^21 ns before its start and less than 2^20 ns after it, and no departure is still queued
2^24 ns after its start, because the MAC takes beats when idle and the cell buffer delivers chunks
within the read lead. These bounds keep every wrap-aware compare well inside a quarter of the
booking time range.

The proof closes by 1-induction with these lemmas:

- The queue count equals the pointer distance, and the head copy equals the slot at the head.
- The compare flags of the head (past and near, taken from the stay or move compare) equal the
  distance from now to the head's start.
- A sticky late flag, in a slot or in the compare, is set only on a start that lies in the past.
- A launch happens only when the next cycle's time has reached the head's start.
- TX frame tracking agrees with the frame state and the output stage, and a first beat is shown for
  the first time exactly one cycle after its launch.

The fine compare on the low bits is checked by these lemmas, and the test bug that drops its sign
bit fails the launch lemma.

Frame outcome
~~~~~~~~~~~~~

Both harnesses drive the mode selector with free descriptors and tail records. They come in frame
order per ingress port, and a descriptor comes only while the classifier holds an admission credit
for the frame, so at most eight frames per ingress port lie between descriptor and freed context.

``frame_once/mode`` drives ``hfg_mode_select`` alone, with free header results, free ready from
the booker and free intake drops, each only in the cycle after a request was taken. It picks one frame at its descriptor and watches it until its tail record is
taken. The frame must be granted cut-through at most once, and its tail must end it in exactly one
outcome: the tail of a granted frame is neither requested nor dropped, and every other tail is
requested or dropped. The lemmas keep the contexts of each port in frame order between the read and
write pointers, tie the admission count to the context count, keep every frame that waits for its
header result on its own undecided context, and keep the watched frame in its context, marked
cut-through exactly when it was granted. The proof closes by 2-induction and is unbounded.

``frame_once`` adds ``hfg_booker`` behind the mode selector and watches one frame by ingress port
and sequence number from reset. The mode selector must end it in exactly one of a cut-through
grant, a tail request or a drop, and only after its descriptor, and the booker must end a tail
request that it took in exactly one booking or drop. The proof is bounded at 15 cycles from reset.
Descriptors may come from cycle 5 on, so the bound holds a watched frame whose descriptor, decision
five stages later, tail record and booking or drop all fall inside it, behind up to seven other
frames of its ingress port. The bound does not reach a sequence
number used a second time on one port (after 32 frames), nor booker queues that take longer than
15 cycles to fill. For the mode selector these states are covered by ``frame_once/mode``, and for
the booker only by the simulator checkers.

``frame_once/order`` runs the same harness to the same depth. It follows the watched frame from a
descriptor that forwards it until its grant, its drop or its booking, and asserts that no later
frame of the same ingress to the same egress is offered for cut-through meanwhile. It is a proof of
its own because together with the outcome properties it takes several times as long to solve.

Booker harness
~~~~~~~~~~~~~~

The booker proofs share ``hfg_formal_booker_bench``, which drives ``hfg_booker`` at its ports from
free inputs. LT starts at zero and advances by a free increment near 2.353 ns, the byte time of
each port lies between 0.25 and 1 ns, and the latency settings are free within the rules of the
booking section. A request reaches the booker with its earliest time less than 2^17 ns ahead of
now and less than 2^20 ns behind it, and the launcher takes no departure while the calendar has
booked 2^20 ns ahead. No request comes in the first four cycles after reset, so the first one
arrives in cycle 5. The first cut-through booking on a port is made in cycle 7, the next ones every
two cycles after it, and the first store-and-forward booking in cycle 10.

The bench also holds the lemmas of the induction proofs. They tie the next-free time to LT, keep
one step at a time in the calendar and the departure count on the queue's own, and keep every
queued request on its PTP adjustment. The counts and places of each ``hfg_ram_queue`` come from
``hfg_formal_ram_queue_lemmas``, which is bound into the queue and read only by the induction
proofs, so the bounded proofs read no queue internals.

With ``FREE_QUEUE_READS`` set, the bench keeps only the queue lemmas of the registers in front of
the RAM and assumes that a word read from the RAM of a protected or best-effort queue carries the
PTP adjustment of both its requests. It asserts in turn that a request is pushed only into space
and popped only from a valid head. A header's end is then bounded by the width of its two duration
words (less than 2^16 ns after its earliest time) instead of through the multiply.

Booking overlap
~~~~~~~~~~~~~~~

``no_overlap`` remembers where the last booking on each port ends and asserts that the next one
starts no earlier. It is bounded at 12 cycles from reset with yices. The bound holds the first
three bookings on each port, cut-through and store-and-forward, at free request times, lengths,
byte times and settings, so every order of a booking against a next-free time set by an earlier
booking is reached. It does not reach a full queue, a late queue head (2^17 ns after its push) or a
best-effort request held by a window, which the booker testbench covers.

``no_overlap_induction`` states the same property as a 2-induction with the lemmas. It reads
three abstractions, each of which only widens what the booker can do or is proved on its own:

- The window tracker's view and commit and the outcomes of the window check are cut free, because
  start of a booking never depends on them. They decide only whether and when a best-effort
  request is booked.
- The RAM reads of the protected and best-effort queues are free words on their PTP adjustment
  (``FREE_QUEUE_READS`` of the bench).
- The booker package is read with the plain adders of ``guard_window/arith``.

``no_overlap/queue`` proves the queue assumption by 1-induction. It drives one ``hfg_ram_queue``
at the depth of both calendar queues with free pushes and pops, a push only into space, a pop only
from a valid head and every pushed request on its PTP adjustment for a fixed gap. It asserts that
every stored request, both requests of a RAM read and the head keep that adjustment.

With these abstractions the induction closes, so the property holds for every reachable state,
at free request times, lengths, byte times and settings and at the widths of the formal build.
With bitwuzla it took 776 s (547 s of processor time) while other jobs kept the load average of
the eight cores between 15 and 20, and 502 s in ``make formal-long`` on the RTL of this release
under a similar load. That is too close to the limit of ``make formal``, so
``no_overlap_induction`` runs only with ``make formal-long`` and the bounded proof stays in
``make formal``. Under a load average near 60 the same step ran 18 minutes undecided, and with
yices instead of bitwuzla both inductions ran 14 minutes undecided at a load average near 30.
Without the free queue reads, with every queue lemma, yices and bitwuzla ran undecided for 6 and
2 minutes.

Booking latency
~~~~~~~~~~~~~~~

``min_latency/booking`` asserts that a store-and-forward booking starts no earlier than now plus
the minimum latency and no earlier than the earliest time of its request, and that a cut-through
booking starts exactly at the earliest time of its header request while the launcher still has its
set-up time. It is bounded at 11 cycles from reset with bitwuzla, which holds the first two
cut-through bookings and the first store-and-forward booking on each port. Its limits are those
of the overlap proof. ``booking_induction`` reads the same abstractions as
``no_overlap_induction`` and closes by 2-induction with bitwuzla in 712 s (534 s of processor
time) under the same load (400 s in ``make formal-long`` on the RTL of this release), so the
booking-latency property also holds for every reachable state. It runs only with
``make formal-long`` for the same reason.

Guarded windows
~~~~~~~~~~~~~~~

The guard-window property is proved in six parts. Five of them share the window view contract
``hfg_formal_window_view``, and the sixth joins their facts. The contract follows the committed
table of a port and the window the tracker is at, and states what the tracker offers the calendar:

- no window before a commit is accepted, and an accepted commit only while the view was not ready
  in that cycle and the one before, so that no best-effort step is under way,
- once the commit is accepted and the view is ready, the current window and the next one in table
  order, each with its end, its start less the guard band and its start less the guard band and
  one period,
- the end of the last window passed, kept and dropped exactly as the tracker does,
- a step to the next window only once the horizon has reached the end of the current one.

``guard_window/tracker`` drives ``hfg_window_tracker`` and ``hfg_window_table`` with free table
writes, one well-formed commit, free horizon and next-free times and the booker's alternating read
slots. The guard terms are held from the third cycle after reset, as the booker's registers hold
them. The proof asserts the contract and closes by 3-induction, with lemmas that tie the RAM to the
writes, the table in use to the commit, and the fetch pointer and the three slots to the windows
that follow the current one, so it holds for every reachable state.

``guard_window/arith`` shows for every input that the booker's segmented adder (``fine_add``), the
sums and differences built on it (``bt_sum``, ``bt_difference``, ``fine_time_sum``,
``fine_time_difference`` and ``fine_time_words_sum``) and the split sums and differences of the
window check and the calendar equal the plain sums.

``guard_window``, ``guard_window/table`` and ``guard_window/place`` drive the booker through the
booker harness. They read a stand-in for ``hfg_window_tracker`` whose view, commit acceptance and
window steps are free within the contract, which they assume, and a copy of the booker package in
which ``hfg_formal_plain_adders.py`` writes the six adder functions of ``guard_window/arith`` as
plain sums, so the solver reasons about them by words. They also assume, at each use, that the split
sums of the window check and the calendar equal the plain ones. Each port has free table entries and
is committed once, with its base less than 2^24 ns ahead and a cycle of at least 2^21 ns. For every
best-effort booking made while the table is in force, ``guard_window`` asserts that:

- the windows the calendar tested are those the tracker offered when the step started,
- the booking ends, at 2^-40 ns, no later than the start of the first less the guard band and one
  period, or starts at or after its end and ends no later than the start of the second less the
  guard band and one period,
- the booking starts at or after the end of the last window the tracker passed, if it passed one.

``guard_window/table`` asserts for the same bookings that the windows offered are the window the
tracker was at and the next one of the table, and that the guard band and period of the registers
are those of the settings. ``guard_window/place`` asserts that:

- the window passed last is the one before in table order,
- the window lies in the cycle that now lies in or in one on either side, and the booking starts
  less than 2^25 ns before and less than 2^26 ns after the start of that cycle,
- the window is the first of the table while none has been passed,
- the booking lasts less than 2^16 ns.

The three proofs share out these facts only to keep each within the limit. ``guard_window/join``
proves that together they keep the booking clear of every window of the table. It reads the same
facts module as the three proofs, with each fact assumed instead of asserted, over free inputs of
the RTL widths. The table has one to four windows, in order and apart as the tracker checks them at
commit and as the harness of the three proofs assumes. The guard band is below 2^16 ns and the
period below 16 ns, the widths of the guard band register and of the increment's nanoseconds. The
window the calendar was at is placed on zero, which loses no case because the facts and the claims
read times only by their differences. Every time is then taken at its value nearest zero, on a line
at 2^-40 ns that does not wrap, and the proof asserts in six stages:

#. The booking, the two windows tested and the window passed last lie within half the booking
   range (2^27 ns) of zero.
#. The windows tested and passed are, on the line, the windows of the table that the facts name.
#. On the line, the booking ends by the limit of the first window tested, or starts at its end or
   later and ends by the limit of the second, and it starts at or after the end of the window
   passed last.
#. Every window of the table ends no later than any later entry starts.
#. A later window of the table starts no earlier than the second window tested, and an earlier one
   ends no later than the window passed last.
#. The booking ends no later than the start of the window less the guard band and one period, or
   starts at or after its end.

The window of the last two stages is any entry of the table in the cycle of the window the calendar
was at, in the cycle before or after it, or at any base at least two cycles away within the range of
LT (2^48 ns). These far bases include every real one, so the proof needs no multiply by a cycle
count. A window before the table base counts only once a window has been passed, because until then
the calendar is at the first window of the table. The inputs are held from the first cycle and the
stages follow one a cycle, so the 1-induction proves each stage from the ones before it and the
proof holds for every input. Cover statements, run in cover mode, reach the last stage with an
earlier window and a booking past the current one, with a window two or more cycles later, and with
a later window before any window has been passed. The join itself is unbounded, but the facts that
it joins hold only as far as the three booking proofs reach. The simulator checker
``hfg_formal_props_windows`` also tests every booking against all windows directly.

The stand-in can accept a commit in the cycle after it and stand at any window that the horizon
allows. Cover statements of the harness, run in cover mode at 16 cycles, show when each case is
first reached:

.. list-table::
   :header-rows: 1

   * - Best-effort case against a table in force
     - First cycle
   * - Cut-through booking
     - 7
   * - Booking after a passed window
     - 7
   * - Store-and-forward booking
     - 10
   * - Booking behind another departure of the port
     - 10
   * - Request held by a window
     - 10
   * - Held request booked after the window
     - 14

The three booking proofs are bounded at 9 cycles from reset, which holds the first cut-through
booking of each port against a table in force, at any window that the horizon allows. At 11 cycles,
which would hold the first store-and-forward booking, ``guard_window/place`` passed with bitwuzla
but close to the limit of ``make formal`` even with less load than above, and ``guard_window`` did
not finish with either solver in nearly three times the limit. ``guard_window/table`` was not tried
at that depth. Store-and-forward bookings and held requests therefore lie beyond the bound, and only
the simulator checker tests them. The stand-in takes one commit per port, so the proofs do not reach
a second commit, and they do not reach a full queue or a table whose cycle now lies in the past. The
booker testbench and the top-level window tests cover these cases.
