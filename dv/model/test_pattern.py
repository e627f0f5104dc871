"""Ingress test pattern and the cases that run it through the chain."""

from dataclasses import dataclass, field

import numpy as np

from beamformer import Firing, apodization, delays, quantize_delay, step_chunks
from cases import (FIRST_TRIGGER, PROBE, FocusedTransmit, Scatterers, _finish, _single,
                   base_settings, begin, beam_line, enable, focused_descriptor)
from compound import CompoundCase
from formats import (BUILDS, CTRL_ENABLE, CTRL_SHADOW_COMMIT, REG_CTRL, REG_DEAD_MASK, SAMPLE_W,
                     to_signed)
from sequencer import run_sequencer

REG_TEST_PATTERN = 0x0E0
REG_TEST_PATTERN_INTERVAL = 0x0E4

MODE_AFE = 0
MODE_CONSTANT = 1
MODE_RAMP = 2
MODE_PSEUDO_RANDOM = 3
MODE_IMPULSE = 4

SAMPLE_MASK = (1 << SAMPLE_W) - 1
LFSR_PERIOD = 1365
FRAME_WRAP = 1 << 16

# Frames 0 and 1 after reset carry AFE samples, whatever the registers say
FIRST_PATTERN_FRAME = 2

# A timed TEST_PATTERN write crosses the APB bridge within a few periods and reaches the
# frames two periods later, so no firing may read the frames this close after the write.
SWITCH_SETTLE = 12


def lfsr_step(state):
    feedback = ((state >> 11) ^ (state >> 5) ^ (state >> 3) ^ state) & 1
    return ((state << 1) & SAMPLE_MASK) | feedback


def lfsr_states(channels, frames):
    """Generator state of every channel in frames 0 .. frames - 1."""
    states = np.zeros((channels, frames), dtype=np.int64)
    seeds = 0x800 + np.arange(channels, dtype=np.int64)
    state = seeds
    for k in range(frames):
        if k % FRAME_WRAP == 0:
            state = seeds
        else:
            for _ in range(SAMPLE_W):
                state = lfsr_step(state)
        states[:, k] = state
    return states


def pattern(channels, frames, mode, value=0, interval=0):
    """Pattern sample p(c, k) of every channel and frame, signed."""
    k = np.arange(frames, dtype=np.int64)[None, :] % FRAME_WRAP
    c = np.arange(channels, dtype=np.int64)[:, None]
    value = to_signed(value, SAMPLE_W)
    interval = interval or FRAME_WRAP
    if mode == MODE_CONSTANT:
        codes = np.full((channels, frames), value & SAMPLE_MASK)
    elif mode == MODE_RAMP:
        codes = (k + c) % 4096 + 0 * c
    elif mode == MODE_PSEUDO_RANDOM:
        codes = lfsr_states(channels, frames)
    elif mode == MODE_IMPULSE:
        codes = np.where(k % interval == 0, value & SAMPLE_MASK, 0) + 0 * c
    else:
        return None
    codes = np.broadcast_to(codes, (channels, frames)).astype(np.int64)
    return np.where(codes >= 1 << (SAMPLE_W - 1), codes - (1 << SAMPLE_W), codes)


@dataclass
class PatternCase(CompoundCase):
    """A case whose rings see the test pattern in place of the AFE samples.

    The pattern registers of the setup hold from FIRST_PATTERN_FRAME on. Each entry of
    `switches` is a timed TEST_PATTERN write (period, mode, value), which the model applies
    from SWITCH_SETTLE frames after its period.
    """

    mode: int = MODE_AFE
    value: int = 0
    interval: int = 0
    switches: list = field(default_factory=list)

    def program_pattern(self):
        self.write(REG_TEST_PATTERN_INTERVAL, self.interval)
        self.write(REG_TEST_PATTERN, self.mode | (self.value & SAMPLE_MASK) << 16)

    def switch(self, period, mode, value=0):
        self.write(REG_TEST_PATTERN, mode | (value & SAMPLE_MASK) << 16, period)
        self.switches.append((period, mode, value))

    def segments(self, frames):
        """(first frame, last frame + 1, mode, value) of every stretch of one setting."""
        starts = [(FIRST_PATTERN_FRAME, self.mode, self.value)]
        starts += [(period + SWITCH_SETTLE, mode, value)
                   for period, mode, value in sorted(self.switches)]
        ends = [first for first, _, _ in starts[1:]] + [frames]
        return [(first, end, mode, value) for (first, mode, value), end in zip(starts, ends)]

    def ingress(self, samples):
        channels, frames = samples.shape
        ring = samples.copy()
        for first, end, mode, value in self.segments(frames):
            replaced = pattern(channels, end, mode, value, self.interval)
            if replaced is not None:
                ring[:, first:end] = replaced[:, first:end]
        return ring

    def finish(self, build, outcome, blocks, ring):
        for period, _, _ in self.switches:
            for firing in outcome.firings:
                low, high = read_frames(build, firing)
                if low <= period + SWITCH_SETTLE and period <= high:
                    raise ValueError(f"firing {firing.index} reads frames {low} to {high}, "
                                     f"which the pattern write at {period} can reach")
        return super().finish(build, outcome, blocks, ring)


def read_frames(build, firing):
    """First and last frame that a weighted tap of the firing reads."""
    low, high = None, None
    for steps in step_chunks(firing.descriptor.sample_count):
        read, _ = quantize_delay(delays(build, firing, steps))
        weighted = apodization(build, firing, steps) != 0
        if not weighted.any():
            continue
        first_tap = firing.capture_index + read[weighted] - 1
        low = int(first_tap.min()) if low is None else min(low, int(first_tap.min()))
        high = int(first_tap.max()) + 3 if high is None else max(high, int(first_tap.max()) + 3)
    return low, high


def _pattern_line(build, settings, mode, value=0, interval=0, seed=61, speckle_seed=60,
                  n0=300, count=384):
    """A focused line whose rings carry the pattern from the setup on.

    The AFE still carries speckle echoes, which must not reach the rings.
    """
    rng = np.random.default_rng(speckle_seed)
    scatterers = Scatterers.speckle(rng, 2000, (-100.0, 100.0), (150.0, 450.0))
    transmit = FocusedTransmit(0.0, 300.0, fire=16.0)
    line, _ = _single(build, settings, transmit, scatterers, n0, count)
    case = PatternCase(build, seed=seed, mode=mode, value=value, interval=interval)
    case.__dict__.update({name: value for name, value in line.__dict__.items()
                          if name != "seed"})
    # The pattern goes in before ENABLE, the last setup write
    enable_write = case.setup.pop()
    case.program_pattern()
    case.setup.append(enable_write)
    assert case.timeline[0][0] == FIRST_TRIGGER
    return case


def pattern_impulse(build):
    """The impulse pattern through a focused IQ line, with one dead element."""
    settings = base_settings(decimation=0, gain_shift=3, dead_mask=1 << (build.channels // 2 + 5))
    return _pattern_line(build, settings, MODE_IMPULSE, value=-1500, interval=48)


def pattern_constant(build):
    """A negative constant on every channel through an RF line, the sum of the weights."""
    settings = base_settings(rf_mode=1, gain_shift=5, f_number=2.0)
    return _pattern_line(build, settings, MODE_CONSTANT, value=-700, seed=62, speckle_seed=63)


def pattern_ramp(build):
    """The ramp through a deep RF line, which reads the frames where every channel wraps
    from 2047 to -2048 (frames 1921 to 2048)."""
    settings = base_settings(rf_mode=1, gain_shift=6, f_number=2.0)
    return _pattern_line(build, settings, MODE_RAMP, seed=64, speckle_seed=65, n0=1300,
                         count=600)


def pattern_pseudo_random(build):
    """The generators' noise through a focused IQ line at decimation 2."""
    settings = base_settings(decimation=1, gain_shift=3)
    return _pattern_line(build, settings, MODE_PSEUDO_RANDOM, seed=66, speckle_seed=67)


def pattern_switch(build):
    """Five firings with the pattern switched between them.

    TEST_PATTERN is live, so each write reaches the next firing whether or not a
    SHADOW_COMMIT follows it. The commits carry a dead element in and out, so they are
    seen as well. Firings 0, 2 and 4 see the AFE, 1 the generators and 3 the impulse.
    """
    settings = base_settings(decimation=1, gain_shift=3)
    dead = settings.copy()
    dead.dead_mask = 1 << (build.channels // 2 + 3)
    rng = np.random.default_rng(68)
    scatterers = Scatterers.speckle(rng, 2000, (-100.0, 100.0), (150.0, 450.0))
    scatterers += Scatterers.points([(0.0, 250.0), (8.0, 380.0)])
    transmit = FocusedTransmit(0.0, 300.0, fire=16.0)

    case = PatternCase(build, seed=69, mode=MODE_AFE, interval=48)
    begin(case, settings)
    case.program_pattern()
    spacing = PROBE.pitch / 2
    x0 = beam_line(build, 0.0, spacing)

    # (pattern, set committed before the pattern write, set committed after it)
    plan = [None,
            (MODE_PSEUDO_RANDOM, None, None),
            (MODE_AFE, None, dead),
            (MODE_IMPULSE, settings, None),
            (MODE_AFE, None, None)]
    live = settings
    period = FIRST_TRIGGER
    for index, step in enumerate(plan):
        if step is not None:
            mode, before, after = step
            when = period + 6
            if before is not None:
                when = _commit(case, before, when)
                live = before
            case.switch(when, mode, -1500 if mode == MODE_IMPULSE else 0)
            when += 4
            if after is not None:
                when = _commit(case, after, when)
                live = after
            period = when + 30
        descriptor = focused_descriptor(build, live, transmit, x0, spacing, 300, 256,
                                        line_slot=index, trigger=period)
        case.write_descriptor(index, descriptor)
        if index == 0:
            enable(case)
        case.trigger(period, index, transmit)
        period = Firing(index, descriptor, live, period).last_step_period
    case.scatterers = scatterers
    return _finish(case, period)


def _commit(case, settings, period):
    """Timed DEAD_MASK writes and SHADOW_COMMIT. Returns the period after the last."""
    for word in range(case.build.channels // 32):
        case.write(REG_DEAD_MASK + 4 * word, (settings.dead_mask >> (32 * word)) & 0xFFFF_FFFF,
                   period)
        period += 4
    case.write(REG_CTRL, CTRL_ENABLE | CTRL_SHADOW_COMMIT, period)
    return period + 4


PATTERN_CASES = {
    "pattern_impulse": pattern_impulse,
    "pattern_constant": pattern_constant,
    "pattern_ramp": pattern_ramp,
    "pattern_pseudo_random": pattern_pseudo_random,
    "pattern_switch": pattern_switch,
}


def self_check(check):
    """The pattern against the examples of the Ingress specification."""
    states = lfsr_states(6, LFSR_PERIOD + 3)
    check(states[0, 0] == 0x800 and states[5, 0] == 0x805, "test pattern: generator seeds")
    check((states[:, 1:3] == states[:, LFSR_PERIOD + 1:LFSR_PERIOD + 3]).all()
          and len(set(states[0, 1:LFSR_PERIOD + 1])) == LFSR_PERIOD,
          "test pattern: generator repeats after 1,365 frames")
    impulse = pattern(1, FRAME_WRAP + 1000, MODE_IMPULSE, 0x7FF, 1000)[0]
    hits = list(np.flatnonzero(impulse))
    check(hits[:2] == [0, 1000] and hits[-2:] == [65000, 65536] and len(hits) == 67,
          "test pattern: impulse interval wraps with the frame index")
    ramp = pattern(3, 2050, MODE_RAMP)
    check(ramp[2, 2045] == 2047 and ramp[2, 2046] == -2048, "test pattern: ramp wraps at 2047")
    check((pattern(2, 4, MODE_CONSTANT, 0xF00) == -256).all()
          and pattern(1, 4, 6) is None, "test pattern: constant value and unused modes")

    state = 0x803
    scalar = [state]
    for _ in range(20):
        for _ in range(SAMPLE_W):
            state = lfsr_step(state)
        scalar.append(state)
    check(list(lfsr_states(4, 21)[3]) == scalar, "test pattern: generators stepped per channel")

    # Each firing of the switching case must read frames of one source only
    build = BUILDS["large"]
    case = pattern_switch(build)
    outcome = run_sequencer(build, case.setup, case.timeline)
    segments = case.segments(case.periods)
    sources = []
    for firing in outcome.firings:
        low, high = read_frames(build, firing)
        inside = [mode for first, end, mode, _ in segments if first <= low and high < end]
        sources.append(inside[0] if inside else None)
    check(sources == [MODE_AFE, MODE_PSEUDO_RANDOM, MODE_AFE, MODE_IMPULSE, MODE_AFE]
          and [f.settings.dead_mask != 0 for f in outcome.firings]
          == [False, False, True, False, False],
          "test pattern: switched between firings, with and without SHADOW_COMMIT")
