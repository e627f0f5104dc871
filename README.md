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
               +----------+                  |    | descriptors  |          +-----------+
                                             |    +------+-------+                |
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
                          +--------v--------+     +---------------+
                          |  IQ demodulator |---->| output writer |---> AXI4 master
                          +-----------------+     |  FIFO, headers|
                                                  +---------------+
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
| `dv/` | unit testbenches (`dv/unit`), the top-level testbench (`dv/top`), the Python reference model (`dv/model`), macro simulation models |
| `doc/` | interface specification, unit specifications, design review, verification plan (reStructuredText) |
| `syn/` | OpenROAD flow configuration and constraints, Yosys elaboration check |
| `sw/` | register header for software |
| `scripts/` | test runner, generator of the interpolation table, synthesis report reader |

## Build and test

The tools are those of the rtl-flow machine image: Verilator 5.052, slang,
Yosys with read_slang, and Python 3 with NumPy. The test command is

```
make check
```

which runs `make lint` (Verilator -Wall and slang on the large and small
builds), `make elab` (Yosys reads every build and rejects latches,
combinational loops, undriven and multiply driven nets) and `make test` (every
unit and top-level test, in parallel). A single unit test runs with
`make unit UNIT=name`. Tests that are known to fail are listed with their
reason in `dv/known_issues.txt`. They still run and are reported as expected
failures.

Outside CI, `make formal` runs the SymbiYosys proofs on the proof build,
`make formal-sim` runs their concurrent SVA twins in Verilator, and
`make synth SYNTH_BUILD=large` synthesizes a build with the stock OpenROAD
flow in `$FLOW_HOME` and prints its standard-cell count without the RAM
macros.

## What works on main

- The whole chain from the AFE inputs to AXI, in the large and the small
  build: strobe alignment and DC removal, sample rings in SRAM, the focus
  delay generator (per-pair distance trackers with additions only, one shared
  square-root unit for the start depth), 4-tap 16-phase interpolation,
  dynamic apodization with a 64-entry window and a dead-element mask,
  summation, IQ demodulation with decimation by 1, 2, 4 or 8 or RF output,
  line headers, a 768-beat output FIFO and an AXI4 master with 16 write
  bursts outstanding.
- The firing sequencer with 1,024 descriptors, step pacing, a programmable
  range step, firing contexts, shadow settings with SHADOW_COMMIT, and every
  error of the Interface specification except those of compounding.
- The APB4 slave across its own clock domain, the register file, the level
  interrupt and the software header `sw/ubf_regs.h`.

Not built yet: the compounding engine (accumulating firings write their line
as a plain write) and the ingress test-pattern source.

## Measured results

| Figure | Target | Measured | Run by |
|---|---|---|---|
| Delay error, largest | 1/16 sample | 0.0313 sample over 4,822,016 delays | `make unit UNIT=delay_large` |
| Delays within 1/32 sample | at least 99 % | 99.97 % | `make unit UNIT=delay_large` |
| Output signal-to-error, model cases | 60 dB | 64.5 to 76.1 dB on 19 cases, 57.9 dB on `sparse_rf` | `make test` (top-level cases) |
| RF write rate, all channels and beams, 2 us write latency | 600 MB/s, no lost sample | 609.5 MB/s, no lost sample | `make top TEST=throughput CONFIG=large PLUSARGS=+test=throughput` |
| IQ write rate at decimation 1, 2 us write latency | no lost sample | 1,208.8 MB/s, no lost sample | same test |
| Standard cells of the large build | at most 900,000 | about 2,100,000, the sum of per-unit synthesis (64 lanes of 29,012 cells each) | `make synth-unit UNIT=<unit>` for each unit |
| Worst setup slack per unit at 1,667 ps, WC corner, before placement | no negative slack | +277 ps (`ubf_delay_init`), every unit positive | `make synth-unit UNIT=<unit>` |

## Known issues

- `sparse_rf` reaches 57.9 dB, below the 60 dB output target. The RTL matches
  the bit-exact model of the specification. About 0.05 % of delays round to
  the other 1/16 step than the double-precision delay (the delay target
  allows this), and on a line of a few bright points one such channel brings
  the line below 60 dB. The test stays in and is listed in
  `dv/known_issues.txt`.
- Area misses the target by more than a factor of two: about 2.1 million
  standard cells against 900,000. One lane takes 29,012 cells, of which the
  delay engine takes 13,433, the apodization 7,953 and the interpolator
  5,812, against planned shares of about 3,400, 2,000 and 2,500. The figures
  come from per-unit synthesis (Unit synthesis results). `make synth` on the
  whole large build synthesizes every lane apart and did not finish in the
  time available, so no whole-design figure exists yet.
- Timing has been measured per unit before placement only. No full-design
  timing run, hold check or fast-corner check exists yet.
- The formal proofs (`make formal`) and their Verilator twins
  (`make formal-sim`) run outside CI. The output-path proof is bounded at 24
  cycles, and the SHADOW_COMMIT proof at 20.
- Coverage and mutation runs do not exist yet.
