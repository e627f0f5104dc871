"""Ingress test pattern and the case that runs its impulse through the chain."""

from dataclasses import dataclass

import numpy as np

from cases import FIRST_TRIGGER, FocusedTransmit, Scatterers, _single, base_settings
from compound import CompoundCase
from formats import SAMPLE_W, to_signed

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


def lfsr_step(state):
    feedback = ((state >> 11) ^ (state >> 5) ^ (state >> 3) ^ state) & 1
    return ((state << 1) & SAMPLE_MASK) | feedback


def lfsr_states(channels, frames):
    """Generator state of every channel in frames 0 .. frames - 1."""
    states = np.zeros((channels, frames), dtype=np.int64)
    for c in range(channels):
        state = 0
        for k in range(frames):
            if k % FRAME_WRAP == 0:
                state = 0x800 + c
            else:
                for _ in range(SAMPLE_W):
                    state = lfsr_step(state)
            states[c, k] = state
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

    The pattern registers are written in the setup, before the timebase starts,
    so every frame from FIRST_PATTERN_FRAME on carries the pattern.
    """

    mode: int = MODE_AFE
    value: int = 0
    interval: int = 0

    def program_pattern(self):
        self.write(REG_TEST_PATTERN_INTERVAL, self.interval)
        self.write(REG_TEST_PATTERN, self.mode | (self.value & SAMPLE_MASK) << 16)

    def ingress(self, samples):
        replaced = pattern(samples.shape[0], samples.shape[1], self.mode, self.value,
                           self.interval)
        if replaced is None:
            return samples
        ring = replaced.copy()
        ring[:, :FIRST_PATTERN_FRAME] = samples[:, :FIRST_PATTERN_FRAME]
        return ring


def pattern_impulse(build):
    """The impulse pattern through a focused IQ line, with one dead element.

    The AFE still carries speckle echoes, which must not reach the rings.
    """
    settings = base_settings(decimation=0, gain_shift=3, dead_mask=1 << (build.channels // 2 + 5))
    rng = np.random.default_rng(60)
    scatterers = Scatterers.speckle(rng, 2000, (-100.0, 100.0), (150.0, 450.0))
    transmit = FocusedTransmit(0.0, 300.0, fire=16.0)
    line, _ = _single(build, settings, transmit, scatterers, 300, 384)
    case = PatternCase(build, seed=61, mode=MODE_IMPULSE, value=-1500, interval=48)
    case.__dict__.update({name: value for name, value in line.__dict__.items()
                          if name != "seed"})
    # The pattern goes in before ENABLE, the last setup write
    enable_write = case.setup.pop()
    case.program_pattern()
    case.setup.append(enable_write)
    assert case.timeline[0][0] == FIRST_TRIGGER
    return case


PATTERN_CASES = {
    "pattern_impulse": pattern_impulse,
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
