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

RESULTS

## Known issues

KNOWN_ISSUES
