"""Doppler ensembles against the bus: rate, back-to-back members, the smallest firing period,
overflow, AXI errors, a skipped member and a core reset."""

from dataclasses import dataclass

import numpy as np

from beamformer import Firing
from cases import (FIRST_TRIGGER, PROBE, Scatterers, _finish, beam_line, begin, enable, fit_lag,
                   focused_descriptor)
from compound import LineFaults, data_burst
from coverage_cases import ContextCase
from doppler import filtered_address
from doppler_cases import QUARTER_TURN, DopplerCase, doppler_settings
from echo import PlaneWaveTransmit
from formats import (BEAT_BYTES, FLAG_ENSEMBLE_SEQUENCE, STATUS_BITS, Descriptor,
                     block_address)
from sequencer import CYCLES_PER_PERIOD, INIT_PERIODS, RELEASE_PERIODS, Hold

# Write and read latency of the rows that run at 2 us, in cycles
LATENCY = 1200

# The smallest firing period of an ensemble without interleaving (Interface specification,
# section Smallest firing period)
SMALLEST_PERIOD = 263

# Allowances over the latencies in the header windows of the short-period case, in cycles:
# the pipeline, bursts and handshakes of one line, and those of one link of the chain
LINE_ALLOWANCE = 80 * CYCLES_PER_PERIOD
LINK_ALLOWANCE = 60 * CYCLES_PER_PERIOD


@dataclass
class TimingCase(DopplerCase):
    """A Doppler case with the extra files of the timing rows.

    ``rate_window`` gives the first and last period over which the testbench measures the
    write and read rates, ``reset_plan`` the blocks checked before a core reset and the
    trigger in the first cycle after it, and ``header_errors`` the members whose raw or
    filtered header write has an error response, as (order, filtered).
    """

    rate_window: tuple = None
    reset_plan: tuple = None
    header_errors: tuple = ()
    header_bounds: dict = None
    skipped_indices: tuple = None

    def finish(self, build, outcome, blocks, ring):
        blocks = super().finish(build, outcome, blocks, ring)
        if self.skipped_indices is not None:
            skipped = tuple(firing.index for firing in outcome.skipped)
            if skipped != tuple(self.skipped_indices):
                raise ValueError(f"firings {skipped} skipped with CONTEXT_FULL, the case needs "
                                 f"{tuple(self.skipped_indices)}")
        for order, filtered in self.header_errors:
            # The header went out before its response, so it is left uncompared
            firing = outcome.firings[order]
            for block in blocks:
                if (block.firing is firing and bool(getattr(block, "filtered", False))
                        == filtered):
                    block.mask = [0, 0, 0, 0]
            outcome.status |= 1 << STATUS_BITS["WRITE_ERROR"]
        return blocks

    def write_extra(self, out, blocks, exact):
        super().write_extra(out, blocks, exact)
        if self.rate_window is not None:
            with open(out / "rates.txt", "w") as file:
                file.write("WINDOW {} {}\n".format(*self.rate_window))
        if self.reset_plan is not None:
            with open(out / "reset.txt", "w") as file:
                file.write("RESET_AFTER_BLOCKS {} {}\n".format(*self.reset_plan))


class TimingContextCase(ContextCase, TimingCase):
    """A timing case that also states its CONTEXT_FULL events, LAST_FIRING and frame, and
    writes the response holds of its line contexts."""


class Members:
    """One beam position fired as an ensemble on consecutive slots, descriptors from 16 up,
    by default at the smallest W + L."""

    def __init__(self, case, settings, members, count, n0=40, wait=24, minimum=True,
                 first_slot=0, first_index=16):
        build = case.build
        spacing = PROBE.pitch / 2
        x0 = beam_line(build, 0.0, spacing)
        self.transmit = PlaneWaveTransmit(0.0, reference=0.0, fire=8.0)
        self.indices = [first_index + e for e in range(members)]
        self.descriptors = []
        self.settings = settings
        self.starts = {}
        lag = INIT_PERIODS[build.name] - wait if minimum else None
        for e in range(members):
            descriptor = focused_descriptor(build, settings, self.transmit, x0, spacing, n0,
                                            count, wait=wait, lag=lag,
                                            line_slot=first_slot + e, angle=e,
                                            frame_end=int(e == members - 1))
            if minimum:
                needed = fit_lag(build, settings, Descriptor(**descriptor.__dict__),
                                 FIRST_TRIGGER)
                if needed > lag:
                    raise ValueError("the line reads outside the ring at the smallest W + L")
            descriptor.doppler = 1
            case.write_descriptor(self.indices[e], descriptor)
            self.descriptors.append(descriptor)
        self.depth = (n0 * descriptor.dr, (n0 + count) * descriptor.dr)

    def firing(self, e, period):
        return Firing(self.indices[e], self.descriptors[e], self.settings, period)

    def fire(self, case, e, period):
        """Trigger member e in `period` and return the first period after its last step."""
        case.trigger(period, self.indices[e], self.transmit)
        self.starts[e] = period
        return self.firing(e, period).last_step_period + 1

    def first_step(self, e):
        return int(self.firing(e, self.starts[e]).step_periods()[0])

    def last_step(self, e):
        return self.firing(e, self.starts[e]).last_step_period

    def raw_address(self, e):
        return block_address(self.settings.output_base, self.settings.output_stride,
                             self.descriptors[e].line_slot)

    def filtered_address(self, e):
        return filtered_address(self.settings, self.descriptors[e].line_slot)


def _scene(build, seed, depth, case, interval, count=1500):
    """Speckle and four points moving a quarter turn per firing interval, so that every
    filtered line carries signal. They are spread over the band that the lines' depths
    sweep through over the case, which keeps the same density on the lines at every
    trigger."""
    triggers = [event[0] for event in case.timeline if event[1] == "TRIGGER"]
    first, last = min(triggers), max(triggers)
    velocity = QUARTER_TURN / interval
    near, far = depth[0] - 5.0 - velocity * last, depth[1] + 5.0 - velocity * first
    rng = np.random.default_rng(seed)
    spacing = PROBE.pitch / 2
    x0 = beam_line(build, 0.0, spacing)
    top = depth[0] - velocity * (first + last) / 2
    points = [(x0 + b * spacing, top + (depth[1] - depth[0]) * f)
              for b, f in zip([0, 2, build.beams // 2, build.beams - 1], [0.2, 0.4, 0.6, 0.8])]
    speckle = Scatterers.speckle(rng, count, (-40.0, 40.0), (near, far), velocity=velocity)
    speckle.amplitude *= 0.5
    return speckle + Scatterers.points(points, velocity=velocity)


def _new(build, settings, seed, kind=TimingCase):
    case = kind(build, seed=seed)
    begin(case, settings)
    return case


def _back_to_back(case, ensemble, members, period=FIRST_TRIGGER):
    for e in range(members):
        period = ensemble.fire(case, e, period)
    return period


# Rate and back-to-back members

def _rate(build, taps, members, count, seed, gain_shift=3):
    """Members back to back at the smallest W + L that keeps these long lines inside the
    ring, so that from member T - 1 on every line has a filtered block. A 2,048-cycle stall of the whole port starts 100 periods into
    the second filtered member, while it still waits for its history behind the three
    latencies of the member before it, when the FIFO holds the most."""
    settings = doppler_settings(taps, gain_shift=gain_shift)
    case = _new(build, settings, seed)
    ensemble = Members(case, settings, members, count, minimum=False)
    enable(case)
    period = FIRST_TRIGGER
    for e in range(members):
        start = period
        period = ensemble.fire(case, e, period)
        if e == taps:
            case.bus.append(("STALL", ensemble.first_step(e) + 100, 2048))
    case.rate_window = (ensemble.first_step(taps - 1), ensemble.last_step(members - 1))
    interval = period - start
    case.scatterers = _scene(build, seed + 1, ensemble.depth, case, interval)
    return _finish(case, period)


def doppler_rate_t4(build):
    """Eight members of 1,024 steps at T = 4, IQ at decimation 4."""
    return _rate(build, 4, 8, 1024, 200, gain_shift=4)


def doppler_rate_t2(build):
    """Six members of 1,024 steps at T = 2, IQ at decimation 4."""
    return _rate(build, 2, 6, 1024, 202)


def doppler_back_to_back_t4(build):
    """Eight members of 512 steps (256 data beats) at T = 4 back to back at the smallest
    W + L. From member 4 on, a member starts while the header of the member before it
    still waits for its response, and slots s - 2 and s - 3 are readable long before
    s - 1."""
    settings = doppler_settings(4)
    case = _new(build, settings, 204)
    ensemble = Members(case, settings, 8, 512)
    enable(case)
    period = _back_to_back(case, ensemble, 8)
    case.scatterers = _scene(build, 205, ensemble.depth, case,
                             ensemble.starts[1] - ensemble.starts[0])
    return _finish(case, period)


# Smallest firing period

def doppler_period_smallest(build):
    """Sixteen members at T = 2, N = 64 at decimation 4 (32 data beats) and the smallest
    W + L, one every 263 periods, the smallest firing period of the specification. The
    rows run it at 2 us of latency, and no trigger may find the contexts full."""
    settings = doppler_settings(2, gain_shift=2)
    case = _new(build, settings, 206, TimingContextCase)
    ensemble = Members(case, settings, 16, 64)
    enable(case)
    period = FIRST_TRIGGER
    for e in range(16):
        after = ensemble.fire(case, e, period)
        if after > period + SMALLEST_PERIOD:
            raise ValueError("a member is still in progress at the next trigger")
        period += SMALLEST_PERIOD
    case.skipped_indices = ()
    case.scatterers = _scene(build, 207, ensemble.depth, case, SMALLEST_PERIOD)
    return _finish(case, after)


def header_windows(build, ensemble, members, taps=2):
    """B handshake window of the header of each member fired back to back, in cycles.

    The earliest cycle follows from the ordering rules alone. A member's last data beat
    leaves at the end of its last step period at the earliest, its data burst is answered
    one write latency later, and its header another one after that. A member with a
    filtered block reads its history only after the member before it has its header
    response, gets its data a read latency later and then needs two more write latencies
    for its data and its header. The latest cycle adds LINE_ALLOWANCE to the first path
    and LINK_ALLOWANCE to every link of the second, which is an assumption of the case and
    not a bound of the specification. At T = 2 the member before is the only history.
    """
    windows = {}
    previous = None
    for e in range(members):
        firing = ensemble.firing(e, ensemble.starts[e])
        end = (firing.last_step_period + 1) * CYCLES_PER_PERIOD
        beats = (firing.descriptor.sample_count >> ensemble.settings.decimation) \
            * build.beams * 4 // BEAT_BYTES
        low, high = end + 2 * LATENCY, end + 2 * LATENCY + LINE_ALLOWANCE
        if e >= taps - 1 and previous is not None:
            link = 3 * LATENCY + beats - 1
            low = max(low, previous[0] + link)
            high = max(high, previous[1] + link + LINK_ALLOWANCE)
        windows[ensemble.indices[e]] = (low, high)
        previous = (low, high)
    return windows


def doppler_period_short(build):
    """The ensemble of doppler_period_smallest at a third of its period: N = 16 (8 data
    beats), so that one member every 87 periods, the shortest that the steps allow, is far
    below the chain of three latencies that links each member to the one before.

    Member 0 has its header response no later than period 317 after its trigger (with
    LINE_ALLOWANCE), so member 4, at 348, finds a context free. Member 1 cannot have it
    before period 462, so member 5, at 435, finds members 1 to 4 in flight and is skipped
    with CONTEXT_FULL. Members 6 and 7 follow once every context is surely free. Member 6
    finds no line of its run on slot 5 and is flagged ENSEMBLE_SEQUENCE, and member 7 is
    clean."""
    settings = doppler_settings(2, gain_shift=1)
    case = _new(build, settings, 208, TimingContextCase)
    ensemble = Members(case, settings, 8, 16)
    enable(case)
    period = _back_to_back(case, ensemble, 6)
    case.header_bounds = header_windows(build, ensemble, 5)
    latest = max(high for _, high in case.header_bounds.values())
    period = max(period, latest // CYCLES_PER_PERIOD + 2)
    period = ensemble.fire(case, 6, period)
    period = ensemble.fire(case, 7, period)
    case.skipped_indices = (ensemble.indices[5],)
    case.expected_flags = {ensemble.indices[6]}
    case.scatterers = _scene(build, 209, ensemble.depth, case,
                             ensemble.starts[1] - ensemble.starts[0])
    return _finish(case, period)


# Overflow and errors

def doppler_overflow_history(build):
    """T = 2, members of 1,024 steps (512 data beats). The whole port stalls from just
    before member 2's first step until 8 periods after member 3's last. Member 2 fits in
    the 768-beat FIFO, and member 3 overflows once the FIFO holds all of member 2 and a
    third of its own, wherever the stall starts and ends within some hundred periods.
    Member 3's raw and filtered headers give its valid count and OVERFLOW. Member 4
    counts member 3 as history, which is shorter than its own line, so its filtered
    header carries OVERFLOW and ENSEMBLE_SEQUENCE and its beats past member 3's valid
    count take its own term alone. Member 5 is clean."""
    settings = doppler_settings(2)
    case = _new(build, settings, 210)
    ensemble = Members(case, settings, 6, 1024, minimum=False)
    enable(case)
    period = _back_to_back(case, ensemble, 6)
    start = ensemble.first_step(2) - 4
    end = ensemble.last_step(3) + 8
    case.bus.append(("STALL", start, (end - start) * CYCLES_PER_PERIOD))
    case.faults[3] = LineFaults(truncated=True)
    case.expected_flags = {ensemble.indices[4]}
    case.scatterers = _scene(build, 211, ensemble.depth, case,
                             ensemble.starts[1] - ensemble.starts[0])
    return _finish(case, period)


def _errors_ensemble(build, taps, members, seed, count=128, kind=TimingCase, fired=None):
    """An ensemble at the usual W + L, the first `fired` members (all by default) fired
    back to back."""
    settings = doppler_settings(taps)
    case = _new(build, settings, seed, kind)
    ensemble = Members(case, settings, members, count, n0=120, wait=100, minimum=False)
    enable(case)
    period = _back_to_back(case, ensemble, members if fired is None else fired)
    case.scatterers = _scene(build, seed + 1, ensemble.depth, case,
                             ensemble.starts[1] - ensemble.starts[0])
    return case, ensemble, period


def _beat_address(block, beat):
    return block + BEAT_BYTES * (1 + beat)


def doppler_write_error_history(build):
    """T = 3. SLVERR on the raw data burst of member 2 that holds beat 40. Both headers of
    member 2 carry WRITE_ERROR, and so do the filtered headers of members 3 and 4, which
    count member 2 as history. Member 5 is clean."""
    case, ensemble, period = _errors_ensemble(build, 3, 6, 212)
    address = _beat_address(ensemble.raw_address(2), 40)
    case.bus.append(("WRITE_ERROR", address, address + BEAT_BYTES - 1, "SLVERR", 0))
    start, burst = data_burst(ensemble.raw_address(2), 40)
    case.faults[2] = LineFaults(write_error_beats=burst)
    case.captures.append(("WRITE", start, ensemble.indices[2]))
    case.expected_flags = set()
    return _finish(case, period)


def doppler_filtered_write_error(build):
    """T = 2. SLVERR on the filtered data burst of member 3 that holds beat 20. The
    burst's filtered beats are left uncompared, both headers of member 3 carry
    WRITE_ERROR, and member 4, which finds WRITE_ERROR in member 3's raw header, carries
    it into its filtered header."""
    case, ensemble, period = _errors_ensemble(build, 2, 6, 214)
    address = _beat_address(ensemble.filtered_address(3), 20)
    case.bus.append(("WRITE_ERROR", address, address + BEAT_BYTES - 1, "SLVERR", 0))
    start, burst = data_burst(ensemble.filtered_address(3), 20)
    case.faults[3] = LineFaults(filtered_write_error_beats=burst)
    case.captures.append(("WRITE", start, ensemble.indices[3]))
    case.expected_flags = set()
    return _finish(case, period)


def doppler_filtered_header_write_error(build):
    """T = 2. SLVERR on the filtered header write of member 3. The output writer takes one
    response for the two headers with the errors ORed, so the slot record forgets member
    3, as after any header write error. Member 4 does not count it as history and is
    flagged ENSEMBLE_SEQUENCE, and member 5 is clean. Member 3's filtered header is left
    uncompared, and its raw header has no flag."""
    case, ensemble, period = _errors_ensemble(build, 2, 6, 216)
    address = ensemble.filtered_address(3)
    case.bus.append(("WRITE_ERROR", address, address + BEAT_BYTES - 1, "DECERR", 0))
    case.faults[3] = LineFaults(header_write_error=True)
    case.header_errors = ((3, True),)
    case.captures.append(("WRITE", address, ensemble.indices[3]))
    case.expected_flags = {ensemble.indices[4]}
    return _finish(case, period)


def doppler_history_read_error(build):
    """T = 3. SLVERR on beat 37 of member 2's raw block as member 3 reads it (history
    term 1). That term is zero in beat 37 only, member 3's filtered header carries
    READ_ERROR, and member 4, which reads the same beat as its term 2 without an error, is
    clean."""
    case, ensemble, period = _errors_ensemble(build, 3, 6, 218)
    address = _beat_address(ensemble.raw_address(2), 37)
    case.bus.append(("READ_ERROR", address, address + BEAT_BYTES - 1, "SLVERR", 0))
    case.faults[3] = LineFaults(history_read_error_beats={1: {37}})
    case.captures.append(("READ", address, ensemble.indices[3]))
    case.expected_flags = set()
    return _finish(case, period)


def doppler_history_header_read_error(build):
    """T = 3. SLVERR on the header of member 2's raw block as member 4 reads it (history
    term 2, the second read of that header after member 3's). Term 2 of member 4 is zero
    in every beat, and its filtered header carries READ_ERROR but not ENSEMBLE_SEQUENCE,
    as a compounding header read error carries READ_ERROR but not ANGLE_SEQUENCE."""
    case, ensemble, period = _errors_ensemble(build, 3, 6, 220)
    address = ensemble.raw_address(2)
    case.bus.append(("READ_ERROR", address, address + BEAT_BYTES - 1, "SLVERR", 1))
    case.faults[4] = LineFaults(history_header_read_error={2})
    case.captures.append(("READ", address, ensemble.indices[4]))
    case.expected_flags = set()
    return _finish(case, period)


# A member skipped with CONTEXT_FULL

def doppler_context_full(build):
    """T = 3, nine members of 64 steps. The testbench holds every write response from the
    header AW of member 1 until 20 periods after member 5's trigger, so members 1 to 4
    keep all four contexts and member 5 is skipped with CONTEXT_FULL. Member 6 comes once
    every context is surely free. It finds no line on slot 5, so its term 1 is zero, and
    member 7 misses slot 5 as its term 2. Both are flagged ENSEMBLE_SEQUENCE, and member 8
    is clean."""
    case, ensemble, period = _errors_ensemble(build, 3, 9, 222, count=64,
                                              kind=TimingContextCase, fired=6)
    skipped = ensemble.starts[5]
    hold_end = skipped + 20
    case.holds.append(Hold(ensemble.indices[1], end=hold_end * CYCLES_PER_PERIOD))
    period = hold_end + RELEASE_PERIODS + 2
    for e in range(6, 9):
        period = ensemble.fire(case, e, period)
    case.scatterers = _scene(build, 223, ensemble.depth, case,
                             ensemble.starts[1] - ensemble.starts[0])
    case.skipped_indices = (ensemble.indices[5],)
    case.expected_flags = {ensemble.indices[6], ensemble.indices[7]}
    return _finish(case, period)


# A core reset in mid-ensemble

def _reset_ensemble(build, seed):
    settings = doppler_settings(2)
    case = _new(build, settings, seed)
    ensemble = Members(case, settings, 6, 128, n0=120, wait=100, minimum=False)
    enable(case)
    return case, ensemble


def doppler_reset(build):
    """T = 2, six members. The run before the reset fires the whole ensemble, and the
    testbench resets the core once the blocks of members 0 to 2 have landed, in the
    history read and writes of the next member. A trigger of member 0 in the first cycle
    after the reset is ignored (ENABLE is clear), so software restarts the ensemble at
    member 1. Member 1 finds the header of member 0 of its own frame from before the
    reset on slot 0, but the slot record is empty, so its term is zero and it is flagged
    ENSEMBLE_SEQUENCE. Members 2 to 5 are clean."""
    before, ensemble = _reset_ensemble(build, 224)
    period = _back_to_back(before, ensemble, 6)
    interval = ensemble.starts[1] - ensemble.starts[0]
    before.scatterers = _scene(build, 225, ensemble.depth, before, interval)
    _finish(before, period)

    case, ensemble = _reset_ensemble(build, 226)
    period = FIRST_TRIGGER
    for e in range(1, 6):
        period = ensemble.fire(case, e, period)
    if case.descriptors != before.descriptors:
        raise ValueError("the descriptors after the reset differ from those before it")
    case.before = before
    case.reset_trigger = ensemble.indices[0]
    # Member 0 raw, then the raw and filtered blocks of members 1 and 2
    case.reset_plan = (5, ensemble.indices[0])
    case.expected_flags = {ensemble.indices[1]}
    case.scatterers = _scene(build, 227, ensemble.depth, case, interval)
    return _finish(case, period)


DOPPLER_TIMING_CASES = {
    "doppler_rate_t4": doppler_rate_t4,
    "doppler_rate_t2": doppler_rate_t2,
    "doppler_back_to_back_t4": doppler_back_to_back_t4,
    "doppler_period_smallest": doppler_period_smallest,
    "doppler_period_short": doppler_period_short,
    "doppler_overflow_history": doppler_overflow_history,
    "doppler_write_error_history": doppler_write_error_history,
    "doppler_filtered_write_error": doppler_filtered_write_error,
    "doppler_filtered_header_write_error": doppler_filtered_header_write_error,
    "doppler_history_read_error": doppler_history_read_error,
    "doppler_history_header_read_error": doppler_history_header_read_error,
    "doppler_context_full": doppler_context_full,
    "doppler_reset": doppler_reset,
}


def self_check(check, generate):
    """The short-period verdicts against the windows, and a header write error that the slot
    record forgets."""
    case, outcome, samples, blocks = generate("doppler_period_short", "large")
    triggers = {event[2]: event[0] * CYCLES_PER_PERIOD + 4 for event in case.timeline
                if event[1] == "TRIGGER"}
    windows = case.header_bounds
    first = min(windows)
    released = (triggers[first + 4] - windows[first][1]) // CYCLES_PER_PERIOD
    in_flight = (windows[first + 1][0] - triggers[first + 5]) // CYCLES_PER_PERIOD
    check([firing.index for firing in outcome.skipped] == [first + 5]
          and released == 31 and in_flight == 27
          and all(windows[first + e][0] > triggers[first + 5] for e in range(1, 5)),
          "doppler timing: member 5 of the short-period ensemble finds members 1 to 4 surely "
          "in flight, member 4 finds member 0 surely released")

    case, outcome, samples, blocks = generate("doppler_filtered_header_write_error", "large")
    filtered = {b.firing.index: b for b in blocks if getattr(b, "filtered", False)}
    raw = {b.firing.index: b for b in blocks if not getattr(b, "filtered", False)}
    member = filtered[20]
    alone = [np.clip((8192 * raw[20].exact[k] + 4096) >> 13, -32768, 32767) for k in (0, 1)]
    check(member.header[2] & FLAG_ENSEMBLE_SEQUENCE and not filtered[21].header[2] & 0x7F
          and all(np.array_equal(a, b) for a, b in zip(alone, member.exact))
          and filtered[19].mask == [0, 0, 0, 0] and raw[19].header[2] & 0x7F == 0,
          "doppler timing: a filtered header write error leaves the member out of the next "
          "filtered line, which takes its own term alone")
