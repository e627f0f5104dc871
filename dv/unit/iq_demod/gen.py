#!/usr/bin/env python3
"""Stimulus and expected outputs of the IQ demodulator test, from a model of the specified arithmetic."""

import math
import random
import sys
from pathlib import Path

SLOTS = 16
CONTEXTS = 4
TAPS = 16
BUILDS = {
    "large": {"beams": 8, "channels": 128},
    "small": {"beams": 4, "channels": 64},
    "proof": {"beams": 2, "channels": 4},
}
LANE_OUT_W = 18


def sine(k):
    return math.floor(32767 * math.sin(2 * math.pi * k / 1024) + 0.5)


def cosine(k):
    return math.floor(32767 * math.cos(2 * math.pi * k / 1024) + 0.5)


def saturate16(value):
    return max(-32768, min(32767, value))


def round_shift(value, shift):
    """floor(value / 2**shift + 1/2)"""
    return (value + (1 << (shift - 1))) >> shift


class Line:
    def __init__(self, ctx, start, count, rf, decimation, gain, nco, coefs):
        self.ctx = ctx
        self.start = start
        self.count = count
        self.rf = rf
        self.decimation = decimation
        self.gain = gain
        self.nco = nco
        self.coefs = coefs


class Extremes:
    """Smallest and largest mixer output, symmetric pair sum and filter sum seen by the model."""

    def __init__(self):
        self.low = {"mixer": 0, "pair": 0, "filter": 0}
        self.high = dict(self.low)

    def see(self, name, value):
        self.low[name] = min(self.low[name], value)
        self.high[name] = max(self.high[name], value)


EXTREMES = Extremes()


def model_line(line, beams, sums, errors):
    """Expected outputs of one line and the step of each: sums[j][b] beam sums, errors[j][b] flags."""
    factor = 1 << line.decimation
    window = any(any(step) for step in errors)
    last_out = ((line.count - 1) // factor) * factor
    taps = [line.coefs[min(t, TAPS - 1 - t)] for t in range(TAPS)]
    history = [[[0] * TAPS for _ in range(2)] for _ in range(beams)]
    outputs = []
    held = [None] * beams
    for j in range(line.count):
        n = line.start + j
        phase = (n * line.nco) % (1 << 32)
        k = ((phase + (1 << 21)) >> 22) % 1024
        c, minus_s = cosine(k), -sine(k)
        for b in range(beams):
            x = sums[j][b]
            if line.rf:
                value = saturate16(round_shift(x << 15, 15 + line.gain))
                data = value & 0xFFFF
            else:
                parts = []
                for q, factor_c in enumerate((c, minus_s)):
                    mixed = round_shift(x * factor_c, 15)
                    history[b][q] = [mixed] + history[b][q][:-1]
                    acc = sum(h * m for h, m in zip(taps, history[b][q]))
                    EXTREMES.see("mixer", mixed)
                    for t in range(TAPS // 2):
                        EXTREMES.see("pair", history[b][q][t] + history[b][q][TAPS - 1 - t])
                    EXTREMES.see("filter", acc)
                    parts.append(saturate16(round_shift(acc, 15 + line.gain)) & 0xFFFF)
                data = (parts[1] << 16) | parts[0]
            if line.rf:
                outputs.append((b, j == 0, j == line.count - 1, line.ctx,
                                window if j == line.count - 1 else False, data, j))
            elif j % factor == 0:
                if j == last_out and j != line.count - 1:
                    held[b] = (j == 0, data)
                else:
                    outputs.append((b, j == 0, j == last_out, line.ctx, window and j == last_out, data, j))
            elif j == line.count - 1:
                first, data_held = held[b]
                outputs.append((b, first, True, line.ctx, window, data_held, j))
    return outputs


def lowpass(cutoff):
    """Hamming-windowed sinc low pass in Q1.15, its eight unique coefficients."""
    coefs = []
    for t in range(8):
        m = t - 7.5
        value = 2 * cutoff * (math.sin(2 * math.pi * cutoff * m) / (2 * math.pi * cutoff * m))
        value *= 0.54 - 0.46 * math.cos(2 * math.pi * t / 15)
        # A little below unit gain, so the coefficients stay inside Q1.15
        coefs.append(int(round(value * 32768 * 0.98)))
    return coefs


def make_case(build, seed):
    rng = random.Random(seed)
    beams = BUILDS[build]["beams"]
    limit = (1 << (LANE_OUT_W - 1)) * BUILDS[build]["channels"]
    stimulus = []
    expected = []
    tone_checks = []
    ctx = 0

    def add_line(line, sums, errors, gaps, reset_after=None):
        nonlocal ctx
        last_step = line.count - 1 if reset_after is None else reset_after
        assert all(-limit <= v < limit for step in sums for v in step), "beam sum out of range"
        stimulus.append("L %d %d %d %d %d %d %d %s" % (
            line.ctx, line.start, line.count, line.rf, line.decimation, line.gain, line.nco,
            " ".join(str(c & 0xFFFF) for c in line.coefs)))
        for j in range(last_step + 1):
            mask = sum(1 << b for b in range(beams) if errors[j][b])
            stimulus.append("S %d %d %d %d %d %d %s" % (
                j, j == 0, j == line.count - 1, line.ctx, gaps[j], mask,
                " ".join(str(v & ((1 << 32) - 1)) for v in sums[j])))
        outputs = [item[:6] for item in model_line(line, beams, sums, errors) if item[6] <= last_step]
        expected.extend("O %d %d %d %d %d %08x" % item for item in outputs)
        if reset_after is not None:
            stimulus.append("R %d" % rng.randint(0, 30))
            expected.append("X")
        stimulus.append("G %d" % rng.randint(2, 5))
        ctx = (ctx + 1) % CONTEXTS
        return outputs

    # Tone at the centre frequency, every decimation, checked against the analytic baseband
    for decimation in range(4):
        nco = int(0.19 * (1 << 32))
        start, count = rng.randint(0, 300), rng.randint(60, 140)
        amplitude = 1 << 18
        phases = [rng.uniform(0, 2 * math.pi) for _ in range(beams)]
        sums = [[int(round(amplitude * math.cos(2 * math.pi * nco / 2**32 * (start + j) + phases[b])))
                 for b in range(beams)] for j in range(count)]
        coefs = lowpass(0.06)
        line = Line(ctx, start, count, 0, decimation, 4, nco, coefs)
        errors = [[False] * beams for _ in range(count)]
        outputs = add_line(line, sums, errors, [0] * count)
        dc_gain = 2 * sum(coefs) / 32768
        for b, _, _, _, _, data in outputs[-beams:]:
            i = data & 0xFFFF
            q = data >> 16
            i = i - 65536 if i >= 32768 else i
            q = q - 65536 if q >= 32768 else q
            expect = amplitude / 2 * dc_gain / 2**line.gain
            tone_checks.append((abs(complex(i, q)), expect, math.atan2(q, i), phases[b]))

    # Random lines: decimation, RF mode, gaps, window errors, line start clearing
    for _ in range(40):
        rf = rng.random() < 0.3
        decimation = rng.randint(0, 3)
        count = rng.choice([1, 2, 3, 5, 7, 8, 9, 15, 16, 17, rng.randint(1, 70)])
        start = rng.randint(0, 16383 - count)
        gain = rng.randint(0, 15)
        nco = rng.getrandbits(32)
        coefs = [rng.randint(-32768, 32767) for _ in range(8)]
        scale = rng.choice([1 << 8, 1 << 14, 1 << 20, limit])
        sums = [[max(-limit, min(limit - 1, rng.randint(-scale, scale))) for _ in range(beams)]
                for _ in range(count)]
        errors = [[rng.random() < 0.01 for _ in range(beams)] for _ in range(count)]
        if rng.random() < 0.3:
            errors[-1][rng.randrange(beams)] = True
        gaps = [rng.choice([0, 0, 0, 1, 2]) for _ in range(count)]
        add_line(Line(ctx, start, count, int(rf), decimation, gain, nco, coefs), sums, errors, gaps)

    # Lines cut by a reset a few cycles after one of their steps
    for _ in range(4):
        count = rng.randint(10, 40)
        sums = [[rng.randint(-limit, limit - 1) for _ in range(beams)] for _ in range(count)]
        errors = [[False] * beams for _ in range(count)]
        line = Line(ctx, 0, count, rng.randint(0, 1), rng.randint(0, 3), 2, rng.getrandbits(32),
                    [rng.randint(-4096, 4096) for _ in range(8)])
        add_line(line, sums, errors, [0] * count, reset_after=rng.randint(1, count - 2))

    # Full-scale sums held for a whole filter length take the mixer output, the
    # pair sums and the filter sum to the ends of their ranges. Depths 16383 to
    # 16398 at an NCO step of 2^17 all sit at k = 512, where the cosine is -32767.
    for start, nco in ((0, 0), (16383, 1 << 17)):
        for coef in (-32768, 32767):
            count = 16
            sums = [[-limit] * beams for _ in range(count)]
            errors = [[False] * beams for _ in range(count)]
            add_line(Line(ctx, start, count, 0, 0, 15, nco, [coef] * 8), sums, errors, [0] * count)

    # Extreme sums with no gain shift saturate in both modes
    for rf in (0, 1):
        count = 24
        sums = [[(limit - 1) if (j // 3) % 2 else -limit for _ in range(beams)] for j in range(count)]
        errors = [[False] * beams for _ in range(count)]
        add_line(Line(ctx, 0, count, rf, 0, 0, 1 << 30, [32767] * 8), sums, errors, [0] * count)

    stimulus.append("E")
    return stimulus, expected, tone_checks


def check_extremes(build):
    """The stimulus must take every datapath width of the design to both ends of its range."""
    limit = (1 << (LANE_OUT_W - 1)) * BUILDS[build]["channels"]
    mixer_high = round_shift(limit * 32767, 15)
    mixer_low = round_shift(-limit * 32767, 15)
    bounds = {
        "mixer": (mixer_low, mixer_high),
        "pair": (2 * mixer_low, 2 * mixer_high),
        "filter": (16 * mixer_high * -32768, 16 * mixer_low * -32768),
    }
    for name, (low, high) in bounds.items():
        print(f"{build}: {name} range {EXTREMES.low[name]} to {EXTREMES.high[name]}, "
              f"bounds {low} to {high}")
        if EXTREMES.low[name] != low or EXTREMES.high[name] != high:
            sys.exit(f"{build}: the {name} range does not reach its bounds")


def main():
    build_dir = Path(sys.argv[1])
    build_dir.mkdir(parents=True, exist_ok=True)
    for build, seed in (("large", 101), ("small", 303), ("proof", 202)):
        global EXTREMES
        EXTREMES = Extremes()
        stimulus, expected, tone_checks = make_case(build, seed)
        check_extremes(build)
        # The model itself must demodulate a tone to its analytic amplitude and phase.
        for magnitude, expect, angle, phase in tone_checks:
            if abs(magnitude - expect) > 0.02 * expect:
                sys.exit(f"model tone magnitude {magnitude:.1f}, expected {expect:.1f}")
            error = (angle - phase + math.pi) % (2 * math.pi) - math.pi
            if abs(error) > 0.05:
                sys.exit(f"model tone phase off by {error:.3f} rad")
        (build_dir / f"stimulus_{build}.txt").write_text("\n".join(stimulus) + "\n")
        (build_dir / f"expected_{build}.txt").write_text("\n".join(expected) + "\n")


if __name__ == "__main__":
    main()
