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


def run_sequencer(build, setup, timeline):
    """Replay the register writes and triggers and return the accepted firings.

    Timeline writes take effect before any trigger in a later period. A trigger in the
    same period as a write is not used by the cases.
    """
    registers = RegisterModel(build)
    for address, data in setup:
        registers.write(address, data)

    outcome = Outcome()
    busy_until = -1
    previous_trigger = None
    for event in sorted(timeline, key=lambda item: item[0]):
        period, kind = event[0], event[1]
        if kind == "W":
            registers.write(event[2], event[3])
            continue

        index = event[2]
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

        firing = Firing(index=index & 0x3FF, descriptor=desc, settings=registers.accept(),
                        trigger_period=period, frame=frame)
        busy_until = firing.last_step_period
        outcome.firings.append(firing)

    return outcome
