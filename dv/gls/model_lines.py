#!/usr/bin/env python3
"""Check the data beats of the gate-level testbench's RF and IQ lines against the
fixed-point twin of the reference model."""

import argparse
import re
import sys
from pathlib import Path

import numpy as np

sys.path.insert(0, str(Path(__file__).resolve().parents[1] / "model"))

from beamformer import Firing, output_count  # noqa: E402
from fixed_point import exact_line  # noqa: E402
from formats import Build, Descriptor, Settings  # noqa: E402
from test_pattern import MODE_PSEUDO_RANDOM, pattern  # noqa: E402

PROOF = Build("proof", channels=4, beams=2, lanes=2, ring_depth=32)

# The data lines of tb_gls.sv
BASE = 0x0004_0000
STRIDE = 0x100
LINE_BEATS = 8


def window():
    entries = [0] * 64
    for k in range(26, 38):
        entries[k] = 0x1800 + (k - 26) * 0x600
    return entries


def descriptor(slot, angle):
    return Descriptor(line_slot=slot, angle=angle, frame_end=1, beam_spacing=1024,
                      tx_slope=0x8000_0000, range_step=128, start_depth=24, sample_count=32,
                      capture_delay=4, output_lag=32)


def lines():
    rf = Settings(rf_mode=1, gain_shift=3, element_pitch=0x2000_0000, aperture_min=0xFFF,
                  window=window())
    iq = rf.copy()
    iq.rf_mode = 0
    iq.gain_shift = 0
    iq.decimation = 1
    iq.nco_step = 0x1400_0000
    iq.filter_coef = [0x200 + k * 0x500 for k in range(8)]
    return {
        "rf_line": (2, descriptor(5, 7), rf),
        "iq_line": (3, descriptor(6, 9), iq),
    }


def trigger_periods(log):
    periods = {}
    for line in Path(log).read_text().splitlines():
        match = re.match(r"(\w+): trigger of firing (\d+) in period (\d+)$", line)
        if match:
            periods[match.group(1)] = (int(match.group(2)), int(match.group(3)))
    return periods


def read_beats(path):
    beats = {}
    for line in Path(path).read_text().splitlines():
        match = re.match(r"^\d+ ([0-9a-f]{8}) ([0-9a-f]{32}) [0-9a-f]{4}$", line)
        if not match:
            sys.exit(f"model_lines: {path}: not a known beat: {line!r}")
        beats[int(match.group(1), 16)] = int(match.group(2), 16)
    return beats


def pack(in_phase, quadrature, rf_mode):
    """Line data as 128-bit beats, beams of a depth together, little-endian."""
    words = []
    for depth in range(in_phase.shape[0]):
        for beam in range(in_phase.shape[1]):
            if rf_mode:
                words.append((int(in_phase[depth, beam]) & 0xFFFF, 16))
            else:
                words.append(((int(in_phase[depth, beam]) & 0xFFFF)
                              | (int(quadrature[depth, beam]) & 0xFFFF) << 16, 32))
    stream, width = 0, 0
    for value, bits in words:
        stream |= value << width
        width += bits
    count = -(-width // 128)
    return [(stream >> (128 * beat)) & ((1 << 128) - 1) for beat in range(count)]


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("log", help="run.log of the testbench, for the trigger periods")
    parser.add_argument("beats", help="beats.txt of the same run")
    args = parser.parse_args()

    periods = trigger_periods(args.log)
    beats = read_beats(args.beats)
    failed = False
    for name, (index, desc, settings) in lines().items():
        if name not in periods or periods[name][0] != index:
            sys.exit(f"model_lines: no trigger of {name} in {args.log}")
        firing = Firing(index=index, descriptor=desc, settings=settings,
                        trigger_period=periods[name][1])
        frames = firing.last_step_period + 4
        samples = pattern(PROOF.channels, frames, MODE_PSEUDO_RANDOM)
        in_phase, quadrature = exact_line(PROOF, firing, samples)
        expected = pack(in_phase, quadrature, settings.rf_mode)
        if len(expected) != LINE_BEATS or output_count(firing) != in_phase.shape[0]:
            sys.exit(f"model_lines: {name}: the model gives {len(expected)} beats")

        block = BASE + desc.line_slot * STRIDE
        wrong = 0
        for beat, value in enumerate(expected):
            address = block + 16 * (beat + 1)
            if beats.get(address) != value:
                wrong += 1
                got = "none" if address not in beats else f"{beats[address]:032x}"
                print(f"{name} beat {beat} at {address:08x}: {got}, model {value:032x}")
        samples_out = np.concatenate([in_phase.ravel(), quadrature.ravel()])
        print(f"model_lines: {name}: {LINE_BEATS - wrong} of {LINE_BEATS} beats match, "
              f"largest sample {int(np.abs(samples_out).max())}")
        failed |= wrong > 0
    if failed:
        sys.exit("model_lines: data beats differ from the model")


if __name__ == "__main__":
    main()
