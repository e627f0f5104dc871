"""Data-path corner cases: short lines, apodization and depth limits, mixed-length compounding."""

from copy import copy
from dataclasses import replace

import numpy as np

from beamformer import Firing, delays
from cases import (FIRST_TRIGGER, PROBE, Case, Scatterers, _finish, base_settings, beam_line,
                   begin, enable, fit_lag, focused_descriptor, grid)
from compound import ANGLES, CompoundCase
from compound_cases import FRAME_INDEX, steering
from echo import (CENTRE_FREQUENCY, SAMPLE_RATE, SPEED_OF_SOUND, FocusedTransmit,
                  PlaneWaveTransmit, Probe)
from formats import (CTRL_ENABLE, CTRL_SHADOW_COMMIT, DEPTH_MAX, PITCH_FRAC, PITCH_W, POS_FRAC,
                     POS_W, REG_CTRL, REG_OUTPUT_MODE, SIN_FRAC, SIN_W, WINDOW_ENTRIES,
                     Descriptor)
from sequencer import RANGE_STEP_MAX

# A filter whose end taps carry most of the gain, so a line of one step still has an output
# far above the rounding
END_HEAVY_FILTER = [16384, 8192, 4096, 2048, 1024, 512, 256, 128]


def _mode(settings, rf_mode, decimation, gain_shift):
    return replace(settings, rf_mode=rf_mode, decimation=decimation, gain_shift=gain_shift,
                   filter_coef=list(settings.filter_coef), window=list(settings.window))


def short_lines(build):
    """Back-to-back lines of one to fifteen steps at every decimation and in RF mode.

    Only OUTPUT_MODE changes between firings, through SHADOW_COMMIT, so every line runs
    with the mode of its own firing. The lengths put the last output depth on N - 1 in
    some lines and leave a remainder in others, and a long IQ line fills the filter
    history just before the short ones.
    """
    base = base_settings(decimation=3, gain_shift=4)
    base = replace(base, filter_coef=list(END_HEAVY_FILTER))
    # (rf_mode, decimation, gain_shift, N)
    lines = [
        (0, 0, 2, 40),
        (0, 3, 2, 1),
        (1, 0, 3, 1),
        (0, 3, 2, 15),
        (1, 0, 3, 3),
        (0, 2, 2, 7),
        (0, 1, 2, 2),
        (0, 0, 2, 1),
        (0, 3, 2, 8),
        (1, 0, 3, 5),
        (0, 2, 2, 4),
    ]
    rng = np.random.default_rng(41)
    scatterers = Scatterers.speckle(rng, 2000, (-60.0, 60.0), (130.0, 190.0))
    scatterers.amplitude *= 0.3
    scatterers += Scatterers.points([(0.0, 150.0), (-3.0, 152.0), (4.0, 156.0)])
    transmit = FocusedTransmit(0.0, 160.0, fire=16.0)

    case = Case(build, seed=41)
    first = _mode(base, *lines[0][:3])
    begin(case, first)
    spacing = PROBE.pitch / 2
    x0 = beam_line(build, 0.0, spacing)
    period = FIRST_TRIGGER
    previous = None
    for index, (rf_mode, decimation, gain_shift, count) in enumerate(lines):
        settings = _mode(base, rf_mode, decimation, gain_shift)
        descriptor = focused_descriptor(build, settings, transmit, x0, spacing, 296, count,
                                        line_slot=index, trigger=period, angle=index % 16)
        case.write_descriptor(index, descriptor)
        if index == 0:
            enable(case)
        else:
            case.write(REG_OUTPUT_MODE, settings.output_mode(), previous + 8)
            case.write(REG_CTRL, CTRL_ENABLE | CTRL_SHADOW_COMMIT, previous + 12)
            period = max(period, previous + 20)
        case.trigger(period, index, transmit)
        previous = period
        period = Firing(index, descriptor, settings, period).last_step_period + 1
    case.scatterers = scatterers
    return _finish(case, period)


# The largest ELEMENT_PITCH, 0x3FFFFFFF (16 samples less one LSB), 0.657 mm at 1540 m/s
LIMIT_PITCH = ((1 << PITCH_W) - 1) / (1 << PITCH_FRAC)
LIMIT_PROBE = Probe(pitch_mm=LIMIT_PITCH * SPEED_OF_SOUND / SAMPLE_RATE * 1e3)


def ramp_window():
    """A rising window that ends on the rounding corners of the lane weight.

    Entries 1 and 2 round to weights 0 and 1, entries 61 to 63 to 2046, 2047 and the
    largest weight 2047 from 0xFFFF. Any mirrored index shows, because no two entries
    are equal.
    """
    codes = [int(round(65535 * (0.1 + 0.9 * k / (WINDOW_ENTRIES - 1)))) for k in
             range(WINDOW_ENTRIES)]
    codes[0], codes[1], codes[2] = 0x0000, 0x000F, 0x0010
    codes[61], codes[62], codes[63] = 0xFFCF, 0xFFD0, 0xFFFF
    return codes


def lane_dead_mask(build):
    """One dead channel in every lane, at a different place in each, with both end elements."""
    per_lane = build.channels // build.lanes
    mask = 0
    for lane in range(build.lanes):
        mask |= 1 << (lane * per_lane + (lane + 1) % per_lane)
    return mask | 1 | 1 << (build.channels - 1)


def apodization_limits(build):
    """Steered lines spread across the array, with the largest pitch, a rising window whose
    last entries saturate the lane weight and one dead element in every lane.

    The beams lie 16 pitches apart and lean 20 degrees to the right under a plane wave
    straight down, so the apertures together cover every lane and the centres cross
    elements as the range grows.
    """
    probe = LIMIT_PROBE
    angle = np.radians(20.0)
    settings = base_settings(probe=probe, decimation=1, gain_shift=2, f_number=1.0,
                             aperture_min=24.0, dead_mask=lane_dead_mask(build))
    settings = replace(settings, window=ramp_window())
    pitch = grid(probe.pitch, POS_FRAC, POS_W)
    spacing = 16 * pitch * 4 / build.beams
    dr, n0, count, wait = 0.5, 300, 400, 100
    sine = grid(np.sin(angle), SIN_FRAC, SIN_W)
    cosine = np.sqrt(1.0 - sine * sine)
    x0 = grid(-0.45 * build.channels * pitch, POS_FRAC, POS_W)
    transmit = PlaneWaveTransmit(0.0, fire=8.0)
    r0 = n0 * dr
    t0 = transmit.arrival(x0 + r0 * sine, r0 * cosine) - wait
    descriptor = Descriptor.from_geometry(x0, spacing, sine, t0, 0.0, dr * cosine, dr, n0,
                                          count, wait, 0)
    descriptor.output_lag = fit_lag(build, settings, descriptor, FIRST_TRIGGER)

    rng = np.random.default_rng(43)
    span = build.channels * pitch / 2
    scatterers = Scatterers.speckle(rng, 6000, (-span, span), (130.0, 360.0))
    scatterers.amplitude *= 0.3
    along = [(x0 + b * spacing + r * sine, r * cosine)
             for b, r in ((0, 180.0), (1, 250.0), (build.beams - 1, 320.0))]
    scatterers += Scatterers.points(along)

    case = Case(build, seed=43, probe=probe)
    begin(case, settings)
    case.write_descriptor(0, descriptor)
    enable(case)
    case.trigger(FIRST_TRIGGER, 0, transmit)
    case.scatterers = scatterers
    # Pairs far outside the aperture read taps long after the line ends, and the AFE
    # record must still hold them
    firing = Firing(0, descriptor, settings, FIRST_TRIGGER)
    case = _finish(case, firing.last_step_period)
    case.periods = max(case.periods, int(delays(build, firing).max()) + firing.capture_index + 8)
    return case


# Sample counts of the angles of compound_mixed_lengths, odd and even, rising and falling
MIXED_COUNTS = [161, 200, 161, 120, 201, 140, 119, 100, 199, 100, 81, 97, 64, 33, 1, 200]


def compound_mixed_lengths(build):
    """A sixteen-angle RF frame on one slot whose angles differ in N.

    An angle longer than the stored line takes its own samples alone from the stored
    valid length on, even where an earlier, longer angle left data in memory, and every
    header keeps the smallest valid length so far. Odd lengths end on a half-filled beat
    in the small build, whose zero padding the next, longer angle adds onto. Angle 14
    has one step, so angle 15 continues only its first beat.
    """
    assert len(MIXED_COUNTS) == ANGLES
    settings = base_settings(rf_mode=1, gain_shift=4)
    case = CompoundCase(build, seed=45)
    begin(case, settings)
    spacing = PROBE.pitch / 2
    x0 = beam_line(build, 0.0, spacing)
    angles = steering(ANGLES)
    transmits = [PlaneWaveTransmit(angle, reference=0.0, fire=8.0) for angle in angles]
    descriptors = []
    for k, (transmit, count) in enumerate(zip(transmits, MIXED_COUNTS)):
        descriptor = focused_descriptor(build, settings, transmit, x0, spacing, 120, count,
                                        trigger=FIRST_TRIGGER, angle=k,
                                        accumulate=int(k > 0),
                                        frame_end=int(k == ANGLES - 1))
        case.write_descriptor(FRAME_INDEX + k, descriptor)
        descriptors.append(descriptor)
    enable(case)
    period = FIRST_TRIGGER
    for k, (transmit, descriptor) in enumerate(zip(transmits, descriptors)):
        if k == 6:
            case.bus.append(("STALL", period + 60, 2048))
        case.trigger(period, FRAME_INDEX + k, transmit)
        period = Firing(FRAME_INDEX + k, descriptor, settings, period).last_step_period + 1
    rng = np.random.default_rng(46)
    scatterers = Scatterers.speckle(rng, 3000, (-60.0, 60.0), (40.0, 200.0))
    scatterers.amplitude *= 0.2
    case.scatterers = scatterers + Scatterers.points(
        [(x0 + b * spacing, z) for b, z in ((1, 60.0), (0, 70.0), (1, 95.0),
                                            (build.beams - 1, 120.0), (2, 150.0))])
    return _finish(case, period)


def deep_field_limits(build):
    """The deepest legal line at the largest range step, with beams out to the lateral limits.

    n0 + N is 16,384 and dr is 3/4, so the range runs from 12,096 to 12,287 samples
    under a plane wave straight down, paced at S = 2/3. Beam 0 sits on the most negative
    beam origin, and the last beam lies past the most positive Q11.8 position, where its
    aperture centre saturates. The aperture is wide enough to weight every element in
    every beam, so the saturated centre decides the last beam's weights.
    """
    count = 256
    n0 = DEPTH_MAX - count
    dr = RANGE_STEP_MAX / 256
    growth = 2 * dr
    settings = base_settings(decimation=1, gain_shift=3, f_number=1.5,
                             cycles_per_step=growth * CENTRE_FREQUENCY / SAMPLE_RATE)
    x0 = -(1 << (POS_W - 1)) / (1 << POS_FRAC)
    last = 3000.0
    spacing = grid((last - x0) / (build.beams - 1), POS_FRAC, POS_W)
    transmit = PlaneWaveTransmit(0.0, fire=8.0)
    wait = 12000
    r0 = n0 * dr
    t0 = transmit.arrival(x0, r0) - wait
    descriptor = Descriptor.from_geometry(x0, spacing, 0.0, t0, 0.0, dr, dr, n0, count, wait,
                                          0, rate=1 / growth)
    descriptor.output_lag = fit_lag(build, settings, descriptor, FIRST_TRIGGER)

    rng = np.random.default_rng(47)
    depth = (r0 - 20.0, r0 + count * dr + 20.0)
    beams = [x0 + b * spacing for b in range(build.beams)]
    scatterers = Scatterers.speckle(rng, 6000, (x0 - 100.0, beams[-1] + 100.0), depth)
    scatterers.amplitude *= 0.3
    scatterers += Scatterers.points([(beams[b % build.beams], r0 + 30.0 + 40.0 * b)
                                     for b in range(build.beams)])

    case = Case(build, seed=47)
    begin(case, settings)
    case.write_descriptor(0, descriptor)
    enable(case)
    case.trigger(FIRST_TRIGGER, 0, transmit)
    case.scatterers = scatterers
    return _finish(case, Firing(0, descriptor, settings, FIRST_TRIGGER).last_step_period)


DATA_CASES = {
    "short_lines": short_lines,
    "apodization_limits": apodization_limits,
    "compound_mixed_lengths": compound_mixed_lengths,
    "deep_field_limits": deep_field_limits,
}


def self_check(check, generate):
    """Each data case shows its corner, and its bit-exact twin clears 63 dB."""
    from beamformer import aperture_terms, apodization, dc_removal, demodulate
    from compound import TWIN_SER_DB, ser_db
    from fixed_point import exact_line
    from formats import BUILDS, lane_weight

    build = BUILDS["small"]
    per_lane = build.channels // build.lanes

    def twin_ser(case, blocks, samples):
        ring = dc_removal(samples, case.dc_shift)
        worst = np.inf
        for block in blocks:
            in_phase, quadrature = exact_line(build, block.firing, ring)
            worst = min(worst, ser_db(np.concatenate([block.in_phase.ravel(),
                                                      block.quadrature.ravel()]),
                                      np.concatenate([in_phase.ravel(), quadrature.ravel()])))
        return worst

    # Short lines, against a scalar reading of the filter over the steps that exist
    case, outcome, samples, blocks = generate("short_lines", "small")
    modes = {(f.settings.rf_mode, f.settings.decimation if not f.settings.rf_mode else 0)
             for f in outcome.firings if f.descriptor.sample_count < 16}
    remainder = [f for f in outcome.firings if not f.settings.rf_mode
                 and (f.descriptor.sample_count - 1) % (1 << f.settings.decimation)]
    check(modes == {(0, 0), (0, 1), (0, 2), (0, 3), (1, 0)} and len(remainder) >= 3,
          "short_lines: every decimation and RF below 16 steps, three lines end on a remainder")
    firing = next(f for f in outcome.firings if f.descriptor.sample_count == 3
                  and f.settings.rf_mode)
    iq = next(f for f in outcome.firings if f.descriptor.sample_count == 7)
    rf = np.arange(1.0, 1.0 + 7 * build.beams).reshape(7, build.beams)
    in_phase, _, _ = demodulate(iq, rf)
    cosine = np.cos(2 * np.pi * np.round(
        ((iq.descriptor.start_depth + np.arange(7)) * iq.settings.nco_step % 2 ** 32) / 2 ** 22)
        / 1024)
    scale = 16 * 2.0 ** -iq.settings.gain_shift / 32768
    taps = [iq.settings.filter_coef[min(t, 15 - t)] for t in range(16)]
    expected = [sum(taps[t] * rf[j - t, 0] * np.round(32767 * cosine[j - t]) / 32768
                    for t in range(j + 1)) * scale for j in (0, 4)]
    check(np.allclose(in_phase[:, 0], expected, rtol=1e-9)
          and demodulate(firing, rf[:3])[0].shape == (3, build.beams),
          "short_lines: a 7-step IQ line at D = 4 filters only the steps it has")
    worst = twin_ser(case, blocks, samples)
    check(worst >= TWIN_SER_DB, f"short_lines (small): bit-exact twin at {worst:.1f} dB")

    # Apodization at the pitch limit
    case, outcome, samples, blocks = generate("apodization_limits", "small")
    firing = outcome.firings[0]
    weight = apodization(build, firing)
    dead = [e for e in range(build.channels) if firing.settings.dead_mask >> e & 1]
    unmasked = copy(firing)
    unmasked.settings = replace(firing.settings, dead_mask=0)
    alive = apodization(build, unmasked)
    check(firing.settings.element_pitch == (1 << PITCH_W) - 1
          and sorted({e // per_lane for e in dead if alive[:, :, e].any()})
          == list(range(build.lanes))
          and not any(weight[:, :, e].any() for e in dead),
          "apodization_limits: largest pitch, and a dead element inside an aperture in every "
          "lane")
    window = lane_weight(ramp_window())
    check(list(window[[1, 2, 61, 62, 63]]) == [0, 1, 2046, 2047, 2047]
          and (weight == 2047).any() and (weight == 1).any(),
          "apodization_limits: window entries round to 0, 1, 2046 and 2047, and 1 and 2047 "
          "are weighted")
    worst = twin_ser(case, blocks, samples)
    check(worst >= TWIN_SER_DB, f"apodization_limits (small): bit-exact twin at {worst:.1f} dB")

    # The deepest line with beams at the lateral limits
    case, outcome, samples, blocks = generate("deep_field_limits", "small")
    firing = outcome.firings[0]
    desc = firing.descriptor
    centre, _, _ = aperture_terms(build, firing)
    last = desc.beam_origin + (build.beams - 1) * desc.beam_spacing
    check(desc.start_depth + desc.sample_count == DEPTH_MAX
          and desc.range_step == RANGE_STEP_MAX and desc.beam_origin == -(1 << (POS_W - 1))
          and last >= 1 << (POS_W - 1) and (centre[:, -1] == (1 << (POS_W - 1)) - 1).all()
          and (apodization(build, firing) != 0).all(),
          "deep_field_limits: n0 + N = 16,384 at dr = 3/4, beam 0 on the lowest origin, the "
          "last centre saturated, every pair weighted")
    worst = twin_ser(case, blocks, samples)
    check(worst >= TWIN_SER_DB, f"deep_field_limits (small): bit-exact twin at {worst:.1f} dB")

    # Mixed lengths: each header keeps the smallest valid length so far
    case, outcome, samples, blocks = generate("compound_mixed_lengths", "small")
    valid = [block.header[0] & 0xFFFF for block in blocks]
    check(valid == list(np.minimum.accumulate([block.beats for block in blocks]))
          and any(later.beats > earlier.beats for earlier, later in zip(blocks, blocks[1:]))
          and valid[-1] == 1,
          "compound_mixed_lengths: every header keeps the smallest valid length so far")
