# Highlander-FHGW

Highlander-FHGW is a fronthaul gateway IP block in SystemVerilog. It connects the MAC clients of
eight 25GbE ports and one 25G-class PON port through a 512 KiB shared cell buffer. It books every
frame's egress departure in fixed-point nanoseconds when the frame arrives, sends a frame
cut-through or store-and-forward depending on its class and on the egress calendar, and adds each
IEEE 1588 event message's residence time to its correctionField as it leaves (one-step transparent
clock). The reference flow is ASAP7 at 425 MHz.

```
            +---------------------------------------------------------------+
 RX x9 ---->| classifier --> mode selector --> egress slot booker (x9)     |
 (AXI4-S)   |     |               |   ^                |                  |
            |     v               v   |                v                  |
            | cell buffer: staging + taps, 8 banks x 256 b, free list,     |
            |   link RAM, drop walker, cell readers (x9) --> launcher (x9) |----> TX x9
            |                                                              |
            | time base (LT, ToD, frequency word)   PON burst scheduler    |----> grant requests
            | registers and statistics (APB4)                              |<---> APB4, irq
            +---------------------------------------------------------------+
```

## Features

- Eight 25GbE ports and one PON port in the large build, four and one in the small build, each a
  64-bit AXI4-Stream with tkeep, tlast, an FCS-error flag and an SFD timestamp.
- Parser for zero to two VLAN tags and PTP event messages, exact-match flow table (256 or 64
  entries) with fixed lookup slots, and status bits computed once per frame.
- 256-byte cells in eight interleaved banks with a fixed bank rotation, a free start bank per
  frame, a packed free list, per-frame link lists and a drop walker.
- Cut-through from the ingress staging buffer with two tap readers per ingress, paced at the egress
  byte time, with stomping (inverted FCS) of frames that fail after their head has left.
- Per-port calendar with next-free time at 2^-40 ns, protected and best-effort queues, a fixed
  header decision path, and protected windows with oper and admin tables that switch at a
  programmed time.
- Launch on the first cycle at or after the booked time, FCS regeneration and one-step
  correctionField update.
- Time base with LT and ToD, a frequency word of at least +-200 ppm, phase step, snapshot and
  ToD-to-LT conversion.
- PON burst scheduler that turns period, offset and burst-size patterns into grant requests a
  programmable lead time ahead.
- APB4 registers, per-port statistics and a C register header (`sw/hfg_regs.h`).

The specification is in `doc/interface.rst`, the design in `doc/design.rst` and the design review
in `doc/design_review.rst`. Which tool runs each step is in `tools/README.rst`.

## Layout

| Folder | Contents |
|---|---|
| `rtl/` | RTL, one file list per build (`hfg_large.f`, `hfg_small.f`, `hfg_formal.f`) |
| `dv/` | top-level testbench (`dv/tb`), unit testbenches (`dv/unit`), bound checkers, RAM models, stimulus scripts, mutants |
| `doc/` | specification, design and design review |
| `syn/` | timing constraints |
| `formal/` | SymbiYosys harnesses |
| `sw/` | C register header |
| `tools/` | tool-specific make include and scripts |

## Use

The test command, which continuous integration runs on a clean clone, is:

```
make lint test elab mutants
```

`make test TESTS=name1,name2` runs a subset of `dv/tests.list`, `SIM=verilator` runs the same
tests under Verilator, and `BUILD=small` selects the small build. `make synth` synthesizes the
large build for ASAP7 at the slow corner and `make formal` runs the proofs. Tests listed in
`dv/known_failing.list` are reported but do not fail `make test`.

## Measured results

Every figure below was measured in this repository with the make target named beside it. The
targets are the requirements' figures.

| Figure | Target | Measured | Make target |
|---|---|---|---|
| Cut-through first-byte latency, RX first beat to TX first beat | at most 24 cycles | 23 cycles (36 frames, 64 to 128 bytes) | `make test TESTS=top_latency` |
| Time base error after 10^6 cycles at +200 ppm | within 0.1 ns | 3.4e-7 ns | `make test TESTS=regs_unit` |
| Correction accuracy, all ports at 95 % load, frequency word swept over +-200 ppm | within 1 LSB of 2^-16 ns | not measured yet | none yet |
| Protected latency variation, best-effort load 0 to 100 % | at most 1 cycle | not measured yet | none yet |
| Line rate on all ports, 64, 65, 128, 1,518 and 9,600 bytes, phase-aligned | no loss, no late launch | every frame out, 0 late launches | `make test TESTS=top_line_rate` |
| Large build, synthesis estimate of the layout at the slow corner | 2,353 ps (425 MHz) | misses by 9 ps; 1,506,396 cells, 338,240 registers, 441,611 um2 | `make synth` |
| Small build, the same | 2,353 ps | met with 28 ps to spare | `make synth BUILD=small` |
| Booker and cell buffer at the formal size, routed | no negative slack, no DRC | met at both corners, 0 unrouted nets, 0 router DRC violations | `make pnr`, `make pnr PNR_UNIT=hfg_cell_buffer` |

The synthesis figures are synthesis's own estimate of the layout. Only the formal-size booker and
cell buffer have been placed and routed.

## Known issues

Each line gives the issue and its reason. The failing tests are in `dv/known_failing.list` and do
not fail `make test`.

- `top_random_2` and `top_random_init` fail: a protected tail request that waits for a full
  protected queue holds every later frame of its ingress at the mode selector, whatever their
  egress, and past eight such frames the frame context queue overflows and frames are dropped
  without a count. The mode selector has one tail path per ingress.
- `cell_buffer_read_same_bank` fails: when short frames (64 to about 112 bytes) from several ports
  all start in one bank, a reader gets one access to each bank per rotation and reading falls below
  line rate (0.64 of line rate at 64 bytes). Borrowing unused bank slots and reserving read slots
  at booking are not built.
- The large build misses 425 MHz by 9 ps in the synthesis estimate (`make synth`), on booker
  paths, after two rounds of RTL fixes.
- The correction-accuracy and latency-variation targets have no test yet, nor the top-level corner
  cases of a booking across a seconds rollover or a phase step, a jumbo best-effort frame before a
  window, an admin table switch while frames are booked, and back-to-back Sync frames at 95 % load.
  The window rules are tested in the booker's unit testbench only.
- Mutant M021 is waived as a reset value that no output can show, without an equivalence proof.
- No test yet sends a cut-through jumbo to a slower egress followed at once by a cut-through frame
  of the same ingress to another port, the case that the second tap reader of each ingress is for.
- The PON scheduler and its OLT model are tested at unit level only. No top-level test programs
  patterns or takes upstream bursts.
- Coverage (90 % of lines and branches) is not measured yet.
- `make formal` fails and is not part of the test command: the guard-window proof (no best-effort
  frame enters a guarded window, bounded at 16 cycles) is undecided after 15 minutes. The other
  proofs pass: no cell lost or duplicated (free list only, unbounded), no overlapping bookings
  (bounded at 12 cycles; unbounded with `python3 formal/run.py --long`), nothing departs before
  its earliest time (booker bounded at 11 cycles, launcher unbounded) and every frame ends once
  (bounded at 15 cycles). The proofs use a plain-array RAM model and fixed register settings.
- A booker request or held departure older than half the booking time range (134 ms), as after a
  long MAC stall, compares as if it were in the future and would be booked late. Found by
  reading the RTL, not by a test.
- Frames under about 46 bytes back to back at line rate outrun the lookup slots. Past 63 waiting
  frames on one port a descriptor is lost, because runts get a sequence number like any frame.
- The staging buffer holds at most 16 frames per ingress between first beat and tail record. The
  limit is checked by an assertion, not handled in hardware.
- Window tables must hold windows in order and apart. The hardware does not check the table.
- Area is dominated by flops: the cell buffer (staging and reorder slots) is about 704,000 cells
  and the booker about 378,000. Moving staging and queue entries into RAM is not done.
- The full builds have not been placed and routed, and no equivalence check or gate-level
  simulation has been run.
