"""Named top-level cases: geometry, settings, register traffic and echoes of every firing."""

from dataclasses import dataclass, field, replace

import numpy as np

from beamformer import Firing, apodization, delays, newest_frame, quantize_delay, step_chunks
from echo import (CENTRE_FREQUENCY, SAMPLE_RATE, SPEED_OF_SOUND, FocusedTransmit,
                  PlaneWaveTransmit, Probe, Pulse, Scatterers, echo_traces, quantize)
from formats import (APERTURE_MIN_FRAC, APERTURE_SLOPE_FRAC, CTRL_ENABLE, CTRL_SHADOW_COMMIT,
                     FILTER_COEFS, PITCH_FRAC, PITCH_W, POS_FRAC, POS_W, RANGE_STEP_FRAC,
                     RANGE_STEP_W, RATE_ONE, DEPTH_MAX, SIN_FRAC, TX_T1_FRAC, TX_T1_W, REG_CTRL, REG_DC_CONTROL, REG_FILTER_COEF, REG_IRQ_ENABLE,
                     REG_WINDOW, WINDOW_ENTRIES, Descriptor, Settings, descriptor_address,
                     element_positions, to_fixed)
from sequencer import INIT_PERIODS, RANGE_STEP_MAX, SIN_THETA_MAX

FIRST_TRIGGER = 640
DRAIN_PERIODS = 400
TAP_MARGIN = 6
APB_SPACING = 4
LONG_STEPS = 8192

# Every case images with one probe: 0.2 mm pitch at 1540 m/s, 4.87 samples
PROBE = Probe(pitch_mm=0.2)


@dataclass
class Shot:
    """One trigger with the physical transmit that goes with it."""

    period: int
    index: int
    transmit: object


@dataclass
class Case:
    build: object
    setup: list = field(default_factory=list)
    timeline: list = field(default_factory=list)
    shots: list = field(default_factory=list)
    scatterers: object = None
    pulse: object = field(default_factory=Pulse)
    afe_peak: float = 1800.0
    echo_gain: float = 1.0
    noise: float = 0.5
    periods: int = 0
    seed: int = 1
    probe: Probe = PROBE
    dc_shift: int = 0
    dc_offset: object = None
    descriptors: dict = field(default_factory=dict)
    holds: list = field(default_factory=list)
    # A firing whose ELEMENT_PITCH is not the probe's takes the programmed pitch in the
    # reference, which then beamforms the echoes as the design must
    register_pitch: bool = False

    def write(self, address, data, period=None):
        if period is None:
            self.setup.append((address, data & 0xFFFF_FFFF))
        else:
            self.timeline.append((period, "W", address, data & 0xFFFF_FFFF))

    def write_settings(self, settings, period=None):
        """Write a live set; a timeline set is spread out so the APB can keep up."""
        writes = settings.register_writes(self.build.channels)
        for count, (address, data) in enumerate(writes):
            self.write(address, data, None if period is None else period + APB_SPACING * count)
        return None if period is None else period + APB_SPACING * len(writes)

    def write_descriptor(self, index, descriptor):
        self.descriptors[index] = descriptor
        for word, data in enumerate(descriptor.words()):
            self.write(descriptor_address(index, word), data)

    def trigger(self, period, index, transmit, slot=None):
        self.timeline.append((period, "TRIGGER", index) if slot is None
                             else (period, "TRIGGER", index, slot))
        self.shots.append(Shot(period, index, transmit))

    def samples(self):
        """AFE samples of every channel for every period, echoes of every shot summed."""
        rng = np.random.default_rng(self.seed)
        positions = element_positions(self.build, self.probe.pitch)
        # Shots with the same transmit differ only by a whole-period shift, unless the
        # scatterers move between them
        traces = np.zeros((self.build.channels, self.periods))
        echoes = {}
        moving = self.scatterers.moving
        for shot in self.shots:
            key = (id(shot.transmit), shot.period if moving else None)
            if key not in echoes:
                scatterers = self.scatterers.at(shot.period) if moving else self.scatterers
                echoes[key] = echo_traces(positions, scatterers, shot.transmit, 0, self.periods,
                                          self.pulse, 1.0)
            traces[:, shot.period:] += echoes[key][:, :self.periods - shot.period]
        self.echo_gain = self.afe_peak / np.abs(traces).max()
        traces *= self.echo_gain
        if self.dc_offset is not None:
            traces += self.dc_offset[:, None]
        return quantize(traces, rng, self.noise)


# Settings helpers

def window_codes(kind="hann"):
    position = (np.arange(WINDOW_ENTRIES) + 0.5) / WINDOW_ENTRIES
    if kind == "hann":
        weight = 0.5 - 0.5 * np.cos(2 * np.pi * position)
    elif kind == "tukey":
        weight = np.minimum(1.0, 0.5 - 0.5 * np.cos(2 * np.pi * np.minimum(position, 1 - position)
                                                     / 0.5))
    elif kind == "hamming":
        weight = 0.54 - 0.46 * np.cos(2 * np.pi * position)
    elif kind == "rect":
        weight = np.ones(WINDOW_ENTRIES)
    else:
        raise ValueError(kind)
    return [int(round(w * 32767)) for w in weight]


def filter_codes(cutoff):
    """Half of a 16-tap Hamming-windowed sinc low-pass, unity DC gain, signed Q1.15."""
    k = np.arange(2 * FILTER_COEFS) - (2 * FILTER_COEFS - 1) / 2
    taps = np.sinc(2 * cutoff * k) * np.hamming(2 * FILTER_COEFS)
    taps /= taps.sum()
    return [int(round(t * 32768)) for t in taps[:FILTER_COEFS]]


def nco_code(cycles_per_step):
    return int(round(cycles_per_step * (1 << 32))) & 0xFFFF_FFFF


def pitch_code(probe):
    """ELEMENT_PITCH as software rounds it from the probe."""
    return to_fixed(probe.pitch, PITCH_FRAC, PITCH_W, signed=False)


def grid(value, frac, width, signed=True):
    """A grid value as programmed, rounded to its field."""
    return to_fixed(value, frac, width, signed) / (1 << frac)


def base_settings(probe=PROBE, f_number=1.5, aperture_min=8.0, decimation=1, rf_mode=0,
                  gain_shift=0, cycles_per_step=CENTRE_FREQUENCY / SAMPLE_RATE, cutoff=0.07,
                  window="hann", base=0x1000_0000, stride=0x1_0000, dead_mask=0):
    return Settings(
        output_base=base,
        output_stride=stride,
        rf_mode=rf_mode,
        decimation=decimation,
        gain_shift=gain_shift,
        nco_step=nco_code(cycles_per_step),
        element_pitch=pitch_code(probe),
        aperture_slope=to_fixed(1.0 / (2 * f_number), APERTURE_SLOPE_FRAC, 16, signed=False),
        aperture_min=to_fixed(aperture_min, APERTURE_MIN_FRAC, 16, signed=False),
        dead_mask=dead_mask,
        filter_coef=filter_codes(cutoff),
        window=window_codes(window),
    )


def begin(case, settings, dc_shift=0):
    if settings.element_pitch != pitch_code(case.probe):
        raise ValueError("ELEMENT_PITCH does not match the probe of the case")
    case.dc_shift = dc_shift
    case.write_settings(settings)
    case.write(REG_DC_CONTROL, dc_shift)
    case.write(REG_IRQ_ENABLE, 0)


def enable(case):
    case.write(REG_CTRL, CTRL_ENABLE | CTRL_SHADOW_COMMIT)


def beam_line(build, centre, spacing):
    """Origin of beam 0 for beams spread evenly around `centre`."""
    return centre - spacing * (build.beams - 1) / 2


def focused_descriptor(build, settings, transmit, x0, dx, n0, count, dr=0.5, wait=100,
                       lag=None, line_slot=0, trigger=FIRST_TRIGGER, late=False, **flags):
    """Descriptor whose linear transmit term follows the wave along the beam axis.

    The grid (x0, dx, dr) is rounded first, and the transmit terms follow the physical wave
    on that grid. The lag is the smallest one (or the largest, with `late`) that keeps every
    tap of every weighted pair inside the ring with TAP_MARGIN samples to spare.
    """
    x0 = grid(x0, POS_FRAC, POS_W)
    dx = grid(dx, POS_FRAC, POS_W)
    dr = grid(dr, RANGE_STEP_FRAC, RANGE_STEP_W, signed=False)
    if isinstance(transmit, PlaneWaveTransmit):
        t0 = transmit.arrival(x0, n0 * dr) - wait
        t1 = dr * np.cos(transmit.angle)
        dt0 = dx * np.sin(transmit.angle)
    else:
        t0 = transmit.arrival(transmit.focus_x, n0 * dr) - wait
        t1 = dr
        dt0 = 0.0
    descriptor = Descriptor.from_geometry(x0, dx, 0.0, t0, dt0, t1, dr, n0, count, wait, 0,
                                          line_slot=line_slot, **flags)
    if lag is None:
        lag = fit_lag(build, settings, descriptor, trigger, late)
    descriptor.output_lag = lag
    return descriptor


def fit_lag(build, settings, descriptor, trigger, late=False):
    """Output lag that keeps weighted taps inside the ring, for the descriptor's pacing."""
    descriptor.output_lag = 0
    firing = Firing(0, descriptor, settings, trigger)
    periods = firing.step_periods()
    ahead, behind = -10**9, 10**9
    for steps in step_chunks(descriptor.sample_count):
        read, _ = quantize_delay(delays(build, firing, steps))
        weighted = apodization(build, firing, steps) != 0
        newest = newest_frame(build, periods[steps][:, None, None]) - firing.capture_index
        ahead = max(ahead, np.where(weighted, read + 2 - newest, -10**9).max())
        behind = min(behind, np.where(weighted, read - 1 - newest, 10**9).min())
    earliest = max(ahead + TAP_MARGIN, INIT_PERIODS[build.name] - descriptor.capture_delay, 0)
    latest = behind + build.ring_depth - 1 - TAP_MARGIN
    if earliest > latest:
        raise ValueError("no output lag keeps this line inside the ring")
    return int(latest if late else earliest)


# Case definitions

def _points_on_beams(build, x0, dx, depths, beams):
    return Scatterers.points([(x0 + b * dx, z) for b, z in zip(beams, depths)])


def _finish(case, last_step):
    case.periods = int(last_step) + DRAIN_PERIODS
    return case


def _single(build, settings, transmit, scatterers, n0, count, dr=0.5, wait=100,
            spacing=None, centre=0.0, origin=None, late=False, seed=1, dc_shift=0):
    case = Case(build, seed=seed)
    begin(case, settings, dc_shift)
    spacing = case.probe.pitch / 2 if spacing is None else spacing
    x0 = beam_line(build, centre, spacing) if origin is None else origin
    descriptor = focused_descriptor(build, settings, transmit, x0, spacing, n0, count, dr=dr,
                                    wait=wait, late=late)
    case.write_descriptor(0, descriptor)
    enable(case)
    case.trigger(FIRST_TRIGGER, 0, transmit)
    case.scatterers = scatterers
    last = Firing(0, descriptor, settings, FIRST_TRIGGER).last_step_period
    return _finish(case, last), descriptor


def point_focused(build):
    settings = base_settings(decimation=1, gain_shift=4)
    spacing = PROBE.pitch / 2
    x0 = beam_line(build, 0.0, spacing)
    beams = [1, 3, build.beams // 2, build.beams - 2, build.beams - 1]
    scatterers = _points_on_beams(build, x0, spacing, [260, 330, 400, 470, 540], beams)
    scatterers += Scatterers.points([(40.0, 300.0), (-60.0, 450.0)])
    transmit = FocusedTransmit(0.0, 400.0, fire=16.0)
    case, _ = _single(build, settings, transmit, scatterers, 400, 800)
    return case


def speckle_focused(build):
    settings = base_settings(decimation=0, gain_shift=2)
    rng = np.random.default_rng(11)
    scatterers = Scatterers.speckle(rng, 6000, (-120.0, 120.0), (180.0, 620.0))
    transmit = FocusedTransmit(0.0, 350.0, fire=16.0)
    case, _ = _single(build, settings, transmit, scatterers, 400, 600)
    return case


def rf_mode(build):
    settings = base_settings(rf_mode=1, gain_shift=4)
    rng = np.random.default_rng(12)
    scatterers = Scatterers.speckle(rng, 3000, (-100.0, 100.0), (140.0, 460.0))
    scatterers.amplitude *= 0.15
    scatterers += Scatterers.points([(0.0, 250.0), (12.0, 380.0)])
    transmit = FocusedTransmit(0.0, 300.0, fire=16.0)
    case, _ = _single(build, settings, transmit, scatterers, 300, 600)
    return case


def dc_removal(build):
    settings = base_settings(rf_mode=1, gain_shift=4)
    rng = np.random.default_rng(20)
    scatterers = Scatterers.speckle(rng, 3000, (-100.0, 100.0), (140.0, 460.0))
    scatterers.amplitude *= 0.3
    scatterers += Scatterers.points([(0.0, 250.0), (-12.0, 380.0)])
    transmit = FocusedTransmit(0.0, 300.0, fire=16.0)
    case, _ = _single(build, settings, transmit, scatterers, 300, 600, dc_shift=5)
    case.dc_offset = rng.integers(-60, 61, build.channels).astype(float)
    return case


def plane_wave_30(build):
    angle = np.radians(30.0)
    dr = 144 / 256
    growth = dr * (1 + np.cos(angle))
    settings = base_settings(decimation=1, gain_shift=3,
                             cycles_per_step=growth * CENTRE_FREQUENCY / SAMPLE_RATE)
    positions = element_positions(build, PROBE.pitch)
    transmit = PlaneWaveTransmit(angle, reference=positions[0], fire=8.0)
    rng = np.random.default_rng(13)
    scatterers = Scatterers.speckle(rng, 6000, (-100.0, 100.0), (150.0, 1050.0))
    scatterers.amplitude *= 0.3
    scatterers += Scatterers.points([(0.0, 300.0), (-20.0, 600.0), (20.0, 900.0)])

    case = Case(build, seed=3)
    begin(case, settings)
    spacing = PROBE.pitch
    x0 = beam_line(build, 0.0, spacing)
    descriptor = focused_descriptor(build, settings, transmit, x0, spacing, 300, 1500, dr=dr,
                                    wait=100, rate=1.0 / growth)
    case.write_descriptor(0, descriptor)
    enable(case)
    case.trigger(FIRST_TRIGGER, 0, transmit)
    case.scatterers = scatterers
    last = Firing(0, descriptor, settings, FIRST_TRIGGER).last_step_period
    return _finish(case, last)


def plane_wave_30_long(build):
    """The plane_wave_30 geometry over a long line, where T1 rounding would show."""
    angle = np.radians(30.0)
    dr = 144 / 256
    growth = dr * (1 + np.cos(angle))
    settings = base_settings(decimation=2, gain_shift=5,
                             cycles_per_step=growth * CENTRE_FREQUENCY / SAMPLE_RATE)
    positions = element_positions(build, PROBE.pitch)
    transmit = PlaneWaveTransmit(angle, reference=positions[0], fire=8.0)
    n0 = 300
    depth = (n0 + LONG_STEPS) * dr
    rng = np.random.default_rng(25)
    scatterers = Scatterers.speckle(rng, 12000, (-100.0, 100.0), (150.0, depth + 50.0))
    scatterers.amplitude *= 0.3
    scatterers += Scatterers.points([(0.0, 300.0), (10.0, depth / 2), (-10.0, depth - 100.0)])

    case = Case(build, seed=7)
    begin(case, settings)
    spacing = PROBE.pitch
    x0 = beam_line(build, 0.0, spacing)
    descriptor = focused_descriptor(build, settings, transmit, x0, spacing, n0, LONG_STEPS,
                                    dr=dr, wait=100, rate=1.0 / growth)
    case.write_descriptor(0, descriptor)
    enable(case)
    case.trigger(FIRST_TRIGGER, 0, transmit)
    case.scatterers = scatterers
    last = Firing(0, descriptor, settings, FIRST_TRIGGER).last_step_period
    return _finish(case, last)


def start_depth_0(build):
    settings = base_settings(decimation=0, gain_shift=3, aperture_min=8.0)
    pitch = PROBE.pitch
    scatterers = Scatterers.points([(0.0, 30.0), (pitch, 60.0), (2 * pitch, 90.0), (0.0, 120.0)])
    transmit = FocusedTransmit(0.0, 200.0, fire=24.0)
    case, descriptor = _single(build, settings, transmit, scatterers, 0, 400,
                               wait=24, spacing=pitch, centre=pitch * (build.beams - 1) / 2)
    assert descriptor.beam_origin == 0 and descriptor.tx_offset == 0
    return case


def shallow(build):
    settings = base_settings(rf_mode=1, gain_shift=2, aperture_min=1.0, f_number=2.0)
    pitch = PROBE.pitch
    rng = np.random.default_rng(19)
    scatterers = Scatterers.speckle(rng, 3000, (-60.0, 80.0), (10.0, 260.0))
    scatterers.amplitude *= 0.3
    scatterers += Scatterers.points([(pitch / 2, 40.0), (1.5 * pitch, 80.0), (0.0, 140.0)])
    transmit = FocusedTransmit(0.0, 200.0, fire=24.0)
    case, _ = _single(build, settings, transmit, scatterers, 0, 400, wait=24,
                      spacing=pitch, centre=pitch / 2 + pitch * (build.beams - 1) / 2)
    return case


def _skin(build, offset, seed):
    """Line from n0 = 0 and T0 = 0 with the middle beam `offset` samples beside the centre element.

    The origin is a whole number of programmed spacings from the element, so with no offset
    the middle beam sits on it exactly and d = 0 at step 0.
    """
    settings = base_settings(rf_mode=1, gain_shift=3, aperture_min=1.0, f_number=1.5)
    spacing = grid(PROBE.pitch, POS_FRAC, POS_W)
    middle = build.beams // 2
    rng = np.random.default_rng(seed)
    scatterers = Scatterers.speckle(rng, 2000, (-50.0, 50.0), (4.0, 220.0))
    scatterers.amplitude *= 0.3
    scatterers += Scatterers.points([(0.0, 12.0), (PROBE.pitch, 45.0), (0.0, 90.0),
                                     (-PROBE.pitch, 150.0)])
    transmit = FocusedTransmit(0.0, 150.0, fire=24.0)
    case, descriptor = _single(build, settings, transmit, scatterers, 0, 320, wait=24,
                               spacing=spacing, origin=offset - middle * spacing)
    assert descriptor.tx_offset == 0 and descriptor.start_depth == 0
    assert descriptor.beam_origin + middle * descriptor.beam_spacing == round(offset * 256)
    return case


def skin_on_element(build):
    return _skin(build, 0.0, 23)


def skin_off_element(build):
    return _skin(build, 3 / 256, 24)


def odd_length(build):
    settings = base_settings(decimation=2, gain_shift=3)
    rng = np.random.default_rng(22)
    scatterers = Scatterers.speckle(rng, 3000, (-100.0, 100.0), (180.0, 520.0))
    scatterers.amplitude *= 0.3
    scatterers += Scatterers.points([(0.0, 320.0), (-10.0, 450.0)])
    transmit = FocusedTransmit(0.0, 350.0, fire=16.0)
    case, _ = _single(build, settings, transmit, scatterers, 400, 603)
    return case


def sparse_rf(build):
    settings = base_settings(rf_mode=1, gain_shift=4, aperture_min=1.0, f_number=2.0)
    pitch = PROBE.pitch
    scatterers = Scatterers.points([(pitch / 2, 40.0), (1.5 * pitch, 80.0), (0.0, 140.0)])
    transmit = FocusedTransmit(0.0, 200.0, fire=24.0)
    case, _ = _single(build, settings, transmit, scatterers, 0, 400, wait=24,
                      spacing=pitch, centre=pitch / 2 + pitch * (build.beams - 1) / 2)
    return case


def dead_element(build):
    middle = build.channels // 2
    mask = (1 << middle) | (1 << (middle + 3))
    sets = [
        base_settings(decimation=1, gain_shift=3),
        base_settings(decimation=1, gain_shift=3, dead_mask=mask),
        base_settings(decimation=1, gain_shift=3),
    ]
    rng = np.random.default_rng(21)
    scatterers = Scatterers.speckle(rng, 3000, (-100.0, 100.0), (180.0, 480.0))
    scatterers.amplitude *= 0.3
    scatterers += Scatterers.points([(0.0, 300.0), (6.0, 420.0)])
    transmit = FocusedTransmit(0.0, 350.0, fire=16.0)
    return _sequence(build, sets, transmit, scatterers, 400, 400)


def ring_wrap(build):
    settings = base_settings(decimation=1, gain_shift=3)
    spacing = PROBE.pitch / 2
    x0 = beam_line(build, 0.0, spacing)
    transmit = FocusedTransmit(0.0, 400.0, fire=16.0)

    # The centre echo of this point reaches the ring at absolute sample 3 * 512.
    depth = (3 * 512 - FIRST_TRIGGER - transmit.fire) / 2
    scatterers = _points_on_beams(build, x0, spacing, [depth, 300.0, 520.0],
                                  [build.beams // 2, 0, build.beams - 1])
    rng = np.random.default_rng(14)
    speckle = Scatterers.speckle(rng, 2000, (-100.0, 100.0), (200.0, 600.0))
    speckle.amplitude *= 0.2
    case, _ = _single(build, settings, transmit, scatterers + speckle, 400, 800, late=True)
    return case


def _sequence(build, settings_list, transmit, scatterers, n0, count, seed=1):
    """Firings on descriptors 0, 1, ... each triggered in the period after the previous last step.

    Each set after the first is written during the previous firing and committed last.
    Firing 1 ends a frame, so the later ones carry frame number 1.
    """
    case = Case(build, seed=seed)
    begin(case, settings_list[0])
    spacing = case.probe.pitch / 2
    x0 = beam_line(build, 0.0, spacing)
    period = FIRST_TRIGGER
    for index, settings in enumerate(settings_list):
        descriptor = focused_descriptor(build, settings, transmit, x0, spacing, n0, count,
                                        line_slot=index, trigger=period, angle=index,
                                        frame_end=int(index == 1))
        case.write_descriptor(index, descriptor)
        if index == 0:
            enable(case)
        elif settings != settings_list[index - 1]:
            done = case.write_settings(settings, period=previous + 8)
            case.write(REG_CTRL, CTRL_ENABLE | CTRL_SHADOW_COMMIT, done)
            period = max(period, done + 8)
        case.trigger(period, index, transmit)
        previous = period
        period = Firing(index, descriptor, settings, period).last_step_period + 1
    case.scatterers = scatterers
    return _finish(case, period)


def back_to_back(build):
    sets = [
        base_settings(decimation=1, gain_shift=3, window="hann", base=0x1000_0000),
        base_settings(rf_mode=1, gain_shift=4, window="tukey", base=0x2000_0000),
        base_settings(decimation=2, gain_shift=2, window="hamming", base=0x3000_0000,
                      dead_mask=(1 << 60) | (1 << 61) | (1 << 70)),
        base_settings(decimation=0, gain_shift=4, window="rect", base=0x1010_0000),
    ]
    rng = np.random.default_rng(15)
    scatterers = Scatterers.speckle(rng, 3000, (-100.0, 100.0), (180.0, 480.0))
    scatterers.amplitude *= 0.3
    scatterers += Scatterers.points([(0.0, 300.0), (-8.0, 400.0)])
    transmit = FocusedTransmit(0.0, 350.0, fire=16.0)
    return _sequence(build, sets, transmit, scatterers, 400, 500)


def shadow_commit(build):
    old = base_settings(decimation=1, gain_shift=2, window="hann", cutoff=0.07)
    new = base_settings(decimation=1, gain_shift=2, window="rect", cutoff=0.12)
    rng = np.random.default_rng(16)
    scatterers = Scatterers.speckle(rng, 3000, (-100.0, 100.0), (180.0, 400.0))
    scatterers.amplitude *= 0.3
    scatterers += Scatterers.points([(0.0, 300.0)])
    transmit = FocusedTransmit(0.0, 300.0, fire=16.0)

    case = Case(build, seed=4)
    begin(case, old)
    spacing = case.probe.pitch / 2
    x0 = beam_line(build, 0.0, spacing)
    triggers = []
    period = FIRST_TRIGGER
    for index in range(4):
        descriptor = focused_descriptor(build, old, transmit, x0, spacing, 400, 300,
                                        line_slot=index, trigger=period)
        case.write_descriptor(index, descriptor)
        triggers.append(period)
        period = Firing(index, descriptor, old, period).last_step_period + 20
    enable(case)
    for index, when in enumerate(triggers):
        case.trigger(when, index, transmit)

    # The new tables land one entry at a time from firing 0 to past trigger 2.
    writes = [item for item in new.register_writes(build.channels)
              if REG_FILTER_COEF <= item[0] < REG_WINDOW + 4 * WINDOW_ENTRIES]
    start, stop = triggers[0] + 10, triggers[2] + 40
    slots = [int(p) for p in np.linspace(start, stop, len(writes))]
    slots = [next((t + 2 for t in triggers if 0 <= t - p <= 6), p) for p in slots]
    for (address, data), when in zip(writes, slots):
        case.write(address, data, int(when))
    case.write(REG_CTRL, CTRL_ENABLE | CTRL_SHADOW_COMMIT, stop + 10)
    assert stop + 10 < triggers[3] - 10

    case.scatterers = scatterers
    return _finish(case, period)


def init_minimum(build):
    settings = base_settings(decimation=0, gain_shift=2, aperture_min=2.0, f_number=3.0)
    pitch = PROBE.pitch
    scatterers = Scatterers.points([(0.0, 40.0), (pitch, 90.0), (0.0, 150.0)])
    wait = min(24, INIT_PERIODS[build.name] // 2)
    lag = INIT_PERIODS[build.name] - wait
    transmit = FocusedTransmit(0.0, 200.0, fire=wait)
    case = Case(build, seed=5)
    begin(case, settings)
    short = focused_descriptor(build, settings, transmit, 0.0, pitch, 0, 300, wait=wait,
                               lag=lag - 1, line_slot=0)
    legal = focused_descriptor(build, settings, transmit, 0.0, pitch, 0, 300, wait=wait,
                               lag=lag, line_slot=1)
    needed = fit_lag(build, settings, Descriptor(**legal.__dict__), FIRST_TRIGGER + 20)
    assert needed <= lag, "the legal firing would read outside the ring"
    case.write_descriptor(0, short)
    case.write_descriptor(1, legal)
    enable(case)
    case.trigger(FIRST_TRIGGER, 0, transmit)
    case.trigger(FIRST_TRIGGER + 20, 1, transmit)
    case.scatterers = scatterers
    last = Firing(1, legal, settings, FIRST_TRIGGER + 20).last_step_period
    return _finish(case, last)


def descriptor_bounds(build):
    """Each descriptor check just failed and then just met, with a short line after each.

    The capture delay and output lag bound is the init_minimum case.
    """
    settings = base_settings(rf_mode=1, gain_shift=3, aperture_min=24.0)
    rng = np.random.default_rng(26)
    scatterers = Scatterers.speckle(rng, 4000, (-100.0, 100.0), (20.0, 500.0))
    scatterers += Scatterers.speckle(rng, 1000, (-100.0, 100.0), (990.0, 1050.0))
    scatterers.amplitude *= 0.5
    scatterers += Scatterers.points([(0.0, 20.0), (0.0, 160.0), (5.0, 240.0), (-3.0, 1020.0)])
    transmit = FocusedTransmit(0.0, 250.0, fire=16.0)
    case = Case(build, seed=6)
    begin(case, settings)
    spacing = PROBE.pitch / 2
    x0 = beam_line(build, 0.0, spacing)

    def legal(trigger, slot, n0=300, count=64, dr=0.5, slope=None, rate=1.0):
        descriptor = focused_descriptor(build, settings, transmit, x0, spacing, n0, count, dr=dr,
                                        line_slot=slot, trigger=trigger, rate=rate)
        if slope is not None:
            descriptor = replace(descriptor, tx_slope=slope, physical=(
                descriptor.physical[0], descriptor.physical[1], slope / (1 << TX_T1_FRAC)))
            descriptor.output_lag = fit_lag(build, settings, descriptor, trigger)
        return descriptor

    steepest = (1 << (TX_T1_W - 1)) - 1
    pairs = [
        ("sample_count", dict(count=1), dict(sample_count=0)),
        ("start_depth", dict(n0=DEPTH_MAX - 128, count=128, dr=1 / 16),
         dict(sample_count=129)),
        ("step_rate high", dict(), dict(step_rate=RATE_ONE + 1)),
        ("step_rate zero", dict(count=2, rate=1 / 64), dict(step_rate=0)),
        ("range_step zero", dict(n0=5000, dr=1 / 256), dict(range_step=0)),
        ("range_step high", dict(n0=160, count=32, dr=0.75, rate=0.5,
                                 slope=1 << (TX_T1_FRAC - 1)),
         dict(range_step=RANGE_STEP_MAX + 1)),
        ("steepest rising line", dict(n0=160, count=32, dr=0.75, rate=0.25, slope=steepest),
         dict(range_step=RANGE_STEP_MAX + 1)),
        ("steepest falling line", dict(n0=160, count=32, dr=0.75, slope=-steepest - 1),
         dict(range_step=RANGE_STEP_MAX + 1)),
    ]

    period = FIRST_TRIGGER
    index = 0
    for _, inside, outside in pairs:
        descriptor = legal(period + 4, index + 1, **inside)
        rejected = replace(descriptor, line_slot=index, **outside)
        case.write_descriptor(index, rejected)
        case.write_descriptor(index + 1, descriptor)
        case.trigger(period, index, transmit)
        case.trigger(period + 4, index + 1, transmit)
        period = Firing(index + 1, descriptor, settings, period + 4).last_step_period + 3
        index += 2
    enable(case)
    case.scatterers = scatterers
    return _finish(case, period)


def range_step_limit(build):
    """A descriptor one LSB above the range-step bound, then the same line at dr = 3/4.

    A focused line grows its delay by 2 dr per step, so S = 2/3 keeps the read point level
    with the write point.
    """
    settings = base_settings(decimation=1, gain_shift=3, f_number=2.0)
    rng = np.random.default_rng(27)
    scatterers = Scatterers.speckle(rng, 3000, (-100.0, 100.0), (200.0, 650.0))
    scatterers.amplitude *= 0.3
    scatterers += Scatterers.points([(0.0, 320.0), (-6.0, 450.0), (6.0, 560.0)])
    transmit = FocusedTransmit(0.0, 450.0, fire=16.0)
    case = Case(build, seed=8)
    begin(case, settings)
    spacing = PROBE.pitch / 2
    x0 = beam_line(build, 0.0, spacing)
    trigger = FIRST_TRIGGER + 20
    dr = RANGE_STEP_MAX / (1 << RANGE_STEP_FRAC)
    legal = focused_descriptor(build, settings, transmit, x0, spacing, 400, 400, dr=dr,
                               line_slot=1, trigger=trigger, rate=2 / 3)
    assert legal.range_step == RANGE_STEP_MAX
    case.write_descriptor(0, replace(legal, line_slot=0, range_step=RANGE_STEP_MAX + 1))
    case.write_descriptor(1, legal)
    enable(case)
    case.trigger(FIRST_TRIGGER, 0, transmit)
    case.trigger(trigger, 1, transmit)
    case.scatterers = scatterers
    return _finish(case, Firing(1, legal, settings, trigger).last_step_period)


def sin_theta_limit(build):
    """A line steered one LSB past the steering bound, then the same line at the bound.

    At abs(sin(theta)) = 0.998 the line runs almost along the array at a depth of r/16, so
    it starts near the left edge and runs under the left half of the elements. A plane wave
    straight down reaches the image point at r cos(theta). The taps fall behind the write
    point by almost a sample per step, and 400 steps still fit the ring.
    """
    settings = base_settings(decimation=1, gain_shift=3, aperture_min=16.0)
    rng = np.random.default_rng(29)
    scatterers = Scatterers.speckle(rng, 3000, (-320.0, 320.0), (2.0, 40.0))
    scatterers.amplitude *= 0.3
    scatterers += Scatterers.points([(-150.0, 10.0), (0.0, 18.0), (120.0, 26.0)])
    transmit = PlaneWaveTransmit(0.0, fire=8.0)
    case = Case(build, seed=10)
    begin(case, settings)
    trigger = FIRST_TRIGGER + 20
    spacing = grid(PROBE.pitch / 2, POS_FRAC, POS_W)
    x0 = grid(beam_line(build, -300.0, spacing), POS_FRAC, POS_W)
    sine = SIN_THETA_MAX / (1 << SIN_FRAC)
    cosine = np.sqrt(1.0 - sine * sine)
    dr, n0, count, wait = 0.5, 160, 400, 20
    r0 = n0 * dr
    t0 = transmit.arrival(x0 + r0 * sine, r0 * cosine) - wait
    legal = Descriptor.from_geometry(x0, spacing, sine, t0, 0.0, dr * cosine, dr, n0, count,
                                     wait, 0, line_slot=1)
    legal.output_lag = fit_lag(build, settings, legal, trigger)
    assert legal.sin_theta == SIN_THETA_MAX
    case.write_descriptor(0, replace(legal, line_slot=0, sin_theta=SIN_THETA_MAX + 1))
    case.write_descriptor(1, legal)
    enable(case)
    case.trigger(FIRST_TRIGGER, 0, transmit)
    case.trigger(trigger, 1, transmit)
    case.scatterers = scatterers
    return _finish(case, Firing(1, legal, settings, trigger).last_step_period)


# A pitch of eight samples: 0.3285 mm at 1540 m/s
EDGE_PROBE = Probe(pitch_mm=8 * SPEED_OF_SOUND / SAMPLE_RATE * 1e3)


def apodization_bin_edges(build):
    """Every element of the aperture on a bin edge of the window index.

    h_min is 4095/16 samples (APERTURE_MIN 0xFFF), which gives gain_mant 2048 and
    gain_shift 8, so g = 2^-8 exactly. With a pitch of eight samples and every beam on an
    element, u = k/32 for the element k pitches from the beam. The window is symmetric,
    and h_min holds over the whole line.
    """
    probe = EDGE_PROBE
    settings = base_settings(probe=probe, decimation=1, gain_shift=4, f_number=2.0,
                             aperture_min=4095 / 16)
    pitch = grid(probe.pitch, POS_FRAC, POS_W)
    middle = build.beams // 2
    rng = np.random.default_rng(28)
    scatterers = Scatterers.speckle(rng, 4000, (-150.0, 150.0), (180.0, 560.0))
    scatterers.amplitude *= 0.3
    scatterers += Scatterers.points([(0.0, 260.0), (-2 * pitch, 360.0), (pitch, 460.0)])
    transmit = FocusedTransmit(0.0, 380.0, fire=16.0)
    case = Case(build, seed=9, probe=probe)
    begin(case, settings)
    descriptor = focused_descriptor(build, settings, transmit, -middle * pitch, pitch, 400, 640,
                                    line_slot=0)
    assert descriptor.beam_origin == -middle * 8 << POS_FRAC
    assert descriptor.beam_spacing == 8 << POS_FRAC
    case.write_descriptor(0, descriptor)
    enable(case)
    case.trigger(FIRST_TRIGGER, 0, transmit)
    case.scatterers = scatterers
    return _finish(case, Firing(0, descriptor, settings, FIRST_TRIGGER).last_step_period)


def _throughput(build, rf):
    settings = [base_settings(rf_mode=rf, decimation=0, gain_shift=4 if rf else 3,
                              base=0x1000_0000, stride=0x4_0000)] * 3
    rng = np.random.default_rng(17)
    scatterers = Scatterers.speckle(rng, 16000, (-150.0, 150.0), (120.0, 1200.0))
    scatterers.amplitude *= 0.3
    scatterers += Scatterers.points([(0.0, 400.0), (0.0, 800.0), (0.0, 1100.0)])
    transmit = FocusedTransmit(0.0, 600.0, fire=16.0)
    return _sequence(build, settings, transmit, scatterers, 200, 2048)


def throughput_rf(build):
    return _throughput(build, 1)


def throughput_iq(build):
    return _throughput(build, 0)


def small_build(build):
    settings = base_settings(decimation=3, gain_shift=2, cutoff=0.04)
    rng = np.random.default_rng(18)
    scatterers = Scatterers.speckle(rng, 3000, (-80.0, 80.0), (180.0, 620.0))
    scatterers.amplitude *= 0.3
    scatterers += Scatterers.points([(0.0, 300.0), (5.0, 450.0)])
    transmit = FocusedTransmit(0.0, 400.0, fire=16.0)
    case, _ = _single(build, settings, transmit, scatterers, 400, 800)
    return case


CASES = {
    "point_focused": point_focused,
    "speckle_focused": speckle_focused,
    "rf_mode": rf_mode,
    "dc_removal": dc_removal,
    "plane_wave_30": plane_wave_30,
    "plane_wave_30_long": plane_wave_30_long,
    "start_depth_0": start_depth_0,
    "skin_on_element": skin_on_element,
    "skin_off_element": skin_off_element,
    "shallow": shallow,
    "sparse_rf": sparse_rf,
    "odd_length": odd_length,
    "dead_element": dead_element,
    "ring_wrap": ring_wrap,
    "back_to_back": back_to_back,
    "shadow_commit": shadow_commit,
    "init_minimum": init_minimum,
    "descriptor_bounds": descriptor_bounds,
    "range_step_limit": range_step_limit,
    "sin_theta_limit": sin_theta_limit,
    "apodization_bin_edges": apodization_bin_edges,
    "throughput_rf": throughput_rf,
    "throughput_iq": throughput_iq,
    "small_build": small_build,
}
