"""Cases that raise the error events of the Interface specification at the top level."""

from dataclasses import dataclass, field

import numpy as np

from beamformer import Firing, apodization, delays, quantize_delay, step_chunks, tap_valid
from cases import (FIRST_TRIGGER, PROBE, Case, FocusedTransmit, Scatterers, _finish, _single,
                   base_settings, beam_line, begin, enable, focused_descriptor)
from compound import FLAG_SATURATED, TWIN_SER_DB, CompoundCase, compound, ser_db
from compound_cases import Frame, steering
from formats import SAMPLE_MAX, SAMPLE_MIN, STATUS_BITS
from formats import block_address as slot_address
from sequencer import CYCLES_PER_PERIOD, RELEASE_PERIODS, Hold

REG_STATE = 0x014
REG_WINDOW_ERROR_COUNT = 0x024
REG_LAST_FIRING = 0x02C
REG_ALIGN_ERROR = 0x0C0
REG_SATURATION_COUNT = 0x200

# A strobe at skew s lands on slot 8 + s. Skew 6 puts it on slot 14, outside the window.
SKEW_OUTSIDE = 6
SKEW_DOUBLE = 3


@dataclass
class RegisterCase(Case):
    """A plain case with register reads after the run and strobe moves during it.

    ``missing`` holds (channel, first frame, end frame) stretches in which the strobe
    lies outside the window, so the ring takes 0. ``doubled`` holds (channel, frame)
    with a second strobe in the window, which is dropped.
    """

    missing: list = field(default_factory=list)
    doubled: list = field(default_factory=list)
    reads: list = field(default_factory=list)

    def ingress(self, samples):
        ring = samples.copy()
        for channel, first, end in self.missing:
            ring[channel, first:end] = 0
        return ring

    def align_channels(self):
        return sorted({item[0] for item in self.missing + self.doubled})

    def finish(self, build, outcome, blocks, ring):
        if self.align_channels():
            outcome.status |= 1 << STATUS_BITS["ALIGN_ERROR"]
            for word in range(build.channels // 32):
                bits = sum(1 << (c - 32 * word) for c in self.align_channels()
                           if 32 * word <= c < 32 * word + 32)
                self.reads.append((REG_ALIGN_ERROR + 4 * word, bits, 0xFFFF_FFFF))
        return blocks

    def write_extra(self, out, blocks, exact):
        with open(out / "strobes.txt", "w") as file:
            for channel in self.align_channels():
                file.write(f"INITIAL {channel} 0\n")
            moves = []
            for channel, first, end in self.missing:
                moves += [(first, 2, channel, SKEW_OUTSIDE), (end, 2, channel, 0)]
            for channel, frame in self.doubled:
                moves += [(frame, 9, channel, SKEW_DOUBLE), (frame, 13, channel, 0)]
            for period, slot, channel, skew in sorted(moves):
                file.write(f"SKEW {period} {slot} {channel} {skew}\n")
        with open(out / "registers.txt", "w") as file:
            for address, value, mask in self.reads:
                file.write(f"R {address:04x} {value:08x} {mask:08x}\n")


def _focused_line(build, settings, seed, speckle_seed, kind=RegisterCase, n0=300, count=400):
    rng = np.random.default_rng(speckle_seed)
    scatterers = Scatterers.speckle(rng, 3000, (-100.0, 100.0), (150.0, 550.0))
    scatterers.amplitude *= 0.3
    scatterers += Scatterers.points([(0.0, 250.0), (6.0, 330.0), (-8.0, 420.0)])
    transmit = FocusedTransmit(0.0, 350.0, fire=16.0)
    line, descriptor = _single(build, settings, transmit, scatterers, n0, count)
    case = kind(build, seed=seed)
    case.__dict__.update({name: value for name, value in line.__dict__.items()
                          if name != "seed"})
    return case, descriptor


def read_span(build, firing):
    """First and last frame that a weighted tap of the firing reads."""
    low, high = None, None
    for steps in step_chunks(firing.descriptor.sample_count):
        read, _ = quantize_delay(delays(build, firing, steps))
        weighted = apodization(build, firing, steps) != 0
        first_tap = firing.capture_index + read[weighted] - 1
        low = int(first_tap.min()) if low is None else min(low, int(first_tap.min()))
        high = int(first_tap.max()) + 3 if high is None else max(high, int(first_tap.max()) + 3)
    return low, high


def align_error(build):
    """Strobes moved out of the window and doubled on channels in the aperture.

    Two channels lose their strobe over stretches of frames that the line reads, and
    a third for a few frames before the trigger. Two more get a second strobe in one
    window. The missing samples are zero in the ring, and the doubled ones keep their
    first strobe.
    """
    settings = base_settings(decimation=1, gain_shift=3)
    case, descriptor = _focused_line(build, settings, 71, 72)
    low, high = read_span(build, Firing(0, descriptor, settings, FIRST_TRIGGER))
    middle = build.channels // 2
    span = high - low
    case.missing = [(middle - 2, low + span // 4, low + span // 4 + 60),
                    (middle + 3, low + span // 2, low + span // 2 + 3),
                    (5, 100, 104)]
    case.doubled = [(middle + 1, low + span // 3), (build.channels - 1, 200)]
    return case


def saturation_reads(build, samples):
    counts = ((samples == SAMPLE_MIN) | (samples == SAMPLE_MAX)).sum(axis=1)
    counts = np.minimum(counts, 0xFFFF)
    if not counts.any():
        raise ValueError("no AFE sample reaches full scale")
    return [(REG_SATURATION_COUNT + 4 * c, int(counts[c]), 0xFFFF_FFFF)
            for c in range(build.channels)]


class SaturationCase(RegisterCase):
    def ingress(self, samples):
        self.reads = saturation_reads(self.build, samples)
        return super().ingress(samples)


def input_saturation(build):
    """Echoes strong enough to clip at the AFE on the channels nearest the points.

    Every full-scale sample is counted per channel, and the clipped samples go
    through the line like any other.
    """
    settings = base_settings(decimation=1, gain_shift=4)
    case, _ = _focused_line(build, settings, 73, 74, kind=SaturationCase)
    case.afe_peak = 3400.0
    return case


def window_error(build):
    """A line whose read point falls out of the back of the ring near its end.

    With dr = 1/4 the delay grows by half a sample per step while a frame is
    written every period, so the read point falls behind. The lag is 40 periods
    past the latest one that keeps the whole line inside the ring, so the pairs of
    the last part of the line read overwritten samples.
    """
    settings = base_settings(decimation=1, gain_shift=3)
    rng = np.random.default_rng(75)
    scatterers = Scatterers.speckle(rng, 3000, (-80.0, 80.0), (60.0, 200.0))
    scatterers.amplitude *= 0.3
    scatterers += Scatterers.points([(0.0, 90.0), (5.0, 130.0), (-5.0, 170.0)])
    transmit = FocusedTransmit(0.0, 120.0, fire=16.0)
    case = RegisterCase(build, seed=76)
    begin(case, settings)
    spacing = PROBE.pitch / 2
    x0 = beam_line(build, 0.0, spacing)
    descriptor = focused_descriptor(build, settings, transmit, x0, spacing, 240, 400, dr=0.25,
                                    late=True)
    descriptor.output_lag += 40
    case.write_descriptor(0, descriptor)
    enable(case)
    case.trigger(FIRST_TRIGGER, 0, transmit)
    case.scatterers = scatterers
    firing = Firing(0, descriptor, settings, FIRST_TRIGGER)
    case.reads.append((REG_WINDOW_ERROR_COUNT, window_error_cycles(build, firing), 0xFFFF_FFFF))
    return _finish(case, firing.last_step_period)


def window_error_cycles(build, firing):
    """Cycles in which any lane reports a weighted pair outside the ring.

    Slot s of every lane serves lane channel s / beams and beam s % beams, so a step
    has one such cycle for every slot where any lane's pair is in error.
    """
    periods = firing.step_periods()
    per_lane = build.channels // build.lanes
    cycles = 0
    for steps in step_chunks(firing.descriptor.sample_count):
        read, _ = quantize_delay(delays(build, firing, steps))
        weighted = apodization(build, firing, steps) != 0
        valid = tap_valid(build, firing.capture_index + read - 1, periods[steps][:, None, None])
        error = weighted & ~valid
        by_lane = error.reshape(len(steps), build.beams, build.lanes, per_lane)
        cycles += int(by_lane.any(axis=2).sum())
    return cycles


class ContextCase(CompoundCase):
    """Plain lines whose headers wait behind held write responses, so the contexts fill."""

    def finish(self, build, outcome, blocks, ring):
        self.skipped = outcome.skipped
        self.decisions = outcome.decisions
        self.last_firing = outcome.firings[-1].index
        self.frame = outcome.frame
        return super().finish(build, outcome, blocks, ring)

    def write_extra(self, out, blocks, exact):
        super().write_extra(out, blocks, exact)
        settings = blocks[0].firing.settings
        with open(out / "bus.txt", "a") as file:
            for hold in self.holds:
                block = block_address(settings, self.descriptors[hold.index])
                if hold.handshake is not None:
                    file.write("HOLD_HANDSHAKE {:08x} {} {} {}\n".format(block, *hold.handshake))
                elif hold.aim is not None:
                    file.write("HOLD_RESPONSES_AIMED {:08x} {} {} {}\n".format(block, *hold.aim))
                else:
                    file.write(f"HOLD_RESPONSES {block:08x} {hold.end}\n")
        with open(out / "status.txt", "a") as file:
            file.write(f"EVENTS CONTEXT_FULL {len(self.skipped)}\n")
            file.write(f"READ {REG_LAST_FIRING:04x} {self.last_firing:08x} 000003ff\n")
            file.write(f"READ {REG_STATE:04x} {self.frame << 16:08x} ffff0000\n")

        # The model's outcome of every trigger aimed at by a handshake hold
        aimed = {hold.handshake[:2] for hold in self.holds if hold.handshake is not None}
        if not aimed:
            return
        with open(out / "verdicts.txt", "w") as file:
            for decision in self.decisions:
                if (decision.period, decision.slot) not in aimed:
                    continue
                block = block_address(settings, self.descriptors[decision.index])
                file.write(f"VERDICT {decision.index} {decision.period} {decision.slot} "
                           f"{decision.verdict} {block:08x} {settings.output_stride:08x} "
                           f"{decision.status:08x} {decision.last_firing}\n")


def block_address(settings, descriptor):
    return slot_address(settings.output_base, settings.output_stride, descriptor.line_slot)


class ContextScene:
    """Focused lines of 64 steps over speckle and two points, one line slot per firing."""

    def __init__(self, build, seed, points):
        self.settings = base_settings(decimation=0, gain_shift=3)
        self.case = ContextCase(build, seed=seed)
        begin(self.case, self.settings)
        rng = np.random.default_rng(seed + 1)
        scatterers = Scatterers.speckle(rng, 2000, (-60.0, 60.0), (90.0, 145.0))
        scatterers.amplitude *= 0.3
        self.case.scatterers = scatterers + Scatterers.points(points)
        self.transmit = FocusedTransmit(0.0, 120.0, fire=16.0)
        self.spacing = PROBE.pitch / 2
        self.x0 = beam_line(build, 0.0, self.spacing)
        self.build = build

    def fire(self, index, period, slot=None, frame_end=0):
        """Fires one line and returns the period after its last step."""
        descriptor = focused_descriptor(self.build, self.settings, self.transmit, self.x0,
                                        self.spacing, 200, 64, wait=24, line_slot=index,
                                        trigger=period, frame_end=frame_end)
        self.case.write_descriptor(index, descriptor)
        if index == 0:
            enable(self.case)
        self.case.trigger(period, index, self.transmit, slot)
        return Firing(index, descriptor, self.settings, period).last_step_period + 1

    def group(self, first, period):
        """Fires four lines back to back, which take every context."""
        for index in range(first, first + 4):
            period = self.fire(index, period)
        return period


def context_full(build):
    """Three triggers skipped with CONTEXT_FULL, two of them in a row and one on the cycle
    in which a context is released, and two accepted on a context released just in time.

    The testbench holds the write responses from the header AW of the first line of each
    group of four, so that header and every later one wait, and the four contexts stay in
    use. The first hold ends at a fixed cycle, and the testbench measures how long the
    release takes after it. The other two holds are ended so that the release falls
    exactly in cycle t + 4 of a trigger, which must not see it, or t + 3, which must.
    Each group starts once the model knows every earlier context to be free.
    """
    scene = ContextScene(build, 77, [(0.0, 110.0), (-6.0, 125.0)])
    case = scene.case

    def quiet(period):
        """First period in which the model holds every earlier context free."""
        return period + RELEASE_PERIODS + 2

    # Two triggers in a row find the contexts full. The first ends a frame, so the
    # later lines carry frame 1.
    period = scene.group(0, FIRST_TRIGGER)
    scene.fire(4, period, frame_end=1)
    scene.fire(5, period + 1)
    hold_end = period + 10
    case.holds.append(Hold(0, end=hold_end * CYCLES_PER_PERIOD))

    # The release in cycle t + 4 is not seen, and the next trigger takes that context
    period = scene.group(6, quiet(hold_end))
    skipped_slot = 9
    scene.fire(10, period, skipped_slot)
    case.holds.append(Hold(6, aim=(period, skipped_slot, 4)))
    period = scene.fire(11, period + 1)

    # The release in cycle t + 3 is seen
    period = scene.group(12, quiet(period))
    accepted_slot = 14
    case.holds.append(Hold(12, aim=(period, accepted_slot, 3)))
    period = scene.fire(16, period, accepted_slot)

    return _finish(case, period)


def context_release(build):
    """A trigger one cycle ahead of a held header's B handshake is accepted, and one two
    cycles ahead is skipped with CONTEXT_FULL.

    Each scenario fires four lines and has the testbench hold the B response of the first
    line's header, so that header and the three behind it keep all four contexts in use. The
    testbench then raises that response so that its handshake falls exactly in cycle t + 1
    or t + 2 of the next trigger. A second pulse in the same period would be an overrun, so
    the two offsets are taken in turn. A trigger well after the skipped one shows that the
    context was released after all.
    """
    scene = ContextScene(build, 81, [(3.0, 105.0), (-4.0, 130.0)])
    case = scene.case

    # Handshake in cycle t + 1, accepted
    period = scene.group(0, FIRST_TRIGGER)
    slot = 7
    case.holds.append(Hold(0, handshake=(period, slot, 1)))
    period = scene.fire(4, period, slot)

    # Handshake in cycle t + 2, skipped, and the context is free in a later period
    period = scene.group(5, period + RELEASE_PERIODS + 2)
    slot = 12
    case.holds.append(Hold(5, handshake=(period, slot, 2)))
    scene.fire(9, period, slot)
    period = scene.fire(10, period + 32)

    return _finish(case, period)


class SaturatingCompound(CompoundCase):
    """A compounded frame whose sums must saturate."""

    def finish(self, build, outcome, blocks, ring):
        # No run before a core reset, so memory starts empty
        self.before_run = None
        self.stored = {}
        blocks = compound(build, outcome, blocks, ring, self.faults, self.stored)
        worst = min(ser_db(np.concatenate([b.in_phase[b.defined], b.quadrature[b.defined]]),
                           np.concatenate([b.exact[0][b.defined], b.exact[1][b.defined]]))
                    for b in blocks)
        print(f"lowest SER of the bit-exact twin over the blocks: {worst:.1f} dB")
        if worst < TWIN_SER_DB:
            raise ValueError(f"the bit-exact twin reaches only {worst:.1f} dB on this case")
        if not blocks[-1].header[2] & FLAG_SATURATED:
            raise ValueError("the compounded sum does not saturate, raise the gain")
        return blocks


def compound_saturated(build):
    """Two angles of a bright point, each below full scale, whose sum is not."""
    settings = base_settings(decimation=1, gain_shift=1)
    case = SaturatingCompound(build, seed=79)
    begin(case, settings)
    case.afe_peak = 1900.0
    frame = Frame(case, settings, steering(2, 3.0), 120, 160)
    enable(case)
    period = frame.fire(case, 0, FIRST_TRIGGER)
    period = frame.fire(case, 1, period)
    rng = np.random.default_rng(80)
    scatterers = Scatterers.speckle(rng, 1000, (-40.0, 40.0), (60.0, 150.0))
    scatterers.amplitude *= 0.1
    spacing = PROBE.pitch / 2
    x0 = beam_line(build, 0.0, spacing)
    case.scatterers = scatterers + Scatterers.points([(x0 + 4 * spacing, 100.0)])
    return _finish(case, period)


COVERAGE_CASES = {
    "align_error": align_error,
    "input_saturation": input_saturation,
    "window_error": window_error,
    "context_full": context_full,
    "context_release": context_release,
    "compound_saturated": compound_saturated,
}
