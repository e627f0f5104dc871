"""Cases on the firing settings: every setting changed between firings at the smallest spacing,
the trigger after a capture at both ends of its window, and a capture behind a full FIFO."""

from dataclasses import dataclass

import numpy as np

from beamformer import Firing, apodization, output_count, step_chunks
from capture import BLOCK_SAMPLES, END_PERIODS, block_beats, block_count, last_frame
from capture_cases import CaptureCase, capture_descriptor, end_period
from cases import (PROBE, FocusedTransmit, PlaneWaveTransmit, Scatterers, base_settings,
                   beam_line, begin, enable, fit_lag, focused_descriptor, grid)
from fixed_point import TX_UNIT, exact_transmit, programmed_distance
from formats import (CTRL_ENABLE, CTRL_SHADOW_COMMIT, PITCH_FRAC, PITCH_W, POS_FRAC, POS_W,
                     REG_CTRL, REG_IRQ_ENABLE, SIN_FRAC, SIN_W, STATUS_BITS, Descriptor,
                     element_positions, to_fixed)
from sequencer import CYCLES_PER_PERIOD, INIT_PERIODS

DRAIN_PERIODS = 400
FIRST_LINE = 100
# Gap between an acceptance and the first timed write after it, and between the commit
# and the next trigger
WRITE_GAP = 8

# The design's delay may differ from the exact delay of the programmed fields by the error
# budget of the Delay generator specification (2^-17 sample, plus 13 * 2^-21 of field
# rounding), so a tap position within this distance of a 1/16 midpoint is not fixed by the
# specification. It is 2^-11 on the scale of 16 tau + 1/2.
TIE_DISTANCE = 2.0 ** -11


@dataclass
class SettingsCase(CaptureCase):
    """A capture case whose beamformed lines are also compared bit for bit with the twin.

    ``bit_exact.txt`` holds the twin's value of every output sample that no pair near a
    rounding tie reaches, as ``E <block> <depth> <beam> <I> <Q>``.
    """

    def write_extra(self, out, blocks, exact):
        super().write_extra(out, blocks, exact)
        compared = excluded = 0
        with open(out / "bit_exact.txt", "w") as file:
            for number, block in enumerate(blocks):
                if getattr(block, "capture", False):
                    continue
                fixed = block.defined & ~tie_outputs(self.build, block.firing)
                in_phase, quadrature = block.exact
                for k, b in zip(*np.nonzero(fixed)):
                    file.write(f"E {number} {k} {b} {int(in_phase[k, b])} "
                               f"{int(quadrature[k, b])}\n")
                compared += int(fixed.sum())
                excluded += int(block.defined.sum() - fixed.sum())
        print(f"bit-exact samples: {compared}, {excluded} left to the SER beside a tie")


def tie_outputs(build, firing):
    """Outputs (depths, beams) that a weighted pair near a tie of its tap position reaches.

    A step reaches the RF output of its own depth, and in IQ mode every kept output of
    the 16-tap filter from that step on.
    """
    desc = firing.descriptor
    near = np.zeros((desc.sample_count, build.beams), dtype=bool)
    for steps in step_chunks(desc.sample_count):
        value = (exact_transmit(build, firing, steps) / float(1 << TX_UNIT)
                 + 16.0 * programmed_distance(build, firing, steps))
        weighted = apodization(build, firing, steps) != 0
        close = np.abs(value - np.round(value)) < TIE_DISTANCE
        near[steps] = (weighted & close).any(axis=2)
    if firing.settings.rf_mode:
        return near
    decimation = 1 << firing.settings.decimation
    reached = np.zeros_like(near)
    for lag in range(16):
        reached[lag:] |= near[:desc.sample_count - lag]
    return reached[np.arange(output_count(firing)) * decimation]


def _settings(build, index, scale):
    """Set `index` of the sequence, with the probe's pitch times `scale`. Consecutive sets
    differ in every field."""
    channels = build.channels
    table = [
        dict(rf_mode=0, decimation=1, gain_shift=1, cycles=0.133, cutoff=0.07, window="hann",
             base=0x1000_0000, stride=0x0001_0000, f_number=1.5, aperture_min=4.5),
        dict(rf_mode=1, decimation=2, gain_shift=2, cycles=0.121, cutoff=0.10, window="tukey",
             base=0x2000_0000, stride=0x0002_0000, f_number=2.0, aperture_min=5.0),
        dict(rf_mode=0, decimation=3, gain_shift=3, cycles=0.147, cutoff=0.05,
             window="hamming", base=0x3000_0000, stride=0x0001_8000, f_number=1.2,
             aperture_min=1.5),
        dict(rf_mode=1, decimation=0, gain_shift=2, cycles=0.109, cutoff=0.12, window="rect",
             base=0x1800_0000, stride=0x0003_0000, f_number=2.5, aperture_min=2.5),
        dict(rf_mode=0, decimation=1, gain_shift=1, cycles=0.139, cutoff=0.08, window="hann",
             base=0x2800_0000, stride=0x0001_4000, f_number=1.8, aperture_min=4.0),
    ][index]
    # Dead elements inside the apertures of the lines, and at the ends for the capture
    middle = channels // 2
    dead = [(middle - 2, middle + 3), (middle - 1, middle + 1), (3, channels - 2),
            (middle, middle - 3), (middle + 2, middle - 4)][index]
    settings = base_settings(f_number=table["f_number"], aperture_min=table["aperture_min"],
                             decimation=table["decimation"], rf_mode=table["rf_mode"],
                             gain_shift=table["gain_shift"], cycles_per_step=table["cycles"],
                             cutoff=table["cutoff"], window=table["window"],
                             base=table["base"], stride=table["stride"],
                             dead_mask=sum(1 << channel for channel in dead))
    if scale != 1.0:
        settings.element_pitch = to_fixed(PROBE.pitch * scale, PITCH_FRAC, PITCH_W,
                                          signed=False)
    return settings


def _plane_line(build, settings, transmit, period, wait, centre, spacing, sine, n0, count, dr,
                rate, **flags):
    """Descriptor of a line received along sin(theta) under a plane wave, at W + L equal to
    the initialization time, with every weighted tap inside the ring."""
    x0 = grid(centre - spacing * (build.beams - 1) / 2, POS_FRAC, POS_W)
    dx = grid(spacing, POS_FRAC, POS_W)
    sine = grid(sine, SIN_FRAC, SIN_W)
    r0 = n0 * dr
    cosine = np.sqrt(1.0 - sine * sine)
    t0 = transmit.arrival(x0 + r0 * sine, r0 * cosine) - wait
    t1 = dr * (np.cos(transmit.angle) * cosine + np.sin(transmit.angle) * sine)
    dt0 = dx * np.sin(transmit.angle)
    descriptor = Descriptor.from_geometry(x0, dx, sine, t0, dt0, t1, dr, n0, count, wait, 0,
                                          rate=rate, **flags)
    lag = INIT_PERIODS[build.name] - wait
    needed = fit_lag(build, settings, Descriptor(**descriptor.__dict__), period)
    if needed > lag:
        raise ValueError(f"line at period {period} needs an output lag of {needed}, "
                         f"above {lag}")
    descriptor.output_lag = lag
    return descriptor


def _commit(case, settings, period):
    """Write a whole set from `period` on and commit it. Returns the first period in which
    a trigger surely takes it."""
    done = case.write_settings(settings, period=period)
    case.write(REG_CTRL, CTRL_ENABLE | CTRL_SHADOW_COMMIT, done)
    return done + WRITE_GAP


def settings_every_field(build, with_capture=True):
    """Firings at the smallest W + L, each triggered in the first period after the one
    before it, with every setting and every descriptor field that the datapath reads
    changed between them and committed during the firing before. On the large build a
    capture with a set of its own sits between two beamformed lines."""
    pitch = PROBE.pitch
    # Programmed pitch of each set against the probe's, the first one the probe's own
    scales = [1.0, 0.93, 1.08, 1.05, 0.96]
    small = build.name == "small"
    plan = [
        # Plane-wave tilt in degrees, then the descriptor fields
        dict(tilt=4.0, sine=0.06, spacing=pitch / 2, centre=0.0, n0=20, count=300, dr=0.5,
             rate=0.85, wait=24, slot=5, angle=3, frame_end=1, accumulate=0),
        dict(tilt=-3.0, sine=-0.08, spacing=pitch / 3, centre=-4.0, n0=28, count=310,
             dr=0.45, rate=1.0, wait=30, slot=900, angle=7, frame_end=0, accumulate=1),
        dict(capture=True, count=330, wait=25, slot=17, angle=12, frame_end=1),
        dict(tilt=6.0, sine=0.1, spacing=0.6 * pitch, centre=5.0, n0=14, count=290, dr=0.55,
             rate=0.9, wait=20, slot=333, angle=1, frame_end=0, accumulate=1),
        dict(tilt=-5.0, sine=-0.03, spacing=0.4 * pitch, centre=-2.0, n0=24, count=270,
             dr=0.48, rate=0.97, wait=27, slot=62, angle=9, frame_end=1, accumulate=0),
    ]
    if small:
        # 23 periods of W + L leave room only for lines that start at the skin
        for line, n0, wait, count in zip([plan[0], plan[1], plan[3], plan[4]],
                                         [4, 6, 2, 5], [10, 7, 9, 8], [330, 340, 320, 335]):
            line.update(n0=n0, wait=wait, count=count)
    sets = [_settings(build, number, scale) for number, scale in enumerate(scales)]
    if not with_capture:
        # Without the capture, the last two lines swap so that neighbours still differ
        order = [0, 1, 4, 3]
        plan, sets = [plan[k] for k in order], [sets[k] for k in order]

    case = SettingsCase(build, seed=120 if small else 121, register_pitch=True)
    begin(case, sets[0])

    positions = element_positions(build, pitch)
    rng = np.random.default_rng(122)
    width = float(positions[-1] - positions[0]) / 2
    case.scatterers = Scatterers.speckle(rng, 6000, (-width, width), (2.0, 240.0))
    case.scatterers.amplitude *= 0.3
    case.scatterers += Scatterers.points([(0.0, 30.0), (-6.0, 70.0), (8.0, 110.0),
                                          (0.0, 150.0)])

    period = FIRST_LINE
    for number, (line, settings) in enumerate(zip(plan, sets)):
        if number > 0:
            ready = _commit(case, settings, accepted + WRITE_GAP)
            if ready > period:
                raise ValueError(f"the set of firing {number} lands {ready - period} periods "
                                 f"after the first period allowed")
        if line.get("capture"):
            descriptor = capture_descriptor(line["count"], line["wait"], line["slot"],
                                            angle=line["angle"], frame_end=line["frame_end"])
            case.capture(period, number, descriptor)
            accepted = period
            period = end_period(build, period, descriptor)
            continue
        transmit = PlaneWaveTransmit(np.radians(line["tilt"]), reference=line["centre"],
                                     fire=line["wait"] if small else 8.0)
        descriptor = _plane_line(build, settings, transmit, period, line["wait"],
                                 line["centre"], line["spacing"], line["sine"], line["n0"],
                                 line["count"], line["dr"], line["rate"],
                                 line_slot=line["slot"], angle=line["angle"],
                                 frame_end=line["frame_end"], accumulate=line["accumulate"])
        case.write_descriptor(number, descriptor)
        if number == 0:
            enable(case)
        case.trigger(period, number, transmit)
        accepted = period
        period = Firing(number, descriptor, settings, period).last_step_period + 1
    case.periods = period + DRAIN_PERIODS
    _check_every_field_changes(case, sets, plan)
    return case


def _check_every_field_changes(case, sets, plan):
    """Every shadowed setting and every descriptor field differs between consecutive
    firings, so a field left behind by a context shows in the line after it."""
    settings_fields = ["output_base", "output_stride", "rf_mode", "decimation", "gain_shift",
                       "nco_step", "element_pitch", "aperture_slope", "aperture_min",
                       "dead_mask"]
    descriptor_fields = ["beam_origin", "beam_spacing", "sin_theta", "tx_offset",
                         "tx_beam_offset", "tx_slope", "range_step", "start_depth",
                         "sample_count", "step_rate", "line_slot", "angle", "frame_end",
                         "capture_delay", "output_lag"]
    for number in range(1, len(sets)):
        old, new = sets[number - 1], sets[number]
        same = [name for name in settings_fields if getattr(old, name) == getattr(new, name)]
        same += [f"filter_coef[{k}]" for k in range(len(old.filter_coef))
                 if old.filter_coef[k] == new.filter_coef[k]]
        if old.window == new.window:
            same.append("window")
        before, after = case.descriptors[number - 1], case.descriptors[number]
        fields = descriptor_fields
        if before.capture or after.capture:
            fields = ["line_slot", "angle", "frame_end", "capture_delay", "sample_count"]
        else:
            fields = fields + ["accumulate"]
        same += [name for name in fields if getattr(before, name) == getattr(after, name)]
        if same:
            raise ValueError(f"firings {number - 1} and {number} share {', '.join(same)}")


def settings_every_field_small(build):
    return settings_every_field(build, with_capture=False)


def capture_end_boundary(build):
    """Three captures at different block positions, each followed by a trigger in the last
    period in which the capture must still be in progress and one in the first period in
    which the next trigger must be accepted. The reader begins the last block at the
    earliest in the period after the frame of its last sample and reads it at one beat per
    cycle, so the first of the two is an overrun, and the second starts the next capture."""
    case = CaptureCase(build, seed=123)
    settings = base_settings(base=0x1000_0000, stride=0x0004_0000,
                             dead_mask=(1 << 2) | (1 << (build.channels - 3)))
    begin(case, settings)
    case.write(REG_IRQ_ENABLE, 1 << STATUS_BITS["TRIGGER_OVERRUN"])
    reads = block_beats(build) // CYCLES_PER_PERIOD
    period = 64
    captures = [(40, 3, 0), (9, 0, 1), (100, 6, 2)]
    for number, (count, wait, slot) in enumerate(captures):
        descriptor = capture_descriptor(count, wait, slot, angle=number + 1,
                                        frame_end=number % 2)
        case.capture(period, 2 * number, descriptor)
        last = last_frame(period + wait, count)
        refused = last + reads
        accepted = end_period(build, period, descriptor)
        assert accepted == refused + 2 == last + END_PERIODS[build.name] + 1
        case.timeline.append((refused, "TRIGGER", 2 * number + 1))
        case.write_descriptor(2 * number + 1, capture_descriptor(20, 1, 10 + slot))
        period = accepted
    closing = capture_descriptor(16, 2, 9, angle=7)
    case.capture(period, 6, closing)
    enable(case)
    case.periods = end_period(build, period, closing) + DRAIN_PERIODS
    return case


def capture_behind_full_fifo(build):
    """An RF line whose beats pile up in the output FIFO while AW and W are held, and a
    capture at W = 0 in the period after its last step. The hold lasts past the frame of
    the capture's first block, when the FIFO has less room than a block, so the reader
    must wait. Once the hold ends, the FIFO drains and the reader catches up long before
    any block nears the ring depth, so the capture must be whole with no OVERFLOW."""
    settings = base_settings(rf_mode=1, gain_shift=4, base=0x1000_0000, stride=0x0004_0000,
                             dead_mask=1 << 7)
    case = CaptureCase(build, seed=124)
    begin(case, settings)
    case.write(REG_IRQ_ENABLE, 1 << STATUS_BITS["OVERFLOW"])
    rng = np.random.default_rng(125)
    case.scatterers = Scatterers.speckle(rng, 4000, (-80.0, 80.0), (90.0, 600.0))
    case.scatterers.amplitude *= 0.3
    case.scatterers += Scatterers.points([(0.0, 200.0), (-6.0, 400.0)])
    transmit = FocusedTransmit(0.0, 350.0, fire=16.0)
    spacing = PROBE.pitch / 2
    period = 100
    count = 1000
    line = focused_descriptor(build, settings, transmit, beam_line(build, 0.0, spacing),
                              spacing, 200, count, wait=24, line_slot=0, trigger=period)
    case.write_descriptor(0, line)
    case.trigger(period, 0, transmit)
    last = Firing(0, line, settings, period).last_step_period

    # An RF line of the large build makes one beat per step. Held for this many of its
    # steps, it leaves less room in the 768-beat FIFO than one capture block.
    held_steps = build.fifo_beats - block_beats(build) + 20
    assert held_steps < build.fifo_beats - 40 and held_steps < count
    capture = capture_descriptor(80, 0, 1)
    first_block = last + 1 + BLOCK_SAMPLES
    stall_start = last - held_steps
    stall_end = first_block + 4 * BLOCK_SAMPLES
    case.bus.append(("STALL_WRITES", stall_start, (stall_end - stall_start) * CYCLES_PER_PERIOD))
    case.capture(last + 1, 1, capture)
    # Even at half a beat per cycle after the hold, the reader begins every block within
    # the hold and the drain of the FIFO and the capture, far inside the R - 8 frames
    # that the ring gives it
    blocks = block_count((last + 1) % BLOCK_SAMPLES, capture.sample_count)
    drain = 2 * (build.fifo_beats + blocks * block_beats(build)) // CYCLES_PER_PERIOD
    first_sample = last + 1 - (last + 1) % BLOCK_SAMPLES
    assert stall_end + drain - first_sample < build.ring_depth - 8
    case.busy[last + 1] = (last_frame(last + 1, capture.sample_count),
                           stall_end + drain + END_PERIODS[build.name])
    enable(case)
    case.periods = stall_end + drain + DRAIN_PERIODS
    return case


SETTINGS_CASES = {
    "settings_every_field": settings_every_field,
    "settings_every_field_small": settings_every_field_small,
    "capture_end_boundary": capture_end_boundary,
    "capture_behind_full_fifo": capture_behind_full_fifo,
}
