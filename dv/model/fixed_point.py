"""Bit-exact twin of the datapath, with every rounding the specification states."""

import numpy as np

from beamformer import (LANE_FRACTION, NCO_ENTRIES, apodization, interp_fraction, output_count,
                        read_interp_codes, sine_table, step_chunks, tap_valid)
from formats import (OUT_MAX, OUT_MIN, PITCH_FRAC, POS_FRAC, RANGE_STEP_FRAC, SIN_FRAC,
                     TX_DT0_FRAC, TX_T0_FRAC, TX_T1_FRAC, WEIGHT_FRAC, element_offsets)

# Units of the exact tap position: transmit in 2^-32 sample, Q = 2^52 d^2
TX_UNIT = 32
DISTANCE_FRAC = PITCH_FRAC
TIE_WINDOW = 1e-6


def exact_transmit(build, firing, steps):
    """16 T_b(j) + 1/2 in units of 2^-32 sample, exact, shape (steps, beams, 1)."""
    desc = firing.descriptor
    steps = steps.astype(np.int64)[:, None, None]
    beams = np.arange(build.beams, dtype=np.int64)[None, :, None]
    transmit = (desc.tx_offset * (1 << (TX_UNIT - TX_T0_FRAC))
                + beams * desc.tx_beam_offset * (1 << (TX_UNIT - TX_DT0_FRAC))
                + steps * desc.tx_slope * (1 << (TX_UNIT - TX_T1_FRAC)))
    return 16 * transmit + (1 << (TX_UNIT - 1))


def programmed_distance(build, firing, steps):
    """Receive distance of the programmed fields in double precision."""
    desc = firing.descriptor
    depth = desc.start_depth + steps
    r = (depth * desc.dr)[:, None, None]
    x_beam = (desc.x0 + np.arange(build.beams) * desc.dx)[None, :, None]
    pitch = firing.settings.element_pitch / (1 << PITCH_FRAC)
    a = (element_offsets(build) * pitch)[None, None, :] - x_beam
    return np.sqrt(r * r - 2.0 * r * a * desc.sin + a * a)


def exact_square(build, firing, step, beam, channel):
    """Q = 2^52 d^2 of one pair from the programmed fields, as an integer."""
    desc = firing.descriptor
    big_r = (desc.start_depth + step) * desc.range_step
    big_a = ((channel - build.channels // 2) * firing.settings.element_pitch
             - ((desc.beam_origin + beam * desc.beam_spacing) << (PITCH_FRAC - POS_FRAC)))
    range_shift = 2 * (DISTANCE_FRAC - RANGE_STEP_FRAC)
    cross_shift = 2 * DISTANCE_FRAC - RANGE_STEP_FRAC - PITCH_FRAC - SIN_FRAC + 1
    return ((big_r * big_r << range_shift) - (big_r * big_a * desc.sin_theta << cross_shift)
            + big_a * big_a)


def exact_position(build, firing, steps=None):
    """Tap position K = floor(16 tau + 1/2) of the programmed fields, exact, in 1/16 sample.

    The double-precision value is exact except within a hair of a tie, so only those pairs
    are decided in integers: K is the largest integer with Y <= 0 or Y^2 <= 2^20 Q, where
    Y = 2^32 K - (16 T + 1/2) 2^32.
    """
    steps = np.arange(firing.descriptor.sample_count) if steps is None else steps
    transmit = exact_transmit(build, firing, steps)
    value = transmit / float(1 << TX_UNIT) + 16.0 * programmed_distance(build, firing, steps)
    position = np.floor(value).astype(np.int64)
    scale = 1 << (2 * (TX_UNIT + 4 - DISTANCE_FRAC))
    for step, beam, channel in zip(*np.nonzero(np.abs(value - np.round(value)) < TIE_WINDOW)):
        square = exact_square(build, firing, int(steps[step]), int(beam), int(channel))
        offset = int(transmit[step, beam, 0])
        k = int(round(value[step, beam, channel])) + 1
        while not _holds(k, offset, square, scale):
            k -= 1
        position[step, beam, channel] = k
    return position


def _holds(k, offset, square, scale):
    y = (k << TX_UNIT) - offset
    return y <= 0 or y * y <= square * scale


def exact_taps(build, firing, steps, position=None):
    if position is None:
        position = exact_position(build, firing, steps)
    return firing.capture_index + (position >> 4), position & 15


def exact_beam_sum(build, firing, samples, position=None):
    """Beam sums in 1/16 sample LSB, with the lane's two roundings.

    `position`, when given, holds the tap positions of the whole line.
    """
    codes = read_interp_codes()
    shift = interp_fraction() - LANE_FRACTION
    periods = firing.step_periods()
    channel = np.arange(build.channels)[None, None, :]
    sums = []
    for steps in step_chunks(firing.descriptor.sample_count):
        read, phase = exact_taps(build, firing, steps,
                                 None if position is None else position[steps])
        first_tap = read - 1
        valid = tap_valid(build, first_tap, periods[steps][:, None, None])
        taps = np.where(valid, first_tap, 0)

        total = np.zeros(read.shape, dtype=np.int64)
        for k in range(4):
            total += codes[phase, k] * samples[channel, taps + k]
        interpolated = np.where(valid, (total + (1 << (shift - 1))) >> shift, 0)
        weighted = interpolated * apodization(build, firing, steps)
        lane_out = (weighted + (1 << (WEIGHT_FRAC - 1))) >> WEIGHT_FRAC
        sums.append(lane_out.sum(axis=2))
    return np.concatenate(sums)


def exact_demodulate(firing, beam_sum):
    settings = firing.settings
    gain = settings.gain_shift
    if settings.rf_mode:
        out = (beam_sum + ((1 << gain) >> 1)) >> gain
        return np.clip(out, OUT_MIN, OUT_MAX), np.zeros_like(out)

    depth = firing.descriptor.start_depth + np.arange(firing.descriptor.sample_count,
                                                      dtype=np.int64)
    k = (((depth * settings.nco_step) % (1 << 32) + (1 << 21)) >> 22) % NCO_ENTRIES
    sine = sine_table().astype(np.int64)
    cosine = sine[(k + NCO_ENTRIES // 4) % NCO_ENTRIES][:, None]
    sine = sine[k][:, None]
    taps = [settings.filter_coef[min(t, 15 - t)] for t in range(16)]
    kept = np.arange(output_count(firing)) << settings.decimation

    def low_pass(u):
        y = np.zeros_like(u)
        for t, h in enumerate(taps[:len(u)]):
            y[t:] += h * u[:len(u) - t]
        out = (y[kept] + (1 << (14 + gain))) >> (15 + gain)
        return np.clip(out, OUT_MIN, OUT_MAX)

    return (low_pass((beam_sum * cosine + (1 << 14)) >> 15),
            low_pass((-beam_sum * sine + (1 << 14)) >> 15))


def exact_line(build, firing, samples, position=None):
    """I and Q integers of one line, shape (outputs, beams)."""
    return exact_demodulate(firing, exact_beam_sum(build, firing, samples, position))
