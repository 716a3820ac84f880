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
- Per-port calendar with next-free time at 2^-40 ns, protected, best-effort and departure queues
  that keep a passed time passed however long it waits, a fixed header decision path, and
  protected windows with oper and admin tables that switch at a programmed time.
- Launch on the first cycle at or after the booked time, FCS regeneration and one-step
  correctionField update.
- Time base with LT and ToD, a frequency word of at least +-200 ppm whose new increment takes
  effect exactly 11 cycles after the write, per-port byte times scaled with a headroom that covers
  a rise of the frequency word, phase step, snapshot and ToD-to-LT conversion.
- PON burst scheduler that turns period, offset and burst-size patterns into grant requests a
  programmable lead time ahead.
- Admission of at most eight frames in flight per ingress, each held for a fixed number of cycles
  after its last beat.
- APB4 registers, per-port statistics and a C register header (`sw/hfg_regs.h`).

The specification is in `doc/interface.rst`, the design and the proofs in `doc/design.rst`, the
test plan in `doc/test_plan.rst` and the design review in `doc/design_review.rst`. Which tool runs each step is in `tools/README.rst`.

## Layout

| Folder | Contents |
|---|---|
| `rtl/` | RTL, one file list per build (`hfg_large.f`, `hfg_small.f`, `hfg_formal.f`) |
| `dv/` | top-level testbench (`dv/tb`), unit testbenches (`dv/unit`), bound checkers and cover points, RAM models, stimulus scripts, mutants |
| `doc/` | specification, design, test plan and design review |
| `syn/` | timing constraints |
| `formal/` | SymbiYosys harnesses |
| `sw/` | C register header |
| `tools/` | tool-specific make include and scripts |

## Use

The test command, which continuous integration runs on a clean clone, is:

```
make lint test elab formal mutants
```

`make test TESTS=name1,name2` runs a subset of `dv/tests.list` in the simulator, `SIM=verilator`
runs the same tests under Verilator, and `BUILD=small` selects the small build. Rows of
`dv/tests.list` with `build=small` (the `small_*` tests) always run in the small build, so
`make test` covers both builds. `make test SIM=listed` runs each test once in Verilator with
coverage (random start states in the simulator), and `make coverage` then checks lines, branches
and cover points from that run, or runs the tests itself. `make formal` runs the proofs and
`make formal-faults` shows each proof failing on its deliberate test bug. `make synth` synthesizes
the large build for ASAP7 at the slow corner. Tests listed in `dv/known_failing.list` and proofs
listed in `formal/known_failing.list` are reported but do not fail their targets.

One run of `.ci/run` on a clean clone took 26 minutes on the 8-core build machine, with another
job running beside it: `make test` 11.5 minutes for 73 tests on eight jobs, `make formal` 9 minutes
(the guard-window proof runs to its limit of 540 s), and `make lint`, `make elab` and
`make mutants` together the remaining 5.5 minutes.

## Measured results

Every figure below was measured in this repository with the make target named beside it. The
targets are the requirements' figures.

| Figure | Target | Measured | Make target |
|---|---|---|---|
| Cut-through first-byte latency, RX first beat to TX first beat | at most 24 cycles | 23 cycles (36 frames, 64 to 128 bytes) | `make test TESTS=top_latency` |
| Time base error after 10^6 cycles at +200 ppm | within 0.1 ns | 3.4e-7 ns | `make test TESTS=regs_unit` |
| Correction accuracy, all ports at 95 % load, frequency word swept over +-200 ppm in 20 ppm steps under load | within 1 LSB of 2^-16 ns | largest error 0.9988 LSB over 1,405 event messages, 827 of them residing across a change (small build 0.9993 LSB over 694, 429 across a change) | `make test TESTS=top_correction` (`small_correction`) |
| Booked slots against the wire during that sweep, with the frequency word in effect | never shorter than the frame | 3,000 slots, 0 short, 0 of 1,405 event frames met a busy MAC (small build 1,571 slots, 0 short) | `make test TESTS=top_correction` (`small_correction`) |
| Protected latency variation, best-effort load 0 to 100 % on the other ports | at most 1 cycle | 0 cycles (23 cycles for all 167 frames) | `make test TESTS=top_latency_variation` |
| The same, with best-effort load also on the protected egress, kept out of its protected windows | at most 1 cycle | 0 cycles (23 cycles for all 48 frames, both builds) | `make test TESTS=top_latency_windows` (`small_latency_windows`) |
| Line rate on all ports, 64, 65, 128, 1,518 and 9,600 bytes, phase-aligned | no loss, no late launch | every frame out, 0 late launches | `make test TESTS=top_line_rate` |
| Eight ingress ports to one egress, 64 and 65 bytes, every frame in one start bank | no loss, no late launch | 1,280 of 1,280 frames out, 0 late launches | `make test TESTS=top_same_bank` |
| Nine ports at full load, 64 bytes, random phase | no loss, no late launch | 2,700 of 2,700 frames out, 0 late launches | `make test TESTS=top_full_load` |
| A TX MAC held for five sixths of the booking range (narrowed to 2^22 ns), 212 frames to the port | every held departure due at once after the stall, drops as predicted | 195 frames out with gaps of at most 1 cycle (41 allowed), `QUEUE_FULL_DROP` 11 as predicted | `make test TESTS=top_tx_stall_long` |
| Refused frames at eight frames in flight per ingress, 2,808 frames | each refusal predicted | 421 of 864 good frames missing from TX, exactly the predicted ones, 0 errors | `make test TESTS=top_admit_fill` |
| Mutants, 30 one-line faults drawn over every unit | each killed, proved equivalent or waived (at most two) | 23 killed, 5 proved equivalent, 2 waived | `make mutants` |
| Proofs at two ports, 16 cells and four windows | every property decided | six of seven proofs pass, three of them unbounded; the guard-window proof is undecided (table in `doc/design.rst`) | `make formal` |
| Large build, whole, synthesis estimate of the layout at the slow corner | 2,353 ps (425 MHz) | missed by 4 ps, on a booker path into the window tracker; 1,396,046 cells, 292,282 registers, 493,291 um2 | `make synth` |
| Large build, each unit synthesized alone, synthesis estimate of the layout at the slow corner | 2,353 ps (425 MHz) | the booker misses by 33 ps, every other unit meets it; 293,269 registers and 1,417,307 cells in all (table below) | `make synth UNIT=<module>` |

The synthesis figures are synthesis's own estimate of the layout. The whole small build has not
been synthesized with the units as they stand, and neither build has been placed or routed. Each unit of the large
build, synthesized alone under the same constraints, gives these figures. The booker, time base and
admission rows were measured after their latest changes, the other rows before them on unchanged
RTL.

| Unit | Registers | Cells | Area (um2) | Worst setup slack (ps) | Make target |
|---|---|---|---|---|---|
| `hfg_cell_buffer` | 120,171 | 590,839 | 279,621 | +6 | `make synth UNIT=hfg_cell_buffer` |
| `hfg_booker` | 71,949 | 353,644 | 144,386 | -33 | `make synth UNIT=hfg_booker` |
| `hfg_classifier` | 33,590 | 143,556 | 21,115 | +27 | `make synth UNIT=hfg_classifier` |
| `hfg_launcher` | 30,031 | 185,844 | 25,657 | +33 | `make synth UNIT=hfg_launcher` |
| `hfg_mode_select` | 12,873 | 47,876 | 7,003 | +32 | `make synth UNIT=hfg_mode_select` |
| `hfg_stats` | 12,070 | 43,034 | 8,096 | +119 | `make synth UNIT=hfg_stats` |
| `hfg_pon_sched` | 4,509 | 19,625 | 3,151 | +1 | `make synth UNIT=hfg_pon_sched` |
| `hfg_regs` | 3,000 | 12,216 | 1,974 | +31 | `make synth UNIT=hfg_regs` |
| `hfg_time_base` | 4,228 | 18,734 | 3,041 | +13 | `make synth UNIT=hfg_time_base` |
| `hfg_rx_admit` | 846 | 1,934 | 394 | +696 | `make synth UNIT=hfg_rx_admit` |
| `hfg_reset_sync` | 2 | 5 | 1 | +1499 | `make synth UNIT=hfg_reset_sync` |
| all units | 293,269 | 1,417,307 | 494,437 | | |

Most of the registers hold data that stays in flops. The ingress staging buffers of the cell buffer
alone take 73,728 of them.

## Known issues

Each line gives the issue and its reason. The failing tests are in `dv/known_failing.list` and do
not fail `make test`.

- `cell_buffer_read_bank_backlog` fails: a backlog of short frames that all need one bank, held on
  more than five egress ports and then drained at once, is read below line rate (0.63 of line rate
  at 64 bytes on nine ports, large build), because each bank serves one read per step and the
  calendar does not reserve read slots. Such frames launch late and are counted. The limit is
  stated in `doc/interface.rst` (Line-rate reading).
- The large build misses 425 MHz in the synthesis estimate. Synthesized alone, the booker misses by
  33 ps on the intake stage, the request queue counts and the tracker's switch offset, after the
  departure queue's fill count was taken off the critical path. Every other unit meets the clock.
  The whole large build misses by 4 ps, on a path from the booker's guard period register into a
  window tracker (`make synth`). The whole small build has not been synthesized again.
- The guard-window proof (no best-effort frame enters a guarded window) is undecided within the
  limit of `make formal` and is listed in `formal/known_failing.list`. Its bounded form reaches the
  first booking against an active table only at step 14, and no lemmas for an unbounded proof are
  written yet. The property is checked in every top-level test by its bound checker. The
  no-overlap, booking-latency and combined frame-once proofs are bounded (12, 11 and 15 cycles
  from reset), so they do not reach full queues, aged requests or windows held by best-effort
  requests (`doc/design.rst`, Formal proofs).
- `make coverage` is not part of the test command, and it has not been run since the cover points
  were added, so the line, branch and cover point figures are not measured. A Verilator build of a
  top-level testbench with coverage took more than 20 minutes on the build machine, so the
  continuous integration command runs the tests in the simulator. The cover points that no test
  may reach are not known yet.
- The admission hold of `8 x N + 8` cycles after a frame's last beat is a measured bound, not a
  proved one (at most 70 cycles to a freed context in `top_runts` against 79). A context freed
  later holds its credit back, so nothing is lost, but the refusal then comes later than the
  specification states, and the admission checker fails the test.
- Bookings use byte times 488 ppm longer than the wire, the headroom that covers a rise of the
  frequency word. Software must keep the frequency word within 2^29 of every value it had in the
  last 134 ms, and raise a port's byte time only while nothing is booked on it. The block does not
  check either rule.
- A header booking made in the cycle in which the scaled byte times switch takes its overhead from
  the old byte time and its length from the new one. It is never too short, but the specification
  does not state it, so the testbench bounds such bookings instead of predicting them.
- After a long TX stall the frames booked right after it meet a MAC that is still sending the held
  frames, and are launched late (counted in `LATE_LAUNCH`) until the backlog has drained, because
  the booker does not see launches. `top_tx_stall` shows it on the stalled port only.
- Outside `top_correction`, `top_runts`, `top_admit_fill` and `top_tx_stall`, the testbench still
  predicts some outcomes within a range, for example `ADMIT_DROP` in the random tests and the
  booking of a store-and-forward frame between its earliest and latest decision cycle.
- Mutants M021 and M029 are waived as reset values of data registers that no output of the block
  can show, without an equivalence proof (`dv/mutants/waivers.list`).
- The free list takes one release per cycle for all readers, which is close to its limit at full
  load (0.79 releases per cycle at 64 bytes on nine ports).
- A window commit pauses best-effort booking on its port for up to 130 cycles while the tracker
  checks the table.
- The full builds have not been placed and routed, and no equivalence check or gate-level
  simulation has been run. The formal-size booker and cell buffer were routed before the booker's
  latest changes and have not been routed again.
