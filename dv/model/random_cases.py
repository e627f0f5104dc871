"""Random top-level cases on fixed seeds: descriptors, settings, AXI traffic, errors and resets."""

from dataclasses import dataclass, field, replace

import numpy as np

from beamformer import Firing, dc_removal, load_interp_table
from capture import block_beats, capture_block
from cases import (APB_SPACING, FIRST_TRIGGER, PROBE, Case, base_settings, begin, fit_lag, grid,
                   window_codes)
from echo import CENTRE_FREQUENCY, SAMPLE_RATE, FocusedTransmit, PlaneWaveTransmit, Scatterers
from formats import (BEAT_BYTES, CTRL_ENABLE, CTRL_SHADOW_COMMIT, DEPTH_MAX, POS_FRAC, POS_W,
                     RANGE_STEP_FRAC, RANGE_STEP_W, RATE_ONE, REG_CTRL, REG_IRQ_ENABLE,
                     SIN_FRAC, SIN_W, STATUS_BITS, Descriptor, descriptor_address,
                     element_positions)
from line_block import line_block
from sequencer import INIT_PERIODS, RANGE_STEP_MAX, SIN_THETA_MAX, run_sequencer

# Seed of each named case, and how many segments (runs between core resets) it has
RANDOM_CASES = {
    "random_1": (1, 2),
    "random_2": (2, 2),
    "random_3": (3, 3),
    "random_4": (4, 2),
    "random_small": (26, 2),
    "random_capture_small": (37, 2),
}

# Cases whose segments also draw capture firings
CAPTURE_SEQUENCES = {"random_capture_small"}

# Share of the firings outside a compounding frame that capture
CAPTURE_SHARE = 0.4

# No stall of the port within this many periods before a capture, nor during it, so the
# reader never falls behind and the next trigger's outcome stays the model's
CAPTURE_STALL_GUARD = 150

# Largest output the gain is set for, with room for the rounding of the design
OUTPUT_PEAK = 30000

# Descriptor 1023 is never triggered; the APB reset events write and read its word 3
PROBE_INDEX = 1023
PROBE_WORD = 3

# Each segment writes its own 256 MB region, so blocks of different segments never meet
REGION = 0x1000_0000
STRIDES = [0x1920, 0x2000, 0x2A30, 0x4000, 0x1_0000]

# Periods per setup write when the setup follows a core reset
SETUP_PERIODS_PER_WRITE = 4

# A line whose last step lies this far before a core reset must have landed
SETTLE_PERIODS = 200

# No timed APB write within this many periods of a reset
RESET_GUARD = 24

# Share of drawn firings whose descriptor fails one acceptance check
ILLEGAL_SHARE = 1 / 8

# Fields of the acceptance checks (Sequencer specification, Descriptor checks)
ILLEGAL_FIELDS = ("sample_count", "start_depth", "capture_delay + output_lag", "step_rate",
                  "range_step", "sin_theta")

# The counter reads of a segment cut by rst_n take about ten periods, and no
# trigger, timed write or presetn may fall among them
COUNTS_PERIODS = 16

AXI_RESP_SLVERR = 2
AXI_RESP_DECERR = 3


@dataclass
class Segment:
    """One run from a reset to the next: a model case plus the testbench events."""

    case: Case
    events: list = field(default_factory=list)
    reset: tuple = None
    slots: dict = field(default_factory=dict)
    optional: set = field(default_factory=set)
    outcome: object = None
    blocks: list = field(default_factory=list)
    samples: object = None
    quiet: list = field(default_factory=list)
    probe: tuple = None
    irq_enable: int = 0
    end_with_reset: bool = False
    captures: list = field(default_factory=list)
    peak: float = 0.0
    illegal: list = field(default_factory=list)
    counts_period: int = None
    # (trigger, end) periods of every capture firing
    capture_windows: list = field(default_factory=list)


# Draws

def draw_settings(rng, build, base):
    settings = base_settings(
        f_number=float(rng.uniform(1.0, 3.0)),
        aperture_min=float(rng.choice([1.0, 4.0, 8.0, 16.0])),
        decimation=int(rng.integers(0, 4)),
        rf_mode=int(rng.random() < 0.4),
        gain_shift=8,
        cycles_per_step=float(rng.uniform(0.6, 1.4)) * CENTRE_FREQUENCY / SAMPLE_RATE,
        cutoff=float(rng.uniform(0.04, 0.15)),
        window=str(rng.choice(["hann", "tukey", "hamming", "rect"])),
        base=base + 16 * int(rng.integers(0, 256)),
        stride=int(rng.choice(STRIDES)),
    )
    if rng.random() < 0.3:
        for channel in rng.choice(build.channels, int(rng.integers(1, 4)), replace=False):
            settings.dead_mask |= 1 << int(channel)
    return settings


def change_settings(rng, build, settings, region):
    """A new live set that differs from `settings` in a few registers."""
    new = settings.copy()
    new.rf_mode = int(rng.random() < 0.4)
    new.decimation = int(rng.integers(0, 4))
    if rng.random() < 0.5:
        new.output_base = region + 0x0400_0000 * int(rng.integers(0, 3)) + 16 * int(
            rng.integers(0, 256))
        new.output_stride = int(rng.choice(STRIDES))
    if rng.random() < 0.3:
        new.dead_mask = 0
        for channel in rng.choice(build.channels, int(rng.integers(0, 3)), replace=False):
            new.dead_mask |= 1 << int(channel)
    if rng.random() < 0.25:
        new.window = window_codes(str(rng.choice(["hann", "tukey", "hamming", "rect"])))
    if rng.random() < 0.3:
        new.aperture_min = int(rng.choice([16, 64, 128, 256]))
    return new


def draw_transmit(rng, build):
    if rng.random() < 0.5:
        return FocusedTransmit(float(rng.uniform(-30.0, 30.0)), float(rng.uniform(150.0, 450.0)),
                               fire=16.0)
    positions = element_positions(build, PROBE.pitch)
    return PlaneWaveTransmit(np.radians(float(rng.uniform(-20.0, 20.0))),
                             reference=float(rng.choice([positions[0], 0.0, positions[-1]])),
                             fire=8.0)


def line_descriptor(build, settings, transmit, x0, dx, sin_theta, n0, count, dr, wait, rate,
                    trigger, extra_lag, **flags):
    """Descriptor on a rounded grid whose transmit terms follow the wave along the beam axis.

    A plane wave may be received on lines steered by its own angle, and then the wave meets
    the image point of step j at a time that is linear in j, so T1 stays exact.
    """
    x0 = grid(x0, POS_FRAC, POS_W)
    dx = grid(dx, POS_FRAC, POS_W)
    dr = grid(dr, RANGE_STEP_FRAC, RANGE_STEP_W, signed=False)
    sine = grid(sin_theta, SIN_FRAC, SIN_W)
    cosine = np.sqrt(1.0 - sine * sine)
    r0 = n0 * dr
    if isinstance(transmit, PlaneWaveTransmit):
        t0 = transmit.arrival(x0 + r0 * sine, r0 * cosine) - wait
        t1 = dr * (sine * np.sin(transmit.angle) + cosine * np.cos(transmit.angle))
        dt0 = dx * np.sin(transmit.angle)
    else:
        t0 = transmit.arrival(transmit.focus_x, r0) - wait
        t1 = dr
        dt0 = 0.0
    descriptor = Descriptor.from_geometry(x0, dx, sine, t0, dt0, t1, dr, n0, count, wait, 0,
                                          rate=rate, **flags)
    descriptor.output_lag = fit_lag(build, settings, descriptor, trigger) + extra_lag
    return descriptor


def draw_grid(rng, build, transmit):
    sin_theta = 0.0
    if isinstance(transmit, PlaneWaveTransmit) and rng.random() < 0.4:
        sin_theta = float(np.sin(transmit.angle))
    spacing = PROBE.pitch * float(rng.choice([0.5, 0.75, 1.0]))
    centre = float(rng.uniform(-30.0, 30.0))
    return dict(sin_theta=sin_theta, spacing=spacing,
                x0=centre - spacing * (build.beams - 1) / 2,
                dr=int(rng.integers(128, RANGE_STEP_MAX + 1)) / 256,
                count=int(rng.integers(32, 201)),
                n0=int(rng.integers(20, 80) if rng.random() < 0.5 else rng.integers(80, 300)))


def draw_descriptor(rng, build, settings, transmit, trigger, fixed=None, **flags):
    """A legal short line with W + L close to the smallest that keeps its taps in the ring.

    The angles of a compounding frame share one grid, given as `fixed`.
    """
    for _ in range(50):
        grid_draw = fixed if fixed is not None else draw_grid(rng, build, transmit)
        sin_theta, spacing, x0 = grid_draw["sin_theta"], grid_draw["spacing"], grid_draw["x0"]
        dr, count, n0 = grid_draw["dr"], grid_draw["count"], grid_draw["n0"]
        wait = int(rng.integers(8, 60))
        rate = int(rng.integers(12_000, 32_769)) / 32_768
        extra_lag = int(rng.choice([0, 0, 0, 1, 3, 10]))
        try:
            descriptor = line_descriptor(build, settings, transmit, x0, spacing, sin_theta, n0,
                                         count, dr, wait, rate, trigger, extra_lag, **flags)
        except ValueError:
            continue
        if descriptor.capture_delay + descriptor.output_lag >= INIT_PERIODS[build.name]:
            return descriptor
    raise ValueError("no legal line found in 50 draws")


def beyond(rng, limit, top):
    """Half of the time the first code past `limit`, otherwise any code up to `top`."""
    if rng.random() < 0.5:
        return limit + 1
    return int(rng.integers(limit + 1, top + 1))


def bad_descriptor(rng, build, good):
    """A copy of a legal descriptor that fails one acceptance check, at its limit or far past it.

    Returns the field and the descriptor.
    """
    name = str(rng.choice(ILLEGAL_FIELDS))
    if name == "sample_count":
        return name, replace(good, sample_count=0)
    if name == "start_depth":
        depth = beyond(rng, DEPTH_MAX - good.sample_count, DEPTH_MAX - 1)
        return name, replace(good, start_depth=depth)
    if name == "capture_delay + output_lag":
        total = INIT_PERIODS[build.name] - beyond(rng, 0, INIT_PERIODS[build.name])
        wait = min(good.capture_delay, total)
        return name, replace(good, capture_delay=wait, output_lag=total - wait)
    if name == "step_rate":
        rate = 0 if rng.random() < 0.3 else beyond(rng, RATE_ONE, (1 << 16) - 1)
        return name, replace(good, step_rate=rate)
    if name == "range_step":
        step = 0 if rng.random() < 0.3 else beyond(rng, RANGE_STEP_MAX, (1 << RANGE_STEP_W) - 1)
        return name, replace(good, range_step=step)
    magnitude = beyond(rng, SIN_THETA_MAX, 1 << (SIN_W - 1))
    negative = magnitude == 1 << (SIN_W - 1) or rng.random() < 0.5
    return name, replace(good, sin_theta=-magnitude if negative else magnitude)


# Segment construction

def draw_capture(rng, build, settings, line_slot):
    """A capture of a few samples to a few hundred, opening 0 to 40 periods after its
    trigger, that fits the stride at any block position."""
    fits = (settings.output_stride // BEAT_BYTES - 1) // block_beats(build)
    longest = 8 * (fits - 1) - 6
    count = int(rng.integers(1, 48) if rng.random() < 0.4 else rng.integers(100, 601))
    count = max(1, min(count, longest))
    return Descriptor(capture=1, sample_count=count, capture_delay=int(rng.integers(0, 41)),
                      line_slot=line_slot, angle=int(rng.integers(0, 16)),
                      frame_end=int(rng.random() < 0.3))


def build_segment(rng, build, number, firings, first_trigger, end_with_reset, captures=False):
    case = Case(build, seed=int(rng.integers(1, 1 << 30)))
    region = REGION * (number + 1)
    settings = draw_settings(rng, build, region)
    dc_shift = int(rng.choice([0, 0, 5]))
    begin(case, settings, dc_shift)
    if dc_shift:
        case.dc_offset = rng.integers(-40, 41, build.channels).astype(float)
    irq_enable = int(rng.integers(0, 1 << 11))
    case.setup = [item for item in case.setup if item[0] != REG_IRQ_ENABLE]
    case.write(REG_IRQ_ENABLE, irq_enable)
    segment = Segment(case)
    probe_old = int(rng.integers(0, 1 << 32))
    case.write(descriptor_address(PROBE_INDEX, PROBE_WORD), probe_old)

    indices = [int(i) for i in rng.choice(PROBE_INDEX, 2 * firings + 1, replace=False)]
    slots = [int(s) for s in rng.choice(1024, firings, replace=False)]
    spare_index = indices.pop()

    # Descriptors are written in the setup, so the trigger period of each line is fixed
    # before its descriptor is drawn; the sequence is laid out firing by firing.
    period = first_trigger
    previous = None
    previous_overrun = False
    quiet = []  # (start, end) periods of each line, for stalls and reset events
    live = settings
    wrote_spare = False
    frame = []  # angles still to fire in the current compounding frame
    for i in range(firings):
        transmit = draw_transmit(rng, build)
        writes_during_previous = False
        extra_triggers = False
        cursor = period
        in_frame = bool(frame)

        if previous is not None and not in_frame and rng.random() < 0.15:
            # A trigger while ENABLE is clear
            if not wrote_spare:
                case.write_descriptor(spare_index, replace(
                    previous[1], frame_end=int(rng.random() < 0.5)))
                wrote_spare = True
            case.write(REG_CTRL, 0, cursor + 2)
            case.timeline.append((cursor + 10, "TRIGGER", spare_index))
            case.write(REG_CTRL, CTRL_ENABLE, cursor + 16)
            cursor += 22
            extra_triggers = True

        if previous is not None and not in_frame and rng.random() < 0.4:
            new = change_settings(rng, build, live, region)
            old_writes = dict(live.register_writes(build.channels))
            writes = [(a, d) for a, d in new.register_writes(build.channels)
                      if old_writes.get(a) != d]
            start = cursor + 2
            if (not extra_triggers and not previous_overrun and rng.random() < 0.5
                    and previous[0] + 8 + APB_SPACING * (len(writes) + 1) < cursor):
                start = previous[0] + 8
                writes_during_previous = True
            for count, (address, data) in enumerate(writes):
                case.write(address, data, start + APB_SPACING * count)
            done = start + APB_SPACING * len(writes)
            case.write(REG_CTRL, CTRL_ENABLE | CTRL_SHADOW_COMMIT, done)
            cursor = max(cursor, done + 8)
            live = new

        trigger = cursor
        fixed = None
        if not in_frame and i + 1 < firings and rng.random() < 0.4:
            # A compounding frame of two or three angles onto one line slot. Now and then
            # an angle index is skipped, which breaks the frame.
            size = min(int(rng.integers(2, 4)), firings - i)
            first_angle = int(rng.integers(0, 17 - size))
            angles = [first_angle + k for k in range(size)]
            if rng.random() < 0.15:
                angles[-1] = (angles[-1] + 1) % 16
            shared = draw_grid(rng, build, transmit)
            frame = [dict(slot=slots[i], grid=shared, angle=angle,
                          accumulate=int(k > 0), frame_end=int(k == size - 1))
                     for k, angle in enumerate(angles)]
        if captures and not frame and rng.random() < CAPTURE_SHARE:
            descriptor = draw_capture(rng, build, live, slots[i])
            segment.slots[(trigger, "TRIGGER", indices[i])] = int(rng.integers(0, 16))
            if rng.random() < ILLEGAL_SHARE:
                # Skipped at acceptance: a capture with N = 0 or accumulate set
                name = str(rng.choice(["sample_count", "accumulate"]))
                descriptor = replace(descriptor, **{name: 0 if name == "sample_count" else 1})
                case.write_descriptor(indices[i], descriptor)
                case.timeline.append((trigger, "TRIGGER", indices[i]))
                segment.illegal.append((trigger, f"capture {name}", getattr(descriptor, name)))
                previous = (trigger, descriptor, trigger)
                previous_overrun = False
                period = trigger + int(rng.choice([1, 2, 5, 20]))
                continue
            case.write_descriptor(indices[i], descriptor)
            case.timeline.append((trigger, "TRIGGER", indices[i]))
            firing = Firing(indices[i], descriptor, live, trigger)
            last = firing.last_step_period
            previous_overrun = False
            if not writes_during_previous and rng.random() < 0.2 and last - trigger > 8:
                # A trigger while the capture runs
                when = int(rng.integers(trigger + 2, last - 2))
                case.timeline.append((when, "TRIGGER", indices[int(rng.integers(0, i + 1))]))
                previous_overrun = True
            segment.capture_windows.append((trigger, firing.next_trigger_period(build)))
            quiet.append((trigger + 4, last + 60, 0))
            previous = (trigger, descriptor, last)
            period = firing.next_trigger_period(build) + int(rng.choice([0, 0, 1, 4, 20, 60]))
            continue
        if frame:
            angle = frame.pop(0)
            transmit = PlaneWaveTransmit(np.radians(float(rng.uniform(-15.0, 15.0))), fire=8.0)
            fixed = dict(angle["grid"], sin_theta=0.0)
            flags = dict(line_slot=angle["slot"], angle=angle["angle"],
                         accumulate=angle["accumulate"], frame_end=angle["frame_end"])
        else:
            flags = dict(line_slot=slots[i], angle=int(rng.integers(0, 16)),
                         accumulate=int(rng.random() < 0.1), frame_end=int(rng.random() < 0.3))
        descriptor = draw_descriptor(rng, build, live, transmit, trigger, fixed, **flags)
        segment.slots[(trigger, "TRIGGER", indices[i])] = int(rng.integers(0, 16))
        if rng.random() < ILLEGAL_SHARE:
            # Skipped at acceptance. An angle of a frame lost this way leaves the
            # later angles of its line flagged.
            name, descriptor = bad_descriptor(rng, build, descriptor)
            case.write_descriptor(indices[i], descriptor)
            case.timeline.append((trigger, "TRIGGER", indices[i]))
            value = (descriptor.capture_delay + descriptor.output_lag
                     if name.startswith("capture") else getattr(descriptor, name))
            segment.illegal.append((trigger, name, value))
            previous = (trigger, descriptor, trigger)
            previous_overrun = False
            period = trigger + int(rng.choice([1, 2, 5, 20]))
            continue
        case.write_descriptor(indices[i], descriptor)
        case.trigger(trigger, indices[i], transmit)
        last = Firing(indices[i], descriptor, live, trigger).last_step_period

        previous_overrun = False
        if not writes_during_previous and rng.random() < 0.2 and last - trigger > 8:
            # A trigger while steps remain
            when = int(rng.integers(trigger + 2, last - 2))
            case.timeline.append((when, "TRIGGER", indices[int(rng.integers(0, i + 1))]))
            previous_overrun = True

        quiet.append((trigger + 4, last + 60, descriptor.accumulate))
        previous = (trigger, descriptor, last)
        gap = int(rng.choice([1, 1, 2, 5, 20, 60]))
        period = last + gap

    case.write(REG_CTRL, CTRL_ENABLE | CTRL_SHADOW_COMMIT)
    segment.quiet = quiet
    case.scatterers = scatterers(rng)
    case.periods = period + 400
    segment.probe = (probe_old, int(rng.integers(0, 1 << 32)))
    segment.irq_enable = irq_enable
    segment.end_with_reset = end_with_reset
    return segment


def scatterers(rng):
    speckle = Scatterers.speckle(rng, 4000, (-130.0, 130.0), (20.0, 800.0))
    speckle.amplitude *= 0.3
    points = Scatterers.points([(float(rng.uniform(-40, 40)), float(rng.uniform(60, 700)))
                                for _ in range(4)])
    return speckle + points


STALL_PERIODS = 2048 // 16


def draw_axi(rng, segment):
    """Latency, readiness and stalls of the memory model for a segment.

    With captures in the segment W stays ready often enough to take a capture's beats
    as fast as the rings fill, so no capture lasts longer than without backpressure.
    """
    axi = dict(wr_latency=int(rng.choice([16, 100, 400, 1000])),
               rd_latency=int(rng.choice([16, 200, 800])),
               aw_ready=int(rng.choice([100, 90, 60])),
               w_ready=int(rng.choice([100, 80] if segment.capture_windows else [100, 80, 50])),
               b_valid=int(rng.choice([100, 90, 70])),
               r_valid=int(rng.choice([100, 80])))
    segment.events.append("AXI " + " ".join(str(axi[k]) for k in
                                             ("wr_latency", "rd_latency", "aw_ready", "w_ready",
                                              "b_valid", "r_valid")))
    return axi


def writes_near(case, low, high):
    return any(e[1] == "W" and low <= e[0] <= high for e in case.timeline)


def place_events(rng, segment, build):
    """Stalls, an APB reset and the core reset of a segment."""
    case = segment.case
    axi = draw_axi(rng, segment)

    # Core reset in the middle of a later line or in its drain
    reset_period = None
    if segment.end_with_reset:
        triggers = sorted(e for e in case.timeline if e[1] == "TRIGGER")
        shots = sorted(case.shots, key=lambda s: s.period)
        later = shots[max(1, len(shots) // 2):]
        accumulating = [s for s in later if case.descriptors[s.index].accumulate]
        if accumulating and rng.random() < 0.6:
            later = accumulating
        for _ in range(100):
            shot = later[int(rng.integers(0, len(later)))]
            descriptor = case.descriptors[shot.index]
            start = shot.period + descriptor.capture_delay + descriptor.output_lag
            steps = int(descriptor.sample_count * 32_768 / descriptor.step_rate)
            candidate = int(rng.integers(start, start + steps + 40))
            if not writes_near(case, candidate - RESET_GUARD, candidate + 2) and not any(
                    candidate - 2 <= t[0] <= candidate + 2 for t in triggers):
                reset_period = candidate
                break
        if reset_period is None:
            raise ValueError("no quiet period for the core reset")
        segment.reset = (reset_period, int(rng.integers(0, 16)), int(rng.integers(4, 40)))
        case.timeline = [e for e in case.timeline if e[0] < reset_period]
        case.shots = [s for s in case.shots if s.period < reset_period]

    # Stalls of the whole port, none near a core reset or a capture
    for low, high, _ in segment.quiet:
        if rng.random() < 0.35:
            when = int(rng.integers(low, high))
            if reset_period is not None and when > reset_period - 2 * SETTLE_PERIODS:
                continue
            if any(when <= end + 2 and when + STALL_PERIODS >= start - CAPTURE_STALL_GUARD
                   for start, end in segment.capture_windows):
                continue
            segment.events.append(f"STALL {when} {int(rng.integers(0, 16))} "
                                  f"{int(rng.choice([200, 800, 2048]))}")

    # presetn alone with a probe access in flight, away from every timed write
    windows = segment.quiet
    if any(w[2] for w in windows) and rng.random() < 0.6:
        windows = [w for w in windows if w[2]]
    for _ in range(100):
        low, high, _ = windows[int(rng.integers(0, len(windows)))]
        when = int(rng.integers(low, high))
        if reset_period is not None and when > reset_period - RESET_GUARD:
            continue
        if writes_near(case, when - 12, when + 30):
            continue
        write = int(rng.random() < 0.6)
        segment.events.append(
            f"APB_RESET {when} {write} {descriptor_address(PROBE_INDEX, PROBE_WORD):04x} "
            f"{segment.probe[1]:08x} {segment.probe[0]:08x} {int(rng.integers(1, 5))} "
            f"{int(rng.integers(1, 6))}")
        break

    if reset_period is not None:
        place_counts(segment, build, reset_period)
    return axi


def place_counts(segment, build, reset_period):
    """Trigger counters read at the latest quiet stretch before the core reset.

    The end of a segment that drains checks them from status.txt, but a segment cut by
    rst_n loses them, so its skipped and ignored triggers are checked here.
    """
    case = segment.case
    triggers = [e[0] for e in case.timeline if e[1] == "TRIGGER"]
    writes = [e[0] for e in case.timeline if e[1] == "W"]
    presets = [int(e.split()[1]) for e in segment.events if e.startswith("APB_RESET")]
    for start in range(reset_period - COUNTS_PERIODS - 4, min(triggers), -1):
        end = start + COUNTS_PERIODS
        if any(start - 2 <= t <= end for t in triggers + writes):
            continue
        if any(p <= end + 2 and p + 40 >= start for p in presets):
            continue
        counts = run_sequencer(build, case.setup,
                               [e for e in case.timeline if e[0] < start]).counts
        segment.events.append(" ".join(
            ["COUNTS", str(start)] + [str(counts.get(name, 0)) for name in
                                      ("TRIGGER_OVERRUN", "TRIGGER_DISABLED",
                                       "DESCRIPTOR_ERROR")]))
        segment.counts_period = start
        return


def bursts(start, first, beats):
    """(address, beats) of the INCR bursts that cover `beats` beats from `first` on."""
    result = []
    address = start + BEAT_BYTES * first
    left = beats
    while left > 0:
        cap = min(16, 256 - ((address >> 4) & 0xFF), left)
        result.append((address, cap))
        address += BEAT_BYTES * cap
        left -= cap
    return result


def place_errors(rng, segment):
    """Error ranges on single data beats of lines that are sure to land.

    The memory model answers a write burst that touches a range with the error, and a read
    with the error on the beats inside the range only. The beat is past the first 16, so a
    compounding read of the header beat never fails and the outcome stays the one of the
    Interface specification, section Compounding.
    """
    ranges = []
    for number, block in enumerate(segment.blocks):
        if number in segment.optional or block.beats < 17 or rng.random() > 0.3:
            continue
        beat = int(rng.integers(16, block.beats + 1))
        address = block.address + BEAT_BYTES * beat
        resp = int(rng.choice([AXI_RESP_SLVERR, AXI_RESP_DECERR]))
        segment.events.append(f"ERROR {address:08x} {address + BEAT_BYTES - 1:08x} {resp}")
        ranges.append((address, address + BEAT_BYTES - 1))
    return ranges


def touches(ranges, address, beats):
    last = address + BEAT_BYTES * beats - 1
    return any(address <= high and last >= low for low, high in ranges)


HEADER_FLAGS = 0x3F
FLAG_WRITE_ERROR = 1 << 1
FLAG_READ_ERROR = 1 << 2
FLAG_ANGLE_SEQUENCE = 1 << 4
FLAG_SATURATED = 1 << 5


def beat_of_samples(build, block):
    """Data beat (1 is the first) of every output sample of a block, shape (depths, beams)."""
    depths = block.in_phase.shape[0]
    position = np.arange(depths)[:, None] * build.beams + np.arange(build.beams)[None, :]
    size = 2 if block.firing.settings.rf_mode else 4
    return 1 + position * size // BEAT_BYTES


def combine(segment, build, ranges, ring):
    """Error flags, captures and compounding of every block, in line order.

    Memory is followed per block address as the headers and sums that the lines leave there.
    A capture line leaves no partial line, and its slot record is cleared, so nothing
    continues it. Returns False when a compounded sum would saturate.
    """
    stored = {}
    write_capture = read_capture = None
    status = 0
    run = -1
    before = None
    for number, block in enumerate(segment.blocks):
        desc = block.firing.descriptor
        # A new frame or an applied SHADOW_COMMIT starts a run
        if before is None or block.firing.frame != before.frame or block.firing.commit:
            run += 1
        before = block.firing
        if desc.capture:
            failed = [(low - block.address) // BEAT_BYTES - 1 for low, _ in ranges
                      if block.address + BEAT_BYTES <= low
                      < block.address + BEAT_BYTES * (block.beats + 1)]
            block = capture_block(build, block.firing, ring, None, failed)
            segment.blocks[number] = block
            if block.failed_bursts:
                status |= FLAG_WRITE_ERROR
                if write_capture is None:
                    write_capture = (block.failed_bursts[0], block.firing.index)
            stored.pop(block.address, None)
            continue
        flags = block.header[2] & HEADER_FLAGS
        in_phase, quadrature = block.in_phase.copy(), block.quadrature.copy()
        valid = block.beats

        if desc.accumulate:
            last_read = block.address + BEAT_BYTES * (block.beats + 1) - 1
            failed = sorted(low for low, _ in ranges if block.address <= low <= last_read)
            # A block that no line of the segment wrote has an empty record, since the
            # segment starts from rst_n, and an accumulating angle 0 never continues.
            previous = stored.get(block.address)
            if failed:
                flags |= FLAG_READ_ERROR
                if read_capture is None:
                    read_capture = (failed[0], block.firing.index)
            continues = (previous is not None and desc.angle != 0
                         and previous["run"] == run and previous["frame"] == block.firing.frame
                         and (previous["angle"] + 1) & 0xF == desc.angle)
            if continues:
                beats = beat_of_samples(build, block)
                use = beats <= previous["valid"]
                for address in failed:
                    use &= beats != (address - block.address) // BEAT_BYTES
                depths = min(len(in_phase), len(previous["in_phase"]))
                in_phase[:depths] += np.where(use[:depths], previous["in_phase"][:depths], 0)
                quadrature[:depths] += np.where(use[:depths], previous["quadrature"][:depths], 0)
                valid = min(valid, previous["valid"])
                flags |= previous["flags"]
            else:
                flags |= FLAG_ANGLE_SEQUENCE
            segment.peak = max(segment.peak, np.abs(in_phase).max(initial=0),
                               np.abs(quadrature).max(initial=0))

        failed_writes = [a for a, n in bursts(block.address, 1, block.beats)
                         if touches(ranges, a, n)]
        if failed_writes:
            flags |= FLAG_WRITE_ERROR
            if write_capture is None:
                write_capture = (failed_writes[0], block.firing.index)

        segment.peak = max(segment.peak, np.abs(in_phase).max(initial=0),
                           np.abs(quadrature).max(initial=0))
        block.in_phase, block.quadrature = in_phase, quadrature
        block.header[0] = (valid & 0xFFFF) | (block.header[0] & 0xFFFF_0000)
        block.header[2] = (block.header[2] & ~HEADER_FLAGS) | flags
        stored[block.address] = dict(run=run, frame=block.firing.frame, angle=desc.angle,
                                     valid=valid,
                                     flags=flags, in_phase=in_phase, quadrature=quadrature)
        status |= flags

    for bit, name in ((FLAG_WRITE_ERROR, "WRITE_ERROR"), (FLAG_READ_ERROR, "READ_ERROR"),
                      (FLAG_ANGLE_SEQUENCE, "ANGLE_SEQUENCE")):
        if status & bit:
            segment.outcome.status |= 1 << STATUS_BITS[name]
    segment.captures = []
    if write_capture is not None:
        segment.captures.append(f"WRITE_CAPTURE {write_capture[0]:08x} {write_capture[1]}")
    if read_capture is not None:
        segment.captures.append(f"READ_CAPTURE {read_capture[0]:08x} {read_capture[1]}")
    return True


def settle(rng, segment, build):
    """Run the model on a segment, with gain raised until no output saturates."""
    from make_case import attach_physical, check_timeline

    case = segment.case
    check_timeline(case)
    samples = case.samples()
    ring = dc_removal(samples, case.dc_shift)
    table = load_interp_table()
    # Outputs scale exactly with the gain shift, so one trial run at a low level sets
    # the shift that brings the largest output (compounded sums included) near full scale.
    ranges = None
    for attempt in range(4):
        outcome = run_sequencer(build, case.setup, case.timeline)
        attach_physical(case, outcome.firings)
        blocks = [capture_block(build, firing, ring) if firing.descriptor.capture
                  else line_block(build, firing, ring, table) for firing in outcome.firings]
        segment.outcome, segment.blocks, segment.samples = outcome, blocks, samples
        if segment.reset is not None:
            reset_period = segment.reset[0]
            segment.optional = {number for number, block in enumerate(blocks)
                                if block.firing.last_step_period + SETTLE_PERIODS
                                >= reset_period}
        if ranges is None:
            ranges = place_errors(rng, segment)
        segment.peak = 0.0
        combine(segment, build, ranges, ring)
        clipped = any(block.clipped for block in blocks) or segment.peak > OUTPUT_PEAK
        if attempt == 0:
            if segment.peak == 0:
                raise ValueError("the segment has no signal")
            shift_gain(case, -int(np.floor(np.log2(OUTPUT_PEAK / segment.peak))))
        elif clipped:
            shift_gain(case, 1)
        else:
            segment.events += segment.captures
            return
    raise ValueError("outputs still saturate")


def shift_gain(case, delta):
    """Add `delta` to the output shift of every OUTPUT_MODE write of the case."""
    from formats import REG_OUTPUT_MODE

    def shifted(data):
        gain = min(max(((data >> 8) & 0xF) + delta, 0), 15)
        return (data & ~0xF00) | gain << 8

    case.setup = [(a, shifted(d)) if a == REG_OUTPUT_MODE else (a, d) for a, d in case.setup]
    case.timeline = [(e[0], e[1], e[2], shifted(e[3])) if e[1] == "W" and e[2] == REG_OUTPUT_MODE
                     else e for e in case.timeline]


def make_segments(name, build):
    seed, count = RANDOM_CASES[name]
    rng = np.random.default_rng(seed * 7919 + (0 if build.name == "large" else 1))
    segments = []
    for number in range(count):
        firings = int(rng.integers(4, 7))
        # After a core reset the setup is written while the timebase already runs
        first = FIRST_TRIGGER if number == 0 else (
            SETUP_PERIODS_PER_WRITE * (110 + 8 * (firings + 2)) + 100)
        for _ in range(20):
            segment = build_segment(rng, build, number, firings, first, number < count - 1,
                                    name in CAPTURE_SEQUENCES)
            try:
                place_events(rng, segment, build)
                settle(rng, segment, build)
            except ValueError as error:
                print(f"{name} segment {number}: redrawn ({error})")
                continue
            break
        else:
            raise ValueError(f"{name}: segment {number} could not be built")
        segments.append(segment)
    return segments


def write_random_case(name, build, out):
    from make_case import write_case

    segments = make_segments(name, build)
    out.mkdir(parents=True, exist_ok=True)
    with open(out / "random.txt", "w") as file:
        file.write(f"SEGMENTS {len(segments)}\n")
    lines = 0
    for number, segment in enumerate(segments):
        folder = out / f"segment{number}"
        write_case(folder, segment.case, segment.outcome, segment.samples, segment.blocks)

        # The timeline again, with the slot of every trigger
        with open(folder / "timeline.txt", "w") as file:
            for event in sorted(segment.case.timeline, key=lambda item: item[0]):
                if event[1] == "W":
                    file.write(f"{event[0]} W {event[2]:04x} {event[3]:08x}\n")
                else:
                    slot = segment.slots.get(event, int(event[2]) % 16)
                    file.write(f"{event[0]} TRIGGER {event[2]} {slot}\n")

        with open(folder / "events.txt", "w") as file:
            for event in segment.events:
                file.write(event + "\n")
            if segment.outcome.firings:
                file.write(f"LAST_FIRING {segment.outcome.firings[-1].index}\n")
            file.write(f"IRQ_ENABLE {segment.irq_enable:08x}\n")
            for number_block in sorted(segment.optional):
                file.write(f"OPTIONAL {number_block}\n")
            if segment.reset is not None:
                file.write("CORE_RESET {} {} {}\n".format(*segment.reset))
        if segment.reset is not None:
            cut = [segment.blocks[n].firing.descriptor.accumulate for n in segment.optional]
            print(f"{name} segment {number}: rst_n at period {segment.reset[0]}, lines in flight "
                  f"{'accumulating' if any(cut) else 'plain'}")
        for event in segment.events:
            if event.startswith("APB_RESET"):
                period = int(event.split()[1])
                hit = [b.firing.descriptor.accumulate for b in segment.blocks
                       if b.firing.trigger_period <= period <= b.firing.last_step_period + 60]
                print(f"{name} segment {number}: presetn at period {period} during "
                      f"{'an accumulating' if any(hit) else 'a plain' if hit else 'no'} line")
        fired = [f"{check} {value} at period {period}" for period, check, value
                 in segment.illegal if segment.reset is None or period < segment.reset[0]]
        print(f"{name} segment {number}: {len(fired)} illegal firings"
              f"{': ' + ', '.join(fired) if fired else ''}"
              + (f", trigger counters read at period {segment.counts_period}"
                 if segment.counts_period is not None else ""))
        lines += len(segment.blocks)
        print(f"{name} segment {number}: {len(segment.blocks)} lines, "
              f"{len(segment.optional)} cut by the reset, "
              f"{sum(1 for e in segment.events if e.startswith('ERROR'))} write errors, "
              f"{segment.samples.shape[1]} periods")
    print(f"{name} ({build.name}): {len(segments)} segments, {lines} line blocks")
