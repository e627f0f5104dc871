"""Register file, shadow set and trigger acceptance, as seen from the ports."""

from dataclasses import dataclass, field

from beamformer import Firing
from formats import (CTRL_ENABLE, CTRL_SHADOW_COMMIT, DEPTH_MAX, RANGE_STEP_FRAC, RATE_ONE,
                     REG_CTRL, REG_DESCRIPTOR, REG_STATUS, STATUS_BITS, WALL_TAPS_MAX,
                     Descriptor, Settings)

# Smallest capture_delay + output_lag per build, in sample periods
INIT_PERIODS = {"large": 71, "small": 23}

# Largest range step of a legal descriptor, dr = 3/4
RANGE_STEP_MAX = 3 << (RANGE_STEP_FRAC - 2)

# Largest abs(sin_theta) of a legal descriptor, 0.998 in Q1.12
SIN_THETA_MAX = 4088


@dataclass
class Decision:
    """Outcome of one trigger, with STATUS and LAST_FIRING as they stand after it."""

    index: int
    period: int
    slot: int
    verdict: str
    status: int
    last_firing: int


@dataclass
class Outcome:
    firings: list = field(default_factory=list)
    status: int = 0
    counts: dict = field(default_factory=dict)
    frame: int = 0
    # Frame advances without the 16-bit wrap, for the frame gap of a run
    advances: int = 0
    skipped: list = field(default_factory=list)
    decisions: list = field(default_factory=list)

    def flag(self, name):
        self.status |= 1 << STATUS_BITS[name]
        self.counts[name] = self.counts.get(name, 0) + 1

    def decide(self, index, period, slot, verdict):
        if verdict != "ACCEPTED":
            self.flag(verdict)
        last_firing = self.firings[-1].index if self.firings else 0
        self.decisions.append(Decision(index, period, slot, verdict, self.status, last_firing))


def doppler_error(desc, settings):
    """Checks of a Doppler member against the settings it would take. Returns the reason
    or None."""
    if desc.accumulate:
        return "accumulate set on a Doppler member"
    if desc.capture:
        return "capture set on a Doppler member"
    if settings.rf_mode:
        return "RF_MODE set for a Doppler member"
    if settings.decimation < 2:
        return "decimation below 4 for a Doppler member"
    if not 2 <= settings.wall_taps <= WALL_TAPS_MAX:
        return "DOPPLER_TAPS outside 2 to 4"
    return None


def descriptor_error(build, desc, settings=None):
    """Acceptance checks on a descriptor. Returns the reason or None.

    ``settings`` is the set that the firing would take, which the checks of a Doppler
    member read.
    """
    if desc.doppler:
        reason = doppler_error(desc, settings if settings is not None else Settings())
        if reason:
            return reason
    if desc.sample_count == 0:
        return "sample_count is zero"
    if desc.capture:
        # The geometry and pacing checks do not apply to a capture
        from capture import CAPTURE_DELAY_MAX
        if desc.accumulate:
            return "accumulate set on a capture"
        if desc.capture_delay > CAPTURE_DELAY_MAX:
            return "capture_delay past the reader's reach"
        return None
    if desc.start_depth + desc.sample_count > DEPTH_MAX:
        return "start_depth + sample_count past DEPTH_MAX"
    if desc.capture_delay + desc.output_lag < INIT_PERIODS[build.name]:
        return "capture_delay + output_lag below the initialization minimum"
    if desc.step_rate == 0 or desc.step_rate > RATE_ONE:
        return "step_rate out of range"
    if desc.range_step == 0 or desc.range_step > RANGE_STEP_MAX:
        return "range_step out of range"
    if abs(desc.sin_theta) > SIN_THETA_MAX:
        return "sin_theta out of range"
    return None


class RegisterModel:
    """Live and shadow settings, CTRL and the descriptor table."""

    def __init__(self, build):
        self.build = build
        self.live = Settings()
        self.shadow = Settings()
        self.enable = False
        self.commit_pending = False
        self.applied = False
        self.table = {}

    def write(self, address, data):
        if address == REG_CTRL:
            self.enable = bool(data & CTRL_ENABLE)
            if data & CTRL_SHADOW_COMMIT:
                self.commit_pending = True
        elif address >= REG_DESCRIPTOR:
            offset = address - REG_DESCRIPTOR
            self.table.setdefault(offset // 32, [0] * 8)[(offset % 32) // 4] = data
        elif address == REG_STATUS:
            pass
        else:
            self.live.apply_write(address, data)

    def descriptor(self, index):
        return Descriptor.from_words(self.table.get(index, [0] * 8))

    def taken(self, desc):
        """The set that a firing of this descriptor would take at its acceptance."""
        return self.live if self.commit_pending and not desc.hold_commit else self.shadow

    def accept(self, hold=False):
        """Settings of an accepted firing. A held commit stays pending. Sets ``applied``
        when the acceptance applied a SHADOW_COMMIT."""
        self.applied = self.commit_pending and not hold
        if self.applied:
            self.shadow = self.live.copy()
            self.commit_pending = False
        return self.shadow.copy()


# Line contexts of the Sequencer specification, section Firing contexts
CONTEXTS = 4

CYCLES_PER_PERIOD = 16

# Slot of a trigger whose timeline entry gives none, as the testbench drives it
TRIGGER_SLOT = 4

# Period of a trigger pulse before the first AFE strobe, while the timebase does not run.
# Such a trigger is in no period (Interface specification, Sample timing).
BEFORE_TIMEBASE = -1

# A pulse on trigger_i finds a line's context free from one cycle before the B handshake
# of the line's header on
FREE_AHEAD = 1

# The sequencer sees a context release two cycles after the header's B handshake
RELEASE_AFTER_HANDSHAKE = 2

# We take a line's header to have its response within this many periods of the line's last
# step, or of the end of a response hold. The specifications give no such bound, so the model
# refuses a trigger whose outcome would depend on it.
RELEASE_PERIODS = 400


def trigger_cycle(period, slot):
    return period * CYCLES_PER_PERIOD + slot


def context_free(trigger, handshake):
    """Whether a trigger pulse in cycle ``trigger`` finds free the context of a line whose
    header has its B handshake in cycle ``handshake`` (Interface specification, Where
    requests meet)."""
    return trigger >= handshake - FREE_AHEAD


@dataclass
class Hold:
    """The testbench holds the B response of the header of the line of firing ``index``.

    With ``end`` every response is held from the header AW until that cycle. With ``aim`` =
    (trigger period, slot, offset) the hold ends so that the sequencer sees the release
    exactly in cycle t + offset of that trigger. With ``handshake`` = (trigger period, slot,
    offset) only the header's own response is held, and it is raised so that its B handshake
    falls exactly in cycle t + offset. The testbench checks every aimed cycle. Every later
    header waits behind the held one, because headers are issued in line order.
    """

    index: int
    end: int = None
    aim: tuple = None
    handshake: tuple = None

    def handshake_window(self):
        """Earliest B handshake of the held header, and the exact cycle where it is known."""
        if self.handshake is not None:
            period, slot, offset = self.handshake
            cycle = trigger_cycle(period, slot) + offset
            return cycle, cycle
        if self.aim is not None:
            period, slot, offset = self.aim
            cycle = trigger_cycle(period, slot) + offset - RELEASE_AFTER_HANDSHAKE
            return cycle, cycle
        return self.end, None


class ContextModel:
    """The four line contexts, each held from acceptance to the B handshake of its header.

    The handshake cycle is known only as a window: never before the end of the line's last
    step period, nor before a response hold ends, and at the latest RELEASE_PERIODS later.
    A held header keeps every later one waiting, so their windows start after it. A case
    that knows more of a line's response, such as a Doppler member behind its ensemble at
    long latencies, gives its window in cycles in ``bounds`` by firing index.
    """

    def __init__(self, holds, release_periods=RELEASE_PERIODS, bounds=None):
        self.holds = {hold.index: hold for hold in holds}
        self.release = release_periods
        self.bounds = {} if bounds is None else bounds
        self.owner = [None] * CONTEXTS
        self.held_from = None
        self.index_known = True

    def handshake_window(self, firing):
        end = firing.last_step_period if firing.busy_until is None else firing.busy_until
        earliest = (end + 1) * CYCLES_PER_PERIOD
        latest = (firing.last_step_period + self.release) * CYCLES_PER_PERIOD
        if firing.index in self.bounds:
            low, high = self.bounds[firing.index]
            if high < max(earliest, low):
                raise ValueError(f"firing {firing.index}: the given handshake window is empty")
            earliest, latest = max(earliest, low), high
        hold = self.holds.get(firing.index)
        if hold is not None:
            start, exact = hold.handshake_window()
            earliest = max(earliest, start)
            latest = exact if exact is not None else max(latest, start + self.release
                                                          * CYCLES_PER_PERIOD)
            if latest < earliest:
                raise ValueError(f"firing {firing.index}: the aimed handshake lies before the "
                                 f"end of its line")
            self.held_from = (start, exact)
        elif self.held_from is not None:
            start, exact = self.held_from
            after = start if exact is None else exact + 1
            earliest = max(earliest, after)
            latest = max(latest, after + self.release * CYCLES_PER_PERIOD)
        return earliest, latest

    def reserve(self, firing, trigger):
        """Context taken by the firing of the trigger pulse in cycle ``trigger``, or None
        when none is free.

        The outcome depends only on how many contexts are surely held, surely free or
        either. The index is the lowest free context while it is known, and -1 from the
        first trigger on whose index the design's timing decides.
        """
        free, held = [], []
        for k, owner in enumerate(self.owner):
            if owner is None or context_free(trigger, owner[1][1]):
                free.append(k)
            elif not context_free(trigger, owner[1][0]):
                held.append(k)
        if len(held) == CONTEXTS:
            return None
        if not free:
            raise ValueError(f"trigger of firing {firing.index} in period "
                             f"{firing.trigger_period}: whether a line context is free "
                             f"depends on the design's timing")
        lowest = min(k for k in range(CONTEXTS) if k not in held)
        if lowest not in free:
            self.index_known = False
        self.owner[free[0]] = (firing, self.handshake_window(firing))
        return free[0] if self.index_known else -1


def busy_window(build, firing, busy):
    """Last period in which a firing surely is in progress, and the last in which it may be.

    A beamforming firing is in progress to its last step. A capture is in progress at
    least until the reader has read its last block, which it begins at the earliest in
    slot 0 of the period after the frame of the block's last sample and reads at one beat
    per cycle, and without backpressure it ends at most E periods after that frame (7 in
    the large build, 4 in the small). ``busy`` maps a trigger period to the window a case
    knows from its stalls.
    """
    if firing.trigger_period in busy:
        return busy[firing.trigger_period]
    if firing.descriptor.capture:
        from capture import END_PERIODS, block_beats
        last = firing.last_step_period
        return (last + block_beats(build) // CYCLES_PER_PERIOD,
                last + END_PERIODS[build.name])
    return firing.last_step_period, firing.last_step_period


def run_sequencer(build, setup, timeline, holds=(), busy=None, release_periods=RELEASE_PERIODS,
                  bounds=None):
    """Replay the register writes and triggers and return the accepted firings.

    Timeline writes take effect before any trigger in a later period. A trigger in the
    same period as a write is not used by the cases. A trigger entry may give its slot
    as a fourth item. A trigger in period BEFORE_TIMEBASE comes before the first strobe:
    it is ignored as disabled (rule 1) and, being in no period, makes no later trigger
    an overrun. ``holds`` are the response holds of the testbench, and ``busy``
    gives the window of a firing that backpressure lengthens (see busy_window). A trigger
    that falls where the firing may or may not be in progress is refused. A case of many
    short lines may bound the header's response closer than RELEASE_PERIODS, and
    ``bounds`` gives the header's B handshake window of single firings (see ContextModel).
    """
    busy = {} if busy is None else busy
    registers = RegisterModel(build)
    for address, data in setup:
        registers.write(address, data)

    outcome = Outcome()
    contexts = ContextModel(holds, release_periods, bounds)
    busy_until = -1
    unsure_until = -1
    previous_trigger = None
    for event in sorted(timeline, key=lambda item: item[0]):
        period, kind = event[0], event[1]
        if kind == "W":
            registers.write(event[2], event[3])
            continue

        index = event[2]
        slot = event[3] if len(event) > 3 else TRIGGER_SLOT
        desc = registers.descriptor(index)
        frame = outcome.frame
        advances = outcome.advances
        if desc.frame_end:
            outcome.frame = (outcome.frame + 1) & 0xFFFF
            outcome.advances += 1
        before_timebase = period == BEFORE_TIMEBASE
        repeated = not before_timebase and period == previous_trigger
        if not before_timebase:
            previous_trigger = period

        if before_timebase or not registers.enable:
            outcome.decide(index, period, slot, "TRIGGER_DISABLED")
            continue
        if period <= busy_until or repeated:
            outcome.decide(index, period, slot, "TRIGGER_OVERRUN")
            continue
        if period <= unsure_until:
            raise ValueError(f"trigger of descriptor {index} in period {period}: whether the "
                             f"firing before it is still in progress depends on the design's "
                             f"timing")
        if descriptor_error(build, desc, registers.taken(desc)):
            outcome.decide(index, period, slot, "DESCRIPTOR_ERROR")
            continue

        firing = Firing(index=index & 0x3FF, descriptor=desc, settings=None,
                        trigger_period=period, frame=frame, advances=advances)
        firing.busy_until = busy_window(build, firing, busy)[0]
        # Context index, or -1 where the design's timing decides it
        firing.context = contexts.reserve(firing, trigger_cycle(period, slot))
        if firing.context is None:
            outcome.skipped.append(firing)
            outcome.decide(index, period, slot, "CONTEXT_FULL")
            continue

        # The shadow copy is made only for an accepted firing
        firing.settings = registers.accept(desc.hold_commit)
        firing.commit = registers.applied
        busy_until, unsure_until = busy_window(build, firing, busy)
        outcome.firings.append(firing)
        outcome.decide(index, period, slot, "ACCEPTED")

    return outcome
