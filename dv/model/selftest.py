#!/usr/bin/env python3
"""Self-check of the reference model. Exits nonzero when a check fails."""

import math
import sys
from dataclasses import replace
from decimal import Decimal, getcontext
from fractions import Fraction
from pathlib import Path

import numpy as np

# Keep the source tree free of bytecode caches
sys.dont_write_bytecode = True
sys.path.insert(0, str(Path(__file__).resolve().parent))

from beamformer import (Firing, aperture_terms, apodization, beamform, dc_removal,  # noqa: E402
                        delays, interp_fraction, interpolate, load_interp_table, newest_frame,
                        quantize_delay, read_interp_codes, step_chunks, tap_valid, window_index)
from cases import CASES, FIRST_TRIGGER, PROBE, PlaneWaveTransmit, pitch_code  # noqa: E402
from fixed_point import exact_line, exact_position  # noqa: E402
from formats import (BUILDS, REG_ELEMENT_PITCH, WEIGHT_FRAC, Descriptor,  # noqa: E402
                     Settings, element_pos, element_positions, lane_weight)
from make_case import attach_physical, generate  # noqa: E402
from sequencer import (CONTEXTS, INIT_PERIODS, RANGE_STEP_MAX, SIN_THETA_MAX,  # noqa: E402
                       ContextModel, Hold, RegisterModel, context_free, descriptor_error,
                       run_sequencer)
import capture  # noqa: E402
import capture_cases  # noqa: E402
import compound  # noqa: E402
import data_cases  # noqa: E402
import doppler  # noqa: E402
import doppler_cases  # noqa: E402
import doppler_timing_cases  # noqa: E402
import test_pattern  # noqa: E402

# The testbench target is 60 dB, and the twin keeps 3 dB of it for the design's own slips.
TWIN_SER_DB = 63.0

# Field terms of the error budget of the Delay generator specification
FIELD_BUDGET = 13 * 2.0 ** -21

failures = []

# Cases whose top-level test is listed as a known failure, with the reason given there
KNOWN_ISSUES = Path(__file__).resolve().parents[1] / "known_issues.txt"
KNOWN_CASES = {line.split()[0] for line in KNOWN_ISSUES.read_text().splitlines()
               if line.strip() and not line.startswith("#")}


def check(condition, message, known=False):
    if condition:
        print("ok    " + message)
    elif known:
        print("XFAIL " + message + " (listed in dv/known_issues.txt)")
    else:
        print("FAIL  " + message)
        failures.append(message)


def ser_db(reference, value):
    error = np.sum((value - reference) ** 2)
    return math.inf if error == 0 else 10 * math.log10(np.sum(reference ** 2) / error)


def check_delays(build, table):
    case = CASES["point_focused"](build)
    firing = run_sequencer(build, case.setup, case.timeline).firings[0]
    firing.probe_pitch = PROBE.pitch
    t0, dt0, t1 = 17.5 + 1e-7, -0.375 - 3e-8, 0.4375 + 1e-11
    firing.descriptor = Descriptor.from_geometry(
        x0=-13.25, dx=3.5, sin_theta=0.3, t0=t0, dt0=dt0, t1=t1, dr=0.5625, n0=37,
        count=300, wait=90, lag=300)
    desc = firing.descriptor
    tau = delays(build, firing)

    # Brute force: place the focal point and measure the path to each element of the probe.
    pitch = 0.2e-3 * 37.5e6 / 1540.0
    worst = 0.0
    for j in range(0, desc.sample_count, 7):
        r = (desc.start_depth + j) * desc.dr
        for b in range(build.beams):
            focus_x = desc.x0 + b * desc.dx + r * desc.sin
            focus_z = r * math.sqrt(1 - desc.sin ** 2)
            transmit = t0 + b * dt0 + j * t1
            for e in range(build.channels):
                element_x = (e - build.channels / 2) * pitch
                expected = transmit + math.hypot(focus_x - element_x, focus_z)
                worst = max(worst, abs(expected - tau[j, b, e]))
    check(worst < 1e-9, f"delay formula against the focal-point geometry (worst {worst:.1e})")

    read, phase = quantize_delay(tau)
    rounded = read + phase / 16
    check(np.abs(rounded - tau).max() <= 1 / 32 + 1e-12, "delay rounded to the nearest 1/16")

    # A plane wave is exactly linear, so an echo from the focal point arrives at m0 + tau.
    angle = math.radians(30)
    positions = element_positions(build, PROBE.pitch)
    wave = PlaneWaveTransmit(angle, reference=positions[0], fire=8.0)
    dr = 144 / 256
    wait = 100
    x0 = -10.0
    plane = Descriptor.from_geometry(x0=x0, dx=4.875, sin_theta=0.0,
                                     t0=wave.arrival(x0, 300 * dr) - wait,
                                     dt0=4.875 * math.sin(angle), t1=dr * math.cos(angle),
                                     dr=dr, n0=300, count=400, wait=wait, lag=0)
    firing.descriptor = plane
    tau = delays(build, firing)
    # The reference takes the transmit terms unrounded, so the arrival matches exactly.
    worst = 0.0
    for j in (0, 150, 399):
        r = (plane.start_depth + j) * plane.dr
        for b in range(build.beams):
            x = plane.x0 + b * plane.dx
            arrival = FIRST_TRIGGER + wave.arrival(x, r) + np.hypot(positions - x, r)
            worst = max(worst, np.abs(arrival - (firing.capture_index + tau[j, b])).max())
    check(worst <= 1e-9, f"plane-wave echo from the focal point arrives at m0 + tau ({worst:.1e})")


def check_formats():
    """Descriptor words, pitch code and element positions against hand-worked values."""
    desc = Descriptor(
        tx_offset=0x2345_6789 - (1 << 32), tx_slope=0x8765_4321 - (1 << 33), tx_beam_offset=-3,
        beam_origin=-256, line_slot=0x155, accumulate=1, frame_end=0, beam_spacing=0x1234,
        range_step=0x180, start_depth=0x2ABC, sin_theta=-4096, angle=0xA, capture_delay=0x1111,
        output_lag=0x2222, sample_count=0x7FFF, step_rate=0x8000)
    expected = [0x2345_6789, 0x8765_4321, 0xBFFF_FFFD, 0x555F_FF00, 0x1800_1234, 0xAC00_2ABC,
                0x2222_1111, 0x8000_7FFF]
    check(desc.words() == expected, "descriptor words of the worked example")
    check(Descriptor.from_words(expected) == desc, "descriptor fields read back from the words")
    check(desc.t0 == -(2 ** 13) + 0x2345_6789 / 2 ** 19 and desc.dt0 == -3 / 2 ** 22
          and desc.t1 == -2.0 + 0x8765_4321 / 2 ** 32, "T0, dT0 and T1 scale as Q13.19, Q6.22, Q1.32")

    plane = Descriptor.from_geometry(x0=0, dx=1, sin_theta=0, t0=-1234.56789, dt0=2.4375e-3,
                                     t1=0.5625 * math.cos(math.radians(30)), dr=0.5625, n0=0,
                                     count=1, wait=0, lag=0)
    errors = np.abs(np.array(plane.physical) - np.array([plane.t0, plane.dt0, plane.t1]))
    check((errors <= 2.0 ** -np.array([20, 23, 33])).all(),
          "transmit fields rounded to the nearest code")

    pitch = Fraction(2, 10) * 37_500_000 / 1000 / 1540
    code = math.floor(pitch * 2 ** 26 + Fraction(1, 2))
    check(pitch_code(PROBE) == code and code < 2 ** 30,
          f"0.2 mm at 1540 m/s is ELEMENT_PITCH {code:#x} (Q4.26)")
    registers = RegisterModel(BUILDS["large"])
    registers.write(REG_ELEMENT_PITCH, 0xFFFF_FFFF)
    check(registers.live.element_pitch == 0x3FFF_FFFF, "ELEMENT_PITCH holds 30 bits")

    build = BUILDS["large"]
    expected = [math.floor(Fraction((e - 64) * code + 2 ** 17, 2 ** 18)) for e in range(128)]
    check(list(element_pos(build, code)) == expected, "element positions for the apodization")
    ties = element_pos(build, 2 ** 26 + 2 ** 17)[[63, 64, 65, 67]]
    check(list(ties) == [-256, 0, 257, 770], "element positions round half up")

    weights = lane_weight([0, 15, 16, 47, 48, 0x4000, 0x7FFF, 0xFFFF])
    check(list(weights) == [0, 0, 1, 1, 2, 512, 1024, 2047],
          "lane weights rounded from the window entries to UQ1.10")


def check_exact_position(build):
    """Twin tap positions against a 100-digit evaluation of floor(16 tau + 1/2)."""
    getcontext().prec = 100
    settings = Settings(element_pitch=pitch_code(PROBE))
    desc = Descriptor.from_geometry(x0=-20.125, dx=1.5, sin_theta=-0.41, t0=-35.1234567,
                                    dt0=0.0731, t1=0.4871234567, dr=0.5625, n0=5, count=40,
                                    wait=0, lag=0)
    firing = Firing(0, desc, settings, 0)
    position = exact_position(build, firing)
    rng = np.random.default_rng(5)
    mismatches = 0
    for _ in range(300):
        j, b, e = (int(rng.integers(n)) for n in position.shape)
        transmit = (Fraction(desc.tx_offset, 2 ** 19) + b * Fraction(desc.tx_beam_offset, 2 ** 22)
                    + j * Fraction(desc.tx_slope, 2 ** 32))
        r = Fraction((desc.start_depth + j) * desc.range_step, 256)
        a = (Fraction((e - 64) * settings.element_pitch, 2 ** 26)
             - Fraction(desc.beam_origin + b * desc.beam_spacing, 256))
        square = r * r - 2 * r * a * Fraction(desc.sin_theta, 4096) + a * a
        root = Decimal(square.numerator).sqrt() / Decimal(square.denominator).sqrt()
        value = Decimal(16 * transmit.numerator) / transmit.denominator + 16 * root
        mismatches += position[j, b, e] != math.floor(value + Decimal("0.5"))
    check(mismatches == 0, "tap positions of the programmed fields, 300 random pairs")

    # With the beam on the centre element and dr = 1 the distance is an integer, so T0 = 1/32
    # puts 16 tau + 1/2 exactly on an integer, and one code less puts it just below.
    for offset, lift in ((2 ** 14, 1), (2 ** 14 - 1, 0)):
        desc = Descriptor(tx_offset=offset, range_step=256, start_depth=3, sample_count=20)
        position = exact_position(build, Firing(0, desc, settings, 0))[:, 0, 64]
        check((position == 16 * (3 + np.arange(20)) + lift).all(),
              f"tap position {'on' if lift else 'just below'} a tie")


def check_interpolator(table):
    raw = read_interp_codes()
    one = 1 << interp_fraction()
    check((raw.sum(axis=1) == one).all(), f"every phase has unity DC gain ({one} per row)")

    # An impulse at each tap position gives back the table row.
    worst = 0.0
    for phase in range(16):
        for k in range(4):
            samples = np.zeros((1, 8))
            samples[0, 2 + k] = 1.0
            value = interpolate(samples, np.array([0]), np.array([2]), np.array([phase]), table)
            worst = max(worst, abs(value[0] - raw[phase][k] / one))
    check(worst == 0.0, "interpolator reproduces the coefficient table")

    value = interpolate(np.array([[100, 200, 300, 400]]), np.array([0]), np.array([0]),
                        np.array([8]), table)
    check(value[0] == 250.0, "taps 100 to 400 at phase 8 give 250.0")

    # Phase p reads the signal p/16 sample after tap q.
    frequency = 5.0 / 37.5
    n = np.arange(64)
    signal = np.cos(2 * np.pi * frequency * n)[None, :]
    reference, value = [], []
    for q in range(8, 50):
        for phase in range(16):
            reference.append(math.cos(2 * math.pi * frequency * (q + phase / 16)))
            value.append(interpolate(signal, np.array([0]), np.array([q - 1]),
                                     np.array([phase]), table)[0])
    result = ser_db(np.array(reference), np.array(value))
    check(result > 30.0, f"interpolated 5 MHz tone at every phase, SER {result:.1f} dB")


def check_aperture(build):
    """Integer aperture terms against their real-valued meaning."""
    settings = Settings(aperture_slope=16384, aperture_min=16)
    example = Firing(0, Descriptor(start_depth=1000, sample_count=1, range_step=128), settings, 0)
    _, gain_mant, gain_shift = aperture_terms(build, example)
    check((gain_mant[0, 0], gain_shift[0, 0]) == (2097, 7),
          "aperture gain of the worked example (n = 1000, dr = 0.5, F# = 2)")

    index = [window_index(1536, 0, 2048, shift) for shift in (0, 3)]
    check(index == [224, 56], "window index of the worked example (element 70, pitch 1.0)")

    # g = 2^-8 and elements k * 8 samples from the centre: u = k/32 exactly
    k = np.arange(-33, 34)
    index = window_index(k * 2048, 0, 2048, 8)
    check((index[k >= 0] == 32 + k[k >= 0]).all() and (index[k < 0] == 31 + k[k < 0]).all(),
          "window index by sign and magnitude on the bin edges")
    mirrored = (index[::-1] == 63 - index)[k != 0]
    check(mirrored.all() and index[k == -32] == -1 and index[k == 32] == 64,
          "mirrored entries for mirrored elements, |u| = 1 outside the window")
    rng = np.random.default_rng(9)
    element = rng.integers(-(1 << 19), 1 << 19, 20000)
    centre = rng.integers(-(1 << 19), 1 << 19, 20000)
    gain_mant = rng.integers(2048, 4096, 20000)
    gain_shift = rng.integers(0, 32, 20000)
    product = (element - centre) * gain_mant
    off_edge = product % (1 << (14 + gain_shift)) != 0
    floor_rule = (product >> (14 + gain_shift)) + 32
    index = window_index(element, centre, gain_mant, gain_shift)
    check((index[off_edge] == floor_rule[off_edge]).all()
          and (index[~off_edge & (product < 0)] == floor_rule[~off_edge & (product < 0)] - 1).all(),
          "off the bin edges the index is floor(32 u) + 32")

    settings = Settings(aperture_slope=13107, aperture_min=40)
    desc = Descriptor.from_geometry(x0=-30.5, dx=2.25, sin_theta=-0.4, t0=0, dt0=0, t1=0.5,
                                    dr=0.75, n0=3, count=2000, wait=0, lag=100)
    firing = Firing(0, desc, settings, 0)
    centre, gain_mant, gain_shift = aperture_terms(build, firing)
    r = ((desc.start_depth + np.arange(desc.sample_count)) * desc.dr)[:, None]
    exact_centre = (desc.x0 + np.arange(build.beams) * desc.dx)[None, :] + r * desc.sin
    check(np.abs(centre / 256 - exact_centre).max() <= 0.5 / 256,
          "aperture centre rounded to the nearest 1/256 sample")
    half_width = np.maximum(np.floor(16 * r * settings.aperture_slope / 65536) / 16,
                            max(settings.aperture_min, 16) / 16)
    product = gain_mant * 2.0 ** -(11 + gain_shift) * half_width
    check(((product > 1 - 2 ** -11) & (product <= 1)).all(), "aperture gain g h within 2^-11 of 1")


def check_window_rule():
    """Newest frame seen by each lane channel, as tabulated for the shipped builds."""
    large = newest_frame(BUILDS["large"], np.array([[[100]]]))[0, 0, :2] - 100
    small = newest_frame(BUILDS["small"], np.array([[[100]]]))[0, 0, :4] - 100
    check(list(large) == [1, 1] and list(small) == [1, 1, 1, 1],
          "newest frame p + 1 for every lane channel of both builds")


def check_dc_removal():
    """Vector DC removal against a scalar reading of the formula, and its settling."""
    rng = np.random.default_rng(2)
    samples = rng.integers(-2048, 2048, (3, 300)) // 4 + np.array([[300], [-700], [2000]])
    samples = np.clip(samples, -2048, 2047)
    shift = 3
    expected = np.zeros_like(samples)
    for c in range(3):
        mean = 0
        for k in range(samples.shape[1]):
            x = int(samples[c, k])
            expected[c, k] = min(2047, max(-2048, x - math.floor(mean / 2 ** 15 + 0.5)))
            mean += math.floor((x * 2 ** 15 - mean) / 2 ** shift)
    check((dc_removal(samples, shift) == expected).all(), "DC removal matches the formula")

    settled = dc_removal(np.full((1, 200), 500), 4)
    check(abs(settled[0, -1]) <= 1 and settled[0, 0] == 500, "DC removal settles a constant")


def check_steering_bound(build):
    legal = Descriptor(sample_count=4, capture_delay=INIT_PERIODS[build.name])
    verdicts = [descriptor_error(build, replace(legal, sin_theta=value)) is None
                for value in (SIN_THETA_MAX, -SIN_THETA_MAX, 0, SIN_THETA_MAX + 1,
                              -SIN_THETA_MAX - 1, 8191, -8192)]
    check(verdicts == [True] * 3 + [False] * 4, "sin_theta accepted up to 4088 in magnitude")


def check_pacing():
    desc = Descriptor(sample_count=6, capture_delay=10, output_lag=20, step_rate=0x6000)
    periods = Firing(0, desc, None, 100).step_periods() - 130
    check(list(periods) == [1, 2, 3, 5, 6, 7], "pacing at S = 0.75 skips every fourth period")


def check_point_target(build, table):
    """Model beam sum against ideal focusing of the same point echoes."""
    case = CASES["point_focused"](build)
    outcome = run_sequencer(build, case.setup, case.timeline)
    attach_physical(case, outcome.firings)
    samples = case.samples()
    firing = outcome.firings[0]
    summed = beamform(build, firing, samples, table)

    # Ideal: the noiseless echo evaluated at the exact delay of every pair.
    tau = delays(build, firing)
    weight = apodization(build, firing) / (1 << WEIGHT_FRAC)
    positions = element_positions(build, PROBE.pitch)
    shot = case.shots[0]
    pulse = case.pulse
    scatterers = case.scatterers
    time = firing.capture_index + tau
    ideal = np.zeros(tau.shape)
    transmit = shot.transmit.arrival(scatterers.x, scatterers.z)
    for s in range(len(scatterers.x)):
        arrival = shot.period + transmit[s] + np.hypot(scatterers.x[s] - positions, scatterers.z[s])
        ideal += scatterers.amplitude[s] * pulse(time - arrival[None, None, :])
    ideal = (case.echo_gain * ideal * weight).sum(axis=2)

    result = ser_db(ideal, summed.rf)
    check(result > 30.0, f"point target beam sum against ideal focusing, SER {result:.1f} dB")
    beam = case.build.beams // 2
    peak = np.argmax(np.abs(ideal[:, beam]))
    check(abs(np.argmax(np.abs(summed.rf[:, beam])) - peak) <= 1,
          "point target peak at the expected depth")


def check_cases(build):
    """Each case shows what it is meant to show."""
    table = load_interp_table()
    for name in ("start_depth_0", "shallow", "ring_wrap", "init_minimum", "skin_on_element",
                 "skin_off_element", "descriptor_bounds", "plane_wave_30_long",
                 "range_step_limit", "sin_theta_limit", "apodization_bin_edges"):
        case = CASES[name](build)
        outcome = run_sequencer(build, case.setup, case.timeline)
        attach_physical(case, outcome.firings)
        samples = case.samples()
        sums = [beamform(build, firing, samples, table) for firing in outcome.firings]
        check(not any(s.window_error for s in sums), f"{name}: no WINDOW_ERROR")
        if sums[0].tau is None:
            continue
        firing = outcome.firings[0]
        read, phase = quantize_delay(sums[0].tau)
        first_tap = firing.capture_index + read - 1
        weighted = sums[0].weight != 0
        if name == "start_depth_0":
            check(((first_tap < firing.capture_index) & weighted).any(),
                  f"{name}: a weighted tap lies before capture opening")
        if name == "shallow":
            check(np.all(sums[0].rf[:8] == 0), f"{name}: zero output before the aperture opens")
            check((~weighted[:8]).all(), f"{name}: no element in the aperture at first")
            valid = tap_valid(build, first_tap, firing.step_periods()[:, None, None])
            check((~valid).any(), f"{name}: unweighted pairs read outside the ring")
        if name == "ring_wrap":
            ring = build.ring_depth
            straddles = (first_tap // ring) != ((first_tap + 3) // ring)
            check((straddles & weighted).any(), f"{name}: weighted taps straddle the ring end")
        if name == "init_minimum":
            check(outcome.counts.get("DESCRIPTOR_ERROR") == 1 and len(outcome.firings) == 1,
                  f"{name}: the short firing is skipped and the next one accepted")
        if name.startswith("skin"):
            middle, centre = build.beams // 2, build.channels // 2
            offset = 0.0 if name == "skin_on_element" else 3 / 256
            check(abs(sums[0].tau[0, middle, centre] - offset) < 1e-12
                  and weighted[0, middle, centre],
                  f"{name}: weighted pair with d = {offset * 256:.0f}/256 at step 0")
        if name == "range_step_limit":
            check(outcome.counts.get("DESCRIPTOR_ERROR") == 1 and len(outcome.firings) == 1
                  and firing.descriptor.range_step == RANGE_STEP_MAX,
                  f"{name}: dr one LSB above 3/4 skipped, dr = 3/4 accepted")
        if name == "sin_theta_limit":
            check(outcome.counts.get("DESCRIPTOR_ERROR") == 1 and len(outcome.firings) == 1
                  and firing.descriptor.sin_theta == SIN_THETA_MAX and weighted.any(),
                  f"{name}: sin_theta one LSB above 4088 skipped, 4088 accepted")
        if name == "apodization_bin_edges":
            weight = sums[0].weight
            centre = build.channels // 2 - build.beams // 2
            mirrored = all((weight[:, b, centre + b - 31:centre + b + 32]
                            == weight[:, b, centre + b + 31:centre + b - 32:-1]).all()
                           for b in range(build.beams))
            check(mirrored and (weighted.sum(axis=2) == 63).all(),
                  f"{name}: 63 weighted elements per beam, mirrored weights about each beam")
        if name == "descriptor_bounds":
            rejected = outcome.counts.get("DESCRIPTOR_ERROR", 0)
            check(rejected >= 6 and rejected == len(outcome.firings)
                  and all(f.index % 2 == 1 for f in outcome.firings)
                  and len(outcome.counts) == 1,
                  f"{name}: {rejected} descriptors just outside rejected, each neighbour accepted")


def check_contexts(build):
    """Line contexts against the Sequencer specification, on the context_full case."""
    from coverage_cases import COVERAGE_CASES

    case = COVERAGE_CASES["context_full"](build)
    outcome = run_sequencer(build, case.setup, case.timeline, case.holds)
    skipped = [firing.index for firing in outcome.skipped]
    contexts = {firing.index: firing.context for firing in outcome.firings}
    check(skipped == [4, 5, 10] and outcome.counts.get("CONTEXT_FULL") == 3
          and "TRIGGER_OVERRUN" not in outcome.counts,
          "contexts: three triggers skipped with CONTEXT_FULL, none counted as an overrun")
    check([contexts[k] for k in (0, 1, 2, 3, 6, 7, 8, 9, 11, 12, 13, 14, 15, 16)]
          == [0, 1, 2, 3] * 2 + [0] + [0, 1, 2, 3] + [0],
          "contexts: the lowest free context is taken, and a released one is reused")
    check(outcome.frame == 1 and all(firing.frame == (firing.index > 4)
                                     for firing in outcome.firings),
          "contexts: a skipped trigger that ends a frame advances the frame number")

    # One cycle either way of each aimed release turns the outcome over
    moved = [case.holds[0], replace(case.holds[1], aim=case.holds[1].aim[:2] + (3,)),
             replace(case.holds[2], aim=case.holds[2].aim[:2] + (4,))]
    outcome = run_sequencer(build, case.setup, case.timeline, moved)
    check([firing.index for firing in outcome.skipped] == [4, 5, 16],
          "contexts: a release in cycle t + 3 is seen by the decision, one in t + 4 is not")

    # Four contexts that may or may not be released yet decide nothing
    model = ContextModel([])
    model.owner = [(None, (0, 1000))] * CONTEXTS
    try:
        model.reserve(Firing(0, None, None, 0), 500)
        refused = False
    except ValueError:
        refused = True
    check(refused, "contexts: a trigger that the design's timing decides is refused")

    # The rule at the port, with the header's B handshake in cycle 0
    check([context_free(t, 0) for t in (-3, -2, -1, 0, 1)] == [False, False, True, True, True],
          "contexts: a pulse from cycle -1 on finds the context free, one in cycle -2 does not")

    case = COVERAGE_CASES["context_release"](build)
    outcome = run_sequencer(build, case.setup, case.timeline, case.holds)
    verdicts = {d.index: d.verdict for d in outcome.decisions}
    check([verdicts[4], verdicts[9], verdicts[10]] == ["ACCEPTED", "CONTEXT_FULL", "ACCEPTED"]
          and [firing.index for firing in outcome.skipped] == [9],
          "context_release: the trigger in cycle -1 is accepted, the one in cycle -2 skipped")

    # Swapping the two handshake offsets swaps the outcomes
    swapped = [replace(case.holds[0], handshake=case.holds[0].handshake[:2] + (2,)),
               replace(case.holds[1], handshake=case.holds[1].handshake[:2] + (1,))]
    outcome = run_sequencer(build, case.setup, case.timeline, swapped)
    check([firing.index for firing in outcome.skipped] == [4],
          "context_release: with the offsets swapped the first trigger is skipped instead")


def check_early_triggers(build):
    """Triggers before the first strobe against the Sequencer specification, rules 1 and 2."""
    from control_cases import CONTROL_CASES

    for name, early, period in (("early_trigger", 3, 0), ("early_trigger_period_1", 3, 1),
                                ("trigger_period_0", 0, 0)):
        case = CONTROL_CASES[name](build)
        outcome = run_sequencer(build, case.setup, case.timeline)
        check([d.verdict for d in outcome.decisions] == ["TRIGGER_DISABLED"] * early
              + ["ACCEPTED"] and outcome.counts == ({"TRIGGER_DISABLED": early} if early else {})
              and [f.trigger_period for f in outcome.firings] == [period],
              f"{name}: {early} triggers before the timebase ignored as disabled, the trigger "
              f"of period {period} accepted")

    # A second trigger in period 0 is still an overrun
    case = CONTROL_CASES["early_trigger"](build)
    outcome = run_sequencer(build, case.setup, case.timeline + [(0, "TRIGGER", 1, 9)])
    check([d.verdict for d in outcome.decisions][-2:] == ["ACCEPTED", "TRIGGER_OVERRUN"],
          "early_trigger: a second trigger in period 0 is an overrun")


def check_fixed_point_twin():
    """A design that follows every stated rounding must reach 60 dB on every case.

    The twin's tap positions also show the delay target and the field budget of the
    specification on every geometry of the cases.
    """
    for build_name, names in (("large", sorted(CASES)), ("small", ["small_build"])):
        for name in names:
            build = BUILDS[build_name]
            case, _, samples, blocks = generate(name, build_name)
            ring = dc_removal(samples, case.dc_shift)
            worst = math.inf
            field_error = 0.0
            delay_error = 0.0
            within = 0
            flips = 0
            count = 0
            for block in blocks:
                firing = block.firing
                programmed = Firing(0, replace(firing.descriptor, physical=None),
                                    firing.settings, firing.trigger_period)
                for steps in step_chunks(firing.descriptor.sample_count):
                    position = exact_position(build, firing, steps)
                    reference = delays(build, firing, steps)
                    field_error = max(field_error, np.abs(delays(build, programmed, steps)
                                                          - reference).max())
                    error = np.abs(position / 16 - reference)
                    delay_error = max(delay_error, error.max())
                    within += int((error <= 1 / 32).sum())
                    read, phase = quantize_delay(reference)
                    flips += int((position != 16 * read + phase).sum())
                    count += error.size
                in_phase, quadrature = exact_line(build, firing, ring)
                reference = np.concatenate([block.in_phase.ravel(), block.quadrature.ravel()])
                worst = min(worst, ser_db(reference, np.concatenate([in_phase.ravel(),
                                                                     quadrature.ravel()])))
            check(worst >= TWIN_SER_DB,
                  f"{name} ({build_name}): bit-exact twin at {worst:.1f} dB against the reference",
                  known=name in KNOWN_CASES)
            if count:
                check(field_error <= FIELD_BUDGET and delay_error <= 1 / 32 + FIELD_BUDGET
                      and within >= 0.99 * count,
                      f"{name} ({build_name}): field rounding {field_error * 2 ** 21:.2f} * 2^-21, "
                      f"delays within 1/32 + {(delay_error - 1 / 32) * 2 ** 21:.2f} * 2^-21, "
                      f"{100 * within / count:.3f} % within 1/32, "
                      f"{flips} of {count} on the other 1/16 step")


def main():
    build = BUILDS["large"]
    table = load_interp_table()
    check_formats()
    check_exact_position(build)
    check_delays(build, table)
    check_interpolator(table)
    check_aperture(build)
    check_window_rule()
    check_steering_bound(build)
    check_pacing()
    check_dc_removal()
    check_point_target(build, table)
    check_cases(build)
    check_contexts(build)
    check_early_triggers(build)
    check_fixed_point_twin()
    test_pattern.self_check(check)
    compound.self_check(check, generate)
    data_cases.self_check(check, generate)
    capture.self_check(check)
    capture_cases.self_check(check, generate)
    doppler.self_check(check)
    doppler_cases.self_check(check, generate)
    doppler_timing_cases.self_check(check, generate)
    print(f"{len(failures)} failures")
    return 1 if failures else 0


if __name__ == "__main__":
    sys.exit(main())
