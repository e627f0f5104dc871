#!/usr/bin/env python3
"""Beats and expected filtered beats of the wall filter test, from the filter arithmetic of the Interface specification."""

import random
import sys
from pathlib import Path

HALFWORDS = 8
TAPS_MAX = 4
FRAC = 13
LOW, HIGH = -32768, 32767

# Beat modes of the testbench
RANDOM, STREAM, IDLE, RESET = 0, 1, 2, 3


def filtered(beat):
    """Filtered halfwords and the saturated flag of one beat."""
    taps = beat["taps"]
    out = []
    saturated = False
    for h in range(HALFWORDS):
        total = beat["coef"][0] * beat["data"][0][h]
        for j in range(1, taps):
            if beat["counts"] >> (j - 1) & 1:
                total += beat["coef"][j] * beat["data"][j][h]
        assert -(1 << 33) <= total < (1 << 33)
        y = (total + (1 << (FRAC - 1))) // (1 << FRAC)
        if y < LOW or y > HIGH:
            saturated = True
            y = min(max(y, LOW), HIGH)
        out.append(y)
        STATS.see(taps, total, beat["mode"] != RESET)
    return out, saturated


class Stats:
    """Cases the beats must reach, counted on the beats that are checked."""

    def __init__(self):
        self.counts = {}
        self.low = 0
        self.high = 0

    def bump(self, key):
        self.counts[key] = self.counts.get(key, 0) + 1

    def see(self, taps, total, checked):
        if not checked:
            return
        self.low = min(self.low, total)
        self.high = max(self.high, total)
        y = (total + (1 << (FRAC - 1))) // (1 << FRAC)
        if y > HIGH:
            self.bump(("clip high", taps))
        if y < LOW:
            self.bump(("clip low", taps))
        if LOW <= y <= HIGH:
            self.bump(("in range", taps))
        # Ties and their neighbours, on either sign of the sum
        remainder = (total + (1 << (FRAC - 1))) % (1 << FRAC)
        sign = "negative" if total < 0 else "positive"
        if remainder == 0:
            self.bump(("tie", sign))
        elif remainder == 1:
            self.bump(("tie plus one", sign))
        elif remainder == (1 << FRAC) - 1:
            self.bump(("tie minus one", sign))


STATS = Stats()


def signed16(rng):
    return rng.randint(LOW, HIGH)


def scaled16(rng, shift):
    return signed16(rng) >> shift


def new_beat(rng, mode, taps, counts=None, coef=None, data=None):
    """A beat with random fields wherever none are given. Most random beats are
    scaled down so that their sums stay in range. Terms at or past T get random
    coefficients and history too, which the filter must ignore."""
    coef_shift = rng.choice((0, 1, 2, 3))
    data_shift = rng.choice((0, 1, 2, 3, 4, 6)) if rng.random() < 0.8 else 0
    beat = {
        "mode": mode,
        "taps": taps,
        "counts": rng.randrange(8) if counts is None else counts,
        "coef": coef if coef is not None else [scaled16(rng, coef_shift) for _ in range(TAPS_MAX)],
        "data": data if data is not None else [[scaled16(rng, data_shift) for _ in range(HALFWORDS)]
                                               for _ in range(TAPS_MAX)],
    }
    if beat["mode"] != RESET:
        STATS.bump(("counts", taps, beat["counts"] & ((1 << (taps - 1)) - 1)))
        STATS.bump(("mode", mode))
    return beat


def tie_beat(rng, mode, taps, counts):
    """Each halfword's x_0 is chosen, with h_0 = 1 (2^-13), so that S + 4096 is a
    multiple of 8192 or one away from it."""
    coef = [1] + [signed16(rng) >> rng.randrange(4, 12) for _ in range(TAPS_MAX - 1)]
    data = [[0] * HALFWORDS] + [[signed16(rng) for _ in range(HALFWORDS)] for _ in range(TAPS_MAX - 1)]
    for h in range(HALFWORDS):
        rest = sum(coef[j] * data[j][h] for j in range(1, taps) if counts >> (j - 1) & 1)
        offset = rng.choice((-1, 0, 1))
        multiple = rng.randint(-3, 3)
        x0 = multiple * (1 << FRAC) - (1 << (FRAC - 1)) + offset - rest
        # Keep x_0 in range by moving to another multiple
        while x0 > HIGH:
            x0 -= 1 << FRAC
        while x0 < LOW:
            x0 += 1 << FRAC
        data[0][h] = x0
    return new_beat(rng, mode, taps, counts, coef, data)


def extreme_beats(rng, mode):
    """Full-scale coefficients and samples, which clip both ways and take the sum
    to the ends of its range."""
    beats = []
    for taps in (2, 3, 4):
        counts = (1 << (taps - 1)) - 1
        for coef_value, data_value in ((LOW, LOW), (LOW, HIGH), (HIGH, HIGH), (HIGH, LOW)):
            coef = [coef_value] * TAPS_MAX
            data = [[data_value] * HALFWORDS for _ in range(TAPS_MAX)]
            beats.append(new_beat(rng, mode, taps, counts, coef, data))
        # Mixed extremes, and a halfword per sign that just clips or just stays in range
        coef = [rng.choice((LOW, HIGH, 8192, -8192, 0)) for _ in range(TAPS_MAX)]
        data = [[rng.choice((LOW, HIGH, 0, 1, -1)) for _ in range(HALFWORDS)] for _ in range(TAPS_MAX)]
        beats.append(new_beat(rng, mode, taps, counts, coef, data))
        coef = [8192] + [0] * (TAPS_MAX - 1)
        data = [[HIGH, LOW, 0, -1, 1, 16384, -16384, 12345]] + [[signed16(rng) for _ in range(HALFWORDS)]
                                                               for _ in range(TAPS_MAX - 1)]
        beats.append(new_beat(rng, mode, taps, counts, coef, data))
        coef = [16384, 16384] + [0] * (TAPS_MAX - 2)
        data = [[16384, -16384, 16383, -16385, 16383, -16384, 0, 0]] * TAPS_MAX
        beats.append(new_beat(rng, mode, taps, counts, coef, data))
    return beats


def make_case(seed):
    rng = random.Random(seed)
    beats = []

    # Every T and every term_counts pattern, with random gaps and backpressure
    for taps in (2, 3, 4):
        for counts in range(8):
            beats.append(new_beat(rng, RANDOM, taps, counts))

    # Throughput: a clean start, then back-to-back beats of one T, then of mixed T
    for taps in (2, 3, 4):
        beats.append(new_beat(rng, IDLE, taps))
        beats.extend(new_beat(rng, STREAM, taps) for _ in range(8))
    beats.append(new_beat(rng, IDLE, 4))
    beats.extend(new_beat(rng, STREAM, rng.choice((2, 3, 4))) for _ in range(12))

    # Extremes and rounding ties, streamed and under backpressure
    for mode in (STREAM, RANDOM):
        beats.append(new_beat(rng, IDLE, 3))
        beats.extend(extreme_beats(rng, mode))
        for taps in (2, 3, 4):
            for counts in range(8):
                beats.append(tie_beat(rng, mode, taps, counts))

    # Resets in mid-beat, each followed by a beat in the first cycle after reset
    for taps in (2, 3, 4, 2, 3, 4):
        beats.extend(new_beat(rng, RANDOM, rng.choice((2, 3, 4))) for _ in range(3))
        beats.append(new_beat(rng, RESET, taps))
        beats.append(new_beat(rng, RANDOM, taps))

    # Long random run
    for _ in range(400):
        beats.append(new_beat(rng, RANDOM, rng.choice((2, 3, 4))))
        if rng.random() < 0.05:
            beats.append(tie_beat(rng, RANDOM, rng.choice((2, 3, 4)), rng.randrange(8)))
    return beats


def check_stats():
    """The stimulus must reach every case that the test claims."""
    missing = []
    for taps in (2, 3, 4):
        for counts in range(1 << (taps - 1)):
            if ("counts", taps, counts) not in STATS.counts:
                missing.append(f"term_counts {counts:03b} at T = {taps}")
        for clip in ("clip high", "clip low"):
            if STATS.counts.get((clip, taps), 0) < 4:
                missing.append(f"{clip} at T = {taps}")
        if STATS.counts.get(("in range", taps), 0) < 1000:
            missing.append(f"halfwords in range at T = {taps}")
    for tie in ("tie", "tie plus one", "tie minus one"):
        for sign in ("positive", "negative"):
            if STATS.counts.get((tie, sign), 0) < 20:
                missing.append(f"{tie}, {sign} sum")
    # The largest sums: 4 x (-32768)^2 and 4 x (-32768) x 32767
    if STATS.high != 4 << 30 or STATS.low != -4 * 32768 * 32767:
        missing.append(f"sum range {STATS.low} to {STATS.high}")
    for key in sorted(STATS.counts, key=str):
        print(f"{key}: {STATS.counts[key]}")
    print(f"sum range {STATS.low} to {STATS.high}")
    if missing:
        sys.exit("stimulus misses: " + "; ".join(missing))


def hex128(halfwords):
    return "".join(f"{value & 0xFFFF:04x}" for value in reversed(halfwords))


def main():
    build_dir = Path(sys.argv[1])
    build_dir.mkdir(parents=True, exist_ok=True)
    beats = make_case(11)
    lines = []
    for beat in beats:
        out, saturated = filtered(beat)
        fields = [beat["mode"], beat["taps"], beat["counts"]]
        fields += [f"{c & 0xFFFF:04x}" for c in beat["coef"]]
        fields += [hex128(beat["data"][j]) for j in range(TAPS_MAX)]
        fields += [hex128(out), int(saturated)]
        lines.append(" ".join(str(field) for field in fields))
    check_stats()
    (build_dir / "beats.txt").write_text("\n".join(lines) + "\n")
    print(f"{len(lines)} beats")


if __name__ == "__main__":
    main()
