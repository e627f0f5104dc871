"""Register file, shadow set and trigger acceptance, as seen from the ports."""

from dataclasses import dataclass, field

from beamformer import Firing
from formats import (CTRL_ENABLE, CTRL_SHADOW_COMMIT, DEPTH_MAX, RANGE_STEP_FRAC, RATE_ONE,
                     REG_CTRL, REG_DESCRIPTOR, REG_STATUS, STATUS_BITS, Descriptor, Settings)

# Smallest capture_delay + output_lag per build, in sample periods
INIT_PERIODS = {"large": 71, "small": 23}

# Largest range step of a legal descriptor, dr = 3/4
RANGE_STEP_MAX = 3 << (RANGE_STEP_FRAC - 2)

# Largest abs(sin_theta) of a legal descriptor, 0.998 in Q1.12
SIN_THETA_MAX = 4088


@dataclass
class Outcome:
    firings: list = field(default_factory=list)
    status: int = 0
    counts: dict = field(default_factory=dict)
    frame: int = 0
    skipped: list = field(default_factory=list)

    def flag(self, name):
        self.status |= 1 << STATUS_BITS[name]
        self.counts[name] = self.counts.get(name, 0) + 1


def descriptor_error(build, desc):
    """Acceptance checks on a descriptor. Returns the reason or None."""
    if desc.sample_count == 0:
        return "sample_count is zero"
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

    def accept(self):
        if self.commit_pending:
            self.shadow = self.live.copy()
            self.commit_pending = False
        return self.shadow.copy()


# Line contexts of the Sequencer specification, section Firing contexts
CONTEXTS = 4

CYCLES_PER_PERIOD = 16

# Slot of a trigger whose timeline entry gives none, as the testbench drives it
TRIGGER_SLOT = 4

# The decision on a trigger's context is made in cycle t + 4
DECISION_CYCLES = 4

# We take a line's header to have its response within this many periods of the line's last
# step, or of the end of a response hold. The specifications give no such bound, so the model
# refuses a trigger whose outcome would depend on it.
RELEASE_PERIODS = 400


@dataclass
class Hold:
    """The testbench holds B responses from the header AW of the line of firing ``index``.

    With ``end`` the hold ends in that cycle. With ``aim`` = (trigger period, slot,
    offset) the testbench ends it so that the line's context is released exactly in cycle
    t + offset of that trigger, and checks that it was. Every later header waits behind the
    held one, because headers are issued in line order.
    """

    index: int
    end: int = None
    aim: tuple = None

    def release_window(self):
        if self.aim is not None:
            period, slot, offset = self.aim
            cycle = period * CYCLES_PER_PERIOD + slot + offset
            return cycle, cycle
        return self.end, None


class ContextModel:
    """The four line contexts, each held from acceptance to the release of its line.

    The release cycle is known only as a window: never before the end of the line's last
    step period, nor before a response hold ends, and at the latest RELEASE_PERIODS later.
    A release in cycle r is seen by a decision in a later cycle only.
    """

    def __init__(self, holds):
        self.holds = {hold.index: hold for hold in holds}
        self.owner = [None] * CONTEXTS
        self.held_from = None
        self.index_known = True

    def release_window(self, firing):
        earliest = (firing.last_step_period + 1) * CYCLES_PER_PERIOD
        latest = (firing.last_step_period + RELEASE_PERIODS) * CYCLES_PER_PERIOD
        hold = self.holds.get(firing.index)
        if hold is not None:
            start, exact = hold.release_window()
            earliest = max(earliest, start)
            latest = exact if exact is not None else max(latest, start + RELEASE_PERIODS
                                                          * CYCLES_PER_PERIOD)
            if latest < earliest:
                raise ValueError(f"firing {firing.index}: the aimed release lies before the "
                                 f"end of its line")
            self.held_from = (start, exact)
        elif self.held_from is not None:
            start, exact = self.held_from
            after = start if exact is None else exact + 1
            earliest = max(earliest, after)
            latest = max(latest, after + RELEASE_PERIODS * CYCLES_PER_PERIOD)
        return earliest, latest

    def reserve(self, firing, decision):
        """Context taken by the firing at the decision cycle, or None when none is free.

        The outcome depends only on how many contexts are surely held, surely free or
        either. The index is the lowest free context while it is known, and -1 from the
        first trigger on whose index the design's timing decides.
        """
        free, held = [], []
        for k, owner in enumerate(self.owner):
            if owner is None or owner[1][1] < decision:
                free.append(k)
            elif owner[1][0] >= decision:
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
        self.owner[free[0]] = (firing, self.release_window(firing))
        return free[0] if self.index_known else -1


def run_sequencer(build, setup, timeline, holds=()):
    """Replay the register writes and triggers and return the accepted firings.

    Timeline writes take effect before any trigger in a later period. A trigger in the
    same period as a write is not used by the cases. A trigger entry may give its slot
    as a fourth item. ``holds`` are the response holds of the testbench.
    """
    registers = RegisterModel(build)
    for address, data in setup:
        registers.write(address, data)

    outcome = Outcome()
    contexts = ContextModel(holds)
    busy_until = -1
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
        if desc.frame_end:
            outcome.frame = (outcome.frame + 1) & 0xFFFF
        repeated = period == previous_trigger
        previous_trigger = period

        if not registers.enable:
            outcome.flag("TRIGGER_DISABLED")
            continue
        if period <= busy_until or repeated:
            outcome.flag("TRIGGER_OVERRUN")
            continue
        if descriptor_error(build, desc):
            outcome.flag("DESCRIPTOR_ERROR")
            continue

        firing = Firing(index=index & 0x3FF, descriptor=desc, settings=None,
                        trigger_period=period, frame=frame)
        decision = period * CYCLES_PER_PERIOD + slot + DECISION_CYCLES
        # Context index, or -1 where the design's timing decides it
        firing.context = contexts.reserve(firing, decision)
        if firing.context is None:
            outcome.flag("CONTEXT_FULL")
            outcome.skipped.append(firing)
            continue

        # The shadow copy is made only for an accepted firing
        firing.settings = registers.accept()
        busy_until = firing.last_step_period
        outcome.firings.append(firing)

    return outcome
