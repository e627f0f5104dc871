"""Bit-exact twin of the datapath, with every rounding the specification states."""

import numpy as np

from beamformer import (NCO_ENTRIES, apodization, output_count, read_interp_codes, sine_table,
                        tap_valid)
from formats import OUT_MAX, OUT_MIN


def exact_distance(build, firing):
    """D = round(2^14 d) from the exact integer square Q, shape (steps, beams, channels)."""
    desc = firing.descriptor
    depth = (desc.start_depth + np.arange(desc.sample_count, dtype=np.int64))[:, None, None]
    big_r = depth * desc.range_step
    element = (np.arange(build.channels, dtype=np.int64) - build.channels // 2)
    element = (element * firing.settings.element_pitch)[None, None, :]
    beam = (desc.beam_origin + np.arange(build.beams, dtype=np.int64) * desc.beam_spacing)
    a = element - beam[None, :, None]
    square = (big_r * big_r << 12) - 2 * big_r * a * desc.sin_theta + (a * a << 12)

    root = np.floor(np.sqrt(square.astype(float))).astype(np.int64)
    root -= (root * root > square)
    root += ((root + 1) * (root + 1) <= square)
    return root + (square - root * root > root)


def exact_taps(build, firing):
    desc = firing.descriptor
    steps = np.arange(desc.sample_count, dtype=np.int64)[:, None, None]
    beams = np.arange(build.beams, dtype=np.int64)[None, :, None]
    transmit = desc.tx_offset + beams * desc.tx_beam_offset + steps * desc.tx_slope
    t16 = (4 * exact_distance(build, firing) + transmit + (1 << 11)) >> 12
    return firing.capture_index + (t16 >> 4), t16 & 15


def exact_beam_sum(build, firing, samples):
    """Beam sums in 1/16 sample LSB, with the lane's two roundings."""
    codes = read_interp_codes()
    read, phase = exact_taps(build, firing)
    first_tap = read - 1
    valid = tap_valid(build, first_tap, firing.step_periods()[:, None, None])
    taps = np.where(valid, first_tap, 0)
    channel = np.arange(build.channels)[None, None, :]

    total = np.zeros(read.shape, dtype=np.int64)
    for k in range(4):
        total += codes[phase, k] * samples[channel, taps + k]
    interpolated = np.where(valid, (total + (1 << 9)) >> 10, 0)
    lane_out = (interpolated * apodization(build, firing) + (1 << 14)) >> 15
    return lane_out.sum(axis=2)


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
        for t, h in enumerate(taps):
            y[t:] += h * u[:len(u) - t]
        out = (y[kept] + (1 << (14 + gain))) >> (15 + gain)
        return np.clip(out, OUT_MIN, OUT_MAX)

    return (low_pass((beam_sum * cosine + (1 << 14)) >> 15),
            low_pass((-beam_sum * sine + (1 << 14)) >> 15))


def exact_line(build, firing, samples):
    """I and Q integers of one line, shape (outputs, beams)."""
    return exact_demodulate(firing, exact_beam_sum(build, firing, samples))
