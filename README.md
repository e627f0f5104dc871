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
| `doc/` | interface specification, unit specifications, design review, verification plan, synthesis results (reStructuredText) |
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

`bash .ci/run`, which runs `make check`, was timed on a clean clone of main
with an empty HOME:

| Cores | Wall time | Conditions |
|---|---|---|
| two (`taskset -c 0,1`) | 64.9 min | layouts ran on four of the other six cores |
| eight | 24.3 min | a whole-design synthesis ran at the lowest priority for its first 14 minutes |

Both runs passed every target.

Outside CI, `make synth SYNTH_BUILD=large` synthesizes a build with the stock
OpenROAD flow in `$FLOW_HOME` and prints its standard-cell count without the
RAM macros, `make timing` times that netlist at the slow corner, and
`make synth-unit UNIT=<module>` synthesizes and times one unit
(Synthesis, section Units). `make pnr` places and routes units one at a time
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
| Standard cells of the large build, without RAM macros | at most 900,000 | 886,245, with 424 RAM macros | `make synth SYNTH_BUILD=large` |
| Worst setup slack at 1,667 ps, WC corner, data pins, before placement | no negative slack | large build +112.4 ps, small build +117.8 ps (before the compounding engine's split into three modules), both on the ingress's test-pattern divider, no negative slack in either | `make timing SYNTH_BUILD=large` and `SYNTH_BUILD=small` after `make synth` of the same build |
| Coverage of `rtl/` over every test of `make test` | 90 % of lines, 90 % of branches, every cover point | 99.2 % of lines, 99.7 % of branches, 46 of 46 cover points | `make coverage` |
| Mutants: one-line RTL faults of `dv/mutants/mutants.tsv`, each run against its unit test | 30 rows, every one killed or proved equivalent, at most two waived | 30 rows: 27 killed, 3 proved equivalent with eqy, none waived | `make mutants` |
| Layout of `ubf_axi_master` (11,043 cells) at 1,667 ps, WC and BC | every net routed, no DRC violation, no negative setup or hold slack | routed, 0 DRC, setup +414.7 / +899.3 ps, hold +27.6 / +35.7 ps (WC / BC) | `make pnr PNR_UNITS=ubf_axi_master` |
| Layout of `ubf_lane` (10,939 cells, 6 RAM macros) at 1,667 ps, WC and BC | every net routed, no DRC violation, no negative setup or hold slack | routed, 0 DRC, setup +141.5 / +791.9 ps, hold +60.5 / +4.4 ps (WC / BC) | `make pnr PNR_UNITS=ubf_lane` |
| Layout of `ubf_channel_sum` (7,025 cells) at 1,667 ps, WC and BC | every net routed, no DRC violation, no negative setup or hold slack | routed, 0 DRC, setup +478.1 / +1,126.0 ps, hold +57.0 / +24.4 ps (WC / BC) | `make pnr PNR_UNITS=ubf_channel_sum` |
| Layout of `ubf_beam_geometry` (14,190 cells) at 1,667 ps, WC and BC | every net routed, no DRC violation, no negative setup or hold slack | routed, 0 DRC, setup +77.4 / +804.2 ps, hold +53.5 / +20.9 ps (WC / BC) | `make pnr PNR_UNITS=ubf_beam_geometry` |
| Layout of `ubf_register_block` (18,468 cells) at 1,667 ps, WC and BC | every net routed, no DRC violation, no negative setup or hold slack | routed, 0 DRC, setup +436.8 / +900.4 ps, hold +66.1 / +24.7 ps (WC / BC) | `make pnr PNR_UNITS=ubf_register_block` |
| Layout of `ubf_output_writer` (13,105 cells, 12 RAM macros) at 1,667 ps, WC and BC | every net routed, no DRC violation, no negative setup or hold slack | routed, 0 DRC, setup +133.2 / +855.5 ps, hold +74.3 / **-15.7** ps (WC / BC): fails hold at BC (Known issues) | `make pnr PNR_UNITS=ubf_output_writer` |
| Proof-build netlist from unknown values | every control output known after reset, one top-level test | known from the third `pclk` edge of reset on; register map, disabled trigger, one firing and RF and IQ data lines pass; 21 of 21 AXI write beats equal to the RTL run, 16 of 16 data beats equal to the reference model's fixed-point twin | `make gls` |

The proofs of `make formal` run on the proof build (4 channels, 2 beams,
sixteen slots). Proved without a bound: each channel-beam pair is served
exactly once per sample period, the accumulators cannot overflow, a buffer
read never overtakes the write pointer nor reaches an overwritten sample
(k-induction), the shadow registers change only at firing boundaries
(k-induction), the delay engine's state ownership, and a compounding read of
a line never passes its outstanding write (k-induction with helper
invariants). Bounded: no output word is lost or duplicated under backpressure
(24 cycles, with a limit of 3,600 s). On two cores (cores 0 and 1 of the shared
machine) `make formal BUILD=build FORMAL_JOBS=2` took 8 min 32 s, of which the
bounded proof took 331 s. That proof alone took 186 s, 544 s beside two
busy jobs on the same two cores, and 428 s within `bash .ci/run` pinned to two
cores. The document Formal proofs lists every proof
with its mode, depth and run time.

## Known issues

- Area shares of single units, with the best figure of this round of trims
  by `make synth-unit`: the delay engine takes 6,148 cells against its 6,000,
  the apodization 1,858 against 1,800 and the interpolator 1,821 against
  1,800. The whole large build is within the 900,000-cell target (Measured
  results).
- Layout: `ubf_axi_master`, `ubf_lane`, `ubf_channel_sum`, `ubf_beam_geometry`
  and `ubf_register_block` pass `make pnr` (the AXI master with the port
  delays of the ideal clock edge, the others with port delays from the clock
  pin of one of the unit's own flip-flops, Layout, section Constraints).
  `ubf_output_writer` routes with no DRC violation but fails hold at BC by
  15.7 ps, from the FIFO's read address register to the read enable of one
  of its RAM macros, whose clock pin sees about 100 ps more insertion delay
  than the flip-flops, and it has not been run again. The ingress, the
  compounding engine, the IQ demodulator, the sequencer and the delay
  initialization have not been laid out (the ingress and the compounding
  engine were started and stopped before routing ended). Every unit is under
  40,000 cells, so all are laid out whole. A layout takes one and a half to
  two and a half hours on the shared machine, and three at a time fill its
  memory.
- The gate-level test of `make gls` runs the proof build only (a shipped
  build takes too long in Icarus). Its data lines use the test pattern in RF
  and IQ mode, so AFE samples, DC removal, the dead-element mask, compounding
  reads, AXI errors and backpressure are not run on the netlist.
- The proof of no output loss is bounded at 24 cycles, which covers one line
  end to end but not two lines in the FIFO at once. Induction with helper
  invariants was tried and its step did not finish in 20 minutes, and
  `abc pdr` stayed undecided after 40 minutes (Formal proofs). The bounded
  proof keeps bitwuzla, the fastest of the engines tried, with a limit of
  3,600 s, and `make check` starts it first at the tests' priority.
