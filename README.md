# Brisket-dToF

Brisket-dToF is a 32-channel direct time-of-flight lidar histogramming and
ranging processor, written in SystemVerilog for the logic die under a stacked
SPAD die. It runs on one 64 MHz clock in IHP SG13G2. Photon timestamps from 32
TDC channels and a reference channel are admitted under a guaranteed
per-channel budget, histogrammed in SRAM, corrected for pile-up on hyperbolic
CORDIC logarithm lanes and searched for echoes, and the echoes leave as 64-bit
point records on AXI4-Stream. The block is configured over APB4.

```
 TDC x32 + ref         +-----------+   +-----------+
 ------------> ingress | admission |-->| histogram |  two engines, ping-pong
                 |     |   x2      |   |  engines  |  banks, SRAM macros
                 |     +-----------+   +-----+-----+
                 v                           |
             ref hist ------------+    +-----v------+   +---------+   +------+
                                  +--->| DSP sched  |-->| pile-up |-->| peak |
 shot sequencer --> laser trigger,     | bank reader|   | CORDIC  |   +--+---+
                    column             +------------+   +---------+      |
                                                                         v
 APB4 <----------------------> host: registers, contexts, IRQ, record buffer
 AXI4-Stream <----------------------------------------------- point records
```

## Features

- 32 TDC channels and a reference channel, 16-bit timestamps at 125 ps, skew
  offset, range gate, time-order and port-contract checks, and entry records
  for the dead time left by events that are not offered.
- Two admission arbiters with 8-entry FIFOs per channel: a guaranteed budget
  of G events per channel and shot (default 4) by strict-priority round robin,
  the rest of the 112 update slots by deficit round robin with a cap of 16,
  kept events always a time-ordered prefix, truncation records, and per-channel
  offered, accepted, truncated-shot and not-kept counters.
- Two histogram engines on IHP SG13G2 two-port SRAM macros: one
  read-modify-write per cycle with forwarding, 12-bit saturating counts,
  ping-pong banks cleared behind the reader, and a second memory for the
  truncation and entry counts. A reference histogram in flops.
- Shot sequencer with a 112-cycle shot period, LFSR dither of 0 to 7 cycles,
  emitter-column addressing, a per-column shot-rate limit fixed at synthesis,
  column contexts, graceful stop and abort.
- DSP scheduler and bank reader at two bins per cycle, pile-up correction with
  the live-shot count (truncation, dead-time and entry terms) on two pipelined
  hyperbolic CORDIC logarithm lanes, and the pre-pulse ambient estimate.
- Peak detector: threshold at ambient plus k times the square root of the
  live-scaled ambient variance (squared compare), non-maximum suppression,
  the four strongest echoes per channel, intensity and confidence.
- Host side: APB4 registers with a shadow set committed at column boundaries
  into one of four contexts, interrupts, counters, and a two-column record
  buffer that drops a column whole when no slot is free, on a 64-bit
  AXI4-Stream output.

This release runs the coarse pass only. Records carry the coarse range bin
and are flagged coarse-only.

## Repository

| Folder | Content |
|---|---|
| `rtl/` | RTL, one module per file, file list `rtl/bk_dtof_sensor.f` (paths relative to `rtl/`) |
| `dv/` | reference model, testbenches, stimulus, mutant table |
| `doc/` | specification in reStructuredText, starting at `doc/index.rst` |
| `formal/` | SymbiYosys proofs |
| `syn/` | synthesis and layout configuration for IHP SG13G2 |
| `sw/` | C register header `bk_dtof_regs.h` |
| `scripts/` | lint, elaboration, formal and mutant scripts |

## Running

The tests need Verilator 5.052, slang, Yosys with `read_slang`, SymbiYosys and
Python 3.11. `.ci/run` installs the Python packages (cocotb 2.1, cocotbext-apb,
cocotbext-axi, NumPy, pytest) into `build/venv` and runs `make ci`.

| Command | What it runs |
|---|---|
| `make lint` | Verilator `-Wall` and slang on the sensor-die build at 32 and 8 channels |
| `make test` | unit and top-level cocotb tests on Verilator with assertions on, and the model self-tests |
| `make elab` | Yosys elaboration, failing on latches, loops, undriven or multiply driven nets |
| `make formal` | SymbiYosys proofs of admission and histogram forwarding |
| `make mutants` | the active rows of the mutant table against their tests |
| `make ci` | all of the above |
| `make synth` | synthesis and static timing at the slow and fast corners, outside CI (needs OpenROAD-flow-scripts in `$FLOW_HOME` and the IHP SG13G2 PDK in `$PDK_ROOT`) |
| `make pnr` | layout at 8 channels from the same configuration and SDC, prepared but not yet run |

## Measured results

The figures below come from real runs of the make target named. The
performance targets of the requirements (range bias and spread, the 20 Mcps
ambient and range, isolation, laser idle and record latency) need the zoom
pass and are not measured yet.

| Figure | Result | Make target (test) |
|---|---|---|
| Test suite, unit tests and top level at 32 channels (4 top-level tests also at 8) | 118 passed, 1 expected failure (known issue 4) | `make test` |
| Records against the bit-exact model | exact in every top-level test | `make test` (`dv/top`) |
| Kept events per channel and shot, all 32 channels flooded (nominal 7) | 7.00 | `make test` (`test_flood_all`) |
| Kept events, 8 channels of one engine flooded (nominal 10) | 9.83 | `make test` (`test_flood_eight`) |
| Kept events, one channel flooded (nominal 16) | 16.00 | `make test` (`test_flood_one`) |
| CORDIC logarithm against float64, all 8,386,560 operand pairs | 0.667 LSB worst, 0.30 LSB RMS (Q4.11) | `make test` (`test_cordic_sweep`) |
| Pre-pulse ambient at 20 Mcps, 96 channel-columns | +0.9% (spread 13.7%), -18.9% without entry records | `make test` (`test_pre_gate_ambient_wide`) |
| DSP time per column at 32 channels | 13,349 cycles of a 28,672-cycle column | `make test` (`test_dsp_sched`) |
| Admission prefix and guarantee, 4 channels | proved, unbounded (k-induction) | `make formal` |
| Histogram forwarding loses no update | proved unbounded at 2 words per bank, bounded to depth 25 at 4 words | `make formal` |
| Mutants, 22 of the 30 drawn so far | 21 killed, 1 waived with its reason | `make mutants` |
| Lint and elaboration at 32 and 8 channels | clean, no latch, loop or driver fault | `make lint`, `make elab` |
| Synthesis at 32 channels, IHP SG13G2 | 299,672 cells, 44,453 flops, 62 two-port SRAM macros (16.14 mm²) plus 5.01 mm² of standard cells, no latch | `make synth` |
| Worst setup slack at 64 MHz before placement, slow and fast corner | +3.594 ns and +4.999 ns, no failing endpoint | `make synth` |
| Worst hold slack before the clock tree, slow and fast corner | −0.614 ns and −0.250 ns (macro and port inputs fed straight from flops, left to the layout's hold repair) | `make synth` |


## Known issues

Each line is a feature not yet built, a missed or unmeasured target, a
failing test or a weakness found by test or by reasoning.

1. Not built yet: the folded MAC array and matched filter, the crosstalk
   canceller, the zoom planner and zoom pass with the coarse/zoom interleave,
   the range estimator, and the host-attached variant with its DMA and
   histogram export. Records carry the coarse range and are flagged
   coarse-only.
2. The performance targets of the requirements are not measured, because
   they need the zoom pass.
3. Without the interleave every shot belongs to one column, so the
   per-column minimum interval of 224 cycles holds every second trigger and
   the laser is idle about half the time.
4. `test_pre_gate_ambient` fails its 5% check at +6.0%. Its 16 samples give
   a standard error near 2.2%, so the check cannot decide. It stays in the
   suite as an expected failure, and `test_pre_gate_ambient_wide` (96
   samples) measures +0.9%.
5. At 20 Mcps on every channel, 15 echoes besides the target appear over 32
   channel-columns (the model agrees). The threshold's variance term
   underestimates the noise where few shots are live.
6. Layout (`make pnr`) has not been run. The 8-channel netlist has about
   157,000 cells, because the pile-up, peak, host, reference histogram and
   sequencer do not shrink with the channel count, which is above the
   40,000 cells at which the layout must go unit by unit or at reduced size.
   Timing so far is before placement, without wires, and hold is met only
   after the layout's repair.
7. Line and branch coverage is not measured yet, and the 8-channel
   configuration runs only four of the top-level tests.
8. The top-level checker infers which events of a shot were kept by splitting
   each channel's update stream, because updates carry no shot tag. The
   per-channel counters are not compared with the model at the top level.
9. Admission serves every guaranteed event within 64 cycles by argument and
   simulation assertion, not by proof.
10. A record-stream protocol error from the DSP path (a column start inside an
    open column) holds a buffer slot until reset. An assertion catches it in
    simulation.
11. The sequencer's rate check at a column boundary also checks column 0,
    which can add up to 112 cycles once per sweep of the columns.
12. Eight of the 30 mutant rows belong to units not built yet.
