"""Double-precision delay-and-sum and IQ back end of Unau-BF."""

import re
from dataclasses import dataclass
from pathlib import Path

import numpy as np

from formats import (FILTER_COEF_FRAC, OUT_MAX, OUT_MIN, PITCH_FRAC, RATE_ONE, SAMPLE_MAX,
                     SAMPLE_MIN, WEIGHT_FRAC, WINDOW_ENTRIES, element_pos, element_positions,
                     lane_weight)

REPO = Path(__file__).resolve().parents[2]
INTERP_TABLE = REPO / "dv" / "common" / "interp_coef.txt"

# Cycles from the presentation of a frame to the first read of a step, less one
READ_DELAY = 17
# Frame of period 0 is the first one written after reset
FIRST_FRAME = 0

NCO_ENTRIES = 1024

# Lane output and beam sum carry this many bits below the sample LSB
LANE_FRACTION = 4

# Long lines are worked in blocks of steps to bound the memory of the pair arrays
CHUNK_STEPS = 2048


def step_chunks(count, size=CHUNK_STEPS):
    """Step indices of a line in blocks of at most `size`."""
    return [np.arange(start, min(start + size, count)) for start in range(0, count, size)]


def interp_fraction(path=INTERP_TABLE):
    """Fraction bits of the coefficient table, from the Qm.n format in its title line."""
    for line in Path(path).read_text().splitlines():
        match = re.search(r"Q(\d+)\.(\d+)", line) if line.lstrip().startswith("#") else None
        if match:
            return int(match.group(2))
    raise ValueError(f"{path}: no Qm.n format in the title line")


def read_interp_codes(path=INTERP_TABLE):
    rows = [line.split() for line in Path(path).read_text().splitlines()
            if line.strip() and not line.lstrip().startswith("#")]
    codes = np.array([[int(value, 0) for value in row] for row in rows], dtype=np.int64)
    if codes.shape != (16, 4):
        raise ValueError(f"{path}: expected 16 rows of 4 coefficients, got {codes.shape}")
    return codes


def load_interp_table(path=INTERP_TABLE):
    """The interpolation table as real coefficients."""
    return read_interp_codes(path) / (1 << interp_fraction(path))


@dataclass
class Firing:
    """One accepted firing: its descriptor, its shadow settings and its timing."""

    index: int
    descriptor: object
    settings: object
    trigger_period: int
    frame: int = 0
    probe_pitch: float = None  # physical pitch in samples, else the programmed one
    # Last period in which the firing is surely in progress, where the sequencer knows it
    busy_until: int = None
    # The acceptance applied a SHADOW_COMMIT, and the frame advances counted before it
    # without the 16-bit wrap
    commit: bool = False
    advances: int = 0

    @property
    def pitch(self):
        if self.probe_pitch is not None:
            return self.probe_pitch
        return self.settings.element_pitch / (1 << PITCH_FRAC)

    @property
    def capture_index(self):
        return self.trigger_period + self.descriptor.capture_delay

    def step_periods(self):
        """Period of every output step under step pacing."""
        desc = self.descriptor
        start = self.trigger_period + desc.capture_delay + desc.output_lag
        if desc.step_rate >= RATE_ONE:
            return start + np.arange(desc.sample_count)
        periods = []
        accumulator = 0
        period = start
        while len(periods) < desc.sample_count:
            accumulator += desc.step_rate
            if accumulator >= RATE_ONE:
                accumulator -= RATE_ONE
                periods.append(period)
            period += 1
        return np.array(periods)

    @property
    def last_step_period(self):
        if self.descriptor.capture:
            # A capture has no steps. Its reader takes the last block after the frame of
            # the block's last sample.
            from capture import last_frame
            return last_frame(self.capture_index, self.descriptor.sample_count)
        return int(self.step_periods()[-1])

    def next_trigger_period(self, build):
        """First period in which the next trigger is surely accepted without backpressure."""
        if self.descriptor.capture:
            from capture import END_PERIODS
            return self.last_step_period + END_PERIODS[build.name] + 1
        return self.last_step_period + 1


def dc_removal(samples, shift):
    """Ingress DC-offset removal of every channel, frame by frame, as the ring receives it."""
    if shift == 0:
        return samples.copy()
    corrected = np.empty_like(samples)
    mean = np.zeros(samples.shape[0], dtype=np.int64)
    for k in range(samples.shape[1]):
        x = samples[:, k]
        corrected[:, k] = np.clip(x - ((mean + (1 << 14)) >> 15), SAMPLE_MIN, SAMPLE_MAX)
        mean += ((x << 15) - mean) >> shift
    return corrected


def geometry(build, firing, steps=None):
    """Range, beam origin and physical element positions of a firing, as broadcastable arrays."""
    desc = firing.descriptor
    steps = np.arange(desc.sample_count) if steps is None else steps
    r = ((desc.start_depth + steps) * desc.dr)[:, None, None]
    beams = np.arange(build.beams)
    x_beam = (desc.x0 + beams * desc.dx)[None, :, None]
    x_element = element_positions(build, firing.pitch)[None, None, :]
    return steps, beams, r, x_beam, x_element


def delays(build, firing, steps=None):
    """Reference delay tau in samples from capture opening, shape (steps, beams, channels).

    The image grid (x0, dx, sin theta, dr, n0) is taken as programmed, the probe pitch and the
    transmit terms at their physical values.
    """
    desc = firing.descriptor
    t0, dt0, t1 = desc.transmit_terms()
    steps, beams, r, x_beam, x_element = geometry(build, firing, steps)
    a = x_element - x_beam
    receive = np.sqrt(r * r - 2.0 * r * a * desc.sin + a * a)
    transmit = (t0 + beams * dt0)[None, :, None] + (steps * t1)[:, None, None]
    return transmit + receive


def quantize_delay(tau):
    """Round to 1/16 sample and split into read index and phase."""
    t16 = np.floor(16.0 * tau + 0.5).astype(np.int64)
    return t16 >> 4, t16 & 15


def aperture_terms(build, firing, steps=None):
    """Integer aperture centre (Q11.8), gain mantissa and gain shift per step and beam."""
    desc = firing.descriptor
    settings = firing.settings
    steps = np.arange(desc.sample_count) if steps is None else steps
    depth = (desc.start_depth + steps.astype(np.int64))[:, None]
    beams = np.arange(build.beams, dtype=np.int64)[None, :]
    k = desc.range_step

    offset = (depth * k * desc.sin_theta + (1 << 11)) >> 12
    centre = np.clip(desc.beam_origin + beams * desc.beam_spacing + offset,
                     -(1 << 19), (1 << 19) - 1)

    half_width = np.minimum((depth * k * settings.aperture_slope) >> 20, (1 << 20) - 1)
    half_width = np.maximum(np.maximum(half_width, settings.aperture_min), 16)
    shift = np.zeros_like(half_width)
    while (moved := half_width << shift < (1 << 19)).any():
        shift += moved
    gain_mant = ((1 << 31) - 1) // (half_width << shift)
    gain_shift = 16 - shift
    return centre, np.broadcast_to(gain_mant, centre.shape), np.broadcast_to(gain_shift,
                                                                             centre.shape)


def window_index(element, centre, gain_mant, gain_shift):
    """Window index of elements and centres given as Q11.8 integers.

    The index is taken by sign and magnitude of u = (x_e - centre) g, so elements placed
    symmetrically about the centre get mirrored entries even when u lies on a bin edge.
    Indices outside 0 to 63 stand for |u| >= 1.
    """
    product = (np.asarray(element, dtype=np.int64) - centre) * gain_mant
    magnitude = np.abs(product) >> (14 + gain_shift)
    return np.where(product >= 0, 32 + magnitude, 31 - magnitude)


def apodization(build, firing, steps=None):
    """Lane weights (UQ1.10) of every pair, zero outside the aperture or for dead elements."""
    settings = firing.settings
    centre, gain_mant, gain_shift = aperture_terms(build, firing, steps)
    element = element_pos(build, settings.element_pitch)[None, None, :]
    index = window_index(element, centre[:, :, None], gain_mant[:, :, None],
                         gain_shift[:, :, None])

    inside = (index >= 0) & (index < WINDOW_ENTRIES)
    window = lane_weight(settings.window)
    weight = np.where(inside, window[np.clip(index, 0, WINDOW_ENTRIES - 1)], 0)

    dead = np.array([(settings.dead_mask >> e) & 1 for e in range(build.channels)], dtype=bool)
    weight[:, :, dead] = 0
    return weight


def newest_frame(build, step_period):
    """Newest frame that the reads of each channel of a lane see in the period of a step.

    The frame of period k is presented in slot 15 of that period and written one channel
    per cycle after it. The reads of lane channel c start READ_DELAY + 1 + c * (beams - 1)
    cycles after that slot, so the second channel of a lane already sees the next frame.
    """
    per_lane = build.channels // build.lanes
    lane_channel = np.arange(build.channels) % per_lane
    offset = -(-(READ_DELAY + lane_channel * (build.beams - 1)) // 16) - 1
    return step_period + offset[None, None, :]


def tap_valid(build, first_tap, step_period):
    """Window rule of the sample buffer: every tap written since reset and not overwritten."""
    newest = newest_frame(build, step_period)
    return ((first_tap + 3 <= newest) & (first_tap >= newest - build.ring_depth + 1)
            & (first_tap >= FIRST_FRAME))


def interpolate(samples, channel, first_tap, phase, table):
    """4-tap polyphase FIR on taps first_tap .. first_tap + 3 of each channel."""
    value = np.zeros(np.broadcast(channel, first_tap, phase).shape)
    for k in range(4):
        value += table[phase, k] * samples[channel, first_tap + k]
    return value


@dataclass
class BeamSum:
    rf: np.ndarray  # (steps, beams), in sample LSB
    window_error: bool
    window_error_pairs: int
    tau: np.ndarray
    weight: np.ndarray


def beamform(build, firing, samples, table):
    """Interpolate, weight and sum every channel of every beam for each step.

    The delays and weights of every pair are kept in the result only for lines of one block.
    """
    periods = firing.step_periods()
    channel = np.arange(build.channels)[None, None, :]
    chunks = step_chunks(firing.descriptor.sample_count)
    rf = []
    error_pairs = 0
    for steps in chunks:
        tau = delays(build, firing, steps)
        read, phase = quantize_delay(tau)
        weight = apodization(build, firing, steps)
        first_tap = firing.capture_index + read - 1

        valid = tap_valid(build, first_tap, periods[steps][:, None, None])
        if (first_tap + 3 >= samples.shape[1]).any():
            raise ValueError("the AFE record ends before the last tap of the line")

        value = interpolate(samples, channel, np.where(valid, first_tap, 0), phase, table)
        value = np.where(valid, value, 0.0)
        rf.append((value * weight / (1 << WEIGHT_FRAC)).sum(axis=2))
        error_pairs += int(((~valid) & (weight != 0)).sum())

    whole = len(chunks) == 1
    return BeamSum(rf=np.concatenate(rf), window_error=error_pairs > 0,
                   window_error_pairs=error_pairs, tau=tau if whole else None,
                   weight=weight if whole else None)


def output_count(firing):
    """Output depths that the demodulator delivers: every step in RF mode, steps m * D in IQ."""
    count = firing.descriptor.sample_count
    if firing.settings.rf_mode:
        return count
    decimation = 1 << firing.settings.decimation
    return -(-count // decimation)


def sine_table():
    """The NCO's 1024-entry sine table, S[k] = round(32767 sin(2 pi k / 1024))."""
    return np.round(32767 * np.sin(2 * np.pi * np.arange(NCO_ENTRIES) / NCO_ENTRIES))


def nco(depth, nco_step):
    """Cosine and sine of the table entry nearest to the phase of each depth index."""
    phase = (depth.astype(np.int64) * nco_step) % (1 << 32)
    k = ((phase + (1 << 21)) >> 22) % NCO_ENTRIES
    sine = sine_table()
    return sine[(k + NCO_ENTRIES // 4) % NCO_ENTRIES] / 32768, sine[k] / 32768


def filter_taps(coefficients):
    half = np.asarray(coefficients, dtype=float) / (1 << FILTER_COEF_FRAC)
    return np.concatenate([half, half[::-1]])


def demodulate(firing, rf):
    """RF bypass, or NCO mixing, low-pass filter and decimation, then gain and saturation.

    rf is the beam sum in sample LSB. Returns I and Q of shape (outputs, beams) in output
    LSB and whether any output saturated.
    """
    settings = firing.settings
    desc = firing.descriptor
    x = rf * (1 << LANE_FRACTION)
    gain = 2.0 ** -settings.gain_shift

    if settings.rf_mode:
        in_phase = x * gain
        quadrature = np.zeros_like(in_phase)
    else:
        depth = desc.start_depth + np.arange(desc.sample_count)
        cosine, sine = nco(depth, settings.nco_step)
        taps = filter_taps(settings.filter_coef)
        kept = np.arange(output_count(firing)) << settings.decimation

        def low_pass(u):
            y = np.zeros_like(u)
            # Lines shorter than the filter see only its first taps
            for t, h in enumerate(taps[:len(u)]):
                y[t:] += h * u[:len(u) - t]
            return y[kept] * gain

        in_phase = low_pass(x * cosine[:, None])
        quadrature = low_pass(-x * sine[:, None])

    saturated = bool((np.abs(in_phase) > OUT_MAX).any() or (np.abs(quadrature) > OUT_MAX).any())
    return (np.clip(in_phase, OUT_MIN, OUT_MAX), np.clip(quadrature, OUT_MIN, OUT_MAX), saturated)
