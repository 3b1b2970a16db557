# Brisket-dToF

Brisket-dToF is a 32-channel direct time-of-flight lidar histogramming and
ranging processor, written in SystemVerilog for the logic die under a stacked
SPAD die. It runs on one 64 MHz clock in IHP SG13G2. Photon timestamps from 32
TDC channels and a reference channel are admitted under a guaranteed
per-channel budget, histogrammed in SRAM, corrected for pile-up on hyperbolic
CORDIC logarithm lanes, cleared of cover-glass crosstalk by an NLMS canceller,
filtered on a folded MAC array and searched for echoes, which a zoom pass
at 250 ps resolution and a range estimator refine. Echoes leave as 64-bit
point records on AXI4-Stream (sensor-die variant, APB4 registers) or through
an AXI4 DMA descriptor ring (host-attached variant, AXI4-Lite registers).

```
 TDC x32 + ref         +-----------+   +-----------+
 ------------> ingress | admission |-->| histogram |  two engines, ping-pong
                 |     |   x2      |   |  engines  |  banks, SRAM macros
                 |     +-----------+   +-----+-----+
                 v                           |
             ref hist ------------+    +-----v------+   +---------+   +--------+
                                  +--->| DSP sched  |-->| pile-up |-->| xtalk  |
 shot sequencer --> laser trigger,     | bank reader|   | CORDIC  |   | NLMS   |
   coarse/zoom      column             +------------+   +---------+   +---+----+
   interleave                                                             |  ^
                     +---------+   +-----------+   +----------+   +---v--+-+
                     |  range  |<--|   peak    |<--| matched  |<--| MAC    |
                     |estimator|   | detector, |   | filter   |-->| array  |
                     +----+----+   | zoom plans|   +----------+   +--------+
                          |        +-----+-----+
                          |              +------> zoom windows to ingress
                          v
 APB4 or AXI4-Lite <---------> host: registers, contexts, IRQ, record buffer
 AXI4-Stream or AXI4 DMA <-------------------- point records (and histogram
                                               export in the DMA variant)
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
  emitter-column addressing, the shot-by-shot interleave of column j's coarse
  pass with column j-2's zoom pass, a per-column shot-rate limit fixed at
  synthesis that checks exactly the column firing next, column contexts,
  graceful stop and abort.
- DSP scheduler and bank reader at two bins per cycle, pile-up correction with
  the live-shot count (truncation, dead-time and entry terms) on two pipelined
  hyperbolic CORDIC logarithm lanes, and the pre-pulse ambient estimate.
- Crosstalk canceller: a per-channel 16-tap NLMS filter predicts the
  cover-glass return from the corrected reference histogram and subtracts it
  in the first R range bins, with normalized steps from a sequential
  restoring divider, saturating weights, a Geigel double-talk detector and a
  residual freeze with hold-over, a calibration command, and an adaptation
  batch per column.
- Folded MAC array of 32 pipelined 16 x 16 lanes with guard-bit accumulators
  and adder trees, shared by the 16-tap matched filter (two outputs per cycle)
  and the canceller's prediction, energies and adaptation.
- Peak detector: a count-domain threshold on the matched-filter output with a
  Poisson margin of k^2/4 counts and the predicted crosstalk in the variance,
  non-maximum suppression and the four strongest echoes per channel.
- Zoom planner and zoom pass: up to three 32-bin windows of 250 ps per
  channel, adjacent echoes sharing a window and close windows split at the
  midpoint, windows outside the crosstalk region, zoom-window mapping and zoom
  entry records in the ingress, a reference zoom window, zoom pile-up
  correction with the zoom ambient, and a zoom matched filter per window.
- Range estimator: detection at zoom resolution over each window, up to four
  echoes per channel ranked on the filter output, three-point sub-bin
  interpolation on restoring dividers, the reference time from the reference
  zoom window, per-channel offset, a 16-entry walk-correction table,
  intensity, confidence and the coarse-only, saturated, no-reference and
  double-talk flags.
- Host side: registers with a shadow set committed at column boundaries into
  one of four contexts, a commit refused when a pass is shorter than the DSP
  work of a period allows (`PASS_MIN`, 84 shots at 32 channels and 29 at 8),
  interrupts, counters, and a two-column record buffer
  that drops a column whole when no slot is free and recovers on its own from
  a record-stream protocol error.
- Host-attached variant `bk_dtof_host`: AXI4-Lite slave on the same register
  map, a 64-bit AXI4 manager that writes each column whole to a descriptor
  ring (bursts of at most 16 beats within 4 KB pages, halting on a bus error
  or a used descriptor), and the export of raw coarse and truncation
  histograms of chosen channels to a second ring.

## Repository

| Folder | Content |
|---|---|
| `rtl/` | RTL, one module per file, file lists `rtl/bk_dtof_sensor.f` and `rtl/bk_dtof_host.f` on the shared `rtl/bk_dtof_core.f` (paths relative to `rtl/`) |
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
| `make lint` | Verilator `-Wall` and slang on both variants at 32 and 8 channels |
| `make test` | unit tests, top-level tests of both variants (cocotb on Verilator, assertions on) and the model self-tests |
| `make coverage` | the same suite with Verilator line and user coverage, merged with `verilator_coverage` and reported per unit with lcov and genhtml (`scripts/coverage.py`); fails on a failed test, below 90% of lines or branches, or on a cover point not hit |
| `make elab` | Yosys elaboration, failing on latches, loops, undriven or multiply driven nets |
| `make formal` | SymbiYosys proofs of admission (prefix, guarantee, progress), histogram forwarding, the record buffer, the DMA rings and the saturation of every 32-bit counter |
| `make mutants` | the 30 rows of the mutant table against their tests |
| `make planted` | the deliberate test bugs of `dv/mutants/planted.tsv`, each on a copy of `rtl/` against its test, outside CI |
| `make ci` | lint, coverage (which runs the test suite once), elab, formal and mutants; `.ci/run` prints its wall and CPU time at the end |
| `make synth` | synthesis and static timing at the slow and fast corners, outside CI (needs OpenROAD-flow-scripts in `$FLOW_HOME` and the IHP SG13G2 PDK in `$PDK_ROOT`) |
| `make pnr` | layout at 8 channels, block by block (`syn/blocks.txt`, one block with `make -C syn pnr BLOCK=name`), from the same configuration and SDC, outside CI |
| `make -C syn block-diff BLOCK=name REV=rev` | the files that a layout block reads and their changes since revision `rev`, to show that a run still stands |
| `make gls` | gate-level runs of the 8-channel netlist, outside CI: reset from unknown state in Icarus, and one top-level test. The netlist is synthesized again when it is missing or older than a source or file list of the sensor-die build, `syn/config.mk` or `syn/constraint.sdc`, and the runs print the revision it was synthesized from (`unknown` when that record is missing) |

`.ci/run` installs lcov and ccache from Debian when they are missing.

The 8-channel netlist holds about 577,000 cells, far above the 40,000 past
which the requirements allow a layout at reduced sizes or unit by unit, so
`make pnr` lays out the design unit by unit. It runs the stock OpenROAD flow
on the 30 rows of `syn/blocks.txt` one after another, each from
`syn/config.mk` and `syn/constraint.sdc`, and fails at the end if any block
has an unrouted net, a router DRC violation or a negative setup or hold
slack at the slow or fast corner. A block is a unit, a submodule of a unit,
or a unit at a reduced size: `ingress` at 4 channels, one admission engine
and one histogram engine of 4 channels (the second of each is the same
module at another channel base), the MAC array at 4 lanes and the even
logarithm lane of the pile-up unit. The DMA, the AXI4-Lite slave and
`dma_join` come from the host-attached file list. Section 5.1 of
`doc/synthesis.rst` names the block of every unit and of every copy that is
not laid out.

## Measured results

The figures below come from real runs of the make target named. The
targets of the requirements are measured at 128 coarse and 128 zoom shots per
column with dither on.

| Figure | Result | Make target (test) |
|---|---|---|
| Test suite: unit, top-level at 32 channels (and the tests of known issue 12 at 8), host-attached variant at 8, export path at 32, model, run once instrumented, revision `a1eef2a` | 651 passed and 5 expected failures (known issues 3 to 7), 21.2 min inside `.ci/run` on a clean clone of 8 cores | `make coverage` |
| RTL coverage over the whole suite, 20 exclusions with reasons, revision `a1eef2a` (target: 90% of lines and of branches, every cover point) | lines 99.8% (4,561 of 4,571), branches 95.9% (29,720 of 30,976); every unit at 91.1% of branches or more (lowest `host`); every cover point hit | `make coverage` |
| Minimum pass length at 32 channels: 84 + 84 shots, dither off, four echoes on every channel, seven columns | 0 late triggers of 840 interleaved, `OVERRUNS` 0, `LASER_IDLE` unchanged in steady state, worst DSP span 16,495 cycles of W = 18,773 | `make test` (`test_min_period`) |
| Minimum pass length at 8 channels: 29 + 29 shots, dither off, four echoes on every channel (1.74 photons per shot and target, the signal of an 84-shot pass), seven columns | 0 late triggers of 290 interleaved, `OVERRUNS` 0 and no `OVERRUN` interrupt, `LASER_IDLE` unchanged in steady state, worst DSP span 4,159 cycles of W = 6,293 | `make test` (`test_min_period`, `test_top_8ch`) |
| Commit below `PASS_MIN` (idle, at a boundary, with a legal write in the strobe cycle) | refused each time, `COMMIT_ERR` set, no column took a refused count | `make test` (`test_commit_below_min`) |
| Slot of the canceller's column after an abort in a stop's drain, 8 channels, six aborts 0 to 700 cycles after the column's last coarse beat at the bank reader | 5 of 6 aborts inside the batch, which ended about 520 to 690 cycles after that beat; the slot in use at each of 400 `STATUS` reads made during the batch; idle about 650 to 880 cycles after the batch ended, with only the current slot in use | `make test` (`test_abort_batch_slot`) |
| Range bias and spread, 2 Mcps, 1 ns pulse, one signal photon per shot (target: bias within 2 cm, spread at most 3 cm) | 20 m: -0.2 mm, 11.0 mm (110 trials); 100 m: +1.6 mm, 10.7 mm (110); 180 m: +0.6 mm, 10.2 mm (100); no echo missed | `make test` (`test_target_range`) |
| Corrected ambient and range at 20 Mcps, 100 m (target: ambient within 5% as a mean of 100 trials, bias within 5 cm) | ambient +2.15% over 128 trials (per-trial spread 9.33%), range bias +1.0 mm, spread 16 mm | `make test` (`test_target_flood`) |
| Isolation: 24 channels that never offer more than G events, 8 others blinded against disabled | records of the 24 bit-identical (72 echo beats) | `make test` (`test_target_isolation`) |
| Record latency and laser idle, all 32 channels with four echoes (target: last record within 9,600 cycles of the final zoom shot, laser never idles) | worst 3,698 cycles, no late trigger in 1,280 interleaved triggers, no idle cycle in steady state | `make test` (`test_target_latency`) |
| Same targets on the model alone, 100 trials each | bias +0.13, +0.22, -0.52 cm and spread 1.18, 1.10, 1.10 cm at 20, 100, 180 m; at 20 Mcps bias -0.07 cm, ambient +1.67% | `make stats` |
| Records against the bit-exact model | exact in every top-level test of both variants | `make test` (`dv/top`, `dv/host`) |
| Histogram export, host-attached top at 8 channels, full mask with the record ring running, read data and write responses 64 cycles late, 5 columns | 40 of 40 exports and every column written, `EXP_DROPS` and `REC_DROPS` 0, histograms and records equal to the model | `make test` (`test_latency_full_mask`) |
| Export path at 32 channels, full mask, channel jobs back to back, 64-cycle read and write-response latency | 64 of 64 jobs exported, every beat as expected | `make test` (`test_export_no_drop`) |
| Host-attached top at 32 channels, 84 + 84 shots: full export mask beside the record ring with read data and write responses 64 cycles late (5 columns), and the record ring wrapping over 5 descriptors (7 columns) | 160 of 160 exports and every column written, `EXP_DROPS`, `REC_DROPS` and `COL_DROPS` 0, histograms and records equal to the model; 7 columns landed in order | `make test` (`test_host_32ch`) |
| Canceller and matched filter on 8 MAC lanes, 8 channels, glass of 0.25 and a target per channel, 84 + 84 shots, 3 calibration columns and 3 more | records, counters and weights equal to the model, no echo in the first R bins after calibration, DSP time 13,445 cycles in each period with both passes (at least 11,296 required at 8 lanes), `OVERRUNS` 0, no late trigger of 672 | `make test` (`test_xt_glass_lanes`) |
| Largest equal read and write-response latency at which the full mask at 32 channels keeps up (export path alone with the record stream idle, latency counted from the read-address handshake to the first read beat and from the handshake of the last write beat to the write response) | 224 cycles (clean at 16 to 224; 6 of 64 dropped at 256) | `make test` (`test_export_latency_sweep`) |
| Descriptor buffer past the top of the 32-bit address space, both rings | ring halts with `ERR_SRC` 5, nothing written, column or export counted as dropped; a buffer ending exactly at 2^32 is used; restart after rewrite | `make test` (`test_top_of_space_record`, `test_top_of_space_export`) |
| Descriptor ring past the top of the 32-bit address space (base 2^32 - 32, five descriptors, three at the bottom), each ring in turn | 8 columns and 8 exports written, each ring passing the top twice; every descriptor read and status write-back at the wrapped address in ring order, no error, halt or drop, buffers equal to the model | `make test` (`test_ring_wrap_record`, `test_ring_wrap_export`) |
| Rate limit with the bucket of the only column empty, one column, dither off (86 + 86 shots at 32 channels, drawn from 84 to 86 by the test's seed, and 64 + 64 at 8) | first trigger of every period that waits for a refill exactly 256 cycles after the one before, from cycle 121,362 at 32 channels and 115,218 at 8; `LASER_IDLE` equal to the idle cycles seen | `make test` (`test_rate_limit_empty_bucket`) |
| `CNT_CLEAR` against the counter reads, APB and AXI4-Lite | a read set up in the cycle after the clear returns 0 in all six counters on both buses; a clear in the cycle before the first read that shows an increment, or later, wipes it, and one a cycle earlier keeps it | `make test` (`test_apb_read_after_clear`, `test_axil_read_after_clear`, `test_counter_clear_sweep`) |
| Resets of one to three cycles in mid-traffic, sensor top at 32 and 8 channels, host-attached top at 8 (during bursts and descriptor reads) | no assertion fired, an access in the first cycle after each reset answered, records after each restart equal to the model | `make test` (`test_reset_short`, `test_reset_one_cycle`) |
| Channel disabled by a commit after calibration, and enabled again six columns later | no echo and no header count for a disabled channel, weights of a disabled channel unchanged, no glass echo after it is enabled again, records and weights equal to the model | `make test` (`test_xt_disabled_no_echo`, `test_xt_reenabled_no_glass`) |
| Counters of every channel and the reference lane, canceller weights | equal to the model at the end of every top-level test | `make test` (`dv/top`) |
| Kept events per channel and shot, all 32 channels flooded (nominal 7) | 7.00 | `make test` (`test_flood_all`) |
| Kept events, 8 channels of one engine flooded (nominal 10) | 9.84 | `make test` (`test_flood_eight`) |
| Kept events, one channel flooded (nominal 16) | 16.00 | `make test` (`test_flood_one`) |
| CORDIC logarithm against float64, all 8,386,560 operand pairs | 0.667 LSB worst, 0.30 LSB RMS (Q4.11) | `make test` (`test_cordic_sweep`) |
| Pre-pulse ambient at 20 Mcps, 96 channel-columns, 84 shots | +0.05% | `make test` (`test_pre_gate_ambient_wide`) |
| False echoes with no target, 2 Mcps and 20 Mcps, 128 shots | 0 in 320 and 0 in 192 channel-columns | `make test` (`test_false_echo_quiet`, `test_false_echo_bright`) |
| False-echo rate per data bin, model only, k = 5 and k = 3 | k = 5: 0 crossings in 14.1 million data bins at 2 Mcps and 9.4 million at 20 Mcps (Gaussian tail 2.9e-7); k = 3: 1.3e-4 and 3.9e-4 (tail 1.35e-3), 20,000 columns each | `make stats` |
| 100 m target at 20 Mcps on every channel | strongest echo of its channel in 128 of 128 channel-columns | `make test` (`test_strongest_100m`) |
| Laser idle with 128 coarse and 128 zoom shots, 4 columns, dither on | 0 late triggers of 2,304 while both passes run (the two start-up periods excluded, known issue 1) | `make test` (`test_laser_never_idles`) |
| Column sequence number past 2^16, sequencer unit with one coarse and one zoom shot per pass, 64 columns (passes the host refuses, for the count alone) | 65,837 columns in three runs, every record equal to the schedule model, numbers 0 to 65,535 then 0 to 300, the two columns lost to an abort across the wrap (65,535 and 0) counted, 14.7 million cycles simulated in 49 to 61 s | `make test` (`test_shot_seq_long`, `seq_wrap`) |
| Cover-glass return after calibration (0.25 photons per shot) | no echo in the first R bins over 800 channel-columns (104 columns, 8 channels) | `make test` (`test_xt_long_glass`) |
| NLMS residual after convergence, RTL against the float64 model (cover-glass scene) | RMS difference 0.026 of the shot-noise floor (bound 0.10), RMS ratio 1.002 (bound 1.01), float64 residual 1.018 of the floor (bound 1.25) | `make test` (`test_xtalk`, `glass_scene`) |
| Admission prefix and guarantee, 4 channels | proved, unbounded (k-induction) | `make formal` |
| Admission progress, 4 channels: a guaranteed head granted within 4 cycles, a guaranteed offer on the update port within 34 (16 and 130 at 16 channels per engine, asserted in simulation) | proved, unbounded (k-induction, depth 4); the bounds at 16 channels per engine hold as assertions in every simulation | `make formal` (`admit.sby`, task `progress`), `make test` (assertions) |
| Record buffer releases a column whole or not at all, 3 echoes per column, any record stream and backpressure | proved, unbounded (k-induction, depth 4) | `make formal` (`recbuf.sby`) |
| DMA requests held until taken (AW, AR, W), both rings, any subordinate, pipelined ring engine | proved, unbounded (abc pdr for AW and AR, k-induction depth 1 with lemmas for W) | `make formal` (`dma_port.sby`) |
| Each DMA ring reads and writes only descriptors it owns, read with the done flag clear, and only their buffers, never a buffer ending above 2^32, ring of up to 4, response queue of 4 | proved, unbounded (k-induction, depth 1 with lemmas), each ring alone | `make formal` (`dma_owner.sby`) |
| DMA status write-back only after every data burst of its job is addressed and answered OKAY, to the oldest job's descriptor, and status responses retiring jobs in order (HEAD only on OKAY, drops only when quiet), both rings, response queue of 4 | proved, unbounded (k-induction, depth 1 with lemmas) | `make formal` (`dma_wback.sby`) |
| Every 32-bit counter of the register map (`LASER_IDLE`, `OVERRUNS`, `COL_DROPS`, `COL_DONE`, `REC_ERRS`, the six channel counters of every lane, `REC_DROPS`, `EXP_DROPS`, `REC_DESCS`, `EXP_DESCS`) at full width: 0 after reset or its clear, otherwise never lower, held at 0xFFFFFFFF, and min(old + k, 0xFFFFFFFF) after a step of k, several counts in one cycle included | proved, unbounded (k-induction, depth 1), each in its own module with free inputs, and the not-kept step of a lane never wrapping at 4 channels (depth 6); 6 tasks, each run alone, 22 s of CPU time in all at `d7f6538`; last passed at `f1e567e` (`ingress_count`, `admit_count`, `host_count`, `dma_count`), `f45f642` (`seq_count`) and `d7f6538` (`notkept`), the last two not run on the present files (section 3.5 of `doc/verification.rst`) | `make formal` (`seq_count.sby`, `host_count.sby`, `dma_count.sby`, `admit_count.sby`, `ingress_count.sby`, `admit.sby` task `notkept`) |
| The counter rules of the row above as concurrent assertions in simulation, bound to every counter in every build that holds its module | bound in every build of `make test`, 2% to 12% more C++ in the top-level models; two faults planted by hand in copies of `rtl/` (lost columns in `COL_DROPS`, a lost grant in `CNT_ACCEPTED`) and run once outside the make targets each stopped its unit test at `a_step_added` (section 3.6 of `doc/verification.rst`) | `make test` (`dv/check`), planted faults outside the make targets |
| Canceller hazard assertion for every batch stage (`no_read_of_channel_in_flight`) against two deliberate test bugs that clear the pending bit one and two stages early | both caught by that assertion first | `make planted` |
| Histogram forwarding loses no update | proved unbounded at 2 words per bank, bounded to depth 25 at 4 words | `make formal` |
| Mutants, 30 rows, each against the narrowest test seen to kill it, revision `a1eef2a` | 27 killed, 1 proved equivalent with eqy, 2 waived with their reasons (equivalent at the outputs) | `make mutants` |
| Whole CI run on a clean clone of revision `a1eef2a`, 8 cores, empty HOME (target: 30 minutes and 180 CPU-minutes) | 22.6 min wall and 166.8 CPU-min, within both targets, against 211.3 CPU-min at `2ab009e` (known issue 35): lint 0.5 min, elab 2.3 min, formal 14.6 min (11.3 CPU-min, 29 tasks), the instrumented suite 21.6 min (126.5 CPU-min), mutants 4.8 min (26.9 CPU-min) | `make ci` (run by `.ci/run`) |
| Lint and elaboration, both variants at 32 and 8 channels | clean, no latch, loop or driver fault | `make lint`, `make elab` |
| Synthesis of `bk_dtof_sensor` at 32 channels, IHP SG13G2, revision `59f5737` (present RTL not synthesized, known issue 23) | 939,927 cells, 91,355 flops, 65 SRAM macros (16.72 mm2) plus 13.22 mm2 of standard cells, no latch; 2 h 1 min and 3.29 GB peak on a shared machine | `make synth` |
| Worst setup slack of `bk_dtof_sensor` at 64 MHz before placement, 32 channels, slow and fast corner | +1.975 ns and +4.281 ns, no failing endpoint of 94,496 (worst path APB read data, from `i_paddr` to `o_prdata`) | `make synth` |
| Worst hold slack of `bk_dtof_sensor` before the clock tree, 32 channels, slow and fast corner | -0.622 ns and -0.250 ns (macro and port inputs fed straight from flops, left to the layout's hold repair) | `make synth` |
| Synthesis of `bk_dtof_sensor` at 8 channels, revision `59f5737`, and again at `1c89985` (present RTL not synthesized, known issue 23) | 576,844 and 578,390 cells, 55,751 and 55,755 flops, 21 macros, 8.00 mm2 of cells plus 4.98 mm2 of macros at `59f5737`, no latch, setup +3.706 ns and +5.036 ns (slow / fast) in both, 1 h 21 min and 1 h 11 min, 2.07 GB peak | `make -C syn synth NUM_CH=8` |
| Layout at 8 channels, 30 blocks (`syn/blocks.txt`), the run of each block whose netlist is unchanged at the present revision (section 5.6 of `doc/synthesis.rst`), slack in ns (slow / fast) | 30 blocks with 0 DRC violations, 0 unrouted nets and positive setup and hold at both corners, among them `host` 56,244 cells and 2 macros, setup +0.837 / +3.974, hold +0.074 / +0.045, 1 h 20 min on 4 cores, `admit` 16,781 cells, setup +2.019 / +8.635, hold +0.535 / +0.187, `ingress` at 4 channels 22,752 cells, setup +1.751 / +5.545, hold +0.428 / +0.159, 2 h 40 min on 2 cores (all at `5bd938f`), `seq` 12,661 cells, setup +0.522 / +5.352 (`1ed11ff`), `xtalk_control` 11,217, setup +1.110 / +4.163 (`2153434`), `peak_intake` 5,434, setup +1.932 / +4.362 (`58d6b67`), and `hist` 5,241 cells and 8 macros with the smallest hold, +0.002 / +0.053 (`59f5737`); the figures of every run are in section 5.4. The four blocks that missed a slack before now close: `xtalk_batch` 13,002 cells, setup +3.249 / +7.734 (`e19a936`), `xtalk_issue` 31,462 cells, setup +0.217 / +4.027 (`5d5ef15`), `dma` 21,773 cells and 2 macros, hold +0.003 / +0.063 (`29f913b`), and `range` 25,409 cells and 2 macros, hold +0.064 / +0.048 (`9e7e969`) | `make -C syn pnr BLOCK=name`, `make -C syn block-diff` |
| Gate-level reset of the 8-channel netlists of revisions `59f5737` and `1c89985` from unknown state (known issue 11), Icarus with the kit's cell and SRAM models | 450 checks passed: trigger, column, ready, response, tvalid, tlast and interrupt outputs known from the third reset cycle, `o_pready` low in reset, ID and DITHER read back | `make gls` at `59f5737`; at `1c89985` the Icarus commands of `make gls` alone |
| Top-level test on the same netlist, Verilator with the cells' Liberty functions and the kit's SRAM models, zero delay | `test_quiet_scene`: 3 columns, 24 of 24 beats equal to the model, counters and canceller weights equal; 55 min and 6.16 GB peak for a run that built everything beside eight layout runs | `make gls` |

## Release

Release 1.0 is not made. Every block of `make pnr` has a run on its present
files with no DRC violation and no negative slack at both corners, but the
blocks ran one at a time over several revisions, and `make pnr` has not
been run whole here (known issue 10). The present RTL has not been
synthesized at 32 or 8 channels or simulated at gate level (known issues 11
and 23), and the host-attached variant has
never been synthesized or timed (known issue 28). The state of each check is
listed below.

| Check | State | Make target |
|---|---|---|
| Lint, both variants at 32 and 8 channels | passed | `make lint` |
| Unit and top-level tests, instrumented | passed at revision `a1eef2a`, with the expected failures of known issues 3 to 7 | `make coverage` |
| Elaboration | passed | `make elab` |
| Coverage, 90% of lines and branches, every cover point | passed | `make coverage` |
| Proofs | passed at revision `a1eef2a`, 29 tasks | `make formal` |
| Mutants, 30 rows, each against the narrowest test seen to kill it | 27 killed, 1 proved equivalent with eqy, 2 waived with their reasons (equivalent at the outputs) | `make mutants` |
| Synthesis of the sensor-die variant at 32 and 8 channels | run at revision `59f5737`, and at 8 channels also at `1c89985`, setup met at both corners; the present RTL (registered ingress context, trigger gate, registered register reads) not synthesized | `make synth`, `make -C syn synth NUM_CH=8` |
| Synthesis and timing of the host-attached variant at 32 channels | never run, because `make synth` reads only the sensor-die file list (known issue 28) | none |
| Layout at 8 channels, block by block | 30 of 30 blocks routed clean with their netlists unchanged since (known issue 10), with hold checked against zero only (known issue 27) | `make pnr` |
| Gate-level reset and top-level test, 8 channels | passed on the netlist of revision `59f5737`, the reset check also on `1c89985`; the present RTL not simulated | `make gls` |

## Known issues

Each line is a missed target, a failing test or a weakness found by test,
review or reasoning.

1. In the two start-up periods of every run, and in the zoom-only periods of
   a stop, every shot fires one column, so the per-column rate limit idles
   the laser for about 27,600 cycles per run. Passes of unequal coarse and
   zoom counts hold about `|Nc - Nz|` shots per period. With 1 or 2 columns
   the limit holds every shot to 224 cycles, and to 256 once the token
   bucket is empty.
2. A pass must be at least `PASS_MIN` shots long (84 at 32 channels, 29 at
   8), because the DSP work of a period (`W` = 18,773 cycles at 32 channels
   with a margin of 1,024) must fit into the next period. The host refuses a
   shorter commit and raises `COMMIT_ERR`, so settings such as 64 and 64
   shots are not available at 32 channels. `W` and `PASS_MIN` assume 32 MAC
   lanes. With `MAC_LANES` 8 at 8 channels (`test_xt_glass_lanes`, 84 + 84
   shots) a period took 13,445 cycles of DSP time against a `W` of 6,293, so
   passes at that build's `PASS_MIN` of 29 shots (6,496 cycles) would hold
   boundaries, although a commit accepts them. This is derived and was not
   run. In the zoom-only periods of a stop a period can be 69 cycles shorter
   than `W`, which only the margin covers.
3. `test_pre_gate_ambient` (expected failure): the mean of its 16 samples
   reads +5.03% against the 5% limit, with a standard error near 1.8%, so
   the check cannot decide. `test_pre_gate_ambient_wide` (96 samples)
   measures +0.05%.
4. `test_xt_wide_object` (expected failure): a 0.2 photons-per-shot object
   at 2.4 m behind a 0.25 glass return is found on 4 to 7 of 8 channels per
   column over 40 columns at 128 + 29 shots, and on 6 in the last, so the
   required "still detected in the last column" is not met. The model
   agrees, so the cause is the detection rule's sensitivity in the
   crosstalk region, not learning.
5. `test_xt_ranges` (expected failure): at 20 Mcps a 170 m target of one
   photon per shot lies where few shots are still live, and 6 of its 16
   channel-columns miss it with the zoom pass (the model agrees).
6. `test_close_echoes` (expected failure at 32 channels): two 1.5-photon
   echoes one coarse bin apart are both reported in 31 of 33
   channel-columns, and 2 report only the near echo (the model agrees).
   Two window placements were tried (centred on the coarse bins, and on the
   interpolated coarse positions, the present one).
7. `test_flood_second_echo` (expected failure): under 20 Mcps about 17 shots
   are live at the bin of a one-photon echo 10 ns behind another, so it is
   missed in 11 of 96 trials, and the intensity ratio over the 85 trials
   that find both is 1.134 against 1 (the model agrees).
   `test_flood_second_echo_strong` (1.75 photons) passes with the ratio of
   mean intensities 8.7% under the truth against a 10% limit.
8. After calibration, a step change of the crosstalk above the detection
   threshold freezes the channel, with the double-talk flag set in every
   column, until the host calibrates again.
9. The full export mask at 32 channels keeps up to 224 cycles of equal
   read and write-response latency, and to 400 cycles of read latency at a
   write-response latency of 64, or 208 cycles of write-response latency at
   a read latency of 4 (`make test`, `test_export_latency_sweep` and
   `test_export_latency_limit`). These are limits of the export path alone
   with the record stream idle, and the latency counts from the
   read-address handshake to the first read beat and from the handshake of
   the last write beat to the write response. Beyond these a channel is
   dropped now and then (counted). With the record ring running beside the
   export the limit is lower, and it has not been measured. With a zoom
   column of the record ring on the bus in the same period the read-latency
   limit is about 280 cycles, derived and not measured.
10. Every one of the 30 layout blocks has a run with every net routed, no
    DRC violation and positive setup and hold at both corners whose files
    are unchanged since, apart from comments of the SDC and assertions of
    `bk_shot_seq` (`make -C syn block-diff`, sections 5.4 to 5.6 of
    `doc/synthesis.rst`), but `make pnr` has not been run whole here. The
    runs are of 18 revisions, and the 26 blocks other than `xtalk_batch`,
    `xtalk_issue`, `dma` and `range` were not run again after the last
    changes, which touched only the files of those four. The split leaves
    the paths, clock skew and hold between blocks untimed (each side is
    held to its own port budget). `bk_mac_arb` holds 190,743 cells at 32
    lanes, so its block runs at 4 lanes. The 0 ns minimum delay on
    `i_rst_n` makes hold repair buffer the reset of every block.
11. The gate-level runs are of earlier netlists. The top-level test runs
    only `test_quiet_scene` (3 columns, 24 beats) at zero delay, on the
    netlist of revision `59f5737`, and the reset check also ran on the
    netlist of `1c89985`. The present RTL adds the registered ingress
    context (283 flops at 8 channels) and the reset gate of the laser
    trigger, and moves the own logic of the unit and variant tops into
    modules of their own, and its netlist has not been simulated. `make
    gls` now synthesizes again when the netlist is older than its sources,
    and it has not been run since that change.
12. The 8-channel configuration runs only `test_xt_long_glass`,
    `test_xt_wide_object`, `test_apb_register_fields`, `test_min_period`,
    `test_slot_reuse_dsp_tail`, `test_abort_zoom_tail`,
    `test_abort_zoom_sweep`, `test_abort_batch_slot`, the four job-start
    abort sweeps (`test_abort_first_zoom_job` and the three beside it),
    `test_trigger_low_in_reset`, `test_reset_one_cycle`,
    `test_abort_xt_calibration`, `test_xt_disabled_no_echo` (also at 32),
    `test_xt_reenabled_no_glass`, `test_apb_weight_past_last`,
    `test_irq_port_err_again`, `test_counter_clear_sweep`,
    `test_apb_read_after_clear`, `test_rate_limit_empty_bucket` and
    `test_reset_short` at the top level (the last two at 32 channels too),
    and the other top-level tests run at 32 channels. Only
    `test_xt_glass_lanes` runs a sensor-die
    build with fewer than 32 MAC lanes (8 lanes at 8 channels), and no build
    of 16 lanes is run. The host-attached tests run at 8 channels, and only
    `test_records_in_order` and `test_latency_full_mask` also run at 32.
13. The DMA proofs run with a response queue of 4 entries (16 in the
    design). The ownership proof runs one ring at a time, and the
    held-request and write-back proofs run both rings together. The
    write-back proof takes from the ring itself which burst is a status
    write, and the content of the status word is not part of it. Its two
    tasks also passed once at the design's 16 entries outside `make formal`
    (13 and 33 minutes). The DMA error tests (`test_dma_error_*`) inject
    errors with up to four jobs in flight. A reset after the error is tested
    for a record data error, a failed record descriptor read, a failed
    record write-back, an export data error, a failed export write-back, a
    failed export descriptor read that an export has taken and a failed
    export read ahead, and on both rings for a descriptor still marked done
    (`ERR_SRC` 4) and a buffer past the top of the address space
    (`ERR_SRC` 5). `ERR_SRC` 5 on the record ring is tested by
    `test_dma_error_reset_record_top` and `ERR_SRC` 4 on the export ring by
    `test_dma_error_reset_export_used`. A descriptor ring that itself
    extends past 2^32 wraps its descriptor addresses with no error
    (interface section 9.5). `test_ring_wrap_record` and
    `test_ring_wrap_export` show it on one ring at a time, because two rings
    past the top would share descriptors, and neither the proofs nor any
    test combine the wrap with an error.
14. The top-level checker infers which events of a shot were kept by
    splitting each channel's update stream, backed by the prefix assertion
    in the admission lane.
15. The canceller's weight store is in flops (about 1.26 mm2 at 32
    channels), because the batch reads two channel words per cycle, and the
    two templates and the walk table are held in every context copy.
16. The top-level check of the zoom plans leaves out the plan of a coarse
    job whose bank read began at or before a `CTRL.ABORT` write and whose
    job end item left the peak detector after it, because such a job can
    lose the bins of its later beats there (known issue 17). These plans
    belong to columns that are dropped before their zoom pass. In the
    8-channel abort sweeps 10 of 544 plans (`test_abort_first_coarse_job`)
    and 18 of 544 (`test_abort_last_coarse_job`) were left out, and every
    other plan equalled the model.
17. An abort can cut a job in two at the peak detector, which takes a job's
    drop flag from its first beat and skips the bins of later dropped beats.
    The core drops every job whose first item reaches the range estimator
    while an aborted period is in flight, so such a column is dropped whole
    (`a_split_job_dropped`, `test_abort_zoom_tail`, `test_abort_zoom_sweep`),
    but the peak detector still builds partial lists and plans for it, which
    are never used. Four tests abort one cycle at a time from 8 cycles
    before to 8 cycles after the start of the first and the last zoom and
    coarse job at the peak detector (`test_abort_first_zoom_job` and the
    three beside it). For aborts from 8 cycles before to 1 cycle after the
    start of a zoom job, the DSP scheduler marked the job's own later pairs,
    from pair 38 at the earliest abort to pair 47 at the latest, and every
    zoom column of these runs ended with a dropped end record and was
    dropped whole and counted. In the coarse-job runs the zoom column read
    just before was delivered whole each time. The testbench has no tap at the input of the peak detector, so the
    start is taken as 44 cycles after the job's first range pair leaves the
    DSP scheduler, and whether a run cut the job at the peak detector itself
    is not observed.
18. A commit that waits at a boundary strobe for a free context slot cannot
    be produced at the top level with legal settings, because a strobe needs
    its bank cleared, which frees that bank's columns. The top-level
    environment models the wait, but only the host unit test
    `commit_waits_for_slot` exercises it. The environment learns that the
    sequencer reached idle after a stop or abort only from `STATUS` reads,
    places such a commit in the first idle cycle as closely as the reads
    bound it, and flags any shadow write made while a commit may be
    waiting.
19. The periods in flight keep both context slots of a period busy from the
    end of its column until the range estimator has formed its last record,
    so no beat of the pile-up unit, the canceller, the matched filter, the
    peak detector or the range estimator is left for a slot when a commit
    rewrites it. The canceller's adaptation batch can run up to about 1,050
    cycles past that point, and the slot of its reference job is held while
    the canceller is busy (`a_read_slot_busy` and `a_read_slot_kept`, in
    every simulation). In a run the sequencer also holds the canceller's
    column, so the canceller's hold decides alone only when an abort in the
    zoom-only drain of a stop ends a column before its batch.
    `test_abort_batch_slot` (8 channels) forces that case, and `STATUS`
    shows the slot in use until the batch ends. A copy whose hold always
    named slot 0 passed `test_commit_every_boundary` and fails
    `test_abort_batch_slot` (`a_read_slot_busy`, and the test's own
    `STATUS` check with assertions off). No commit met such a batch. A
    commit is taken only at a strobe or at idle, and idle waits for the
    bank read of the aborted zoom-only period, at least 817 cycles at 8
    channels and 3,121 at 32 from the abort. At 8 channels idle came about
    650 to 880 cycles after the batch ended, and at 32 channels the read
    alone is longer than the batch (about 1,050 cycles). A test therefore
    shows the slot held in `STATUS`, but not a commit kept from it.
    `test_slot_reuse_dsp_tail` (8 channels) commits at
    every strobe and reuses every slot, but in a normal run the last record
    of a slot's previous column leaves at least 5,519 cycles before the
    rewrite, so only the sequencer unit test `ctx_held_to_close` holds a slot
    behind a late bank clear.
20. `make formal` runs every task as its own SymbiYosys call, with a prefix
    and status database of its own and a time limit (section 3.5 of
    `doc/verification.rst`). With all tasks of a proof file in one call,
    SymbiYosys can wait for ever on a task whose engine never starts on a
    loaded machine, and tasks of one file that run at once and share a
    status database can corrupt it.
21. In the export testbench the AXI4 memory model of cocotbext-axi missed an
    address valid for one cycle unless a Python coroutine awaited every
    rising edge, so the testbench keeps one. The cause was not isolated, and
    the host-attached environment has not shown it.
22. The top-level environment knows the end of the canceller's batch only
    from the bound of the canceller description, so a commit taken at idle
    within 1,096 cycles (8 channels) or 1,306 cycles (32 channels) of the
    bank reader's last coarse beat of the canceller's column, whose lowest
    free slot would be that column's, is reported as unpredictable rather
    than checked. No test reaches such a commit (known issue 19). The
    environment also holds that slot until the same bound when the column
    ended dropped and has no batch, and no test commits at idle right after
    such an abort.
23. The present RTL has not been synthesized at 32 or 8 channels. The
    figures of `make synth` are of revision `59f5737`, and a run of revision
    `223dc77` was stopped in logic mapping before it finished. The last
    8-channel netlist is of `1c89985`, whose RTL differs from `59f5737` only
    in four flops of core glue. Since then the sensor-die RTL registers the
    ingress context (1,027 flops at 32 channels, 283 at 8), which moves the
    worst ingress path of the 8-channel layout from the context inputs to
    registers. It also registers the read data and error line of the
    register bus and the pair count of the canceller's MAC issue, samples
    the event counters in the cycle after a read request, gates the laser
    trigger in reset, moves the own logic of the unit and variant tops into
    modules of their own, makes `CNT_CLEAR` act at the end of its write
    (a registered pulse and one cycle of kept increments per counter), lets
    the boundary decision of the rate limit count a refill tick that is due,
    carries the channel enables to the canceller and the peak detector, and
    takes the rounding and step select of the canceller's batch off its
    input ports. The cell sum of the layout blocks is given against the netlist of
    `59f5737` (section 5.1 of `doc/synthesis.rst`).
24. The environment's own `STATUS` polls are at least two cycles apart, so
    when none of them falls in the first idle cycle it accepts a read there
    that shows either the slot from before the commit or the new one. Only
    `test_apb_status_idle_commit` and `test_axil_status_idle_commit`, which
    read in every cycle from four before to four after that cycle, pin it.
    The bank-cleared bits and the in-use mask of `STATUS` are not predicted,
    only the in-use bit of the current slot.
25. The counter proofs (section 3.6 of `doc/verification.rst`) take the
    increments of `LASER_IDLE`, `CNT_TRUNC` and `CNT_NOTKEPT` from the
    module's own registers, so they prove the saturating sum but not what is
    counted, which only the simulations compare with the model. The
    concurrent form of the same rules in `dv/check`, bound into every
    simulation build, takes the same increments. No simulation brings a
    counter near 0xFFFFFFFF, so it checks the clears and the steps added
    but never the saturation, which rests on the proofs alone.
26. The top-level scoreboard takes from the sequencer's taps which
    shots form a period, which column each pass serves, and the bank,
    context slot and drop flag of each column, and it times commits by the
    boundary strobe tap. The pass structure is checked against the contexts
    and the trigger port, and the strobe must come two cycles before its
    period's first trigger (or later only in the second period of a run).
    The column address and the overrun flag of
    every header come from the model. No legal setting holds a boundary at
    the top level (32 MAC lanes, every pass at `PASS_MIN` or above), so
    every overrun flag, `OVERRUNS` and the `OVERRUN` interrupt are predicted
    0, and a set flag is produced only in the sequencer's unit test
    `boundary_hold`. The port check of held boundaries sees nothing where
    the rate limit holds a period's first column (one or two columns).
27. Sign-off takes hold slack only against 0 ns, with 0.05 ns of hold
    uncertainty and no derate or on-chip variation (`syn/constraint.sdc`,
    `syn/report.py`). `HOLD_SLACK_MARGIN` 0.2 in `syn/config.mk` is a target
    that the flow's hold repair aims at, not a checked margin. The runs that
    count for 26 of the 30 blocks fall short of it (section 5.4
    of `doc/synthesis.rst`): `hist` +0.002 ns slow, on the write data of an
    SRAM macro, and +0.053 ns fast, `dma` +0.003 ns slow and +0.063 ns
    fast, on the write data of an export buffer macro, after a repair on
    the routed wires that aims at 0 ns, `range` +0.064 ns slow and +0.048 ns
    fast, after the same repair aimed at 0.1 ns, `host` +0.074 ns slow and +0.045 ns
    fast, and at the fast corner `mac` +0.115, `peak_keep` +0.138,
    `peak_echo` +0.153, `ingress` +0.159, `xtalk_stream` +0.160, `dsp` +0.161, `mfilt`
    +0.162, `peak_nms` +0.170, `pileup_live` +0.171, `cordic` +0.175, `seq`
    and `xtalk_control` +0.179, `peak_intake` +0.181, `xtalk_issue`
    +0.182, `ref_hist` +0.184, `xtalk_wstore` +0.185, `admit` and `xtalk_norm`
    +0.187, `xtalk_batch` +0.189, `pileup_ambient` +0.191, `axil` +0.192
    and `abort_drop` +0.196 ns.
28. The host-attached variant `bk_dtof_host` has never been synthesized
    or timed, so the requirement that the full-size design be synthesized
    and timed is met for the sensor-die variant alone. `make synth` reads
    only the sensor-die file list, and no netlist, cell count or static
    timing exists for `bk_dtof_host` at 32 channels, for its AXI4 manager
    and AXI4-Lite ports, or for its DMA and export at 32 channels. Of its
    own logic, only `axil`, `dma_join` and `dma` are laid out, at 8
    channels (known issue 10).
29. The top-level scoreboard keeps the columns that it checked before a
    reset, and sequence numbers restart at 0 after it, so a second reset
    after a checked column reads as a second read of that column.
    `test_reset_short` therefore starts a fresh scoreboard after each reset,
    as the host-attached reset tests do. Columns abandoned by a reset are
    not checked.
30. The canceller assertion `range_settled_for_pass` (`bk_xtalk_issue`)
    holds after a reset of one cycle only because no pass can start in the
    second cycle after it: `i_range` may still change there, and every pass
    waits for a reference job. A unit testbench that offered a coarse beat
    right after such a reset would fire it.
31. A channel that is disabled during a calibration learns no crosstalk
    weights, so once enabled it reports the cover glass as a near target in
    every column until the host calibrates again (datapath specification,
    section 7.4). The host must calibrate after enabling such a channel. No
    top-level test runs this case. Only the model self-tests and the
    canceller unit test `disabled_channel` cover a calibration with a
    disabled channel.
32. `test_rate_limit_empty_bucket` checks every trigger interval against
    the rate limit, but when a refill tick and a trigger meet at a full
    bucket either order fits its observations, so the order is not pinned
    at the ports.
33. The expected failures of known issues 3 to 7 accept any `TargetMiss`
    of their test, whatever the target and however large the miss, and a
    run that ends with no trials still counts as the expected failure.
    Only a failure of another kind (a model mismatch, an assertion, the
    cycle watchdog) or a pass fails them.
34. The counter clear sweeps (`test_counter_clear_sweep` on APB at 8 and 32
    channels, `test_axil_clear_sweep` on AXI4-Lite) take the cycle in which
    each increment is first read from the design's own probe reads, since
    the interface specification gives no latency from an event to its
    count. A read path delayed together with the clear would pass them.
35. `.ci/run` took 211.3 CPU-minutes on 8 cores at revision `2ab009e`,
    above the target of 180, and 28.5 minutes of wall time, close to the
    target of 30. At `a1eef2a` it took 166.8 CPU-minutes and 22.6 minutes
    on another machine of 8 cores, so the figure depends on the machine and
    stays listed. The instrumented suite alone took 126.5 to 162.3
    CPU-minutes, so a machine of 2 cores would need about 85 to 105 minutes
    for the whole run.
