Highlander-FHGW interface specification
=======================================

Highlander-FHGW is a fronthaul gateway between the MAC clients of Ethernet ports and one PON port.
It classifies every frame from its header, stores it in 256-byte cells of a shared buffer and books
its departure on the egress port, at the header for a cut-through frame and at the tail for a stored
one. A frame whose flow and class allow it, and whose egress is free at the right moment, is sent
cut-through straight from the ingress staging buffer. Every other frame is sent store-and-forward.
IEEE 1588 event messages leave with their residence time added to the correctionField, so the block
acts as a one-step transparent clock. A PON burst scheduler turns programmed patterns into grant
requests for the OLT.

You see the block at its stream ports, its PON request port, the exported time and the APB
registers. This document states what you see there.

Builds
------

One top module, ``hfg_top``, is compiled with one of three build packages. Each build has its own
file list in ``rtl/``.

.. list-table::
   :header-rows: 1

   * - Build
     - File list
     - Ethernet ports
     - PON port
     - Cells
     - Flows
     - Window entries per table
     - PON patterns
   * - large
     - ``rtl/hfg_large.f``
     - 8 (ports 0 to 7)
     - port 8
     - 2048 (512 KiB)
     - 256
     - 64
     - 16
   * - small
     - ``rtl/hfg_small.f``
     - 4 (ports 0 to 3)
     - port 4
     - 1024 (256 KiB)
     - 64
     - 32
     - 8
   * - formal
     - ``rtl/hfg_formal.f``
     - 1 (port 0)
     - port 1
     - 16
     - 4
     - 4
     - 1

The PON port is always the highest port number and behaves like any other port on the data path.
In this document ``N`` is the number of ports including the PON port (9, 5 or 2).

Clock and reset
---------------

The block has one clock, ``clk``, with a nominal frequency of 425 MHz. APB4 runs on ``clk``.
``rst_n`` is asynchronous and active low. Its assertion acts at once, and its release is
synchronized inside the block, so the block leaves reset on the second rising edge of ``clk`` after
``rst_n`` rises. The first cycle after that edge is called the first cycle after reset.

While the block is in reset, no port accepts a transfer. ``rx_tready``, ``tx_tvalid``,
``pon_req_valid`` and ``apb_pready`` are low, and so is ``irq``. Reset returns every register to its
reset value and clears every counter, the sticky errors, the flow table (every entry invalid, every
rate bit clear), the PON patterns (every pattern disabled), a conversion in progress, all frames in
flight and the buffer (every cell free). LT and ToD restart at zero. A frame that is being received
or sent when reset is asserted is lost. A TX frame cut by reset ends without ``tx_tlast``, so the
MAC must discard it.

Every interface can be used in the first cycle after reset:

* The first beat that ``rx_tready`` accepts starts frame 0 of its port, even if the MAC is sending
  the rest of an earlier frame.
* If ``apb_psel`` is high in that cycle, the slave starts the transfer, whether the master is in
  its setup or its access phase, and completes it normally.
* ``mac_lt`` is zero in that cycle and advances by the reset increment in every later cycle.

Ports
-----

Per-port signals are packed vectors indexed by port number.

.. list-table::
   :header-rows: 1

   * - Signal
     - Direction
     - Width
     - Meaning
   * - ``clk``
     - in
     - 1
     - clock
   * - ``rst_n``
     - in
     - 1
     - asynchronous reset, active low
   * - ``rx_tvalid``
     - in
     - N
     - RX beat valid
   * - ``rx_tready``
     - out
     - N
     - high whenever the block is out of reset
   * - ``rx_tdata``
     - in
     - N x 64
     - RX data, the first byte on the wire in bits 7:0
   * - ``rx_tkeep``
     - in
     - N x 8
     - byte valid, contiguous from byte 0, all ones except on the last beat
   * - ``rx_tlast``
     - in
     - N
     - last beat of the frame
   * - ``rx_fcs_error``
     - in
     - N
     - FCS error flag of the frame, valid with ``rx_tlast``
   * - ``rx_sfd_ts``
     - in
     - N x 48
     - SFD timestamp (``ts_t``), valid with the first beat of a frame
   * - ``tx_tvalid``
     - out
     - N
     - TX beat valid
   * - ``tx_tready``
     - in
     - N
     - TX beat accepted
   * - ``tx_tdata``
     - out
     - N x 64
     - TX data, same byte order as RX
   * - ``tx_tkeep``
     - out
     - N x 8
     - byte valid, contiguous from byte 0, all ones except on the last beat
   * - ``tx_tlast``
     - out
     - N
     - last beat of the frame
   * - ``mac_lt``
     - out
     - 48
     - LT of the current cycle (``ts_t``), for the MAC timestamps
   * - ``pon_req_valid``
     - out
     - 1
     - PON grant request valid
   * - ``pon_req_ready``
     - in
     - 1
     - PON grant request accepted
   * - ``pon_req``
     - out
     - 88
     - grant request ``{alloc_id[15:0], start (ts_t), bytes[23:0]}``
   * - ``apb_psel``, ``apb_penable``, ``apb_pwrite``
     - in
     - 1 each
     - APB4 control
   * - ``apb_paddr``
     - in
     - 16
     - byte address
   * - ``apb_pwdata``, ``apb_pstrb``, ``apb_pprot``
     - in
     - 32, 4, 3
     - APB4 write data, byte strobes, protection
   * - ``apb_prdata``, ``apb_pready``, ``apb_pslverr``
     - out
     - 32, 1, 1
     - APB4 read data, ready, error
   * - ``irq``
     - out
     - 1
     - level interrupt

The block places these requirements on the MACs:

* The RX MAC may hold ``rx_tvalid`` low between beats of a frame. To meet the cut-through timing
  below it holds it low for at most one cycle among the first three beats, and for at most one
  cycle between the beat that completes the flow key and the last beat of a PTP correctionField.
* The TX MAC holds ``tx_tready`` high whenever it is idle. Once it has taken the first beat of a
  frame it may hold ``tx_tready`` low inside that frame for any time, and otherwise it takes beats
  at least at its line rate. It accepts cycles with ``tx_tvalid`` low inside a frame.
* The block holds ``tx_tdata``, ``tx_tkeep`` and ``tx_tlast`` stable while ``tx_tvalid`` is high and
  ``tx_tready`` is low.

Frame format
------------

Frames on RX and TX carry their FCS. A frame is 64 to 9,600 bytes long including the FCS and
carries zero, one or two VLAN tags. Byte 0 is the first byte of the DA. Beat ``n`` carries bytes
``8n`` to ``8n + 7``, and byte ``8n + l`` is in lane ``l`` (``tdata[8l+7:8l]``).

Time base
---------

The block keeps two counters that advance by the same increment in every cycle. Local time (LT) is
a linear count of nanoseconds that is never loaded or stepped. Every arrival time, booking,
residence time and window position inside the block is in LT. Time of day (ToD) is PTP time in
seconds and nanoseconds, which you can load and step. Both counters accumulate at 2^-40 ns and show
the top 32 fraction bits.

.. list-table::
   :header-rows: 1

   * - Format
     - Fields
     - Use
   * - LT
     - 48-bit ns, 32-bit fraction
     - local time, wraps after 2^48 ns (78 hours)
   * - ToD
     - 48-bit seconds, 30-bit ns, 32-bit fraction
     - PTP time of day, ns always below 10^9
   * - ``ts_t``
     - 32-bit ns, 16-bit fraction
     - ``mac_lt``, ``rx_sfd_ts``, PON burst start (LT modulo 2^32 ns)
   * - booking time
     - 28-bit ns, 24-bit fraction
     - LT modulo 2^28 ns, compared wrap-aware over half its range (134 ms)
   * - latency
     - 32-bit unsigned, unit 2^-16 ns
     - latency, margin and guard band registers
   * - correctionField
     - 64-bit signed, unit 2^-16 ns
     - as in IEEE 1588
   * - byte time
     - 40-bit fraction of 1 ns (unit 2^-40 ns)
     - per-port byte times
   * - frequency word
     - 32-bit signed, unit 2^-40
     - trim of the increment

Increment and frequency word
~~~~~~~~~~~~~~~~~~~~~~~~~~~~

You program the nominal increment ``M`` (``TIME_INCR_NS`` and ``TIME_INCR_FRAC``, in units of
2^-32 ns) and the frequency word ``F`` (``TIME_FREQ``). The effective increment, in units of
2^-40 ns, is

    I = M x 2^8 + floor((M x F + 2^31) / 2^32)

which is the exact product ``M x (1 + F x 2^-40)`` rounded to the nearest 2^-40 ns, a half rounded
up, and saturated at 2^44 - 1. ``F`` = 219,902,326 is +200 ppm. The rounding error is below
2^-41 ns per cycle, so LT stays within 0.1 ns of ``M x (1 + F x 2^-40)`` times the cycle count for
more than 10^11 cycles. ``TIME_INCR_EFF_LO`` and ``TIME_INCR_EFF_HI`` show ``I``.

The increment has a pipelined multiplier of its own, so no other traffic moves its timing. If a
write of ``TIME_INCR_NS`` or ``TIME_FREQ`` has its PREADY in cycle ``p``, the increment computed
from the new value is in effect from cycle ``p + 11``. With ``I(c)`` the increment in effect in
cycle ``c``, LT and the ToD (between loads and steps) advance as

    LT(c) = LT(c - 1) + I(c)

at 2^-40 ns, where ``I(c)`` is computed from ``M`` and ``F`` as they are after every write whose
PREADY is in cycle ``c - 11`` or earlier. In the cycle of a change LT is therefore the previous
LT plus the new increment, and ``mac_lt`` and ``SNAP_LT`` show it truncated to their fractions.
Every write takes its own place in the pipeline, so writes in consecutive APB transfers take effect
the same number of cycles apart as their PREADYs and the last written value wins.
``TIME_INCR_EFF_LO`` and ``TIME_INCR_EFF_HI`` show the new increment from cycle ``p + 5``.

Scaled byte times
~~~~~~~~~~~~~~~~~

Each port has a byte time ``B`` (``PORT_BYTE_TIME``, unit 2^-40 ns). The MAC line clocks are
derived from the block's own reference, so a byte lasts ``B x (1 + F x 2^-40)`` in LT. Bookings
use the scaled byte time

    B' = B + ceil(B x (F + 2^29) / 2^40)

saturated at 2^40 - 1, which ``PORT_SCALED`` shows. The added 2^29 (488 ppm) is a headroom that
keeps a booking at least as long as its frame on the wire when ``F`` rises after the booking is
made. For a MAC with a free-running clock, program ``B`` long by the MAC's tolerance.

All scaled byte times are recomputed together in a pass on a second pipelined multiplier, which
serves nothing else. A pass starts in cycle ``s`` when no pass is running and either a write
of ``TIME_FREQ`` or ``PORT_BYTE_TIME_HI`` has its PREADY in cycle ``s`` or such a write had its
PREADY while the previous pass was running. The pass takes ``B`` of every port and ``F`` as they
are in cycle ``s``, runs in cycles ``s + 1`` to ``s + N + 5``, and every port uses the new ``B'``
from cycle ``s + N + 6``. A write while no pass runs therefore takes effect ``N + 6`` cycles after
its PREADY (15, 11 or 8 cycles in the large, small or formal build), and a write during a pass
waits for the next one. Until a pass ends, every port keeps its previous ``B'``. A booking takes
``B'`` in the cycle stated under Booking rules.

Conversions, window commits and PON commits never move any of these cycles.

Frequency changes under traffic
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

A booking made with ``B'`` of frequency word ``F0`` is at least as long as its frame on the wire
while ``F`` stays at or below ``F0 + 2^29``, because every byte is then booked at least as long as
it lasts. The next booking, and a PTP event frame behind it, then finds the MAC idle at its start,
however long the chain of bookings before it. You must keep this rule:

* ``F`` never exceeds by more than 2^29 any value that it had in the previous 134 ms (half the
  booking time range).

Any sequence of writes within a band of 2^29, such as +-200 ppm (a band of 0.82 x 2^29), keeps
the rule at any rate. A lower ``F`` only shortens the frames on the wire. Raise ``B`` of a port
only while the port has no booking ahead of it, for example while it is disabled and empty.

ToD rollover, load and step
~~~~~~~~~~~~~~~~~~~~~~~~~~~

The ToD nanoseconds roll over into the seconds at 10^9, and the seconds wrap at 2^48. A load
replaces the ToD with the ``TOD_LOAD`` registers, and a step adds the signed value
``TOD_STEP_NS + TOD_STEP_FRAC x 2^-32`` ns. A step crosses second boundaries in both directions.
If the ``TIME_COMMAND`` write has its PREADY in cycle ``p``, the ToD of cycle ``p + 4`` equals the
loaded value, with its bits below 2^-32 ns zero, and the stepped ToD is in effect from cycle
``p + 5``. Neither changes LT, so a residence time
that spans a step is still exact and booked departures keep their LT.

Snapshot and conversion
~~~~~~~~~~~~~~~~~~~~~~~

A snapshot copies the ToD and LT of one cycle, the cycle before the PREADY of its ``TIME_COMMAND``
write, into the ``SNAP`` registers. A snapshot in the same write as a load or step shows the time
before the load or step.

A conversion turns the ToD ``X`` in the ``CONV_TOD`` registers into LT. The block samples LT and
ToD of one cycle (``L`` and ``T``), each truncated to 2^-32 ns, and returns

    Y = L + (X - T)

modulo 2^48 ns, exact at 2^-32 ns, in the ``CONV_LT`` registers. The seconds difference
``X.sec - T.sec`` is taken modulo 2^48 and must then fit a signed 32-bit number, so 2^48 - 3 s
against 0 s converts as -3 s. Otherwise ``TIME_STATUS.CONVERT_ERROR`` and the
sticky error ``CONVERT_RANGE`` are set and the result is zero. ``TIME_STATUS.CONVERT_DONE`` is set
19 cycles after the converter takes the request, or 4 cycles after it when the seconds difference
is out of range, together with ``CONVERT_ERROR`` and ``CONVERT_RANGE``. The converter is then free
for the next request. A load or step between the sample and the use of
the result moves ToD against LT, so convert base times after a step.

The same converter turns the base times of window commits and PON patterns into LT, one request
at a time, with the same range rule. The register block, with its software conversions and window commits, and the PON
scheduler ask through an arbiter. A requester that asks alone is served as soon as the converter is
idle. When both ask in the same cycle, the one that was not served by the previous conversion goes
first, and the first tie after reset goes to the register block. A request therefore waits for at
most one conversion of the other requester. Only conversions of the register block set the sticky
error ``CONVERT_RANGE``, and a PON base time out of range refuses its commit.

Frame path
----------

Each frame is parsed as it arrives, looked up in the flow table and decided. A frame that the
calendar of its egress grants at its header is sent cut-through. Every other frame that is not
dropped is stored, booked at its tail and sent store-and-forward. Frames of one flow keep their
order, because one flow has one ingress, one class, one egress and one queue. Each egress sends
frames in the order of their booked departures.

Outcomes
~~~~~~~~

Every frame has exactly one outcome. The first row that applies decides it. Counters marked
ingress count on the ingress port, and counters marked egress on the egress port.

.. list-table::
   :header-rows: 1

   * - Situation
     - Outcome
     - Counter
   * - eight frames of the ingress port in flight at the first beat (see Admission)
     - ignored whole
     - ``ADMIT_DROP`` (ingress)
   * - last beat before the flow key is complete (see Runts)
     - dropped at its last beat
     - ``RUNT_DROP`` (ingress)
   * - descriptor without a hit (no entry matches, or the header queue overflowed)
     - dropped at its tail
     - ``LOOKUP_MISS`` (ingress)
   * - flow mode drop
     - dropped at its tail
     - ``FLOW_DROP`` (ingress)
   * - egress port disabled when the frame is decided
     - dropped at its tail
     - ``DISABLED_DROP`` (ingress)
   * - best-effort frame while the free cells are below ``PROTECTED_RESERVE`` when it is decided
     - dropped at its tail
     - ``RESERVE_DROP`` (ingress)
   * - cut-through granted at the header
     - sent cut-through, or stomped or dropped (see Cut-through)
     - ``CUT_THROUGH`` (ingress)
   * - FCS error flag on the last beat
     - dropped at its tail
     - ``FCS_DROP`` (ingress)
   * - runt (under 64 bytes)
     - dropped at its tail
     - ``RUNT_DROP`` (ingress)
   * - oversize (over its flow's ``MAX_LEN`` or over 9,600 bytes)
     - dropped at its tail
     - ``OVERSIZE_DROP`` (ingress)
   * - no free cell while storing, or staging overflow
     - dropped at its tail
     - ``NO_CELL_DROP`` or ``OVERFLOW_DROP`` (ingress)
   * - tail queue of the frame's class at its egress full (see Queues)
     - dropped when the calendar takes the request
     - ``QUEUE_FULL_DROP`` (egress)
   * - best-effort frame with no fitting gap in one schedule cycle
     - dropped
     - ``NO_GAP_DROP`` (egress)
   * - best-effort frame whose launch would pass its guard limit
     - dropped at its booked start
     - ``LATE_DROP`` (egress)
   * - otherwise
     - sent store-and-forward
     - ``STORE_FORWARD`` (ingress)

A dropped frame's cells are released. Some counters do not follow the first-row rule.
``FCS_ERRORS`` counts every received frame with the FCS error flag, whatever its outcome.
``NO_CELL_DROP`` counts every frame that ran out of cells, unless it was granted cut-through, and
``OVERFLOW_DROP`` counts every frame that overflowed staging, even when an earlier row also
applies. ``STORE_FORWARD`` counts the frame when the calendar takes its request, so a frame dropped
on a full queue is counted there too.

Admission
~~~~~~~~~

Each ingress port admits a frame at its first beat while fewer than eight frames of the port are in
flight. A frame admitted in cycle ``c`` is in flight from cycle ``c + 1``. When it leaves flight
depends only on its last beat, accepted in cycle ``L``, and on whether it is a runt:

.. list-table::
   :header-rows: 1

   * - Frame
     - Last cycle in flight
   * - runt
     - ``L + 1``
   * - any other admitted frame, whatever its outcome
     - ``L + H - 1``

The hold ``H`` is ``8 x N + 8`` cycles (80, 48 and 24 in the large, small and formal builds). The
count that decides a first beat in cycle ``t`` holds every frame of the port that is in flight in
cycle ``t`` by this table, however long the buffer, the free list or a calendar keeps the frame
afterwards. Reset ends the flight of every frame.

A frame that has left flight can still wait for its last cell or its tail record. Its tail record
is taken at most ``H - 2`` cycles after its last cycle in flight, by cycle ``L + 2H - 3`` (157, 93
and 45 cycles after the last beat in the large, small and formal builds), whatever the free list
holds.

A frame that finds eight frames in flight is refused and ignored whole. It gets no sequence number,
no lookup and no cell, it is never in flight, and it is counted once in ``ADMIT_DROP``, one cycle
after its first beat. Its beats are still accepted, and it is counted in ``RX_FRAMES``, ``RX_BYTES``
and ``FCS_ERRORS`` like any received frame.

Frames of 64 bytes or more at 25 Gb/s arrive at most one per 11.4 cycles, so they are never
refused. Shorter or faster frames can fill the eight places of their port.

Runts
^^^^^

A runt is a frame whose last beat comes before its flow key is complete (see Parsing). That is a
frame of fewer than 14 bytes, or fewer than 18 bytes when bytes 12 and 13 hold 0x8100 or 0x88A8,
or fewer than 22 bytes when bytes 16 and 17 then hold 0x8100 as well. A runt is dropped at its last
beat. It gets no sequence number, no descriptor and no cell, and it is counted once in
``RUNT_DROP``, one cycle after its last beat.

A frame under 64 bytes with a complete key is not a runt in this sense. It takes the first row of
the outcome table that applies, so every frame under 64 bytes is counted in exactly one of the
counters below. ``FCS_ERRORS`` and ``NO_CELL_DROP`` count it as well where they apply.

.. list-table::
   :header-rows: 1

   * - Frame under 64 bytes
     - Counter of the ingress port
   * - refused at its first beat, runt or not
     - ``ADMIT_DROP``
   * - admitted runt
     - ``RUNT_DROP``, one cycle after its last beat
   * - key complete, overflow frame of its header queue or no entry matches
     - ``LOOKUP_MISS``
   * - key complete, flow mode drop
     - ``FLOW_DROP``
   * - key complete, egress disabled or best-effort below the reserve
     - ``DISABLED_DROP`` or ``RESERVE_DROP``
   * - key complete, granted cut-through
     - ``CUT_THROUGH``
   * - key complete, FCS error flag on its last beat
     - ``FCS_DROP``
   * - key complete, otherwise
     - ``RUNT_DROP``, at its tail

Parsing
~~~~~~~

The parser applies these rules:

* Bytes 12 and 13 equal to 0x8100 or 0x88A8 are an outer VLAN tag, whose VID is the low 12 bits of
  bytes 14 and 15.
* After an outer tag, bytes 16 and 17 equal to 0x8100 are an inner tag. Any other value there,
  0x88A8 included, is the EtherType.
* The EtherType is the two bytes after the tags. A third tag is not parsed, so its TPID is taken
  as the EtherType.
* A frame is a PTP event message if its EtherType is 0x88F7 and the low four bits of the next byte
  (messageType) are 0 to 3 (Sync, Delay_Req, Pdelay_Req, Pdelay_Resp). PTP over IP is not
  recognized.
* The correctionField is the eight bytes at offset ``22 + 4 x tags``, first byte most significant.

.. list-table::
   :header-rows: 1

   * - Tags
     - Key complete with beat
     - EtherType bytes
     - messageType byte
     - correctionField bytes
   * - 0
     - 1
     - 12 to 13
     - 14
     - 22 to 29
   * - 1
     - 2
     - 16 to 17
     - 18
     - 26 to 33
   * - 2
     - 2
     - 20 to 21
     - 22
     - 30 to 37

The flow key is ``{ingress port, DA, outer VID, EtherType}``, with a VID of 0 for an untagged frame.
A frame whose last beat comes before its key is complete is a runt and is dropped at once (see
Runts). If a frame ends inside its correctionField, the missing bytes count as zero.

Flow lookup
~~~~~~~~~~~

A lookup hits an entry if the entry is valid and its whole key equals the frame's key. If several
valid entries hold the same key, the lowest index wins. The hit gives the egress port, the class,
the forwarding mode and ``MAX_LEN``.

Lookups start in fixed slots. Count cycles from the first cycle after reset, starting at 0. Port
``p`` owns the cycles ``c`` with ``c mod N = p``. A frame's header is ready in the cycle after the
beat that completes its key. The frame starts its lookup
in the first slot of its port at or after that cycle, once every earlier frame of the port has
started. Its descriptor follows exactly 3 cycles after the slot. So the block decides at most one
frame per cycle, and a port's wait never depends on the load of other ports.

.. list-table::
   :header-rows: 1

   * - Build
     - Latest descriptor, cycles after the first beat
   * - large
     - 15
   * - small
     - 11
   * - formal
     - 8

The table holds for a frame that does not wait behind an earlier frame of its port, with the RX MAC
behavior stated under Ports. Frames of 64 bytes or more at 25 Gb/s arrive at most every 11.4 cycles,
so in normal traffic a port never waits behind itself. Faster frames (fragments, or back-to-back
frames at the full rate of the interface) wait in a queue of four header records per port. A frame
whose port holds four records, or still has earlier overflow frames waiting, in the cycle of the
beat that completes its key becomes an overflow frame. A record is held from the cycle after the beat that
completes its key to the cycle before its descriptor. An overflow frame waits from the cycle after
that beat to three cycles before its descriptor. It keeps its place in frame order and gets a
descriptor without a hit, so it is dropped and counted in ``LOOKUP_MISS``. Every admitted frame
that is not a runt gets exactly one descriptor, because admission bounds the overflow frames.

A ``FLOW_COMMIT`` write replaces one entry in one step, so a lookup sees either the whole old entry
or the whole new one, rate bit included, never a mix. If the PREADY of the ``FLOW_COMMIT`` write is
in cycle ``p``, lookups whose slot is in cycle ``p + 6`` or earlier see the old entry and lookups
whose slot is in cycle ``p + 7`` or later see the new one. The classifier takes one commit per 8
cycles and has no ready, so the register block keeps commits that far apart with wait states (see
APB behavior).

Rate bit
~~~~~~~~

Each entry has a rate bit that allows cut-through only where the difference between the ingress
and egress byte times over the flow's maximum length fits the slack of the cut-through path. With
``bi`` and ``be`` the scaled byte times of the entry's ingress and egress ports, the bit is set if:

* ``MAX_LEN x (be - bi) <= 640 x be`` when the egress is slower (``be > bi``),
* ``MAX_LEN x (bi - be) <= 128 x bi`` otherwise.

The lag slack of 640 bytes is the ingress staging (1,024 bytes) less the worst bank wait, the
cut-through latency, the chunk alignment of a frame start and MAC jitter. The lead slack of
128 bytes is what a 25 Gb/s ingress has delivered by the launch at the reset value of
``CT_LATENCY``, less the launcher pipeline and MAC jitter.

The bit is computed when the entry is committed, with the byte times of that moment. When a scaled
byte time changes, the bits of all entries are computed again, one entry per cycle, and each commit
during this sweep delays it by 8 cycles. Until the sweep has reached an entry, lookups see the
entry's previous bit.

Mode selection
~~~~~~~~~~~~~~

The block decides each frame from its descriptor. A frame is offered to its egress calendar for
cut-through only if all of these hold:

* the entry hits, its mode is cut-through, the class allows cut-through (``CLASS_TABLE``) and the
  entry's rate bit is set,
* the egress port is enabled,
* a tap reader of the ingress port is free,
* admission passes (a protected frame always passes, and a best-effort frame passes while the free
  cells are at or above ``PROTECTED_RESERVE``),
* no earlier frame of the same ingress to the same egress still waits for its store-and-forward
  booking,
* no earlier cut-through request of the same ingress is still unanswered.

An earlier frame stored at its header waits until its calendar books its tail request or drops it,
and a frame dropped at its tail waits until its tail record is decided. A frame dropped at its
header never waits.

``PORT_CTRL.enable`` and ``PROTECTED_RESERVE`` are sampled when the frame is decided. A frame takes
``CLASS_TABLE`` as it stands two cycles after its lookup slot, the cycle before its descriptor. Frames already
booked to a port that you then disable are still sent. The enable bit acts on the egress side only,
and a disabled port still receives.

Cut-through
~~~~~~~~~~~

A cut-through frame departs at ``arrival + CT_LATENCY``, where ``arrival`` is LT in cycle 0, the
cycle in which its first beat is accepted. The departure never depends on when the decisions were
made, so the latency of a protected flow varies by at most one cycle, whatever the load on other
ports.

The calendar decides the request in cycle ``D + 3``, or ``D + 4`` when it is in the middle of a
step, where ``D`` is the descriptor cycle. Which of the two applies is not specified. The request
is granted only if, in the decision cycle, LT plus three increments is at or before the departure,
and the booking rules below hold. A refused frame continues as store-and-forward.

.. list-table:: Cut-through budget, large build
   :header-rows: 1

   * - Step
     - Latest cycle after the first beat
   * - header ready (two tags, one idle cycle)
     - 4
   * - descriptor
     - 15
   * - calendar decision
     - 19
   * - first beat on TX
     - first cycle whose LT is at or after the departure

``CT_LATENCY`` never holds less than its minimum (see Requests and grants), so every frame that
meets the budget also meets the decision deadline. With the reset ``CT_LATENCY`` the first beat
leaves in cycle 23 across the whole frequency word range of +-200 ppm, so the first byte leaves 23
cycles after it arrived.

The launcher follows the frame on the ingress tap. The first beat is due at ``L``, LT of the cycle
in which it is presented, and beat ``n`` (``n`` >= 1) is due ``8 x B'`` after the due time of beat
``n - 1``, with ``B'`` the egress scaled byte time of the cycle before beat ``n - 1`` is presented. Beat
``n`` is presented no earlier than the first cycle whose LT is at least its due time, rounded up to
2^-24 ns. It is also held until the beat behind it has reached the launcher, or it
is known to end the frame. A frame with its rate bit set, from a MAC that delivers at its line
rate, therefore leaves with every beat on its due cycle. Because each ingress port has two tap
readers, two cut-through frames of one ingress can be in flight at once. A tap reader only presents
beats that the RX side has already written, so it can never pass the writer.

A stomped frame leaves with the one's complement of its correct FCS, so every receiver drops it.

.. list-table::
   :header-rows: 1

   * - Case
     - What leaves on TX
   * - FCS error flag on the last beat, accepted at or after the launch cycle
     - the whole frame, FCS inverted
   * - frame longer than its ``MAX_LEN``
     - exactly ``MAX_LEN`` bytes, the last four holding the inverted FCS of the first
       ``MAX_LEN - 4`` outgoing bytes
   * - the tap runs dry (beat ``n + 1`` is due and still missing while beat ``n`` waits for it)
     - beat ``n`` as the last beat, its lanes 4 to 7 holding the inverted FCS
   * - the beat due next is missing altogether
     - a last beat of four bytes holding the inverted FCS
   * - tap fault after the launch
     - the beats already taken, then the frame ends as when the tap runs dry

Each stomped frame is counted once in ``STOMP`` and in ``TX_FRAMES`` of its egress. A tap faults
when a cut-through frame trails its RX side by more than 30 of the 32 staging chunks (960 bytes),
or when its frame overflowed staging. The fault keeps the ingress port from stalling, and it is
counted once in ``TAP_FAULT`` of the ingress port.

An egress MAC that holds ``tx_tready`` low in the middle of a cut-through frame makes the frame
trail its RX side. While the ingress port keeps receiving, the tap faults once the frame trails by
more than 30 chunks, so the port loses no frame to a staging overflow. The frame is then stomped if
it was launched before the fault, and dropped if not, as after any tap fault. Later frames of the
ingress port are stored, decided and booked as usual meanwhile, because their chunks reach the
banks while the trailing frame still holds its own. If the ingress port receives nothing more, the
frame does not fault and leaves when the MAC takes beats again.

A cut-through frame with the FCS error flag on its last beat is dropped before launch if the last
beat was accepted four or more cycles before the launch cycle. Its booking then stays idle. If the
last beat is accepted at or after the launch cycle, the frame is stomped. In between, either
outcome is allowed. Each such drop is counted once in ``CT_BAD_TAIL_DROP`` of the ingress port,
and a stomped frame is counted in ``STOMP`` only. A cut-through frame whose tap faulted before its
launch is dropped in the same way and counted in ``TAP_FAULT`` of the ingress port, and also in
``CT_BAD_TAIL_DROP`` if its bad tail is known by then.

A cut-through frame must be at least 14 bytes long, which every frame with a complete flow key is.
A cut-through runt with a good FCS is sent as received. If it is a PTP event message that ends
inside its correctionField, the correctionField bytes that are present are updated and the FCS is
recomputed.

Store-and-forward
~~~~~~~~~~~~~~~~~

A store-and-forward frame is booked once its last beat has been written to the buffer, with
``earliest = tail + SF_LATENCY``, where ``tail`` is LT in the cycle its last beat was accepted.
Its first beat leaves on the first cycle whose LT is at or after its booked start. Later beats
follow as fast as the MAC takes them, one per cycle while chunks are available.

The tail records of an ingress port are decided in frame order, and the tail request of a frame
goes to its egress calendar. The calendar takes the request at most ``N - 1`` cycles after it is
presented, whatever its queues hold. So a frame waits at most ``N - 1`` cycles for the tail request
of the frame ahead of it on the same ingress port, whatever the egress ports of the two frames. A
dropped frame waits for nothing. A TX MAC that holds ``tx_tready`` low therefore costs frames to
its own port only.

Count the cycles from the one in which the mode selector takes the tail record. Its request reaches
the calendar in cycle 1 and is taken by cycle ``N``. When the calendar has nothing else to serve,
a protected request is decided at most ``N + 6`` cycles after the tail record is taken, and a
best-effort request at most ``N + 7`` cycles after it (15 and 16 in the large build). Each
protected request or header that the calendar takes first adds two cycles. The tail record follows
the frame's last beat and its header decision, so set ``SF_LATENCY`` to at least ``MIN_LATENCY``
plus the time from the last beat to the booking decision. With the reset values (192 ns and
96 ns) the decision may come up to 96 ns after the last beat.

Release of dropped frames
~~~~~~~~~~~~~~~~~~~~~~~~~

Every cell of a dropped frame goes back to the free list, and ``FREE_CELLS`` counts it again once
it is back. This holds for every drop in the outcome table, and for the cells that a
cut-through frame had stored before its grant. Releasing never holds a tail record or a tail
request, so every admitted frame leaves flight as stated under Admission, however many frames are
dropped at once, and staging never overflows. ``OVERFLOW_DROP`` therefore stays at zero in the
block.

The cells of dropped frames return one at a time, and they share the free list with the cells
that egress ports release after reading. The figures below hold when no ingress port receives more
than 25 Gb/s and every TX MAC takes its frames at line rate or stalls. While cells of dropped frames
wait, they return at a rate of at least one cell per ``N + 1`` cycles (10 in the large build and 6
in the small one).

Count the cells ``C`` of a dropped frame together with those of every dropped frame whose cells are
not all back when it leaves flight, and of at most ``N - 1`` frames that other ports drop later. A
frame of ``n`` bytes holds ``ceil(n / 256)`` cells, and a cut-through frame holds the cells it
stored before its grant. The last cell of the frame is back at most ``(N + 1) x C + 64`` cycles
after the frame leaves flight. When every port of the large build drops a 9,600-byte frame at once
(``C`` = 9 x 38 = 342), every cell is back at most 3,484 cycles after the last of them left flight,
and in the small build (``C`` = 5 x 38 = 190) at most 1,204 cycles after.

Cells that wait for release are not free. When the cells of stored frames and the cells waiting
for release together reach the build's cell count, a frame that needs a cell is dropped and counted
in ``NO_CELL_DROP``, and best-effort frames meet ``PROTECTED_RESERVE`` earlier than they would
without the wait.

Each ingress port holds one free cell as a spare ahead of need, and ``FREE_CELLS`` counts it. A port
that needs a new cell for a chunk and holds no spare misses that bank slot. In the next cycle it is
promised a cell of the free list that is neither promised to another port nor handed to one in that
cycle. The port receives it before the bank's next slot, so the chunk waits at most one slot of its
bank. When no such cell is left, the frame is dropped and counted in ``NO_CELL_DROP``. Ports that
miss a slot in the same cycle are promised cells in port order.

Booking
-------

Each egress port has a calendar. It keeps the port's next-free time, the end of its latest booking,
at 2^-40 ns, and writes every booking into the port's departure queue, which the launcher reads in
order.

Booking rules
~~~~~~~~~~~~~

A store-and-forward booking starts at

    start = max(earliest, next-free, now + MIN_LATENCY)

where ``now`` is LT in the decision cycle. A PTP event frame starts no earlier than
``next-free + period + PTP_MARGIN``, where ``period`` is one increment rounded up to 2^-24 ns. Its
first beat then meets an idle MAC, and its SFD leaves exactly the egress latency after launch. A
booking ends at

    end = start + (length + overhead) x B'

where ``length`` is the frame length in bytes including the FCS, ``overhead`` is
``PORT_CTRL.overhead`` (preamble, SFD and inter-frame gap) and ``B'`` is the scaled byte time. A
tail request is booked with ``B'`` and the overhead of the cycle after the calendar takes it. A
header request multiplies its length by ``B'`` of the cycle in which it reaches the calendar, and
its overhead by ``B'`` and the overhead of the cycle before. The end, at 2^-40 ns, becomes the new next-free
time. The start written to the departure queue is truncated to 2^-24 ns. When the start is the
next-free time, the end carries the next-free time's residue below 2^-24 ns, so no time is lost to
rounding however long the chain.

A cut-through booking starts at its departure and ends at
``departure + (MAX_LEN + overhead) x B'``, with ``B'`` and the overhead of the cycles given above for
a header request.

Whenever the next-free time falls behind the current time, the calendar advances it to the current
time with a zero residue. This is checked in every cycle, on idle ports too, so a port idle for
longer than half the booking time range never sees an old next-free time as a future one. The
advance never changes where a booking is placed.

Bookings on a port never overlap, every store-and-forward booking starts at or after
``now + MIN_LATENCY`` of its decision cycle, and bookings are made in departure order. A
store-and-forward departure equals ``earliest`` whenever the port is free by then and the calendar
decides the request within ``SF_LATENCY - MIN_LATENCY`` of the tail. Set ``SF_LATENCY`` to at least
``MIN_LATENCY`` plus the time from the tail to the booking decision. Set ``MIN_LATENCY`` to at least
the launcher's read lead and to at least ``period + PTP_MARGIN``, and keep ``PTP_MARGIN`` below two
periods.

Requests and grants
~~~~~~~~~~~~~~~~~~~

A calendar starts at most one request every two cycles. When it can start one, it takes the first
of:

#. a protected header request,
#. the oldest protected tail request,
#. a best-effort header request,
#. the oldest best-effort tail request.

Between two header requests of the same class, the older goes first. A header request can be taken
only in the cycle it reaches the calendar and the next one. A calendar starts no request while its
departure queue is full.

A header request is granted only if all of these hold:

* the departure is at or after the next-free time, and for a PTP event frame at or after
  ``next-free + period + PTP_MARGIN``,
* LT plus three increments, in the decision cycle, is at or before the departure,
* no tail request of the same class is pending in the calendar (taken from the mode selector and
  not yet booked),
* for a best-effort frame, its ``MAX_LEN`` booking passes the window test, its departure is not
  before the end of the window last passed, and no window commit of the port is being checked.

A header request that fails one of these, or is not taken within its two cycles, is refused. The
mode selector sends no cut-through request while an earlier frame of the same ingress to the same
egress waits for its store-and-forward booking (see Mode selection), so frames of one ingress to
one egress never overtake each other, whatever their classes.

``CT_LATENCY`` is clamped. A write below the minimum stores the minimum without error.

.. list-table:: Cut-through latency
   :header-rows: 1

   * - Value
     - ns
     - Register (2^-16 ns)
   * - minimum, 22 increments at +200 ppm, rounded up
     - 51.77507
     - 0x0033_C66B
   * - reset value, 23 increments at -200 ppm, rounded down
     - 54.10681
     - 0x0036_1B58

Queues
~~~~~~

.. list-table::
   :header-rows: 1

   * - Queue, per calendar
     - Entries
     - When full
   * - protected tail requests
     - 32
     - the arriving request is taken and its frame is dropped
   * - best-effort tail requests
     - 32
     - the arriving request is taken and its frame is dropped
   * - departures booked ahead of the launcher
     - 128
     - the calendar starts no request, and tail requests wait in their queues

A calendar takes at most one tail request per cycle. When several ingress ports present a tail
request for its port, it takes them in round-robin order, starting at the ingress port after the
one it took last, so a request waits at most ``N - 1`` cycles. The calendar decides in the cycle it
takes a tail request whether the frame is queued or dropped, so requests that arrive together are
judged one after the other, each against the queues as they stand in its own cycle.

A frame is dropped when the requests of its class already number 32. These are the requests in the
class queue and those in the calendar's two intake stages. A protected request counts until the
cycle after its booking starts, and a best-effort request until the cycle after it is booked or
dropped, so a best-effort request that waits out a window keeps its place. A dropped frame is
counted in ``QUEUE_FULL_DROP`` of its egress and its cells are released.

The departure queue counts as full when the departures in it and a booking in the calendar's last
step number 128. A departure leaves the queue in the cycle the launcher takes it. The launcher of a
port holds four departures, each from the cycle it takes it until the MAC has taken the frame's last
beat or the frame is dropped. The calendar books its queued requests one every two cycles (a
best-effort request at most every third cycle) while the departure queue has room, and a
best-effort head that waits out a window holds the best-effort queue behind it. So a request queue
fills only while the departure queue is full or while best-effort requests wait out a window.

While a TX MAC holds ``tx_tready`` low, its port fills in this order:

#. the launcher, with four frames, including a frame whose transfer the stall interrupted,
#. the departure queue, with 128 frames,
#. each request queue, with 32 frames.

A header request that finds the departure queue full is not taken and is refused, so its frame
continues as store-and-forward and later sends a tail request. From then on every tail request to
the port is dropped until the MAC takes frames again. An egress therefore holds 132 booked frames
and 32 waiting requests of each class before it drops a frame. At an egress load of at most 100 %,
this covers short frames that arrive at line rate for as long as one 9,600-byte frame takes to
leave (about 110 frames of 64 bytes).

A request can wait in its queue, and a departure in the departure queue, for as long as the MAC
holds TX. Booking times are compared wrap-aware over the 2^28 ns booking range, so a time more than
half the range (134 ms) in the past could pass for a future one. The calendar therefore keeps a time
once passed as passed:

* A queued request whose earliest time has passed is booked by the rules above with ``now`` in
  place of ``earliest``, however long it has waited.
* A held best-effort request is released once its window end is reached and stays released, and
  it meets its no-gap deadline once LT reaches it, however long it is held after that.
* A departure that has waited in the departure queue for more than half the booking range is
  handed to the launcher with its start, and a guard limit that can fire, just behind LT. It is
  then due at once, and a best-effort frame with a window ahead is dropped at its guard limit and
  counted as under Launch. The departure is marked after its wait has crossed bit 25 of LT's
  nanoseconds five times, which is more than 134 ms and at most 168 ms after it was booked.

Because every start lies less than a quarter of the range ahead of its booking, and every guard
limit that can fire less than a quarter of the range after its start, a marked departure has
passed both. No departure of any age is taken as a future time.

Test-only booking width
~~~~~~~~~~~~~~~~~~~~~~~

``hfg_top`` has one parameter, ``BOOK_NS_W``, the width in bits of the booking time's nanoseconds.
It exists for simulation only, and a product must keep its default of 28. A smaller value makes
every booking time wrap at 2^BOOK_NS_W ns, so a testbench can hold a TX MAC for longer than half
the booking range in reasonable time. Values from 21 to 28 elaborate, and 22 is the value for
tests. Every range above then scales with the width:

.. list-table::
   :header-rows: 1

   * - Figure
     - ``BOOK_NS_W``
     - 28
     - 22
   * - booking range
     - 2^BOOK_NS_W ns
     - 268 ms
     - 4.19 ms
   * - half the range, where a plain compare turns a past time into a future one
     - 2^(BOOK_NS_W - 1) ns
     - 134 ms
     - 2.10 ms
   * - quarter of the range, the largest lead the launcher takes as ahead
     - 2^(BOOK_NS_W - 2) ns
     - 67.1 ms
     - 1.05 ms
   * - three quarters of the range, where the launcher's compare alone would fail
     - 3 x 2^(BOOK_NS_W - 2) ns
     - 201 ms
     - 3.15 ms
   * - a departure is marked passed, after a wait in the departure queue of
     - 4 to 5 x 2^(BOOK_NS_W - 3) ns
     - 134 to 168 ms
     - 2.10 to 2.62 ms
   * - bit of LT's nanoseconds whose changes age a departure
     - ``BOOK_NS_W - 3``
     - 25
     - 19

The aging of queued requests keeps its tick of 2^16 ns at every width. With a narrow width, keep
every booking and window base less than a quarter of the range ahead of LT, and window cycle times
below 2^(BOOK_NS_W - 3) ns (524 us at 22). At 25GbE with the reset registers, 132 frames of 9,600
bytes are booked at most 410 us ahead.

Protected windows
~~~~~~~~~~~~~~~~~

Each egress port has a window table with an oper half, which the calendar uses, and an admin half,
which you write. Each half holds a cycle time ``C``, an entry count, a base time ``B`` and up to the
build's window entries. Entry ``i`` is a window ``[start_i, stop_i)`` in whole nanoseconds from the
start of the cycle, and in repeat ``k`` it covers

    [B + k x C + start_i, B + k x C + stop_i)

in LT. Both halves are empty after reset, and a port without windows books best-effort frames with
no window test. The entries of a table must be in order and apart, with
``start_i < stop_i <= C`` and ``stop_(i-1) <= start_i``, so the windows never overlap, across the
cycle boundary too. The calendar checks this at commit. Windows may touch. ``C`` is below 2^25 ns
(33.5 ms) by the width of its register. Every window should also start at least 10 ns after the
one before it, because the calendar moves on by one window every four cycles. This is not checked,
and a denser table only delays best-effort bookings.

You write the admin half one entry at a time and commit it with a base time ``T`` in ToD through
the window table registers, which convert ``T`` to LT with the ToD and LT of one cycle. There, an
entry write or a commit while an earlier commit of the port is pending, and a count above the
build's window entries, are refused with PSLVERR. The calendar reads the admin entries below the
count one at a time, every other cycle, and answers a commit within ``2 x max(count, 1) + 2``
cycles of its PREADY (130 cycles for a full table of the large build). The port's ``WINDOW_STATUS``
bit is set from the commit's PREADY until the answer, which can come before that bound, and after
an accepted commit until the switch described below. The calendar refuses the commit, the tables stay as they were and
``COMMIT_REFUSED`` of the port and the sticky error of the same name are set, when:

* the count is not zero and the cycle time is zero,
* an entry ``i`` below the count has ``start_i >= stop_i`` or ``stop_i > C``, or starts before
  entry ``i - 1`` stops,
* the first new window, less ``GUARD_BAND`` and one period, starts before the calendar's next-free
  time when the entries have been read.

Entries at and above the count are neither read nor checked.

While a commit is checked, the calendar takes no best-effort request. After an accepted commit the
port's windows are the old windows that start before ``T``, then the new windows from ``T`` on. An
old window that starts before ``T`` is kept whole even if it ends after ``T``, and every booking
made earlier keeps its time, so start the first new window after the last old one ends.

The calendar reads the oper half ahead of its horizon, ``max(now + MIN_LATENCY, next-free)``, where
``now`` is LT in the cycle. It holds three windows of the port, the first one whose end the horizon
has not reached and the two after it. Once the horizon is at or after the end of the first, the
calendar passes that window and reads the next one. The commit stays pending until the calendar
reads the first old window that starts at or after ``T``, or finds it already held when it answers
the commit. The halves then change roles and you can write the next admin table. To predict when,
list the port's windows in order, with the old windows kept from earlier commits, and take the third
window before the first old window at or after ``T``. The port's ``WINDOW_STATUS`` bit clears

* within 8 cycles of the answer when the horizon has already reached the end of that window, or
  when the port has fewer than three windows before the first old window at or after ``T``,
* otherwise never before the horizon reaches the end of that window, and within 8 cycles of the
  first cycle in which it does.

The calendar passes at most one window every four cycles, so when the next-free time jumps across
several windows, or the horizon moves on during the check of a commit, each window passed late
delays the bit by up to four more cycles. The third window before the first old window at or
after ``T`` ends before ``T``, so unless windows are passed late the bit clears at the latest
8 cycles after the horizon reaches ``T``.

When the oper table is empty, as after reset, the halves change roles as soon as the commit is
taken, and the new windows still begin at ``T``. A commit of an empty table ends the windows at
``T``.

A commit is never refused for its lead when

    T + start_0 - GUARD_BAND - period >= t_commit + SF_LATENCY + 133 x (9,600 + overhead) x B'

where ``t_commit`` is LT when the calendar has read the entries, at most 130 cycles after the
commit reaches it, because at most 133 bookings (128 queued, four in the launcher and one leaving)
can lie ahead of LT. At 25GbE with the reset registers and a full table this is a lead of 410 us
from the commit, so give the first new window a lead of at least 410 us plus the guard band, and
keep ``T`` less than 2^25 ns ahead of LT. A shorter lead is accepted whenever the port's bookings
leave room. Each window keeps the ``GUARD_BAND`` that was in force when the calendar read it, so
a change applies to the windows read after the PREADY of the write, and from the fourth window on
at the latest.

A best-effort booking ``[start, end)`` passes the window test when, for the first window ``[a, b)``
with ``b > start``,

    end <= a - GUARD_BAND - period

or when there is no such window. The period is subtracted because a launch can come up to one
period after its booked time. Protected bookings have no window test, so the software that plans
the windows places protected departures inside them.

A best-effort request that fails the test because of window ``[a, b)`` is not booked past it. It
stays at the head of the best-effort queue until LT plus three increments reaches ``b``, and is then
tried again, so it starts at or after ``b``. Meanwhile protected requests are booked as usual and
best-effort cut-through requests are refused. When a held request fails again because of a window
whose end is at least one cycle time after the end of the window that first held it, it has found
no gap in a whole schedule cycle. It is then dropped and counted in ``NO_GAP_DROP``. During a
pending switch the longer of the two cycle times is used. A frame longer than every gap of the
schedule is therefore dropped about one cycle time after it reaches the head of the queue.

A held request is tried again in cycle ``c + 1``, where ``c`` is the first cycle in which LT plus
three increments is at or after ``b``, and decided in cycle ``c + 3``. A held request is also tried
again in the cycle after the calendar accepts a commit of its port, and decided two cycles later. If
it fails, it is held again with the no-gap deadline of the window that then holds it. Each
protected request or header that the calendar takes first delays the decision by two cycles, and a
step in progress by one. The no-gap deadline is the end of the window that first held the request plus the cycle time.
The request is dropped at the first retry that fails because of a window ending at or after the
deadline, or that fails once LT has reached the deadline. After a held request is booked or dropped
in cycle ``s``, the next best-effort request of the queue is decided no earlier than cycle
``s + 3`` and, when no protected request or header is taken first, no later than ``s + 5``. After a
drop it also waits until the release register has taken the dropped frame's list.

Every departure carries a guard limit. For a best-effort booking with a window ``[a, b)`` ahead of
it, the limit is ``a - GUARD_BAND - (length + overhead) x B'`` rounded down to 2^-24 ns, which is at
least ``start + period``. Protected bookings, and best-effort bookings with no window ahead, get a
limit that never fires. The launcher drops a best-effort frame whose launch would come after its
guard limit, in the cycle its start is reached, and counts it in ``LATE_DROP``.

Start bank
----------

A stored frame starts in a bank that follows from its ingress port and the cycle in which its first
chunk is complete. Count cycles from the first cycle after reset, starting at 0, as for the lookup
slots. Let ``d`` be the cycle in which the fourth beat of the frame is accepted, or its last beat if
it has fewer. Port ``p`` writes the first chunk in the first odd cycle ``t >= d + 2`` for which
``(p + (t + 1) / 2) mod P`` is below 8, where ``P`` is the larger of ``N`` and 8, and that value
is the start bank. In the large build (``P`` = 9), a frame on port 0 whose fourth beat is accepted
in cycle 100 is written in cycle 103 and starts in bank 7.

The rule holds when the port has written every chunk of its earlier frames before cycle ``d + 1``
and holds a spare cell. The spare cell can be missing for a few cycles when the free list runs low
or many ports start frames in the same cycles, and the frame then starts in a later bank.

Line-rate reading
-----------------

Stored frames are read from eight banks, and each bank serves one read in every step of two cycles.
A port owns each bank once every 2P cycles, where P is the larger of ``N`` and 8. A bank gives its
read slot to the owner when the owner asks for it, and otherwise to another reader that asks. A
reader reads at most one chunk of 32 bytes per step, which is 16 bytes per cycle against the 7.35
bytes per cycle of 25GbE.

Every stored chunk is written once and read once, and a bank takes at most one write per step.
Frames that leave at the rate at which they arrived therefore never ask a bank for more than one
read per step on average, and reading keeps line rate whatever their start banks. The testbench of
the buffer measures the lag from a frame's last RX beat to its last chunk read, with every port
receiving at line rate and every read requested as soon as the frame is stored. Reading keeps line
rate when the lag does not grow over the run.

.. list-table:: Lag in the first and last quarter of the run, in cycles (large build, seed 1)
   :header-rows: 1

   * - Frame bytes
     - Frame time (cycles)
     - Phase-aligned
     - Skewed
     - One start bank per reader
   * - 64
     - 11.4
     - 31.6, 31.4
     - 32.3, 32.2
     - 31.3, 31.2
   * - 65
     - 11.6
     - 36.6, 36.5
     - 38.8, 37.8
     - 34.9, 35.1
   * - 128
     - 20.1
     - 32.8, 32.6
     - 32.7, 32.9
     - 32.9, 32.1
   * - 1,518
     - 209.2
     - 140.5, 141.2
     - 139.8, 139.6
     - 151.6, 148.0
   * - 9,600
     - 1,308.3
     - 705.3, 706.6
     - 701.3, 706.6
     - 782.2, 701.2

Phase-aligned arrivals start a frame on every port in the same cycle, and frame ``n`` of ingress
``p`` goes to egress ``(p + n) mod N``. Skewed arrivals delay port ``p`` by ``2p`` cycles less a
whole rotation, so the frames of one round all start in the same bank. With one start bank per
reader, frames go to the egress numbered by their start bank and the rest are dropped. When every
port sends a 64-byte frame every 2P cycles with skewed arrivals, every frame starts in one bank and
the reads need every read slot of two banks. The lag then stays at 27.8 cycles with eight senders
and at 30.7 and 31.0 cycles with nine. No frame was lost, overflowed or ran out of cells in these
runs.

A saturated reader, whose reads are all requested at once, reads at the rates below relative to
25GbE line rate. At 64 and 65 bytes every frame releases one cell, and the saturated readers
together release one cell per cycle, which is all that the free list takes.

.. list-table:: Reading rate of saturated readers, phase-aligned arrivals, relative to line rate
   :header-rows: 1

   * - Frame bytes
     - Large build
     - Small build
   * - 64
     - 1.248
     - 2.164
   * - 65
     - 1.242
     - 1.688
   * - 128
     - 1.792
     - 2.176
   * - 1,518
     - 1.907
     - 2.144
   * - 9,600
     - 1.917
     - 2.147

Reading falls short of line rate only for a backlog. When frames that all need one bank wait on R
egress ports and then leave back to back on all of them, the R readers share that bank's one read
per step, and each reads one such frame per R steps. Line rate then holds only while 2R cycles are
at most the frame time, ``(length + 20) x 0.32 ns``. With 64-byte frames that all start in one bank,
held on all nine egress ports of the large build and then read at once, each reader reads at no less
than 0.629 of line rate. This figure applies to a backlog whose reads are all asked for at once. Five readers of the small build read such a backlog at 1.682 of line rate. The
calendar does not reserve read slots, so it accepts such bookings, and frames that are read late
launch late and are counted in ``LATE_LAUNCH``.

Launch
------

Each egress port has a launcher that takes departures in booking order. The first beat of a frame
is presented on TX in the first cycle whose LT is at or after its booked start, compared in booking
time. The launch is the cycle in which the MAC takes the first beat, which is that same cycle when
the MAC is idle as required.

A launch is late when LT of the cycle before the launch is already past the start, that is, more
than one period after the booking. This is never expected. A late frame is still sent with a
correct correction, counted in ``LATE_LAUNCH`` of its egress and flagged by the sticky error of the
same name. A drop at the guard limit that comes more than a period after the start also counts as
a late launch.

A start or guard limit that LT has passed stays passed while its departure waits in the launcher,
however long the MAC holds TX. So after a long stall every held frame is due at once, and a
best-effort frame whose guard limit passed is dropped, not sent into a window. The launcher takes a
time that lies a quarter of the booking time range (2^26 ns, 67.1 ms) or more ahead of LT as
passed, because no booking lies that far ahead. A departure that reaches the launcher less than
three quarters of the range (201 ms) after its start is therefore judged correctly, and one that
waited longer in the departure queue reaches the launcher already due (see Queues). A guard limit
that lies a quarter of the range or more after its start is the open limit of a protected booking
or of a best-effort booking with no window ahead, and never drops a frame.

Cut-through frames are paced as stated above. Stored frames are not paced. A cut-through booking
ends on time for the next booking whenever ``B' x (overhead + 1)`` exceeds two periods
(0.224 ns per byte with the reset overhead).

correctionField
~~~~~~~~~~~~~~~

For a PTP event frame the launcher writes

    new = old + residence (modulo 2^64)

    residence = (stamp(LT_launch) + egress_latency[e] + ingress_latency[i] - sfd) modulo 2^48

where all terms are in units of 2^-16 ns, ``e`` is the egress port, ``i`` the ingress port, the
latencies are the ``PORT_EGRESS_LATENCY`` and ``PORT_INGRESS_LATENCY`` registers, ``sfd`` is the
frame's ``rx_sfd_ts`` as ``{ns, frac}`` and ``LT_launch`` is the LT of the launch cycle.
``stamp(LT)`` is ``{LT.ns[31:0], LT.frac[31:16]}``, so both timestamps are truncated to 2^-16 ns
over the same 32-bit nanosecond range, and a residence time that spans a wrap of those 32 bits is
still exact. The new value is written big-endian into the eight correctionField bytes. If the MAC
holds the first beat, the value follows the cycle in which it takes it.

FCS
~~~

The FCS is the CRC-32 of IEEE 802.3 over every outgoing byte ahead of the last four, after the
correctionField update. It replaces the frame's own last four bytes, inverted for a stomped frame.

PON burst scheduler
-------------------

The scheduler turns the upstream patterns of PON-attached radio units into grant requests for the
OLT. Upstream bursts then arrive on the PON RX port and are classified and booked like any other
ingress.

Patterns
~~~~~~~~

A pattern has an enable, an allocation ID, a period, an offset, a burst size and a base time. Burst
``m`` (``m`` = 0, 1, 2 ...) starts at

    S(m) = LT(base) + offset + m x period

where ``LT(base)`` is the base time converted to LT at commit. ``S`` is kept at full LT resolution
and the period is added exactly, so the only error is the period's own rounding to 2^-32 ns. The
period must be at least 64 ns. The lead time ``PON_LEAD`` is shared by all patterns and must stay
below 2^30 ns. Change it only while every pattern is disabled, because requests in the few cycles
after a change can be judged against either value.

Commit
~~~~~~

You write one pattern into staging registers and commit it as a whole with its index. A commit takes
about 20 cycles, most of them the base time conversion, and ``PON_STATUS`` bit 0 is set until it is
applied or refused. It takes longer while a conversion of the register block runs, because the two
share the converter. The pattern table is written in the cycle before ``PON_STATUS`` bit 0 clears,
which is never earlier than the PREADY of the ``PON_COMMIT`` write. Every compare sees either the old
pattern or the new one, never a mix. Until the table is written the old pattern keeps issuing
requests. Up to three requests of the old pattern can still leave from the first cycle in which
``PON_STATUS`` bit 0 is clear, always before the first request of the new pattern. More than one is
possible only while the OLT holds requests back for longer than a period. A commit with the enable
clear stops the pattern with the same rule. It converts no base time, so it is written within a few
cycles of its PREADY.

A commit is refused, the pattern is left unchanged and the sticky error ``PON_REFUSED`` is set,
when:

* the index is at or above the build's pattern count,
* the pattern is enabled and its period is below the minimum,
* the pattern is enabled and its base time is outside the conversion range,
* the pattern is enabled and its first burst would already be armed in the cycle the table is
  written, that is ``floor(S(0)) <= floor(LT) + PON_LEAD + A``.

A commit with the enable clear is therefore refused only for its index.

To avoid the last case, choose the base time and offset so that the first burst starts at least
``PON_LEAD`` + 1 us after the ToD at which you commit.

Arming and issue
~~~~~~~~~~~~~~~~

All compares use whole nanoseconds and are wrap-aware over the 48-bit LT nanoseconds. In every cycle
``c`` a pattern is armed when it is enabled and

    floor(S) <= floor(LT(c)) + PON_LEAD + A

where the arming distance is

    A = floor(K x (Q + 1) / 2^24) + 1 ns, with K = patterns + 3

where ``patterns`` is the build's pattern count and ``Q`` is the clock period at 2^-24 ns, rounded
up. ``A`` is ``K`` periods rounded up (45 ns in
the large build, 26 ns in the small build and 10 ns in the formal build at the nominal frequency).

In each cycle the scheduler selects one armed pattern, the one with the lowest ``floor(S)`` and,
among equal values, the lowest index. A selected pattern advances to its next burst at once and can
be selected again from the fourth cycle after its selection. A pattern armed in cycle ``c`` with no
other pattern armed is presented in cycle ``c + 3``. Patterns armed in the same cycle leave one per
cycle in selection order, so the last of all patterns due together leaves in cycle
``c + patterns + 2``. If ``pon_req_ready`` is high whenever ``pon_req_valid`` is high, every period
is at least the pattern count plus 8 periods and the lead is constant, no request is late and no
burst is skipped.

Request interface
~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Field
     - Width
     - Meaning
   * - ``alloc_id``
     - 16
     - the pattern's allocation ID
   * - ``start``
     - 48 (``ts_t``)
     - burst start, LT modulo 2^32 ns with a 16-bit fraction, truncated from ``S``
   * - ``bytes``
     - 24
     - the pattern's burst size

A request is accepted in a cycle in which ``pon_req_valid`` and ``pon_req_ready`` are both high.
While ``pon_req_valid`` is high and ``pon_req_ready`` is low, the request stays unchanged, with one
exception. When LT of the next cycle reaches the burst start (``floor(LT) >= floor(S)``), the
scheduler withdraws the request, so ``pon_req_valid`` is low in the next cycle. A request is
therefore never presented in a cycle whose LT has reached its start. ``pon_req_ready`` may depend
on ``pon_req_valid``.

A request accepted in cycle ``h`` is late when ``floor(LT(h)) + PON_LEAD > floor(S)``. A burst is
skipped when its request is withdrawn, or is still waiting inside the scheduler when LT of the next
cycle reaches its start. Every burst of an enabled pattern is either accepted once or skipped once.
Late requests and skipped bursts are counted in ``PON_LATE`` and ``PON_SKIP``. After a long stall,
patterns catch up one burst per cycle in selection order, so a skip can be counted some cycles after
its start. A request on the interface when reset is asserted is lost, and is counted neither late
nor skipped.

Registers
---------

Software sees the block through a 32-bit APB4 slave with a 16-bit byte address. ``sw/hfg_regs.h``
gives every address and field in this chapter.

APB behavior
~~~~~~~~~~~~

The slave starts a transfer when PSEL is high and it is idle. It captures the address, data,
direction and strobes, decodes them in the next cycle and executes the access in the cycle after.
PREADY is then high for one cycle. A register access therefore has two wait states, and a counter
read, of a LO or a HI word, five. Every register read shows the register as it stood in the cycle
before its PREADY, and a counter read shows the counter as it stood three cycles before it. The slave takes the next transfer in the cycle after PREADY. Address bits 1:0 and PPROT
are ignored.

A commit that its unit cannot take yet holds the execute stage, and PREADY with it, until the unit
can. This adds wait states to three writes:

* ``FLOW_COMMIT``, until eight cycles have passed since the previous ``FLOW_COMMIT``,
* ``PON_COMMIT``, until the PON scheduler is ready,
* ``WINDOW_COMMIT``, while its base time is converted.

A refused write has two wait states, like any other register access, except a ``WINDOW_COMMIT``
whose base time is out of range, which is refused when its conversion ends.

PSTRB selects the bytes that a write changes. Bytes whose strobe is low keep their value, which
for ``TIME_INCR_FRAC`` and ``PORT_BYTE_TIME_LO`` is the staged value, not the active value that a
read returns. A command or W1C bit acts only when its byte strobe is high.

PSLVERR is set, nothing is written and the read data is zero for:

* an address that no register uses, including the blocks and counters of absent ports and counter
  indices 25 to 31,
* an address in the window range (0x4000 to 0x7FFF) or the PON range (0x8000 to 0x8FFF) that no
  register uses,
* a write to a read-only register,
* a write of a value that the units cannot take, as listed with each register.

``TOD_LOAD_NS``, ``CONV_TOD_NS``, ``WINDOW_BASE_NS`` and ``PON_BASE_NS`` are judged on the whole
written word, bits 31:30 included, so any value of 10^9 or more is refused.

Every PSLVERR also sets the sticky error ``APB``. Write-only registers read as zero without error.
A transfer in progress when reset is asserted is dropped.

Access types are RW (read and write), RO (read only), WO (write only) and W1C (write one to clear).
Fields not listed read as zero and ignore writes. ``build`` in the reset column means the value of
the build, as in the first table of this document.

Global registers
~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Offset
     - Name
     - Access
     - Reset
     - Fields
   * - 0x0000
     - ``ID``
     - RO
     - 0x4846_4757
     - block identifier
   * - 0x0004
     - ``VERSION``
     - RO
     - 0x0001_0000
     - register map version
   * - 0x0008
     - ``BUILD``
     - RO
     - build
     - [7:0] ports ``N``, [15:8] window entries, [31:16] flows
   * - 0x000C
     - ``BUILD_CELLS``
     - RO
     - build
     - [15:0] cells, [23:16] PON patterns
   * - 0x0010
     - ``SCRATCH``
     - RW
     - 0
     - free for software
   * - 0x0020
     - ``ERROR_STATUS``
     - W1C
     - 0
     - sticky errors, see Interrupt
   * - 0x0024
     - ``ERROR_ENABLE``
     - RW
     - 0
     - [6:0] interrupt enable of each sticky error
   * - 0x0040
     - ``CT_LATENCY``
     - RW
     - 0x0036_1B58
     - cut-through latency, clamped to its minimum
   * - 0x0044
     - ``SF_LATENCY``
     - RW
     - 0x00C0_0000
     - store-and-forward latency (192 ns)
   * - 0x0048
     - ``MIN_LATENCY``
     - RW
     - 0x0060_0000
     - minimum latency (96 ns)
   * - 0x004C
     - ``PTP_MARGIN``
     - RW
     - 0x0002_0000
     - MAC margin ahead of an event frame (2 ns)
   * - 0x0050
     - ``GUARD_BAND``
     - RW
     - 0
     - guard band ahead of a window
   * - 0x0054
     - ``PROTECTED_RESERVE``
     - RW
     - build
     - cells kept for protected frames, low 12, 11 or 5 bits (large, small or formal build)
   * - 0x0058
     - ``CLASS_TABLE``
     - RW
     - 0
     - [7:0] protect of class 0 to 7, [15:8] cut-through allowed of class 0 to 7

The latency, margin and guard band registers are in units of 2^-16 ns. ``PROTECTED_RESERVE``
resets to a quarter of the build's cells or to 64, whichever is smaller, which is 64 in the large
and small builds and 4 in the formal build.

Time base registers
~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Offset
     - Name
     - Access
     - Reset
     - Fields
   * - 0x0100
     - ``TIME_INCR_FRAC``
     - RW
     - 0x5A5A_5A5A
     - nominal increment fraction (2^-32 ns), staged
   * - 0x0104
     - ``TIME_INCR_NS``
     - RW
     - 2
     - [3:0] nominal increment ns, takes the pair
   * - 0x0108
     - ``TIME_FREQ``
     - RW
     - 0
     - signed frequency word
   * - 0x010C
     - ``TIME_STATUS``
     - RO
     - 0
     - [0] update busy, [1] conversion busy, [2] conversion done, [3] conversion error
   * - 0x0110
     - ``TIME_INCR_EFF_LO``
     - RO
     - 0x5A5A_5A00
     - effective increment [31:0] (2^-40 ns)
   * - 0x0114
     - ``TIME_INCR_EFF_HI``
     - RO
     - 0x0000_025A
     - [11:0] effective increment [43:32]
   * - 0x0118
     - ``TIME_COMMAND``
     - WO
     - 0
     - [0] load, [1] step, [2] snapshot, [3] convert
   * - 0x0120
     - ``TOD_LOAD_FRAC``
     - RW
     - 0
     - load value fraction
   * - 0x0124
     - ``TOD_LOAD_NS``
     - RW
     - 0
     - [29:0] load value ns, below 10^9
   * - 0x0128
     - ``TOD_LOAD_SEC_LO``
     - RW
     - 0
     - load value seconds [31:0]
   * - 0x012C
     - ``TOD_LOAD_SEC_HI``
     - RW
     - 0
     - [15:0] load value seconds [47:32]
   * - 0x0130
     - ``TOD_STEP_FRAC``
     - RW
     - 0
     - step fraction, unsigned
   * - 0x0134
     - ``TOD_STEP_NS``
     - RW
     - 0
     - signed step ns, -999,999,983 to 999,999,983
   * - 0x0140
     - ``SNAP_TOD_FRAC``
     - RO
     - 0
     - snapshot ToD fraction
   * - 0x0144
     - ``SNAP_TOD_NS``
     - RO
     - 0
     - [29:0] snapshot ToD ns
   * - 0x0148
     - ``SNAP_TOD_SEC_LO``
     - RO
     - 0
     - snapshot ToD seconds [31:0]
   * - 0x014C
     - ``SNAP_TOD_SEC_HI``
     - RO
     - 0
     - [15:0] snapshot ToD seconds [47:32]
   * - 0x0150
     - ``SNAP_LT_FRAC``
     - RO
     - 0
     - snapshot LT fraction
   * - 0x0154
     - ``SNAP_LT_NS_LO``
     - RO
     - 0
     - snapshot LT ns [31:0]
   * - 0x0158
     - ``SNAP_LT_NS_HI``
     - RO
     - 0
     - [15:0] snapshot LT ns [47:32]
   * - 0x0160
     - ``CONV_TOD_FRAC``
     - RW
     - 0
     - ToD to convert, fraction
   * - 0x0164
     - ``CONV_TOD_NS``
     - RW
     - 0
     - [29:0] ToD to convert, ns below 10^9
   * - 0x0168
     - ``CONV_TOD_SEC_LO``
     - RW
     - 0
     - ToD to convert, seconds [31:0]
   * - 0x016C
     - ``CONV_TOD_SEC_HI``
     - RW
     - 0
     - [15:0] ToD to convert, seconds [47:32]
   * - 0x0170
     - ``CONV_LT_FRAC``
     - RO
     - 0
     - converted LT fraction
   * - 0x0174
     - ``CONV_LT_NS_LO``
     - RO
     - 0
     - converted LT ns [31:0]
   * - 0x0178
     - ``CONV_LT_NS_HI``
     - RO
     - 0
     - [15:0] converted LT ns [47:32]

A write to ``TIME_INCR_FRAC`` is held until ``TIME_INCR_NS`` is written, which takes both words at
once. Both registers read the active increment. These writes are refused with PSLVERR:

* a ``TIME_INCR_NS`` write that would make the increment zero,
* ``TOD_LOAD_NS`` or ``CONV_TOD_NS`` of 10^9 or more,
* ``TOD_STEP_NS`` outside its range,
* ``TIME_COMMAND`` with load and step together,
* ``TIME_COMMAND`` with convert while a conversion is busy.

Convert clears ``TIME_STATUS`` bits 2 and 3 and starts a conversion. Update busy is set in cycle
``c`` if a write of ``TIME_INCR_NS`` or ``TIME_FREQ`` had its PREADY in cycles ``c - 10`` to ``c``,
or if a byte time pass starts or runs in cycle ``c``. A read that returns update busy clear
therefore follows every earlier write's change.

Port registers
~~~~~~~~~~~~~~

Port ``p`` (0 to ``N - 1``) has a block at 0x0200 + ``p`` x 0x20.

.. list-table::
   :header-rows: 1

   * - Offset
     - Name
     - Access
     - Reset
     - Fields
   * - +0x00
     - ``PORT_CTRL``
     - RW
     - 0x0000_1401
     - [0] enable, [13:8] overhead in bytes
   * - +0x04
     - ``PORT_BYTE_TIME_LO``
     - RW
     - 0xEB85_1EB9
     - byte time [31:0] (2^-40 ns), staged
   * - +0x08
     - ``PORT_BYTE_TIME_HI``
     - RW
     - 0x0000_0051
     - [7:0] byte time [39:32], takes the pair
   * - +0x0C
     - ``PORT_INGRESS_LATENCY``
     - RW
     - 0
     - ingress latency, 2^-16 ns
   * - +0x10
     - ``PORT_EGRESS_LATENCY``
     - RW
     - 0
     - egress latency, 2^-16 ns
   * - +0x14
     - ``PORT_SCALED_LO``
     - RO
     - 0xF5C2_8F5D
     - scaled byte time [31:0]
   * - +0x18
     - ``PORT_SCALED_HI``
     - RO
     - 0x0000_0051
     - [7:0] scaled byte time [39:32]

The reset byte time is 0.32 ns (25GbE) rounded up at 2^-40 ns. A write to ``PORT_BYTE_TIME_LO`` is
held until ``PORT_BYTE_TIME_HI`` of the same port is written, which takes both words at once and
starts a byte time pass (see Scaled byte times). Both registers read the active value. The
latencies give the fixed delay between the SFD on the wire and the MAC client interface, and are
used only in the correctionField.

Flow table registers
~~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Offset
     - Name
     - Access
     - Reset
     - Fields
   * - 0x0400
     - ``FLOW_INDEX``
     - RW
     - 0
     - entry index, low bits up to the flow count
   * - 0x0404
     - ``FLOW_DA_LO``
     - RW
     - 0
     - key DA [31:0]
   * - 0x0408
     - ``FLOW_DA_HI``
     - RW
     - 0
     - [15:0] key DA [47:32]
   * - 0x040C
     - ``FLOW_MATCH``
     - RW
     - 0
     - [11:0] key VID, [31:16] key EtherType
   * - 0x0410
     - ``FLOW_PORTS``
     - RW
     - 0
     - [3:0] key ingress port, [11:8] egress port
   * - 0x0414
     - ``FLOW_ACTION``
     - RW
     - 0
     - [0] valid, [5:4] mode, [10:8] class, [29:16] ``MAX_LEN`` in bytes
   * - 0x0418
     - ``FLOW_COMMIT``
     - WO
     - 0
     - [0] write the staged entry

The DA's first byte on the wire is DA bit 47:40, so DA 01:02:03:04:05:06 is ``FLOW_DA_HI`` =
0x0102 and ``FLOW_DA_LO`` = 0x0304_0506. Modes are 0 cut-through, 1 store-and-forward and 2 drop.
A ``FLOW_PORTS`` value with a port number of ``N`` or more and a ``FLOW_ACTION`` mode of 3 are
refused with PSLVERR. The staging registers hold one entry and never reach the table by
themselves. Writing 1 to ``FLOW_COMMIT`` bit 0 sends the whole staged entry to entry
``FLOW_INDEX``, and the staging registers keep their values. The table cannot be read back.

Window table registers
~~~~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Offset
     - Name
     - Access
     - Reset
     - Fields
   * - 0x4000
     - ``WINDOW_PORT``
     - RW
     - 0
     - [31:0] port of the entry writes and the commit, compared whole with ``N``
   * - 0x4004
     - ``WINDOW_INDEX``
     - RW
     - 0
     - entry index, as many bits as the build's window entries need
   * - 0x4008
     - ``WINDOW_START``
     - RW
     - 0
     - [24:0] window start, ns from the cycle start
   * - 0x400C
     - ``WINDOW_STOP``
     - RW
     - 0
     - [24:0] window stop, ns from the cycle start
   * - 0x4010
     - ``WINDOW_WRITE``
     - WO
     - 0
     - [0] write the staged entry
   * - 0x4014
     - ``WINDOW_STATUS``
     - RO
     - 0
     - [N-1:0] admin table of port ``p`` pending
   * - 0x4020
     - ``WINDOW_CYCLE_TIME``
     - RW
     - 0
     - [24:0] cycle time in ns
   * - 0x4024
     - ``WINDOW_COUNT``
     - RW
     - 0
     - [31:0] entry count, compared whole with the build's window entries
   * - 0x4028
     - ``WINDOW_BASE_FRAC``
     - RW
     - 0
     - base time fraction
   * - 0x402C
     - ``WINDOW_BASE_NS``
     - RW
     - 0
     - [29:0] base time ns, below 10^9
   * - 0x4030
     - ``WINDOW_BASE_SEC_LO``
     - RW
     - 0
     - base time seconds [31:0]
   * - 0x4034
     - ``WINDOW_BASE_SEC_HI``
     - RW
     - 0
     - [15:0] base time seconds [47:32]
   * - 0x4038
     - ``WINDOW_COMMIT``
     - WO
     - 0
     - [0] commit the admin table of ``WINDOW_PORT``

Writing 1 to ``WINDOW_WRITE`` bit 0 writes ``WINDOW_START`` and ``WINDOW_STOP`` into entry
``WINDOW_INDEX`` of the admin table of port ``WINDOW_PORT``. Writing 1 to ``WINDOW_COMMIT`` bit 0
commits that admin table with ``WINDOW_CYCLE_TIME``, ``WINDOW_COUNT`` and the base time, which you
give in ToD. The block converts the base time to LT with the ToD and LT of one cycle, truncates it
to booking time and holds PREADY until the calendar has the commit. When the converter and the
multiplier are idle, a commit therefore has 23 wait states. A software conversion that waits or
runs is finished first, and a PON conversion can be ahead of it (see Snapshot and conversion). The
staging registers keep their values after a write or a commit.

These writes are refused with PSLVERR and reach no window table:

* a ``WINDOW_PORT`` of ``N`` or more, a ``WINDOW_COUNT`` above the build's window entries and a
  ``WINDOW_BASE_NS`` of 10^9 or more,
* ``WINDOW_WRITE`` and ``WINDOW_COMMIT`` while the port's ``WINDOW_STATUS`` bit is set, which are
  answered with two wait states,
* ``WINDOW_COMMIT`` whose base time is outside the conversion range, which also sets the sticky
  error ``CONVERT_RANGE``.

``WINDOW_STATUS`` bit ``p`` is set while a commit of port ``p`` is pending, as stated under
Protected windows, and follows the calendar one cycle late. The calendar can still refuse a commit
that passed these checks.

PON pattern registers
~~~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Offset
     - Name
     - Access
     - Reset
     - Fields
   * - 0x8000
     - ``PON_LEAD``
     - RW
     - 0
     - [29:0] lead time in ns
   * - 0x8004
     - ``PON_STATUS``
     - RO
     - 0
     - [0] commit busy, [31:16] enable of every pattern
   * - 0x8008
     - ``PON_INDEX``
     - RW
     - 0
     - pattern index, as many bits as the build's pattern count needs
   * - 0x800C
     - ``PON_CTRL``
     - RW
     - 0
     - [0] enable, [31:16] allocation ID
   * - 0x8010
     - ``PON_PERIOD_FRAC``
     - RW
     - 0
     - period fraction, 2^-32 ns
   * - 0x8014
     - ``PON_PERIOD_NS``
     - RW
     - 0
     - period ns
   * - 0x8018
     - ``PON_OFFSET``
     - RW
     - 0
     - offset ns
   * - 0x801C
     - ``PON_BYTES``
     - RW
     - 0
     - [23:0] burst size in bytes
   * - 0x8020
     - ``PON_BASE_FRAC``
     - RW
     - 0
     - base fraction, 2^-32 ns
   * - 0x8024
     - ``PON_BASE_NS``
     - RW
     - 0
     - [29:0] base ns
   * - 0x8028
     - ``PON_BASE_SEC_LO``
     - RW
     - 0
     - base seconds [31:0]
   * - 0x802C
     - ``PON_BASE_SEC_HI``
     - RW
     - 0
     - [15:0] base seconds [47:32]
   * - 0x8030
     - ``PON_COMMIT``
     - WO
     - 0
     - [0] commit the staged pattern to ``PON_INDEX``

The staging registers hold one pattern and never reach the scheduler by themselves. Writing 1 to
``PON_COMMIT`` bit 0 sends the whole staged pattern to pattern ``PON_INDEX`` in the first cycle,
from the execute cycle on, in which the scheduler is ready, and PREADY follows in the next cycle. A
commit to a ready scheduler therefore has two wait states, and one more for every cycle that the
scheduler stays busy. ``PON_STATUS`` bit 0 is set while the scheduler is busy with a commit. The
staging registers keep their values after a commit.

A ``PON_BASE_NS`` of 10^9 or more is refused with PSLVERR. The scheduler itself refuses a commit
for the reasons under PON burst scheduler, which sets the sticky error ``PON_REFUSED``. In the
formal build ``PON_INDEX`` has one bit and can name pattern 1, which the scheduler refuses.

Statistics registers
~~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Offset
     - Name
     - Access
     - Reset
     - Fields
   * - 0x0800
     - ``FREE_CELLS``
     - RO
     - build
     - free cells now
   * - 0x0804
     - ``FREE_CELLS_LOW``
     - RO
     - build
     - lowest free-cell level since reset or restart
   * - 0x0808
     - ``STATS_COMMAND``
     - WO
     - 0
     - [0] restart the low watermark at the level now
   * - 0x0810
     - ``PON_LATE_LO``
     - RO
     - 0
     - late PON grant requests [31:0]
   * - 0x0814
     - ``PON_LATE_HI``
     - RO
     - 0
     - [15:0] late PON grant requests [47:32]
   * - 0x0818
     - ``PON_SKIP_LO``
     - RO
     - 0
     - skipped PON bursts [31:0]
   * - 0x081C
     - ``PON_SKIP_HI``
     - RO
     - 0
     - [15:0] skipped PON bursts [47:32]

``FREE_CELLS`` returns to the build's cell count whenever no frame is held. The low watermark
follows the level one cycle late, and a restart sets it to the level of that cycle.

``PON_LATE`` and ``PON_SKIP`` are 48-bit counters of the late grant requests and skipped bursts
defined under PON burst scheduler. They are read like the port counters below and share their
holding register.

Counter ``c`` of port ``p`` is at 0x1000 + ``p`` x 0x100 + ``c`` x 8 (LO, bits 31:0), with HI
(bits 63:32) four bytes above. Every counter is read only, resets to zero and wraps at its width.

.. list-table::
   :header-rows: 1

   * - c
     - Name
     - Width
     - Port
     - Counts
   * - 0
     - ``RX_FRAMES``
     - 48
     - ingress
     - frames received
   * - 1
     - ``RX_BYTES``
     - 64
     - ingress
     - bytes of received frames, FCS included, at most 16,383 per frame
   * - 2
     - ``FCS_ERRORS``
     - 48
     - ingress
     - frames received with the FCS error flag
   * - 3
     - ``LOOKUP_MISS``
     - 48
     - ingress
     - descriptors without a hit
   * - 4
     - ``FLOW_DROP``
     - 48
     - ingress
     - frames of flows in drop mode
   * - 5
     - ``NO_CELL_DROP``
     - 48
     - ingress
     - frames dropped for want of a free cell
   * - 6
     - ``OVERFLOW_DROP``
     - 48
     - ingress
     - frames dropped on staging overflow
   * - 7
     - ``TAP_FAULT``
     - 48
     - ingress
     - cut-through tap faults
   * - 8
     - ``CUT_THROUGH``
     - 48
     - ingress
     - frames granted cut-through
   * - 9
     - ``STORE_FORWARD``
     - 48
     - ingress
     - frames passed to a calendar for a store-and-forward booking
   * - 10
     - ``FCS_DROP``
     - 48
     - ingress
     - store-and-forward frames dropped for a bad FCS
   * - 11
     - ``RUNT_DROP``
     - 48
     - ingress
     - runts dropped before their header is parsed or at their tail, two in a cycle when one of
       each is found together
   * - 12
     - ``OVERSIZE_DROP``
     - 48
     - ingress
     - oversize frames dropped
   * - 13
     - ``RESERVE_DROP``
     - 48
     - ingress
     - best-effort frames dropped at the protected reserve
   * - 14
     - ``DISABLED_DROP``
     - 48
     - ingress
     - frames to a disabled egress dropped
   * - 15
     - ``CT_BAD_TAIL_DROP``
     - 48
     - ingress
     - cut-through frames dropped before launch for a bad tail
   * - 16
     - ``QUEUE_FULL_DROP``
     - 48
     - egress
     - frames dropped on a full best-effort queue
   * - 17
     - ``NO_GAP_DROP``
     - 48
     - egress
     - best-effort frames with no gap in a schedule cycle
   * - 18
     - ``COMMIT_REFUSED``
     - 48
     - egress
     - refused window table commits
   * - 19
     - ``TX_FRAMES``
     - 48
     - egress
     - frames sent, stomped frames included
   * - 20
     - ``TX_BYTES``
     - 64
     - egress
     - bytes of sent frames, FCS included
   * - 21
     - ``STOMP``
     - 48
     - egress
     - frames stomped
   * - 22
     - ``LATE_LAUNCH``
     - 48
     - egress
     - launches more than one period after their booking
   * - 23
     - ``LATE_DROP``
     - 48
     - egress
     - best-effort frames dropped at their guard limit
   * - 24
     - ``ADMIT_DROP``
     - 48
     - ingress
     - frames dropped whole at their first beat because their ingress already had eight frames
       in flight

A 48-bit counter reads zero in HI bits 31:16. Reading a LO word returns bits 31:0 and latches bits
63:32 in one holding register shared by all counters, and reading any HI word returns that holding
register. Read LO and then HI of the same counter to get a consistent value, even while the
counter runs.

Every carry is resolved by the cycle that a read shows, so a read never shows a half-carried
value. An event is counted two cycles after the unit reports
it. A frame's ``RX_FRAMES`` and ``RX_BYTES`` are reported in the cycle after its last beat is
accepted, and its ``TX_FRAMES``, ``TX_BYTES`` and ``STOMP`` in the cycle after the MAC takes its
last beat. A counter read whose PREADY comes five or more cycles after that report includes the
frame.

Interrupt
~~~~~~~~~

``ERROR_STATUS`` holds sticky error bits. ``irq`` is high while any bit is set whose
``ERROR_ENABLE`` bit is set, from the cycle after the bit is set.

.. list-table::
   :header-rows: 1

   * - Bit
     - Name
     - Set by
   * - 0
     - ``LATE_LAUNCH``
     - a late launch on any port
   * - 1
     - ``COMMIT_REFUSED``
     - a refused window table commit on any port
   * - 2
     - ``TAP_FAULT``
     - a tap fault on any port
   * - 3
     - ``NO_CELL``
     - a frame dropped for want of a free cell
   * - 4
     - ``APB``
     - an APB access answered with PSLVERR
   * - 5
     - ``CONVERT_RANGE``
     - a software conversion or a window commit base time out of range
   * - 6
     - ``PON_REFUSED``
     - a PON commit refused by the scheduler

Writing 1 to a bit clears it. An event in the same cycle as the clear of its bit leaves the bit
set, so no event is lost.

Requests that meet
------------------

.. list-table::
   :header-rows: 1

   * - Requests
     - Outcome
   * - staging register writes and a ``FLOW_COMMIT``
     - APB takes one transfer at a time. The commit takes the staged values as of its own write,
       and later staging writes do not change the table.
   * - a flow commit and a lookup
     - the old or the new entry by the lookup's slot, as stated under Flow lookup
   * - two flow commits less than eight cycles apart
     - the later is held with wait states, as stated under APB behavior
   * - a PON commit while the scheduler is busy
     - held with wait states until the scheduler is ready
   * - conversions of the register block and of the PON scheduler in one cycle
     - one at a time, the one not served last first, the register block on the first tie after
       reset
   * - a window commit while a software conversion waits or runs
     - the software conversion finishes first
   * - a byte time change and lookups
     - the previous rate bit until the sweep reaches the entry
   * - a write of an increment, frequency word or byte time while its job runs
     - the job runs again, and the last written value wins
   * - load and step in one ``TIME_COMMAND`` write
     - refused with PSLVERR
   * - snapshot with a load or step in one write
     - the snapshot shows the time before the load or step
   * - several tail requests to one calendar in one cycle
     - round-robin over ingress ports, one per cycle, order free, each taken within ``N - 1``
       cycles
   * - a tail request and a full queue of its class
     - the request is taken and the frame dropped, counted in ``QUEUE_FULL_DROP`` of the egress
   * - several ingress ports asking for a spare cell in one cycle
     - one cell per cycle, round-robin, ports that hold a promise before all others
   * - several ingress ports missing a bank slot for want of a spare in one cycle
     - promised cells in port order while unclaimed free cells last, the rest dropped, as stated
       under Release of dropped frames
   * - a tail request and a full departure queue
     - the request is queued and booked once the launcher makes room
   * - a header request and a full departure queue
     - the header request is refused
   * - header and tail requests at one calendar
     - in the priority order under Requests and grants
   * - two header requests of one class to one calendar in consecutive cycles
     - the older first, the younger refused if no step is left
   * - a header request and a pending tail request of its class
     - the header request is refused
   * - cut-through frames from several ingress ports to one egress
     - each is granted only by the booking rules, the others continue as store-and-forward
   * - a window table commit while frames are booked
     - bookings keep their times, and an old window that starts before the new base time is kept
       whole
   * - a window table commit while an earlier commit of the port is pending
     - refused with PSLVERR
   * - a window entry write while a commit of the port is pending
     - refused with PSLVERR
   * - counter events while the counter is read
     - a consistent value with every carry resolved, as stated under Statistics registers
   * - an error event and the clear of its bit in one cycle
     - the bit stays set
   * - a watermark restart and a level change
     - the watermark takes the level of the restart cycle
   * - PON patterns due together
     - lowest start nanosecond first, then lowest index, one per cycle
   * - a PON commit and a selection of the same pattern
     - requests of the old pattern leave before the first of the new one

Limits
------

.. list-table::
   :header-rows: 1

   * - Limit
     - Outcome when exceeded
   * - frames arriving faster than one per ``N`` cycles on a port, beyond the four header records
     - overflow frames, dropped as lookup misses
   * - eight frames of one ingress port in flight
     - the next frame of the port is ignored and counted (see Admission)
