# Unau-BF

Unau-BF is a digital receive beamformer IP for the receive ASIC of an
ultrasound system, written in SystemVerilog for the ASAP7 reference flow at
600 MHz. It takes 12-bit samples from 128 channels (64 in the small build) at
37.5 MSPS and forms eight receive beams (four in the small build). Every
focusing delay is computed on the fly at 1/16 sample from a per-firing
geometry, with no delay tables. The output is written as IQ or RF lines over a
128-bit AXI4 master, and the block is configured over a 32-bit APB4 slave.

```
            AFE samples + strobes                  trigger + index
                    |                                    |
               +----v-----+   frame per period    +------v-------+   APB4   +-----------+
               | ingress  |------------------+    |  sequencer   |<-------->| registers |<== APB4
               | test pat.|                  |    | descriptors  |          +-----------+
               +----------+                  |    +------+-------+                |
                   +-------------------------v-----+     | step, contexts        | irq
                   | lane x 64                     |<----+                        v
                   |  sample rings (SRAM)          |   +----------------+
                   |  delay engine  <--------------+---| beam geometry  |
                   |  interpolator, apodization    |   | delay init     |
                   +---------------+---------------+   +----------------+
                                   | one slot per cycle
                          +--------v--------+
                          |  channel sum    |
                          +--------+--------+
                          +--------v--------+     +---------------+     +-------------+
                          |  IQ demodulator |---->| output writer |---->| compounding |---> AXI4 master
                          +-----------------+     |  FIFO, headers|     | read-add-   |<--- (reads)
                                                  +---------------+     | write       |
                                                                        +-------------+
```

## Builds

One configuration struct, `ubf_cfg_t` in `rtl/pkg/ubf_pkg.sv`, sets every
size. `ubf_top_large` (128 channels, 8 beams, 64 lanes), `ubf_top_small`
(64 channels, 4 beams, 16 lanes) and `ubf_top_proof` (4 channels, 2 beams,
for formal proofs) wrap the one top level `ubf_top`.

## Repository

| Folder | Contents |
|---|---|
| `rtl/` | RTL, one module per file, and the file list `rtl/ubf.f` |
| `dv/` | unit testbenches (`dv/unit`), the top-level testbench (`dv/top`), the Python reference model (`dv/model`), proofs and their simulation twins (`dv/formal`), the mutant table (`dv/mutants`), the gate-level testbench (`dv/gls`), the coverage exclusions, macro simulation models |
| `doc/` | interface specification, unit specifications, design review, verification plan, synthesis results, layout (reStructuredText) |
| `syn/` | OpenROAD flow configuration, synthesis recipe and constraints, unit layout configuration (`syn/pnr`), Yosys elaboration check |
| `sw/` | register header for software |
| `scripts/` | check and test runners, coverage report, mutant draw and run, generators of the interpolation and sine tables, synthesis and layout report readers |

## Build and test

The tools are those of the rtl-flow machine image: Verilator 5.052, slang,
Yosys with read_slang, SymbiYosys with yices, bitwuzla and ABC, and Python 3
with NumPy, and ccache from Debian's packages, which `.ci/run` installs where
it is missing. The test command is

```
make check
```

which runs the targets below in three parallel streams (`scripts/run_check.sh`):
the tests with their coverage, the mutants, and the other checks.

| Target | What it does |
|---|---|
| `make lint` | Verilator -Wall and slang on the large and small builds |
| `make elab` | Yosys reads every build and rejects latches, combinational loops, undriven and multiply driven nets |
| `make test` | every unit test, the model's self-check and every top-level test of `dv/top/tests.txt`, in parallel, each testbench built once with coverage |
| `make coverage` | line and branch coverage of `rtl/` over the tests of the last `make test`, against 90 % each, and the verification plan's cover points |
| `make formal` | the SymbiYosys proofs on the proof build, in parallel |
| `make formal-sim` | the concurrent SVA twins of the proofs, in Verilator |
| `make mutants` | every row of `dv/mutants/mutants.tsv` applied to a copy of the tree and run against its unit test |

A single unit test runs with `make unit UNIT=name`, and a single top-level
test with `make top TEST=name CONFIG=large CASE=case PLUSARGS=...` as its row
in `dv/top/tests.txt` gives it. Tests that are known to fail are listed with
their reason in `dv/known_issues.txt`. They still run and are reported as
expected failures. The parallel jobs of `make check` are sized from the
cores that `nproc` reports, which under an affinity mask are the cores that
the mask allows.

`bash .ci/run`, which runs `make check`, was timed on clean clones of main
with an empty HOME:

| Cores | Wall time | Tree and conditions |
|---|---|---|
| six (`taskset -c 2-7`) | not finished at the stop, after 54 min | main with the split of a small read buffer between a member's history groups and its write bursts (commit ee6c2b1; only documents changed after it), beside the two-core run below at a load average of 13 to 30. In 45 min all 179 tests passed and coverage passed (99.0 % lines, 3,827 of 3,865; 99.6 % branches, 1,754 of 1,761; 69 of 69 cover points). 20 of the 21 proofs had passed; `doppler_beats` had run 39 min and was in step 20 of 21, and the mutant run, which prints its verdicts only at its end, had not ended. lint, elaboration and formal-sim, which run after the proofs, had not started; formal-sim passed on the same RTL on its own before |
| two (`taskset -c 0,1`) | not finished at the stop, after 54 min | the same tree, beside the six-core run; 14 tests and 6 proofs had passed and none had failed. The two-core timing of this change is therefore not recorded |
| six (`taskset -c 2-7`) | not finished, stopped after 78 min | main with the bridge's phase mirror and the descriptor table's write strobe (179 tests, 21 proofs, 58 mutant rows, two of them since removed), beside a two-core run, a whole-design synthesis and `make gls`, at a load average of 12 to 47. In 69 min all 179 tests passed, 20 of the 21 proofs passed, and coverage failed on an exclusion of the descriptor table's default arm, which its new third state made wrong; with that exclusion removed, `make coverage` on the same data passed. When the run was stopped, `doppler_beats` had run 58 min (it reached step 20 of 21), 55 mutant rows were judged and one was running, and lint, elaboration and formal-sim, which run after the proofs, had not started. Those three were then run on their own on the same tree (`make lint`, `make elab`, `make formal-sim`) |
| two (`taskset -c 0,1`) | not finished, stopped after 91 min | the same tree, beside the six-core run, a whole-design synthesis, `make gls` and, for its first 20 minutes, a unit layout, at a load average of 12 to 47; 72 tests and 6 proofs had passed and none had failed |
| six (`taskset -c 2-7`) | 46 min | main with the Doppler ensemble, before the mends of the trigger flag, the APB bridge's start and the reader's history groups (171 tests, 21 proofs, 53 mutant rows); a two-core run of `bash .ci/run`, a unit layout and, for its first half hour, the test and proof runs of two other trees shared the machine, at a load average of 11 to 37 |
| two (`taskset -c 0,1`) | 70 min | the same tree, beside the six-core run, a unit layout and, for its first half hour, the test and proof runs of two other trees, at a load average of 2 to 37; from its 20th minute no other process was let onto its two cores |
| four (`taskset -c 4-7`) | 50 min | release 1.0 but for its documents (128 tests, 17 proofs, 53 mutant rows); the build folder peaked at 1.9 GB; three unit layouts and the test, proof and build jobs of other trees shared the machine |
| six (`taskset -c 2-7`) | 29.8 min | the RTL of release 1.0, before the build folder was pruned (128 tests, 17 proofs, 53 mutant rows); a two-core run of `bash .ci/run` and a unit layout shared the machine; every target passed but coverage, which failed on the same two exclusions as the two-core run below |
| two (`taskset -c 0,1`) | 75.1 min | the same tree but for the coverage exclusions, beside a six-core run of `bash .ci/run` and two to three unit layouts on the other cores, at a load average of about 20; every target passed but coverage, which failed on two exclusions that named removed functions of the delay engine (fixed since, and `make coverage` on a six-core run's data of that tree then passed) |
| eight | 32.5 min | with raw channel capture (123 tests, 15 proofs, 44 mutant rows); two layouts, a proof run and, for its first 20 minutes, a second test run shared the machine |
| two (`taskset -c 0,1`) | 59.1 min | before raw channel capture (106 tests, 14 proofs, 30 mutant rows); two to three layouts and a whole-design synthesis ran on the other six cores |
| eight | 21.9 min | before raw channel capture, beside `make gls` (two threads) and a whole-design synthesis (one thread) |

Every other run passed every target.

Outside CI, `make synth SYNTH_BUILD=large` synthesizes a build with the stock
OpenROAD flow in `$FLOW_HOME` and prints its standard-cell count without the
RAM macros, `make timing` times that netlist at the slow corner, and
`make synth-unit UNIT=<module>` synthesizes and times one unit (Synthesis,
section Units), and `make ports-unit UNIT=<module>` then tells how each of
its outputs is driven and the delay of each port inside it (Synthesis,
section Unit boundaries). `make pnr` places and routes units one at a time
with the same flow at both corners, and `make gls` runs one testbench on the
RTL of the proof build and on its synthesized netlist, from unknown values in
Icarus, and compares their AXI writes with each other and with the reference
model (Layout).

## What works on main

- The whole chain from the AFE inputs to AXI, in the large and the small
  build: strobe alignment, DC removal, saturation counting and a test-pattern
  source (constant, ramp, pseudo-random, impulse), sample rings in SRAM, the
  focus delay generator (per-pair tap positions tracked with additions only in
  a register file, a search centred on the transmit move, one shared
  square-root unit for the start depth), 4-tap 16-phase interpolation,
  dynamic apodization with a 64-entry window indexed by sign and magnitude and
  a dead-element mask, summation, IQ demodulation with decimation by 1, 2, 4
  or 8 or RF output, line headers, a 768-beat output FIFO, coherent
  compounding of up to 16 angles by read-add-write with line hazard tracking
  and a record of the last line of every slot since reset (kept by runs of
  one frame number and scrubbed of older runs), and an AXI4 master with 16
  write and 16 read bursts outstanding.
- Raw channel capture: a descriptor bit turns a firing into a capture of
  every channel's ring samples, from m = 0 to N - 1 in whole blocks of eight
  samples, written to the firing's line block with its own header after the
  last data response. The capture reader reads up to two lanes per cycle
  through the lanes' ring ports, applies the firing's dead-element mask, packs
  four channel blocks into three beats, and stops with OVERFLOW and the count
  of whole blocks written before the rings would overwrite a block. Capture
  lines use INCR bursts of up to 256 beats, with up to 16 write bursts
  outstanding (Interface specification, section Raw channel capture).
- The Doppler ensemble with its wall filter: a descriptor bit marks a Doppler
  firing, whose angle index is its ensemble index e. It beamforms like any IQ
  firing and writes its line to its slot with e and a Doppler flag in the
  header. From e = T - 1 on, the compounding engine also writes a filtered
  line block at DOPPLER_BASE: the FIR of T = 2, 3 or 4 signed 16-bit
  coefficients across the ensemble's lines at the slots before it, which it
  reads back from memory in lockstep, rounded once and saturated, with its
  own header. A history term counts only when the slot record and the stored
  header agree that it is the ensemble's member, and otherwise the filtered
  line is flagged ENSEMBLE_SEQUENCE. The descriptor bit HOLD_COMMIT keeps a
  pending SHADOW_COMMIT for the start of a frame, and an applied commit starts
  a new run of the slot record (Interface specification, section Doppler
  ensemble).
- The firing sequencer with 1,024 descriptors, step pacing, a programmable
  range step, firing contexts, shadow settings with SHADOW_COMMIT, and every
  error of the Interface specification.
- The APB4 slave across its own clock domain, the register file, the level
  interrupt and the software header `sw/ubf_regs.h`.

## Measured results

| Figure | Target | Measured | Run by |
|---|---|---|---|
| Delay error before the 1/16 rounding, largest, against the double-precision delay with the physical probe and transmit | the specification's 2^-17 sample (Delay generator specification, section Error budget) | 1.5e-6 sample over 13,833,152 taps | `make unit UNIT=delay_large` |
| Delay error after the 1/16 rounding, largest | 1/16 sample | 0.03125 sample | `make unit UNIT=delay_large` |
| Delays within 1/32 sample | at least 99 % | 99.9996 % | `make unit UNIT=delay_large` |
| Tap positions that differ from the exact rounding of the programmed fields | none (specification) | none | `make unit UNIT=delay_large`, `delay_small`, `delay_proof` |
| Output signal-to-error against the double-precision delay-and-sum, lowest line of all top-level cases | 60 dB | 63.2 dB (a 120-sample line of `random_3`); 64.7 dB (`compound_sizing`, `compound_ping_pong`) of the directed compounding cases, 64.8 dB (`window_error`) of the directed plain cases; `sparse_rf` 71.3 dB | `make test` (each case prints its lowest line) |
| RF write rate, all channels and beams, 2 us write latency | 600 MB/s, no lost sample | 609.5 MB/s, no lost sample | `make top TEST=throughput CONFIG=large PLUSARGS=+test=throughput` |
| IQ compounding, eight beams, 2 us write and read latency | 300 MB/s written and read, no lost sample | 300.0 MB/s written per stepping period, reads in step, no lost sample | `make top TEST=compound_throughput CONFIG=large CASE=compound_throughput PLUSARGS="+test=compound +wr_latency=1200 +rd_latency=1200 +rates"` |
| Output FIFO sizing case (compounding one slot back to back at D = 1, smallest W + L, 2 us latencies, 2,048-cycle stall) | no lost sample | no lost sample, at most 512 beats waiting for AXI in a 768-beat FIFO | `make top TEST=compound_sizing CONFIG=large CASE=compound_sizing PLUSARGS="+test=compound +wr_latency=1200 +rd_latency=1200 +rates"` |
| Capture rate, all 128 channels of the large build, 2 us write latency | every channel at the full rate (7.2 GB/s), no lost sample | 7,227.7 MB/s over the capture's data bursts, every sample equal to the model's | `make top TEST=capture_rate CONFIG=large CASE=capture_rate PLUSARGS="+test=capture +wr_latency=1200 +max_cycles=150000"` |
| Capture with a 2,048-cycle stall every 480 periods | no lost sample | no lost sample, lag of at most 220 samples behind the newest frame | `make top TEST=capture_stalls CONFIG=large CASE=capture_stalls PLUSARGS="+test=capture +max_cycles=200000"` |
| Doppler, eight beams of IQ at decimation 4, T = 4, a filtered block for every line, 2 us write and read latency, a 2,048-cycle stall | 600 MB/s written and 900 MB/s read, no lost sample | 596.0 MB/s written and 901.8 MB/s read per stepping period, no lost sample, every filtered beat equal to the model's; the lines offer 5,120 data beats in the counted window, exactly 600 MB/s, and the 34 not counted are the last member's, which leave after the window closes (the read figure includes 15 header beats) | `make top TEST=doppler_rate_t4 CONFIG=large CASE=doppler_rate_t4 PLUSARGS="+test=doppler_timing +bit_exact +wr_latency=1200 +rd_latency=1200 +max_cycles=250000"` |
| Zero-sum wall filter [1, -2, 1] over eight members, filtered against raw power in the blocks written | a stationary scatterer cancelled, a moving one passed | stationary point -63.6 dB, moving point +6.0 dB | `make top TEST=doppler_zero_sum CONFIG=large CASE=doppler_zero_sum PLUSARGS="+test=compound +bit_exact +max_cycles=250000"` |
| Standard cells of the large build, without RAM macros | at most 900,000 | 821,453, with 427 RAM macros, with raw channel capture and the Doppler ensemble (812,442 before the Doppler ensemble) | `make synth SYNTH_BUILD=large` |
| Worst setup slack at 1,667 ps (`clk` and `pclk`), WC corner, data pins, before placement | no negative slack | large build +126.7 ps, on the ingress's test-pattern divider, small build +189.7 ps, on the lane's pair state read into the delay engine's `pair_next_q`, TNS 0 in both | `make timing SYNTH_BUILD=large` and `SYNTH_BUILD=small` after `make synth` of the same build |
| Coverage of `rtl/` over every test of `make test` | 90 % of lines, 90 % of branches, every cover point | 99.0 % of lines (3,809 of 3,846), 99.2 % of branches (1,732 of 1,746), 69 of 69 cover points | `make coverage` |
| Mutants: one-line RTL faults of `dv/mutants/mutants.tsv`, each run against its unit test | 30 rows, every one killed or proved equivalent, at most two waived | 63 rows (23 of them, m48 to m71 without m49, drawn from the lines that the registered capture grant, the narrower sequencer boundary, the lane trims, the trigger flag, the bridge's registered start and phase mirror, the descriptor table's write strobe and the split of a small read buffer changed); 7 are proved equivalent with eqy (m03, m09, m12, m66, m67, m69, m70) and none is waived. The CI runs of the final tree are in the table above (Verification plan) | `make mutants` |
| Layout of every unit of `make pnr` at 1,667 ps, WC and BC | every net routed, no DRC violation, no negative setup or hold slack | 15 of the 15 units pass, 14 of them on the present RTL or on an earlier RTL of their unchanged files; the output writer passes on the RTL of release 1.0 and changed with the Doppler ensemble since (Known issues) | `make pnr` |
| Proof-build netlist from unknown values | every control output known after reset, one top-level test | known from the third `pclk` edge of reset on; `lines` (register map, disabled trigger, one firing, RF and IQ data lines) and `afe` (AFE samples with DC removal, a dead element, AXI backpressure, a compounded line with one SLVERR read) pass; 21 of 21 and 10 of 10 AXI write beats equal to the RTL run, 16 of 16 and 8 of 8 data beats equal to the reference model's fixed-point twin | `make gls` |

Layouts of `make pnr` (`make pnr-unit UNIT=<module>` for each unit, slack in
ps, every unit with 0 DRC violations and 0 unrouted nets). The RTL column
says whether a unit was laid out on the RTL of main as it stands (present),
on the RTL of release 1.0 for a unit that the Doppler ensemble changed
since (release), on the RTL with raw channel capture before the registered
capture grant,
the narrower sequencer boundary and the lane trims (capture), or on the RTL
before raw channel capture (earlier). A unit marked capture or earlier has
had no change to its own files since its run. The Layout document, section
Results, gives every run in full:

| Unit | RTL | Cells | Macros | Setup WC / BC | Hold WC / BC | Result |
|---|---|---|---|---|---|---|
| `ubf_axi_master` | capture | 11,124 | 0 | +449.9 / +893.9 | +80.0 / +37.3 | pass |
| `ubf_beam_geometry` | present | 14,190 | 0 | +106.9 / +799.2 | +63.5 / +30.5 | pass |
| `ubf_capture` | present | 2,402 | 0 | +468.9 / +949.6 | +63.6 / +27.9 | pass |
| `ubf_channel_sum` | earlier | 7,025 | 0 | +478.1 / +1,126.0 | +57.0 / +24.4 | pass |
| `ubf_compound` | present | 23,718 | 11 | +185.1 / +795.9 | +68.4 / +30.1 | pass |
| `ubf_delay_init` | present | 20,935 | 0 | +46.4 / +893.5 | +59.1 / +25.8 | pass |
| `ubf_ingress` | earlier | 24,855 | 10 | +136.1 / +753.2 | +62.6 / +27.9 | pass |
| `ubf_iq_demod` | earlier | 30,156 | 6 | +66.8 / +876.8 | +61.0 / +27.2 | pass |
| `ubf_lane` | present | 9,759 | 6 | +92.8 / +774.6 | +56.9 / +24.6 | pass |
| `ubf_lane_fanout_group` | present | 1,996 | 0 | +943.1 / +1,129.2 | +67.1 / +45.5 | pass |
| `ubf_output_writer` | release | 13,635 | 12 | +232.0 / +904.8 | +73.6 / +22.5 | pass |
| `ubf_register_block` | present | 21,313 | 0 | +357.5 / +673.4 | +65.4 / +29.8 | pass |
| `ubf_sequencer` | present | 15,136 | 4 | +334.6 / +649.2 | +52.1 / +24.8 | pass |
| `ubf_timebase` | earlier | 164 | 0 | +1,004.6 / +1,184.6 | +73.1 / +38.2 | pass |
| `ubf_wall_filter` | present | 2,525 | 0 | +342.7 / +1,057.9 | +66.9 / +30.5 | pass |

The proofs of `make formal` run on the proof build (4 channels, 2 beams,
sixteen slots). Proved without a bound: each channel-beam pair is served
exactly once per sample period, the accumulators cannot overflow, a buffer
read never overtakes the write pointer nor reaches an overwritten sample
(k-induction), the shadow registers change only at firing boundaries
(k-induction), the delay engine's state ownership, a compounding read of a
line never passes its outstanding write (k-induction with helper
invariants), and no output word is lost, duplicated or reordered on its way
from the packer through the FIFO and the writer to the AXI master's W
channel. That last property is proved in four pieces (packer, FIFO, writer,
AXI master), each a k-induction whose assumptions are proved of its
neighbours, for the harness's data shape (Known issues). The whole output
path is also proved end to end for 24 cycles (bitwuzla, with a limit of
3,600 s). For raw channel capture, every ring read of the capture reader
finds a whole block of samples written into its lane's ring and not
overwritten, and the reader begins and stops blocks by the overflow rule
(`capture_ring`, k-induction), and the packer and AXI write proofs take
capture beats and long bursts. Capture beats pass the output writer once
and in order inside their line, and its header counts them and carries the
final OVERFLOW and WRITE_ERROR, issued only after every data response of the
line (`capture_writer` and `capture_marker`, k-induction, for lines of
capture only). For the Doppler ensemble, a history read of a filtered member never
passes a write of an earlier line to any of its history slots
(`compound_order`, now with Doppler members of T = 2 to 4, and cover runs
that reach history reads at each T), and the compounding engine sends a
filtered member's commands twice, raw and then copied into the filtered
block, and every other command once, in order, and answers each command
once, a pair only with its second B response and both errors ORed
(`output_doppler`, k-induction). Every beat of the Doppler path leaves on W
once in its raw burst and once in place in its copy, proved only for 21
cycles from reset (`doppler_beats`), a bound that leaves out part of the
path (Known issues). The split of a small read buffer between a filtered member's history groups
and its write bursts changed the reader and the output writer, which are in
the files of eight proofs (`compound_order`, `compound_cover`,
`compound_cover_taps4`, `output_doppler`, `output_writer`, `output_path`,
`capture_writer` and `capture_marker`). All eight passed on the final RTL in
one `make formal FORMAL_JOBS=2` run of just those proofs, and the three
compounding runs once more after their twin's split beat followed the new
group size (Formal proofs, section Results). `doppler_beats` reads neither
file. The CI runs of the final tree are in the table above.
The document Formal proofs lists every proof with its mode, depth and run
time.

## Release

Release 1.0 is the commit of main titled "Give the layouts of the register
block, the delay initialization and the beam geometry on the present RTL and
call main release 1.0". It has every feature of the sections above but the
Doppler ensemble, raw channel capture among them, each tested at the top
level against the reference model, and no known data corruption or hang.
Every unit of `make pnr` passed on its RTL, the whole design met its cell
target and the clock before placement, and the proof-build netlist passed
`make gls`. The faults found in the design before raw channel capture, the
AXI master holding WVALID until AWREADY, STATE.IDLE set while a short line
was still in the datapath, and a compounded line whose last beat kept an
older angle's sum in its padding, are fixed, and each has the test that
found it (`axi_master`, `idle_short_line`, `compound_mixed_lengths_small`).

Main adds the Doppler ensemble to that release and is not a release itself,
because the feature is not closed: its mutant rows are drawn only from the
lines of the read buffer split, and the
output writer, which it changed, was not laid out again (Known issues). The other later features of the requirements (synthetic
transmit aperture, row-column and matrix sub-apertures, coherence-factor
weighting) are not built.

## Known issues

- The Doppler ensemble is not closed. Its lines have no mutant rows yet but
  the seven (m65 to m71) of the read buffer split. The
  output writer, which it changed, was not laid out again. The first
  `make synth SYNTH_BUILD=large` with it gave 13,499 more cells than the run
  before it, against its budget of about 7,000, though the build, now 821,453
  cells, stays 78,547 within its target (Synthesis, section Whole design).
- The Doppler beat proof (`doppler_beats`) is bounded at 21 cycles from
  reset. Within that bound it takes one T = 2 filtered data beat through
  the wall filter into its copy and the headers and raw beats of every T. It
  takes no filtered data beat of T = 3 or 4, no line of several bursts and
  never two lines' bursts in flight at once, so these rest on simulation
  alone (Formal proofs).
- `ubf_lane_fanout` (21,393 cells, the registers that carry the frame and the
  lane settings to the 64 lanes) is not laid out. As a block of its own its
  21,146 ports need a die perimeter of 2,030 um against the 386 um of its
  core at 40 % utilization (PPL-0024). In the chip its registers sit along the
  lanes they feed. One of its eight identical groups, `ubf_lane_fanout_group`,
  is laid out in a 100 um die around a 30 um core and passes on the present
  RTL, with the capture read broadcast and the registered return of the
  blocks (1,996 cells).
- The channel sum was laid out before the 30 ps hold margin of the layout
  configuration was set and before the router skipped its second pin access
  (Layout, section Results). It passes, and its RTL is unchanged since.
- The units marked earlier or capture in the layout table were not laid out
  again on the present RTL. Their own files are unchanged since their runs,
  but for the shared package, which gained types and fields that they do not
  use.
- The gate-level test of `make gls` runs the proof build only (a shipped
  build takes too long in Icarus). Its `afe` test runs AFE samples with DC
  offsets through the DC removal, with a dead element, AXI backpressure and a
  compounded RF line whose read of one beat is answered with SLVERR. Write
  error responses, DECERR, an error on a header read, ANGLE_SEQUENCE,
  SATURATED, OVERFLOW, alignment errors, IQ compounding, trigger overruns and
  resets in mid-traffic are not run on the netlist, and neither is a
  capture firing.
- The output path is proved without a bound in four pieces for the harness's
  data shape only (one marked halfword, lines of one to three depths at
  decimation 1 on one slot). Inside the writer, the order of beats between
  the FIFO and the AXI master is checked only through the marked beat. Burst
  addresses, the 4 KB rule, header contents and the count of open data
  bursts are not proved. One link between the writer and the AXI master is
  argued in the Formal proofs document instead of proved. The whole path is
  still proved end to end only for 24 cycles (Formal proofs, section Output
  path).
- Corners with no top-level test: gain shift 15 in RF mode (its largest
  output is 128 LSB, so rounding alone keeps the signal-to-error near 50 dB,
  under the 60 dB target), a live register or SHADOW_COMMIT written in the
  cycle of a trigger acceptance, a status event in the cycle of its clear,
  counter saturation at 0xFFFF_FFFF (no test at any level), the cycle order
  of a descriptor write against a trigger, the frame gap after 65,536 frames,
  a commit pending through a CONTEXT_FULL skip, and metastability in the APB
  bridge. The unit tests of the registers and the sequencer run most of these
  (Verification plan).
- Raw channel capture: the capture writer proofs cover lines of capture
  only, with a zero stride. The order against a beamformed line ahead, the
  `last` flags on W and the position of a header among later lines' beats are
  left to the unit and top-level tests (Formal proofs). The end of a capture
  firing without backpressure sits exactly on the bound of the Interface
  specification. With the registered grant, a block can begin at a lag of
  R - 8 samples, and in the large build its last read then comes with no
  frame to spare before the ring overwrites its first sample (Capture reader
  specification, section Frames and the lag). That margin is shown by reasoning in the
  specification and is not proved at the large build's sizes.
- The delay engine's state proof (`delay_state`) no longer checks the add of
  the pair term and its move term in an idle pass with a move pending,
  and its check that an idle pass keeps the pair term was dropped with the
  register it read. The delay testbenches cover that add through the tap
  positions (Formal proofs).
- Yosys merges the APB bridge's two reset synchronizers of `rst_n`
  (`u_link_reset` and `u_link_status`), which give the same logic, so in the
  netlist one net both resets the request phase and feeds the link-status
  synchronizer as data. The RTL keeps them apart so that no net is both, and
  no keep attribute holds them apart through synthesis. This was seen in the
  netlist of `make synth-unit UNIT=ubf_register_block` and does not change
  the logic.
- Found by reading and not run: for parameter sets that the configuration
  check allows but no build uses, the output writer's full-burst compare
  casts the capture burst cap to the width of its claim count, which is too
  narrow when the FIFO holds fewer beats than a capture burst or fewer than
  16, and the read buffer's addresses in the compounding engine assume that
  the buffer's size is a power of two. The large, small and proof builds are
  not affected.
- Each unit is laid out alone with port delays of 20 % of the period, so a
  path that leaves one unit through logic and enters another is timed in
  whole only before placement (`make timing`). The three paths between the
  compounding engine and the output writer that missed the 1,000 ps that
  both port delays leave now fit, because the engine's outputs come from
  registers, and so do the capture reader's request and the writer's grant,
  which are both registers now (Synthesis, section Unit boundaries).
