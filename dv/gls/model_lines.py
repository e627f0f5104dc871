#!/usr/bin/env python3
"""Check the data beats of the gate-level testbench's lines against the fixed-point twin
of the reference model."""

import argparse
import re
import sys
from pathlib import Path

import numpy as np

sys.path.insert(0, str(Path(__file__).resolve().parents[1] / "model"))

from beamformer import Firing, dc_removal, output_count  # noqa: E402
from fixed_point import exact_line  # noqa: E402
from formats import OUT_MAX, OUT_MIN, SAMPLE_W, Build, Descriptor, Settings  # noqa: E402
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
    """Address and data of every beat, in the order written."""
    beats = []
    for line in Path(path).read_text().splitlines():
        match = re.match(r"^\d+ ([0-9a-f]{8}) ([0-9a-f]{32}) [0-9a-f]{4}$", line)
        if not match:
            sys.exit(f"model_lines: {path}: not a known beat: {line!r}")
        beats.append((int(match.group(1), 16), int(match.group(2), 16)))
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


# The AFE test of tb_gls.sv: two angles of one compounded RF line
AFE_OFFSETS = (300, -250, 420, 150)
AFE_DC_SHIFT = 2
AFE_SLOT = 3
AFE_LINE_BEATS = 4
AFE_ERROR_BEAT = 1
AFE_SIN_THETA = 410


def afe_value(channel, frame):
    """Sample of the AFE test as the testbench drives it, before DC removal."""
    mask = 0xFFFF_FFFF
    value = ((frame & mask) * 0x9E37_79B1 + channel * 0x85EB_CA77) & mask
    value ^= value >> 15
    value = (value * 0x2C1B_3C6D) & mask
    value ^= value >> 12
    if channel == 3 and frame in (6, 11):
        return 2047
    if channel == 3 and frame == 15:
        return -2048
    if channel == 2 and frame in (44, 50):
        return -2048
    return AFE_OFFSETS[channel] + ((value >> 8) & 0xFFFF) % 1201 - 600


def afe_settings():
    entries = [0] * 64
    for k in range(25, 34):
        entries[k] = 0x1800 + (k - 25) * 0x600
    return Settings(rf_mode=1, gain_shift=2, element_pitch=0x0800_0000, aperture_min=0x200,
                    dead_mask=1 << 1, window=entries)


def afe_descriptor(angle, accumulate, frame_end, sin_theta):
    return Descriptor(line_slot=AFE_SLOT, angle=angle, accumulate=accumulate,
                      frame_end=frame_end, beam_spacing=256, tx_slope=0x8000_0000,
                      range_step=128, start_depth=8, sample_count=16, capture_delay=2,
                      output_lag=9, sin_theta=sin_theta)


def compare(name, block, expected, beats):
    wrong = 0
    for beat, value in enumerate(expected):
        address = block + 16 * (beat + 1)
        if beats.get(address) != value:
            wrong += 1
            got = "none" if address not in beats else f"{beats[address]:032x}"
            print(f"{name} beat {beat} at {address:08x}: {got}, model {value:032x}")
    return wrong


def check_lines(periods, beats):
    failed = False
    for name, (index, desc, settings) in lines().items():
        firing = Firing(index=index, descriptor=desc, settings=settings,
                        trigger_period=periods[name][1])
        frames = firing.last_step_period + 4
        samples = pattern(PROOF.channels, frames, MODE_PSEUDO_RANDOM)
        in_phase, quadrature = exact_line(PROOF, firing, samples)
        expected = pack(in_phase, quadrature, settings.rf_mode)
        if len(expected) != LINE_BEATS or output_count(firing) != in_phase.shape[0]:
            sys.exit(f"model_lines: {name}: the model gives {len(expected)} beats")

        wrong = compare(name, BASE + desc.line_slot * STRIDE, expected, dict(beats))
        samples_out = np.concatenate([in_phase.ravel(), quadrature.ravel()])
        print(f"model_lines: {name}: {LINE_BEATS - wrong} of {LINE_BEATS} beats match, "
              f"largest sample {int(np.abs(samples_out).max())}")
        failed |= wrong > 0
    return failed


def check_afe(periods, beats):
    """Angle 0 alone, then angle 1 added onto it, except the beat whose read had SLVERR."""
    settings = afe_settings()
    # Angle 1 accumulates and ends the frame
    firings = [Firing(index=angle, descriptor=afe_descriptor(angle, angle, angle, sin_theta),
                      settings=settings, trigger_period=periods[f"afe_angle{angle}"][1])
               for angle, sin_theta in ((0, 0), (1, AFE_SIN_THETA))]
    frames = firings[-1].last_step_period + 4
    samples = np.array([[afe_value(channel, frame) for frame in range(frames)]
                        for channel in range(PROOF.channels)], dtype=np.int64)
    if samples.min() < -(1 << (SAMPLE_W - 1)) or samples.max() >= 1 << (SAMPLE_W - 1):
        sys.exit("model_lines: an AFE sample is out of range")
    ring = dc_removal(samples, AFE_DC_SHIFT)
    first = exact_line(PROOF, firings[0], ring)[0]
    second = exact_line(PROOF, firings[1], ring)[0]
    total = first + second
    if total.min() < OUT_MIN or total.max() > OUT_MAX:
        sys.exit("model_lines: the compounded line saturates, lower the gain")

    alone = pack(first, None, 1)
    own = pack(second, None, 1)
    summed = pack(total, None, 1)
    compounded = [own[beat] if beat == AFE_ERROR_BEAT else summed[beat]
                  for beat in range(len(summed))]
    block = BASE + AFE_SLOT * STRIDE
    failed = False
    # Both angles write the same block, so each is taken from its own share of the beats
    line_beats = AFE_LINE_BEATS + 1
    for order, (name, expected, values) in enumerate((("afe_angle0", alone, first),
                                                      ("afe_angle1", compounded, total))):
        if len(expected) != AFE_LINE_BEATS:
            sys.exit(f"model_lines: {name}: the model gives {len(expected)} beats")
        own_beats = dict(beats[order * line_beats:(order + 1) * line_beats])
        wrong = compare(name, block, expected, own_beats)
        print(f"model_lines: {name}: {AFE_LINE_BEATS - wrong} of {AFE_LINE_BEATS} beats match, "
              f"largest sample {int(np.abs(values).max())}")
        failed |= wrong > 0
    late = slice(frames // 2, frames)
    print(f"model_lines: afe: channel means of the later frames up to "
          f"{int(np.abs(samples[:, late].mean(axis=1)).max())} at the input and "
          f"{int(np.abs(ring[:, late].mean(axis=1)).max())} after DC removal")
    return failed


TESTS = {"lines": (("rf_line", 2), ("iq_line", 3), check_lines),
         "afe": (("afe_angle0", 0), ("afe_angle1", 1), check_afe)}


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--test", choices=sorted(TESTS), default="lines",
                        help="the testbench's test that wrote the beats")
    parser.add_argument("log", help="run.log of the testbench, for the trigger periods")
    parser.add_argument("beats", help="beats.txt of the same run")
    args = parser.parse_args()

    periods = trigger_periods(args.log)
    beats = read_beats(args.beats)
    *triggers, check = TESTS[args.test]
    for name, index in triggers:
        if name not in periods or periods[name][0] != index:
            sys.exit(f"model_lines: no trigger of {name} in {args.log}")
    if check(periods, beats):
        sys.exit("model_lines: data beats differ from the model")


if __name__ == "__main__":
    main()
