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
reason in `dv/known_issues.txt`; they still run, and are reported as expected
failures.

## Status

This section is filled in from what runs on main.
