#!/usr/bin/env python3
"""Write the stimulus and the expected line blocks of one top-level case."""

import argparse
import sys
from pathlib import Path

# Keep the source tree free of bytecode caches
sys.dont_write_bytecode = True
sys.path.insert(0, str(Path(__file__).resolve().parent))

from beamformer import dc_removal, load_interp_table  # noqa: E402
from capture import capture_block  # noqa: E402
from capture_cases import CAPTURE_CASES  # noqa: E402
from cases import CASES, pitch_code  # noqa: E402
from compound_cases import COMPOUND_CASES  # noqa: E402
from control_cases import CONTROL_CASES  # noqa: E402
from coverage_cases import COVERAGE_CASES  # noqa: E402
from data_cases import DATA_CASES  # noqa: E402
from doppler_cases import DOPPLER_CASES  # noqa: E402
from doppler_timing_cases import DOPPLER_TIMING_CASES  # noqa: E402
from fixed_point import exact_line  # noqa: E402
from formats import BUILDS, REG_DC_CONTROL, STATUS_BITS  # noqa: E402
from line_block import line_block  # noqa: E402
from random_cases import RANDOM_CASES, write_random_case  # noqa: E402
from sequencer import BEFORE_TIMEBASE, RELEASE_PERIODS, run_sequencer  # noqa: E402
from settings_cases import SETTINGS_CASES  # noqa: E402
from test_pattern import PATTERN_CASES  # noqa: E402


# A timed write must start this many periods before a trigger to be sure it lands first
WRITE_GUARD = 4


def check_timeline(case):
    # Triggers before the timebase runs are in no period, and the testbench pulses them
    # before it starts the strobes
    triggers = [event[0] for event in case.timeline
                if event[1] == "TRIGGER" and event[0] != BEFORE_TIMEBASE]
    if any(event[0] < 0 and (event[1] != "TRIGGER" or event[0] != BEFORE_TIMEBASE)
           for event in case.timeline):
        raise ValueError(f"only a trigger may come before the timebase, in period "
                         f"{BEFORE_TIMEBASE}")
    if any(event[1] == "W" and event[2] == REG_DC_CONTROL for event in case.timeline):
        raise ValueError("the model takes DC_CONTROL from the setup only")
    if len(set(triggers)) != len(triggers):
        raise ValueError("two triggers in one period")
    for event in case.timeline:
        if event[1] == "W" and any(0 <= t - event[0] <= WRITE_GUARD for t in triggers):
            raise ValueError(f"write at period {event[0]} is too close to a trigger")


ALL_CASES = {**CASES, **COMPOUND_CASES, **PATTERN_CASES, **COVERAGE_CASES, **DATA_CASES,
             **CONTROL_CASES, **CAPTURE_CASES, **SETTINGS_CASES, **DOPPLER_CASES,
             **DOPPLER_TIMING_CASES}


def attach_physical(case, firings):
    """Give each firing the probe and the unrounded transmit terms its fields came from."""
    for firing in firings:
        if firing.settings.element_pitch == pitch_code(case.probe):
            firing.probe_pitch = case.probe.pitch
        elif not case.register_pitch:
            raise ValueError(f"firing {firing.index}: ELEMENT_PITCH is not the probe's")
        written = case.descriptors.get(firing.index)
        if written is None or written.words() != firing.descriptor.words():
            raise ValueError(f"firing {firing.index}: descriptor differs from the one written")
        firing.descriptor.physical = written.physical


def generate(name, build_name):
    build = BUILDS[build_name]
    case = ALL_CASES[name](build)
    check_timeline(case)
    outcome = run_sequencer(build, case.setup, case.timeline, case.holds,
                            getattr(case, "busy", None),
                            getattr(case, "release_periods", RELEASE_PERIODS),
                            getattr(case, "header_bounds", None))
    attach_physical(case, outcome.firings)
    samples = case.samples()
    # A test pattern replaces the AFE samples in front of the DC removal
    ring = dc_removal(case.ingress(samples) if hasattr(case, "ingress") else samples,
                      case.dc_shift)
    table = load_interp_table()
    blocks = [capture_block(build, firing, ring) if firing.descriptor.capture
              else line_block(build, firing, ring, table) for firing in outcome.firings]
    if any(block.clipped for block in blocks):
        raise ValueError("an output of the case saturates, lower its gain")
    # Compounded cases turn the firings' lines into what memory holds after each one
    if hasattr(case, "finish"):
        blocks = case.finish(build, outcome, blocks, ring)
    return case, outcome, samples, blocks


def write_blocks(path, blocks, outputs):
    with open(path, "w") as file:
        for block, (in_phase, quadrature) in zip(blocks, outputs):
            if getattr(block, "capture", False):
                block.write(file)
                continue
            file.write(f"BLOCK {block.firing.index} {block.address:08x} {block.beats}\n")
            words = " ".join(f"{word:08x}" for word in block.header)
            masks = " ".join(f"{mask:08x}" for mask in block.mask)
            file.write(f"HEADER {words} {masks}\n")
            depths, beams = in_phase.shape
            for k in range(depths):
                for b in range(beams):
                    file.write(f"S {k} {b} {in_phase[k, b]:.4f} {quadrature[k, b]:.4f}\n")
            file.write("END\n")


def write_case(out, case, outcome, samples, blocks, exact=False):
    out.mkdir(parents=True, exist_ok=True)

    with open(out / "setup.txt", "w") as file:
        for address, data in case.setup:
            file.write(f"W {address:04x} {data:08x}\n")

    with open(out / "timeline.txt", "w") as file:
        for event in sorted(case.timeline, key=lambda item: item[0]):
            if event[1] == "W":
                file.write(f"{event[0]} W {event[2]:04x} {event[3]:08x}\n")
            else:
                slot = f" {event[3]}" if len(event) > 3 else ""
                file.write(f"{event[0]} TRIGGER {event[2]}{slot}\n")

    with open(out / "afe.txt", "w") as file:
        channels, periods = samples.shape
        file.write(f"{channels} {periods}\n")
        codes = samples.T & 0xFFF
        for row in codes:
            file.write(" ".join(f"{value:03x}" for value in row) + "\n")

    write_blocks(out / "expected.txt", blocks, [(b.in_phase, b.quadrature) for b in blocks])

    # Expected STATUS bits and counters after the run, for testbenches that check them
    status = outcome.status
    if any(block.window_error_pairs for block in blocks):
        status |= 1 << STATUS_BITS["WINDOW_ERROR"]
    if blocks:
        status |= 1 << STATUS_BITS["LINE_DONE"]
    with open(out / "status.txt", "w") as file:
        file.write(f"STATUS {status:08x} {0x7FF:08x}\n")
        for name in ("TRIGGER_OVERRUN", "TRIGGER_DISABLED", "DESCRIPTOR_ERROR", "OVERFLOW"):
            file.write(f"COUNT {name} {outcome.counts.get(name, 0)}\n")
    if hasattr(case, "write_extra"):
        case.write_extra(out, blocks, exact)


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--case", required=True, choices=sorted(ALL_CASES) + sorted(RANDOM_CASES))
    parser.add_argument("--build", required=True, choices=sorted(BUILDS))
    parser.add_argument("--out", required=True, type=Path)
    parser.add_argument("--exact", action="store_true",
                        help="also write exact.txt, the outputs of the bit-exact twin")
    args = parser.parse_args()

    if args.case in RANDOM_CASES:
        write_random_case(args.case, BUILDS[args.build], args.out)
        return
    case, outcome, samples, blocks = generate(args.case, args.build)
    write_case(args.out, case, outcome, samples, blocks, args.exact)
    if args.exact and not hasattr(case, "write_extra"):
        ring = dc_removal(samples, case.dc_shift)
        build = BUILDS[args.build]
        write_blocks(args.out / "exact.txt", blocks,
                     [exact_line(build, block.firing, ring) for block in blocks])
    print(f"{args.case} ({args.build}): {len(blocks)} line blocks, {samples.shape[1]} periods")


if __name__ == "__main__":
    main()
