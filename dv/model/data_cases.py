"""Data-path corner cases: short lines, apodization, gain, depth and address limits, compounding."""

from copy import copy
from dataclasses import replace

import numpy as np

from beamformer import Firing, delays
from cases import (FIRST_TRIGGER, PROBE, Case, Scatterers, _finish, base_settings, beam_line,
                   begin, enable, fit_lag, focused_descriptor, grid)
from compound import ANGLES, CompoundCase
from compound_cases import FRAME_INDEX, Frame, _points, _run_frame, _speckle, steering
from echo import (CENTRE_FREQUENCY, SAMPLE_RATE, SPEED_OF_SOUND, FocusedTransmit,
                  PlaneWaveTransmit, Probe)
from formats import (CTRL_ENABLE, CTRL_SHADOW_COMMIT, DEPTH_MAX, FILTER_COEFS, PITCH_FRAC, PITCH_W,
                     POS_FRAC, POS_W, REG_APERTURE_MIN, REG_APERTURE_SLOPE, REG_CTRL,
                     REG_OUTPUT_MODE, SIN_FRAC, SIN_W, WEIGHT_FRAC, WINDOW_ENTRIES, WINDOW_FRAC,
                     Descriptor, element_pos)
from sequencer import RANGE_STEP_MAX

# A filter whose end taps carry most of the gain, so a line of one step still has an output
# far above the rounding
END_HEAVY_FILTER = [16384, 8192, 4096, 2048, 1024, 512, 256, 128]


def _mode(settings, rf_mode, decimation, gain_shift):
    return replace(settings, rf_mode=rf_mode, decimation=decimation, gain_shift=gain_shift,
                   filter_coef=list(settings.filter_coef), window=list(settings.window))


def _wide_firing(case, settings, descriptor, transmit, scatterers):
    begin(case, settings)
    case.write_descriptor(0, descriptor)
    enable(case)
    case.trigger(FIRST_TRIGGER, 0, transmit)
    case.scatterers = scatterers
    # Pairs far outside the aperture read taps long after the line ends, and the AFE
    # record must still hold them
    firing = Firing(0, descriptor, settings, FIRST_TRIGGER)
    build = case.build
    case = _finish(case, firing.last_step_period)
    case.periods = max(case.periods, int(delays(build, firing).max()) + firing.capture_index + 8)
    return case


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

    return _wide_firing(Case(build, seed=43, probe=probe), settings, descriptor, transmit,
                        scatterers)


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


# Bins 30 to 33 hold |u| below 1/16
CENTRE_BINS = range(30, 34)


def centre_window():
    """Full weight in the four centre bins and small, distinct weights in every other bin.

    The other bins give lane weights 10 to 39 and 40 to 69, so a single element at any
    place in a narrow aperture stays below full scale at GAIN_SHIFT 0 with the filter
    at its largest gain.
    """
    codes = []
    for k in range(WINDOW_ENTRIES):
        if k in CENTRE_BINS:
            codes.append(0xFFFF)
        else:
            weight = 10 + k if k < CENTRE_BINS.start else k + 6
            codes.append(weight << (WINDOW_FRAC - WEIGHT_FRAC))
    return codes


# (rf_mode, gain_shift, APERTURE_MIN, APERTURE_SLOPE) of each line of gain_aperture_limits
GAIN_LINES = [
    (0, 15, 0xFFFF, 0),
    (0, 0, 0x0000, 0),
    (0, 0, 0x000F, 400),
    (1, 0, 0x0001, 0),
]


def gain_aperture_limits(build):
    """GAIN_SHIFT 15 and 0, and APERTURE_MIN below 16, at the NCO's zero frequency.

    Every channel carries its own DC offset of 1,100 to 1,500 under the echoes, and with
    NCO_STEP 0 and every filter coefficient at 0x7FFF the I output is the beam sum times
    almost 16. The first line weights every element through a 4,096-sample aperture, which
    brings a sum of 64 full-weight channels to about 1,200 LSB at GAIN_SHIFT 15. The other
    lines have APERTURE_MIN 0, 15 and 1, which the delay generator raises to one sample,
    so each beam weights the one element that lies 0.1, 0.35, 0.6 or 0.85 samples from its
    centre. In the third line a small slope lifts the half-width past one sample partway
    down the line.
    """
    base = base_settings(decimation=0, cycles_per_step=0.0)
    base = replace(base, filter_coef=[0x7FFF] * FILTER_COEFS, window=centre_window())
    positions = element_pos(build, base.element_pitch)
    first = build.channels // 2 - 2
    x0 = (positions[first] + 26) / (1 << POS_FRAC)
    dx = (positions[first + 2] - positions[first] + 64) / (1 << POS_FRAC)
    transmit = FocusedTransmit(0.0, 170.0, fire=16.0)

    case = Case(build, seed=48)
    case.afe_peak = 450.0
    case.dc_offset = np.random.default_rng(48).integers(1100, 1501, build.channels).astype(float)
    period = FIRST_TRIGGER
    previous = None
    for index, (rf_mode, gain_shift, minimum, slope) in enumerate(GAIN_LINES):
        settings = replace(_mode(base, rf_mode, 0, gain_shift), aperture_min=minimum,
                           aperture_slope=slope)
        descriptor = focused_descriptor(build, settings, transmit, x0, dx, 300, 64,
                                        line_slot=index, trigger=period)
        if index == 0:
            begin(case, settings)
        case.write_descriptor(index, descriptor)
        if index == 0:
            enable(case)
        else:
            case.write(REG_OUTPUT_MODE, settings.output_mode(), previous + 8)
            case.write(REG_APERTURE_MIN, minimum, previous + 12)
            case.write(REG_APERTURE_SLOPE, slope, previous + 16)
            case.write(REG_CTRL, CTRL_ENABLE | CTRL_SHADOW_COMMIT, previous + 20)
            period = max(period, previous + 28)
        case.trigger(period, index, transmit)
        previous = period
        period = Firing(index, descriptor, settings, period).last_step_period + 1
    rng = np.random.default_rng(49)
    scatterers = Scatterers.speckle(rng, 2000, (-60.0, 60.0), (130.0, 200.0))
    scatterers.amplitude *= 0.3
    case.scatterers = scatterers + Scatterers.points(
        [(x0 + b * dx, z) for b, z in ((0, 155.0), (1, 165.0), (3, 175.0))])
    return _finish(case, period)


# OUTPUT_BASE and OUTPUT_STRIDE with bits 3:0 set, which the registers drop
ODD_BASE = 0x2000_0FFF
ODD_STRIDE = 0x0100_000F
# Slots whose product with the stride passes 2^32
WRAP_SLOTS = (1023, 480)


def compound_block_addresses(build):
    """Two four-angle frames, at D = 2 and D = 8, onto blocks whose address wraps.

    OUTPUT_BASE and OUTPUT_STRIDE have bits 3:0 set, and line_slot times the stride
    passes 2^32 on both slots, so the blocks lie at 0x1F00_0FF0 and 0x0000_0FF0. Each
    header is the last beat of a 4 KB page, and the first read of every accumulating
    angle holds the header alone. Only OUTPUT_MODE changes between the frames.
    """
    settings = base_settings(decimation=1, gain_shift=3, base=ODD_BASE, stride=ODD_STRIDE)
    case = CompoundCase(build, seed=50)
    case.afe_peak = 2000.0
    begin(case, settings)
    fine = Frame(case, settings, steering(4), 120, 256, line_slot=WRAP_SLOTS[0])
    coarse_settings = _mode(settings, 0, 3, settings.gain_shift)
    coarse = Frame(case, coarse_settings, steering(4, 5.0), 120, 256, line_slot=WRAP_SLOTS[1],
                   first_index=FRAME_INDEX + 4)
    enable(case)
    period = _run_frame(case, fine, FIRST_TRIGGER)
    case.write(REG_OUTPUT_MODE, coarse_settings.output_mode(), period)
    case.write(REG_CTRL, CTRL_ENABLE | CTRL_SHADOW_COMMIT, period + 4)
    period = _run_frame(case, coarse, period + 12)
    case.scatterers = _speckle(51) + _points(build, settings)
    return _finish(case, period)


def element_pitch_limit(build):
    """The largest ELEMENT_PITCH with the outer beams on the end elements.

    Beam 0 lies on element 0 and the last beam on the last element, so in the large
    build x_e reaches -1,024 and +1,008 samples inside an aperture, and every beam forms
    the product of its centre with elements up to 2,032 samples away.
    """
    probe = LIMIT_PROBE
    settings = base_settings(probe=probe, decimation=0, gain_shift=2, f_number=1.0,
                             aperture_min=24.0)
    positions = element_pos(build, settings.element_pitch) / (1 << POS_FRAC)
    x0 = positions[0]
    dx = grid((positions[-1] - x0) / (build.beams - 1), POS_FRAC, POS_W)
    transmit = PlaneWaveTransmit(0.0, fire=8.0)
    descriptor = focused_descriptor(build, settings, transmit, x0, dx, 300, 64)

    rng = np.random.default_rng(52)
    span = build.channels * probe.pitch / 2 + 40.0
    scatterers = Scatterers.speckle(rng, 6000, (-span, span), (130.0, 200.0))
    scatterers.amplitude *= 0.3
    scatterers += Scatterers.points([(x0, 160.0), (x0 + (build.beams - 1) * dx, 170.0),
                                     (x0 + 2 * dx, 165.0)])

    return _wide_firing(Case(build, seed=52, probe=probe), settings, descriptor, transmit,
                        scatterers)


DATA_CASES = {
    "short_lines": short_lines,
    "apodization_limits": apodization_limits,
    "compound_mixed_lengths": compound_mixed_lengths,
    "deep_field_limits": deep_field_limits,
    "gain_aperture_limits": gain_aperture_limits,
    "compound_block_addresses": compound_block_addresses,
    "element_pitch_limit": element_pitch_limit,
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

    # Gain shifts 15 and 0, and APERTURE_MIN below 16 raised to one sample
    case, outcome, samples, blocks = generate("gain_aperture_limits", "small")
    shifts = [f.settings.gain_shift for f in outcome.firings]
    narrow = outcome.firings[1:]
    floored = all((aperture_terms(build, f)[1][0] == 4095).all()
                  and (aperture_terms(build, f)[2][0] == 1).all() for f in narrow)
    single = all(((apodization(build, f) != 0).sum(axis=2) == 1).all() for f in narrow)
    wide = (apodization(build, outcome.firings[0]) != 0).all()
    check(shifts == [15, 0, 0, 0] and all(f.settings.aperture_min < 16 for f in narrow)
          and floored and single and wide,
          "gain_aperture_limits: GAIN_SHIFT 15 over every element, then APERTURE_MIN 0, 15 "
          "and 1 held at one sample with one element per beam")
    check(np.sqrt(np.mean(blocks[0].in_phase ** 2)) > 1000,
          "gain_aperture_limits: the GAIN_SHIFT 15 line stays above 1,000 LSB")
    worst = twin_ser(case, blocks, samples)
    check(worst >= TWIN_SER_DB,
          f"gain_aperture_limits (small): bit-exact twin at {worst:.1f} dB")

    # Block addresses from misaligned registers, wrapped past 2^32, at the end of a page
    case, outcome, samples, blocks = generate("compound_block_addresses", "small")
    raw = {(ODD_BASE + slot * ODD_STRIDE) & 0xFFFF_FFFF for slot in WRAP_SLOTS}
    addresses = {block.address for block in blocks}
    check(addresses == {0x1F00_0FF0, 0x0000_0FF0} and not addresses & raw
          and all(slot * (ODD_STRIDE & ~0xF) >= 1 << 32 for slot in WRAP_SLOTS)
          and {f.settings.decimation for f in outcome.firings} == {1, 3},
          "compound_block_addresses: bits 3:0 dropped, slot times stride wrapped, each header "
          "in the last beat of a page, at D = 2 and D = 8")
    check(all(block.header[2] & 0x3F == 0 for block in blocks)
          and [block.header[1] >> 10 & 0xF for block in blocks] == [0, 1, 2, 3] * 2,
          "compound_block_addresses: both frames continue through every angle")

    # The largest pitch in the large build, end elements inside an aperture
    large = BUILDS["large"]
    case, outcome, samples, blocks = generate("element_pitch_limit", "large")
    firing = outcome.firings[0]
    positions = element_pos(large, firing.settings.element_pitch)
    weight = apodization(large, firing)
    check(positions[0] == -1024 << POS_FRAC and positions[-1] == 1008 << POS_FRAC
          and (weight[:, 0, 0] != 0).all() and (weight[:, -1, -1] != 0).all(),
          "element_pitch_limit: x_e from -1,024 to 1,008 samples, end elements weighted")
    ring = dc_removal(samples, case.dc_shift)
    in_phase, quadrature = exact_line(large, firing, ring)
    worst = ser_db(np.concatenate([blocks[0].in_phase.ravel(), blocks[0].quadrature.ravel()]),
                   np.concatenate([in_phase.ravel(), quadrature.ravel()]))
    check(worst >= TWIN_SER_DB, f"element_pitch_limit (large): bit-exact twin at {worst:.1f} dB")
