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
tests under Verilator, and `BUILD=small` selects the small build. Rows of `dv/tests.list` with
`build=small` (the `small_*` tests) always run in the small build, so `make test` covers both
builds. `make coverage` measures line and branch coverage in Verilator, `make synth` synthesizes
the large build for ASAP7 at the slow corner and `make formal` runs the proofs. Tests listed in
`dv/known_failing.list` are reported but do not fail `make test`.

## Measured results

Every figure below was measured in this repository with the make target named beside it. The
targets are the requirements' figures.

| Figure | Target | Measured | Make target |
|---|---|---|---|
| Cut-through first-byte latency, RX first beat to TX first beat | at most 24 cycles | 23 cycles (36 frames, 64 to 128 bytes) | `make test TESTS=top_latency` |
| Time base error after 10^6 cycles at +200 ppm | within 0.1 ns | 3.4e-7 ns | `make test TESTS=regs_unit` |
| Correction accuracy, all ports at 95 % load, frequency word 0, +200, -200, +100 and -100 ppm | within 1 LSB of 2^-16 ns | largest error 0.9999 LSB over 3,305 event messages (small build 0.99999 LSB over 1,842) | `make test TESTS=top_correction` (`small_correction`) |
| Protected latency variation, best-effort load 0 to 100 % on the other ports | at most 1 cycle | 0 cycles (23 cycles for all 167 frames) | `make test TESTS=top_latency_variation` |
| The same, with best-effort load also on the protected egress, kept out of its protected windows | at most 1 cycle | 0 cycles (23 cycles for all 48 frames, both builds) | `make test TESTS=top_latency_windows` (`small_latency_windows`) |
| Line rate on all ports, 64, 65, 128, 1,518 and 9,600 bytes, phase-aligned | no loss, no late launch | every frame out, 0 late launches | `make test TESTS=top_line_rate` |
| Eight ingress ports to one egress, 64 and 65 bytes, every frame in one start bank | no loss, no late launch | 1,280 of 1,280 frames out, 0 late launches | `make test TESTS=top_same_bank` |
| Nine ports at full load, 64 bytes, random phase | no loss, no late launch | 2,700 of 2,700 frames out, 0 late launches | `make test TESTS=top_full_load` |
| Mutants, 30 one-line faults drawn over every unit | each killed, proved equivalent or waived (at most two) | 23 killed, 5 proved equivalent, 2 waived | `make mutants` |
| Line and branch coverage of the RTL in Verilator, all 68 tests of the suite | 90 % each | 98.7 % of lines (3,919 of 3,972), 98.4 % of branches (4,145 of 4,211) | `make coverage` |
| Large build, each unit synthesized alone, synthesis estimate of the layout at the slow corner | 2,353 ps (425 MHz) | the booker misses by 23 ps, every other unit meets it; 282,025 registers and 1,371,590 cells in all (table below) | `make synth UNIT=<module>` |
| Small build, whole, synthesis estimate of the layout at the slow corner | 2,353 ps | met with 14 ps to spare; 798,880 cells, 172,178 registers, 265,341 um2 | `make synth BUILD=small` |
| Booker and cell buffer at the formal size, routed | no negative slack, no DRC | met at both corners, 0 unrouted nets, 0 router DRC violations | `make pnr`, `make pnr PNR_UNIT=hfg_cell_buffer` |

The synthesis figures are synthesis's own estimate of the layout. Only the formal-size booker and
cell buffer have been placed and routed. The whole large build (`make synth`) has not been
synthesized with the units as they stand, so its figure is left out. Each unit of the large build,
synthesized alone under the same constraints, gives these figures:

| Unit | Registers | Cells | Area (um2) | Worst setup slack (ps) | Make target |
|---|---|---|---|---|---|
| `hfg_cell_buffer` | 120,171 | 590,839 | 279,621 | +6 | `make synth UNIT=hfg_cell_buffer` |
| `hfg_booker` | 63,243 | 319,025 | 139,218 | -23 | `make synth UNIT=hfg_booker` |
| `hfg_classifier` | 33,590 | 143,556 | 21,115 | +27 | `make synth UNIT=hfg_classifier` |
| `hfg_launcher` | 30,031 | 185,844 | 25,657 | +33 | `make synth UNIT=hfg_launcher` |
| `hfg_mode_select` | 12,873 | 47,876 | 7,003 | +32 | `make synth UNIT=hfg_mode_select` |
| `hfg_stats` | 12,070 | 43,034 | 8,096 | +119 | `make synth UNIT=hfg_stats` |
| `hfg_pon_sched` | 4,509 | 19,625 | 3,151 | +1 | `make synth UNIT=hfg_pon_sched` |
| `hfg_regs` | 3,000 | 12,216 | 1,974 | +31 | `make synth UNIT=hfg_regs` |
| `hfg_time_base` | 2,473 | 9,310 | 1,604 | +12 | `make synth UNIT=hfg_time_base` |
| `hfg_rx_admit` | 63 | 260 | 43 | +714 | `make synth UNIT=hfg_rx_admit` |
| `hfg_reset_sync` | 2 | 5 | 1 | +1499 | `make synth UNIT=hfg_reset_sync` |
| all units | 282,025 | 1,371,590 | 487,482 | | |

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
  23 ps on paths that end at the departure queue's fill count, after two earlier rounds of booker
  timing fixes, and every other unit meets the clock. The whole large build has not been
  synthesized with the units as they stand.
- After a long TX stall the frames booked right after it meet a MAC that is still sending the held
  frames, and are launched late (counted in `LATE_LAUNCH`) until the backlog has drained, because
  the booker does not see launches. `top_tx_stall` shows it on the stalled port only.
- A departure that waits more than about 201 ms in the calendar's departure queue falls outside the
  launcher's aging rule and can look up to 67 ms ahead when the launcher takes it. Requests in the
  booker's queues and departures in the launcher's queue are covered.
- `make coverage` passes but is not part of the test command: it takes about 32 minutes on four
  jobs beside the 15 minutes of `make lint test elab mutants`, and the coverage and formal targets
  that the requirements add to CI are not there yet. The testbench, checkers and RAM models are
  excluded (`dv/coverage.vlt`). In `rtl/common` only 65 % of lines are covered, because the RAM
  wrapper's constant functions run at elaboration only.
- `make formal` fails and is not part of the test command. The guard-window proof (no best-effort
  frame enters a guarded window, bounded at 16 cycles) is undecided after 15 minutes, because the
  first booking against an active table appears at step 14. The booker bench
  (`formal/common/hfg_formal_booker_bench.sv`) still reads the internals of the 8-entry protected
  FIFO that the RAM queues replaced, so the booker proofs no longer build. The launcher's minimum
  latency proof now needs about 35 minutes of k-induction. The free-list proof (no cell lost or
  duplicated) and the frame-once proof ran as before in the last full run, which predates these
  changes.
- Mutants M021 and M029 are waived as reset values of data registers that no output of the block
  can show, without an equivalence proof (`dv/mutants/waivers.list`).
- The testbench predicts `ADMIT_DROP` within a range rather than frame by frame, and `top_runts`
  checks the sum of `RUNT_DROP`, `ADMIT_DROP` and `LOOKUP_MISS` per port exactly but not which runt
  became which. `top_tx_stall` checks a lower bound on the stalled port's drops.
- The frequency word is changed only while the ports are idle in `top_correction`, so a residence
  time that spans a frequency change is not tested.
- The free list takes one release per cycle for all readers, which is close to its limit at full
  load (0.79 releases per cycle at 64 bytes on nine ports).
- A window commit pauses best-effort booking on its port for up to 130 cycles while the tracker
  checks the table.
- The full builds have not been placed and routed, and no equivalence check or gate-level
  simulation has been run.
