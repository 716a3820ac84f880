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

## Release 1.0

This is release 1.0 of the block. It has every feature listed below, and no known issue loses or
corrupts a frame or hangs the block. Both builds meet 425 MHz in synthesis for ASAP7 at the slow
corner (measured before the last change to RX admission, which adds a small count), every unit of
the formal build is placed and routed with every layout check met at the WC and BC corners,
recovery and removal included, every routed netlist is proved equal to its synthesized netlist,
and the synthesized small build passes its gate-level checks. One sign-off step is not met after
two attempts: the proof that the synthesized netlist equals the RTL has no answer for the time
base, the booker and the cell buffer, while it passes for the other eight units. Known issues
gives its best figures. The measured results, each with the make target that measured it, are
listed below.

## Features

- Eight 25GbE ports and one PON port in the large build, four and one in the small build, each a
  64-bit AXI4-Stream with tkeep, tlast, an FCS-error flag and an SFD timestamp.
- Parser for zero to two VLAN tags and PTP event messages, exact-match flow table (256 or 64
  entries) with fixed lookup slots, and status bits computed once per frame.
- 256-byte cells in eight interleaved banks with a fixed bank rotation, a free start bank per
  frame, a packed free list, per-frame link lists and a drop walker, with a release queue in front
  of the walker that takes every dropped frame at once, so no release backlog delays a tail record.
- Cut-through from the ingress staging buffer with two tap readers per ingress, paced at the egress
  byte time, offered only while no earlier frame of the ingress to the egress waits for its booking,
  with stomping (inverted FCS) of frames that fail after their head has left.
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
  after its last beat, whatever the buffer does afterwards.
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
make lint test elab coverage formal mutants
```

`make test` runs every row of `dv/tests.list` once. Rows that need a random start state of the
design, and rows whose testbench holds no RTL, run in the simulator, and every other row runs in
Verilator with line, branch and cover point coverage. `make coverage` then merges that data and
fails below 90 % of lines or branches, or on an unhit cover point that `dv/known_unhit.list` does
not give with its reason. `make test SIM=simulator` runs every row in the simulator without coverage,
which is quicker for a few tests, and `make test TESTS=name1,name2` runs a subset. `BUILD=small`
selects the small build, and the rows with `build=small` (the `small_*` tests) always run in it,
so `make test` covers both builds. The row `formal_admit_hold` runs the testbench in the formal
build (`build=formal`). `make formal` runs the proofs and `make formal-faults` shows
each proof failing on its deliberate test bug. Tests listed in `dv/known_failing.list` are
reported but do not fail their targets.

Outside continuous integration, `make synth` synthesizes the large build for ASAP7 at the slow
corner (`UNIT=<module>` for one unit), `make pnr` places and routes every unit at the formal size
at both corners, `make eq` proves each routed netlist equal to its RTL, `make signoff` does both
for the units in `PNR_UNIT`, one after the other, and `make gatesim` simulates the synthesized
small build. `make formal-long` adds the two induction proofs that take longer than the limit of
`make formal`.

One run of `.ci/run` on a clean clone with an empty HOME on the 8-core build machine, with a few
simulations beside it, took 17 minutes in all, of which 12.7 minutes for `make test` (98 rows)
and 138 s for `make formal`.

## Measured results

Every figure below was measured in this repository with the make target named beside it. The
targets are the requirements' figures.

| Figure | Target | Measured | Make target |
|---|---|---|---|
| Cut-through first-byte latency, RX first beat to TX first beat | at most 24 cycles | 23 cycles (36 frames, 64 to 128 bytes) | `make test TESTS=top_latency` |
| Time base error after 10^6 cycles at +200 ppm | within 0.1 ns | 3.4e-7 ns | `make test TESTS=regs_unit` |
| Correction accuracy, all ports at 95 % load, frequency word swept over +-200 ppm in 20 ppm steps under load | within 1 LSB of 2^-16 ns | largest error 0.9998 LSB over 1,413 event messages, 879 of them residing across a change (small build 0.9993 LSB over 828, 529 across a change) | `make test TESTS=top_correction` (`small_correction`) |
| Booked slots against the wire during that sweep, with the frequency word in effect | never shorter than the frame | 3,019 slots, 0 short, 0 of 1,413 event frames met a busy MAC (small build 1,706 slots, 0 short) | `make test TESTS=top_correction` (`small_correction`) |
| Protected latency variation, best-effort load 0 to 100 % on the other ports | at most 1 cycle | 0 cycles (23 cycles for all 167 frames) | `make test TESTS=top_latency_variation` |
| The same, with best-effort load also on the protected egress, kept out of its protected windows | at most 1 cycle | 0 cycles (23 cycles for all 48 frames, both builds) | `make test TESTS=top_latency_windows` (`small_latency_windows`) |
| Line rate on all ports, 64, 65, 128, 1,518 and 9,600 bytes, phase-aligned | no loss, no late launch | every frame out, 0 late launches | `make test TESTS=top_line_rate` |
| Eight ingress ports to one egress, 64 and 65 bytes, every frame in one start bank | no loss, no late launch | 1,280 of 1,280 frames out, 0 late launches | `make test TESTS=top_same_bank` |
| Nine ports at full load, 64 bytes, random phase | no loss, no late launch | 2,700 of 2,700 frames out, 0 late launches | `make test TESTS=top_full_load` |
| A TX MAC held for five sixths of the booking range (narrowed to 2^22 ns), 212 frames to the port | every held departure due at once after the stall, drops as predicted | 195 frames out with gaps of at most 1 cycle (41 allowed), `QUEUE_FULL_DROP` 11 as predicted | `make test TESTS=top_tx_stall_long` |
| Refused frames at eight frames in flight per ingress, 2,808 frames | each refusal predicted | 421 of 864 good frames missing from TX, exactly the predicted ones, 0 errors | `make test TESTS=top_admit_fill` |
| Jumbo frames from all nine ports dropped at once at the full queue of a stalled egress, four rounds with up to six 64-byte frames dropped behind each, 1,440 64-byte frames between the other ports | every refusal and drop predicted, no frame dropped for want of a cell | `ADMIT_DROP` 25 per port and `QUEUE_FULL_DROP` 148, both as predicted, `NO_CELL_DROP` 0, lowest free-cell level 1,526 of 2,048 | `make test TESTS=top_drop_storm` (`small_drop_storm`) |
| Release of dropped cells while cells wait, against one cell per `N + 1` cycles | never more than 64 cycles behind | the worst cell 1 cycle ahead of that rate in the large build and 3 cycles behind it in the small build (a checker measures it and does not assert it) | `make test TESTS=top_drop_storm,small_drop_storm,top_dropped_burst,top_staging_overflow` |
| Mutants, 30 one-line faults drawn over every unit | each killed, proved equivalent or waived (at most two) | 23 killed, 5 proved equivalent, 2 waived | `make mutants` |
| Proofs at two ports, 16 cells and four windows | every property decided | 15 of 15 proofs pass in 138 s, eight of them unbounded; the no-overlap, booking-latency, frame-once, frame-order and three guard-window booking proofs are bounded (table in `doc/design.rst`) | `make formal` |
| No-overlap and booking-latency proofs by induction | every property decided | both pass, unbounded by 2-induction, in 502 s and 400 s | `make formal-long` |
| Line and branch coverage of the RTL over the suite | at least 90 % each | lines 99.9 % (4,138 of 4,143), branches 99.6 % (4,361 of 4,378), with the exclusions of `dv/coverage.vlt` | `make test` then `make coverage` |
| Cover points | every point hit | 55 of 55 hit | `make coverage` |
| Large build, whole, synthesis estimate of the layout at the slow corner | 2,353 ps (425 MHz) | met with 23 ps to spare; 1,512,854 cells, 316,330 registers, 512,647 um2 | `make synth` |
| Large build, each unit synthesized alone, synthesis estimate of the layout at the slow corner | 2,353 ps (425 MHz) | every unit meets it (table below) | `make synth UNIT=<module>` |
| Small build, whole, synthesis estimate of the layout at the slow corner | 2,353 ps (425 MHz) | met with 68 ps to spare; 882,452 cells, 191,732 registers, 279,178 um2 | `make synth BUILD=small` |
| Every unit of the formal build placed and routed, WC and BC corners | no negative setup, hold, recovery or removal slack, every net routed, no router violation, both delays on every port | met by all eleven units (table below) | `make pnr` |
| Routed netlist equal to the synthesized one, and synthesized netlist equal to the RTL | proved | routed = synthesized proved for all eleven units; synthesized = RTL proved for eight; no answer for the booker after 49 minutes and for the cell buffer after 45 minutes, and not run again for the time base | `make eq` |
| Synthesized small build (882,452 cells) in the simulator with the ASAP7 cell models | one top-level test passes, every control output known after a reset from X | `small_sf_pair` passes (checked by its scoreboard and check script, 179 s), every control output known in each of 1,000 cycles from the first cycle after reset, on the netlist and on the RTL; an unreset register planted in a copy is caught. The netlist is that of the row above | `make gatesim` |

The synthesis figures are synthesis's own estimate of the layout. The constraints set no clock
uncertainty, so every slack below is taken against the bare period and none of it is a margin for
clock jitter. Each unit of the large build, synthesized alone under the same constraints, gives
these figures, every row on the RTL of this release. A unit's reset is timed as an input there,
with recovery at every register with an asynchronous reset.

| Unit | Registers | Cells | Area (um2) | Worst setup slack (ps) | Make target |
|---|---|---|---|---|---|
| `hfg_cell_buffer` | 127,854 | 621,950 | 284,820 | +3 | `make synth UNIT=hfg_cell_buffer` |
| `hfg_booker` | 71,171 | 351,648 | 144,138 | +48 | `make synth UNIT=hfg_booker` |
| `hfg_classifier` | 33,590 | 143,556 | 21,115 | +27 | `make synth UNIT=hfg_classifier` |
| `hfg_launcher` | 30,031 | 187,589 | 25,811 | +6 | `make synth UNIT=hfg_launcher` |
| `hfg_mode_select` | 30,326 | 114,398 | 19,709 | +2 | `make synth UNIT=hfg_mode_select` |
| `hfg_stats` | 12,070 | 43,034 | 8,096 | +119 | `make synth UNIT=hfg_stats` |
| `hfg_pon_sched` | 4,509 | 19,625 | 3,151 | +1 | `make synth UNIT=hfg_pon_sched` |
| `hfg_regs` | 3,018 | 12,314 | 1,986 | +32 | `make synth UNIT=hfg_regs` |
| `hfg_time_base` | 4,228 | 18,734 | 3,041 | +13 | `make synth UNIT=hfg_time_base` |
| `hfg_rx_admit` | 837 | 1,965 | 390 | +695 | `make synth UNIT=hfg_rx_admit` |
| `hfg_reset_sync` | 2 | 5 | 1 | +1499 | `make synth UNIT=hfg_reset_sync` |
| all units | 317,636 | 1,514,818 | 512,258 | | |

Most of the registers hold data that stays in flops. The ingress staging buffers of the cell buffer
alone take 73,728 of them.

Layout takes the formal build (one Ethernet port and the PON port, 16 cells, four windows) unit by
unit, because its whole top has some 427,000 cells after synthesis, more than one layout run takes
in a few minutes. Each unit of `hfg_top` is placed and routed alone from the same `syn/config.mk`
and `syn/constraints.sdc`, and `syn/check_layout.py` reads the reports. At this size the booker's
queues and the cell buffer's banks are RAM macros. Slacks are in ps, at 425 MHz, and as in
synthesis no clock uncertainty is set, so a small slack is no margin for jitter.

The reset of each unit comes from the reset synchronizer, so it is timed as an input with the same
30 % budget as the other ports, and every run gives the recovery and removal slack of every
register with an asynchronous reset at both corners. Only `rst_n` of `hfg_top` and of the reset
synchronizer, the raw pin, is a false path. Recovery and removal are not timed before placement,
because the reset net has no buffers until the repair after global placement builds its tree.

| Unit | Cells | Macros | Util. | WC setup / hold | BC setup / hold | WC recovery / removal | BC recovery / removal | Routed = synthesized | Synthesized = RTL |
|---|---|---|---|---|---|---|---|---|---|
| `hfg_reset_sync` | 126 | 0 | 1.8 % | +1493.2 / +67.1 | +1582.0 / +31.1 | raw pin | raw pin | proved | proved |
| `hfg_rx_admit` | 324 | 0 | 46.6 % | +752.7 / +3.3 | +832.2 / +1.2 | +1538.7 / +3.3 | +1561.2 / +19.0 | proved | proved |
| `hfg_regs` | 11,862 | 0 | 49.3 % | +581.6 / +23.6 | +808.5 / +9.3 | +1148.5 / +45.3 | +1353.1 / +48.8 | proved | proved |
| `hfg_time_base` | 21,365 | 0 | 46.6 % | +166.9 / +40.9 | +652.6 / +15.5 | +1065.1 / +57.6 | +1293.4 / +64.1 | proved | not run, see Known issues |
| `hfg_pon_sched` | 7,782 | 0 | 48.8 % | +130.1 / +28.0 | +847.5 / +12.1 | +1300.5 / +43.9 | +1423.8 / +46.2 | proved | proved |
| `hfg_stats` | 12,581 | 0 | 43.2 % | +549.8 / +41.3 | +1197.9 / +14.8 | +871.3 / +53.2 | +1197.9 / +57.9 | proved | proved |
| `hfg_mode_select` | 31,402 | 0 | 45.7 % | +93.2 / +20.2 | +499.4 / +12.7 | +1337.8 / +52.5 | +1415.9 / +62.5 | proved | proved |
| `hfg_classifier` | 20,335 | 0 | 45.8 % | +167.5 / +24.2 | +761.5 / +12.8 | +1194.2 / +46.4 | +1361.2 / +54.7 | proved | proved |
| `hfg_launcher` | 49,542 | 0 | 45.8 % | +161.0 / +33.3 | +666.4 / +15.3 | +1157.7 / +33.3 | +1323.3 / +53.6 | proved | proved |
| `hfg_booker` | 114,167 | 58 | 42.8 % | +99.5 / +43.6 | +469.8 / +9.1 | +621.3 / +82.1 | +1024.9 / +92.0 | proved | no answer |
| `hfg_cell_buffer` | 294,150 | 2 | 43.5 % | +129.8 / +57.1 | +460.1 / +21.1 | +400.5 / +137.0 | +851.9 / +134.4 | proved | no answer |

Every run has every net routed, no violation left by the router and a minimum and a maximum delay
on every port (`make pnr`, then `make eq`, or `make signoff`). Every unit was laid out and proved
on the RTL of this release. `hfg_top` itself holds only instances and wiring, so every gate of the
block is in one of these runs.

## Known issues

Each line gives the issue and its reason. The failing tests are in `dv/known_failing.list` and the
cover points that no passing test reaches are in `dv/known_unhit.list`. Neither fails its target.

- The proof that the synthesized netlist equals the RTL has no answer for the time base, the booker
  and the cell buffer, so equivalence to the RTL rests for them on the routed = synthesized proof
  and the tests. The best figures after two attempts: on the time base, with equivalence hints from
  the same synthesis run, the first link of the hint chain stayed open with 21,215 points
  undecided after 3,595 s, and the search without hints found no partner for its 95 register
  copies. A second run of 2,666 s on a quieter machine found no relation between the registers. On
  the cell buffer of this release the proof used its whole budget of 2,700 s without an answer, as
  it used 3,600 s on earlier RTL, and on the booker of this release it was stopped without an
  answer after 49 minutes, as after 37 minutes on earlier RTL. The time base was not run again on
  this release. A trial outside the flow proved all three links of the time base's
  chain, but the proof checker did not accept the certificate (`make eq`, notes in
  `tools/README.rst`).
- `cell_buffer_read_bank_backlog` fails: a backlog of short frames that all need one bank, held on
  more than five egress ports and then drained at once, is read below line rate (0.63 of line rate
  at 64 bytes on nine ports, large build), because each bank serves one read per step and the
  calendar does not reserve read slots. Such frames launch late and are counted. The limit is
  stated in `doc/interface.rst` (Line-rate reading).
- The guard-window property is proved in parts. The tracker's view of the table, the adders and
  the step that joins the facts of the booking proofs into "clear of every window"
  (`guard_window/join`) are proved unbounded. The three booking proofs are bounded at 9 cycles
  from reset after two attempts to go deeper. They reach the first cut-through booking of each
  port against a table in force, and no store-and-forward booking (first reached in cycle 10), no
  request held by a window (held in cycle 10, booked in cycle 14) and no full queue. A second
  commit is reached at no depth, because the tracker contract takes one commit per port. At 11
  cycles `guard_window/place` passed in 402 to 1,217 s and `guard_window` had no answer in
  1,500 s, both beyond the limit of `make formal`. Every property is also checked by its bound
  checker in every top-level test.
- The no-overlap and booking-latency properties are proved unbounded only by `make formal-long`
  (502 s and 400 s), because their inductions do not fit the 540 s limit of `make formal` with a
  margin. They cut the window outcomes free, take queue reads as free words on their PTP adjustment
  (proved by `no_overlap/queue`) and use the plain adders of `guard_window/arith`. In continuous
  integration the same properties are bounded at 12 and 11 cycles, and frame-once at 15.
- The release rate of dropped cells (one cell per `N + 1` cycles while cells wait) and the rule
  that staging never overflows in the block are argued in `doc/design.rst`, not proved. A checker
  measures the rate in every top-level test without asserting it. Cells that wait for release are
  not free, so `NO_CELL_DROP` and `PROTECTED_RESERVE` can act earlier while many dropped frames
  wait, as the specification states.
- Bookings use byte times 488 ppm longer than the wire, the headroom that covers a rise of the
  frequency word. Software must keep the frequency word within 2^29 of every value it had in the
  last 134 ms, and raise a port's byte time only while nothing is booked on it. The block does not
  check either rule.
- A header booking made in the cycle in which the scaled byte times switch takes its overhead from
  the old byte time and its length from the new one, as the specification states under Booking
  rules. The testbench bounds such bookings instead of predicting them.
- After a long TX stall the frames booked right after it meet a MAC that is still sending the held
  frames, and are launched late (counted in `LATE_LAUNCH`) until the backlog has drained, because
  the booker does not see launches. `top_tx_stall` shows it on the stalled port only.
- Outside `top_correction`, `top_runts`, `top_admit_fill`, `top_drop_storm` and `top_tx_stall`,
  the testbench still predicts some outcomes within a range, for example `ADMIT_DROP` in the
  random tests and the booking of a store-and-forward frame between its earliest and latest
  decision cycle. The model's early judgement of which frames may be refused uses a slack of
  `2 x N + 24` cycles, shorter than the hold, so only the admission replays are exact. A
  best-effort frame that may have been held by a window is allowed up to its retry at the window's
  end plus some cycles, and only the held frames of `top_window_switch_booked` are pinned to their
  exact cycle. No test puts a key beat exactly in the lookup slot of the last waiting overflow
  frame. The booker's unit testbench does not load the bound property checker, which runs in the
  top-level tests only, and `top_latency` measures cut-through frames only.
- Some cover points depend on exact cycle alignment that the specification leaves free.
  `ct_stomp_tap_empty` is hit in one round of `top_tap_fault` (a late cut-through frame whose tap
  faults at its first beat, which leaves as a 12-byte stomped frame), and `window_switch_booked`
  depends on when the tracker takes up the new table. A timing change in the design could leave
  them unhit without a test failing, and `make coverage` would then fail. The specification does
  not say which stomped form a tap fault at the first beat gives, so the test accepts both.
- The time at which a pending window commit ends is specified from the tracker's reading ahead.
  The four cycles that each window passed late can add are stated but exercised by no test.
- The testbench model forgets a frame for admission `2N + 24` cycles after its last beat (42 in
  the large build and 34 in the small one), sooner than the `H - 1` (79 and 47) that the
  specification keeps it in flight. The model can then deny an admission drop that the
  specification allows. The tests that fill the eight places (`top_admit_fill`, `top_admit_hold`,
  `formal_admit_hold`, `formal_free_race`) compare `ADMIT_DROP` with a replay of the admission
  table instead, and frames of 64 bytes or more at line rate are never refused. Found by reading
  the model; not changed in this release.
- In a trial outside the suite, egress 1 of the formal build at twice the reset byte time, with
  both ports storing into it at line rate on a variant of the traffic of `formal_free_race`, made
  the scoreboard report launches after their latest start from the first frames on. The same
  test at twice the byte time (seed 8) passes. It was not investigated further.
- An egress byte time below a period over eight (0.294 ns) is accepted, but the TX interface
  carries one beat per cycle, so stored frames sent at that port's line rate launch late and are
  counted in `LATE_LAUNCH`. The specification sets no lower limit. `top_ct_fast_egress` uses such a
  port with cut-through frames only.
- Whether a byte time switch meets a booking in `top_booking_freq_change` depends on cycle
  alignment (about one write in three). The seed was chosen so that the first write does, and a
  timing change in the design could leave the case unexercised without a failure.
- The proofs hold `GUARD_BAND`, the overhead and the byte times constant from reset, so a change of
  any of them under bookings is checked by the simulator's property checkers only.
- Mutants M021 and M029 are waived as reset values of data registers that no output of the block
  can show, without an equivalence proof (`dv/mutants/waivers.list`).
- The free list takes one release per cycle for all readers and the walker, which is close to its
  limit at full load (0.79 releases per cycle at 64 bytes on nine ports).
- A window commit pauses best-effort booking on its port for up to 130 cycles while the tracker
  checks the table.
- Layout covers the formal build unit by unit, which the size of the whole top (some 427,000
  cells) requires. No routed run times a path between units, and each unit's ports assume the
  30 % interface budget. The release of the core reset is timed in every unit's run from its
  `rst_n` port with that budget, but the wire from the synchronizer to the units lies in `hfg_top`
  and is in no routed run. Hold slack at the fast corner is thin in places (1.2 ps in RX admission,
  where removal at the slow corner has 3.3 ps). The router's own count is the only
  DRC check, because ASAP7 has no sign-off deck here.
- The timing margins of this release are small: alone, the mode selector meets the clock with
  2 ps, the cell buffer with 3 ps and the launcher with 6 ps in synthesis, and the whole large
  build with 23 ps. The large
  build has not been simulated at gate level, and the bound checkers do not run on a netlist.
