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
| `dv/` | unit testbenches (`dv/unit`), the top-level testbench (`dv/top`), the Python reference model (`dv/model`), proofs and their simulation twins (`dv/formal`), the mutant table (`dv/mutants`), macro simulation models |
| `doc/` | interface specification, unit specifications, design review, verification plan, synthesis results (reStructuredText) |
| `syn/` | OpenROAD flow configuration, synthesis recipe and constraints, Yosys elaboration check |
| `sw/` | register header for software |
| `scripts/` | test runner, mutant draw and run, generators of the interpolation and sine tables, synthesis report readers |

## Build and test

The tools are those of the rtl-flow machine image: Verilator 5.052, slang,
Yosys with read_slang, SymbiYosys with yices, bitwuzla and ABC, and Python 3
with NumPy. The test command is

```
make check
```

which runs, in order:

| Target | What it does |
|---|---|
| `make lint` | Verilator -Wall and slang on the large and small builds |
| `make elab` | Yosys reads every build and rejects latches, combinational loops, undriven and multiply driven nets |
| `make test` | every unit test, the model's self-check and every top-level test of `dv/top/tests.txt`, in parallel |
| `make formal` | the SymbiYosys proofs on the proof build, in parallel |
| `make formal-sim` | the concurrent SVA twins of the proofs, in Verilator |
| `make mutants` | every row of `dv/mutants/mutants.tsv` applied to a copy of the tree and run against its unit test |

A single unit test runs with `make unit UNIT=name`, and a single top-level
test with `make top TEST=name CONFIG=large CASE=case PLUSARGS=...` as its row
in `dv/top/tests.txt` gives it. Tests that are known to fail are listed with
their reason in `dv/known_issues.txt`. They still run and are reported as
expected failures. The whole of `make check` took about an hour on a shared
eight-core machine.

Outside CI, `make synth SYNTH_BUILD=large` synthesizes a build with the stock
OpenROAD flow in `$FLOW_HOME` and prints its standard-cell count without the
RAM macros, `make timing` times that netlist at the slow corner, and
`make synth-unit UNIT=<module>` synthesizes and times one unit
(Unit synthesis results).

## What works on main

- The whole chain from the AFE inputs to AXI, in the large and the small
  build: strobe alignment, DC removal, saturation counting and a test-pattern
  source (constant, ramp, pseudo-random, impulse), sample rings in SRAM, the
  focus delay generator (per-pair tap positions tracked with additions only in
  a register file, one shared square-root unit for the start depth), 4-tap
  16-phase interpolation, dynamic apodization with a 64-entry window and a
  dead-element mask, summation, IQ demodulation with decimation by 1, 2, 4 or
  8 or RF output, line headers, a 768-beat output FIFO, coherent compounding
  of up to 16 angles by read-add-write with line hazard tracking, and an AXI4
  master with 16 write and 16 read bursts outstanding.
- The firing sequencer with 1,024 descriptors, step pacing, a programmable
  range step, firing contexts, shadow settings with SHADOW_COMMIT, and every
  error of the Interface specification.
- The APB4 slave across its own clock domain, the register file, the level
  interrupt and the software header `sw/ubf_regs.h`.

## Measured results

| Figure | Target | Measured | Run by |
|---|---|---|---|
| Delay error before the 1/16 rounding, largest, against the double-precision delay with the physical probe and transmit | the specification's 2^-17 sample (Delay generator specification, section Error budget) | 1.5e-6 sample over 10,146,752 taps | `make unit UNIT=delay_large` |
| Delay error after the 1/16 rounding, largest | 1/16 sample | 0.03125 sample | `make unit UNIT=delay_large` |
| Delays within 1/32 sample | at least 99 % | 99.9995 % | `make unit UNIT=delay_large` |
| Tap positions that differ from the exact rounding of the programmed fields | none (specification) | none | `make unit UNIT=delay_large`, `delay_small`, `delay_proof` |
| Output signal-to-error against the double-precision delay-and-sum, lowest line of all top-level cases | 60 dB | 64.7 dB (`compound_sizing`); 68.7 dB (`descriptor_bounds`) without compounding; `sparse_rf` 71.3 dB | `make test` (each case prints its lowest line) |
| RF write rate, all channels and beams, 2 us write latency | 600 MB/s, no lost sample | 609.5 MB/s, no lost sample | `make top TEST=throughput CONFIG=large PLUSARGS=+test=throughput` |
| IQ compounding, eight beams, 2 us write and read latency | 300 MB/s written and read, no lost sample | 300.0 MB/s written per stepping period, reads in step, no lost sample | `make top TEST=compound_throughput CONFIG=large CASE=compound_throughput PLUSARGS="+test=compound +wr_latency=1200 +rd_latency=1200 +rates"` |
| Output FIFO sizing case (compounding one slot back to back at D = 1, smallest W + L, 2 us latencies, 2,048-cycle stall) | no lost sample | no lost sample, at most 512 beats waiting for AXI in a 768-beat FIFO | `make top TEST=compound_sizing CONFIG=large CASE=compound_sizing PLUSARGS="+test=compound +wr_latency=1200 +rd_latency=1200 +rates"` |
| Standard cells of the large build, without RAM macros | at most 900,000 | 1,203,818, with 415 RAM macros | `make synth SYNTH_BUILD=large` |
| Worst setup slack of the large build at 1,667 ps, WC corner, data pins, before placement | no negative slack | +14.3 ps, no failing path (small build: -70.4 ps) | `make timing` after `make synth` |

The proofs of `make formal` run on the proof build (4 channels, 2 beams,
sixteen slots). Proved without a bound: each channel-beam pair is served
exactly once per sample period, the accumulators cannot overflow, a buffer
read never overtakes the write pointer nor reaches an overwritten sample
(k-induction), the shadow registers change only at firing boundaries
(k-induction), and the delay engine's state ownership. Bounded: no output word
is lost or duplicated under backpressure (24 cycles) and a compounding read of
a line never passes its outstanding write (16 cycles). The document
Formal proofs lists every proof with its mode, depth and run time.

## Known issues

- Area misses the target. Synthesized alone, the lane measures 19,209 cells
  against its share of 10,500 (15,494 inside the whole-design run). Its delay
  engine takes 12,753 against 5,500 (nine 55-bit carry chains and about 1,850
  flip-flops in flight), the apodization 2,964 against 1,800, and the sample
  buffer with the lane logic 1,750 against 700. The ingress takes 54,251
  against 25,000. The interpolator (1,929), the IQ demodulator (30,126), the
  delay initialization with the beam geometry (38,683), the compounding engine
  (10,493) and the output writer with the AXI master (24,111) are within their
  shares. Each miss had two attempts and is listed here with its best figure
  (`make synth-unit`, Unit synthesis results).
- The large build synthesizes to 1,203,818 standard cells (`make synth
  SYNTH_BUILD=large`), a third above the 900,000 of the target.
- The small build misses timing before placement by 70.4 ps (`make timing`
  with `SYNTH_BUILD=small`), from the sample buffer's held index to the write
  mask of a `fakeregfile_128x64` macro, and by 23.0 ps inside the delay
  initialization. The large build meets 1,667 ps with 14.3 ps to spare. No
  timing with wires exists yet.
- The mutant table has 29 rows: one of the 30 drawn did not build and left
  the table. Every row is killed by its unit test or proved equivalent with
  eqy (three rows), with no waiver.
- `make check` took about an hour on a shared eight-core machine, more than
  the half hour aimed at. The two top-level testbench builds take about 12
  minutes each, and the mutants about 20.
- The rule that a compounding angle continues only the same frame at the
  previous angle cannot see a line block that was never written (it reads as
  frame 0, angle 0) or one left from before a reset of the block, because the
  frame number restarts at 0. Software must therefore write the first angle of
  every line slot after `rst_n` before any accumulating angle (Interface
  specification, section Compounding). A table of the slots written since
  reset took the compounding engine over its area share in flip-flops, and a
  register-file version was not built.
- The proofs of no output loss (24 cycles) and of the compounding read order
  (16 cycles, while a held read takes about 12) are bounded.
- Not run yet: coverage measurement, the layout flow (`make pnr` does not
  exist), hold and fast-corner timing, and the gate-level simulation from X.
