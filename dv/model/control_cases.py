"""Cases on the control plane: the shadow set against triggers that are not accepted."""

from dataclasses import replace

import numpy as np

from beamformer import Firing
from cases import (FIRST_TRIGGER, PROBE, Case, FocusedTransmit, Scatterers, _finish,
                   base_settings, beam_line, begin, enable, fit_lag, focused_descriptor)
from coverage_cases import RegisterCase
from formats import CTRL_ENABLE, CTRL_SHADOW_COMMIT, REG_CTRL, REG_OUTPUT_MODE
from sequencer import BEFORE_TIMEBASE, INIT_PERIODS

REG_STATE = 0x014
REG_LAST_FIRING = 0x02C
STATE_COMMIT_PENDING = 1 << 3

# Spacing of timed writes, and the gap a write keeps from the next trigger
WRITE_STEP = 4
WRITE_GAP = 8


def commit_held(build):
    """SHADOW_COMMIT held through a skipped, a disabled and an overrun trigger.

    Each stage leaves a commit pending with one decimation, lets a trigger go by that is
    not accepted, and then writes another decimation without a new commit. The next
    accepted firing must take the live set as it stands at its own acceptance, so a
    design that copies or drops the set at the trigger that was not accepted writes the
    wrong number of beats. The run ends with a commit pending behind a disabled trigger,
    which CTRL and STATE must still show.
    """
    settings = base_settings(decimation=1, gain_shift=3)
    case = RegisterCase(build, seed=91)
    begin(case, settings)
    rng = np.random.default_rng(92)
    scatterers = Scatterers.speckle(rng, 3000, (-100.0, 100.0), (150.0, 450.0))
    scatterers.amplitude *= 0.3
    scatterers += Scatterers.points([(0.0, 250.0), (-6.0, 330.0)])
    transmit = FocusedTransmit(0.0, 300.0, fire=16.0)
    spacing = PROBE.pitch / 2
    x0 = beam_line(build, 0.0, spacing)

    def mode(decimation):
        return replace(settings, decimation=decimation).output_mode()

    def line(index, trigger, **flags):
        descriptor = focused_descriptor(build, settings, transmit, x0, spacing, 300, 240,
                                        line_slot=index, trigger=trigger, **flags)
        case.write_descriptor(index, descriptor)
        return descriptor

    def writes(period, items):
        for address, data in items:
            case.write(address, data, period)
            period += WRITE_STEP
        return period + WRITE_GAP

    def end_of(index, descriptor, trigger):
        return Firing(index, descriptor, settings, trigger).last_step_period + 1

    # Firing 0 takes the set of the setup
    period = FIRST_TRIGGER
    first = line(0, period)
    enable(case)
    case.trigger(period, 0, transmit)
    period = end_of(0, first, period) + 2

    # Commit pending at decimation 2, descriptor 1 rejected (N = 0), then decimation 0
    period = writes(period, [(REG_OUTPUT_MODE, mode(2)),
                             (REG_CTRL, CTRL_ENABLE | CTRL_SHADOW_COMMIT)])
    case.write_descriptor(1, replace(first, line_slot=1, sample_count=0))
    case.trigger(period, 1, transmit)
    period = writes(period + 2, [(REG_OUTPUT_MODE, mode(0))])
    second = line(2, period)
    case.trigger(period, 2, transmit)
    period = end_of(2, second, period) + 2

    # Commit pending at decimation 2 with ENABLE clear, then decimation 1 and ENABLE alone
    period = writes(period, [(REG_OUTPUT_MODE, mode(2)), (REG_CTRL, CTRL_SHADOW_COMMIT)])
    case.trigger(period, 3, transmit)
    period = writes(period + 2, [(REG_OUTPUT_MODE, mode(1)), (REG_CTRL, CTRL_ENABLE)])
    third = line(3, period)
    case.trigger(period, 3, transmit)
    accepted = period

    # Commit pending at decimation 0 while firing 3 waits for its first step, a trigger
    # ignored as an overrun, then decimation 2
    period = writes(period + 6, [(REG_OUTPUT_MODE, mode(0)),
                                 (REG_CTRL, CTRL_ENABLE | CTRL_SHADOW_COMMIT)])
    case.trigger(period, 4, transmit)
    period = writes(period + 2, [(REG_OUTPUT_MODE, mode(2))])
    third_end = end_of(3, third, accepted)
    if period >= third_end:
        raise ValueError("the overrun trigger does not fall inside firing 3")
    period = third_end + 2
    fourth = line(4, period)
    case.trigger(period, 4, transmit)
    period = end_of(4, fourth, period) + 2

    # A commit left pending behind a disabled trigger
    period = writes(period, [(REG_OUTPUT_MODE, mode(1)), (REG_CTRL, CTRL_SHADOW_COMMIT)])
    case.trigger(period, 4, transmit)

    case.reads += [(REG_CTRL, CTRL_SHADOW_COMMIT, 0xFFFF_FFFF),
                   (REG_STATE, STATE_COMMIT_PENDING, STATE_COMMIT_PENDING),
                   (REG_LAST_FIRING, 4, 0x3FF)]
    case.scatterers = scatterers
    return _finish(case, period)


# W + L of the first-period firings, the large build's initialization minimum, in both builds
FIRST_PERIOD_WAIT = 24
FIRST_PERIOD_LAG = INIT_PERIODS["large"] - FIRST_PERIOD_WAIT


def _first_period(build, early, period, slot=3):
    """Descriptor 1 triggered in the given period and slot, after `early` triggers of it
    that come before the first AFE strobe.

    Period 0 starts in slot 0 eight cycles after the first strobe (Interface specification,
    Sample timing). The early triggers are ignored as TRIGGER_DISABLED (Sequencer
    specification, rule 1) and are in no period, so the later trigger is accepted in period
    0 as in period 1 (rule 2 looks only at triggers of its own period). W + L is 71 periods.
    """
    settings = base_settings(decimation=0, gain_shift=2, aperture_min=2.0, f_number=3.0)
    pitch = PROBE.pitch
    rng = np.random.default_rng(93)
    scatterers = Scatterers.speckle(rng, 1000, (-40.0, 40.0), (20.0, 160.0))
    scatterers.amplitude *= 0.3
    scatterers += Scatterers.points([(0.0, 40.0), (pitch, 90.0), (0.0, 150.0)])
    transmit = FocusedTransmit(0.0, 200.0, fire=FIRST_PERIOD_WAIT)
    case = Case(build, seed=94)
    begin(case, settings)
    descriptor = focused_descriptor(build, settings, transmit, 0.0, pitch, 0, 300,
                                    wait=FIRST_PERIOD_WAIT, lag=FIRST_PERIOD_LAG, line_slot=1,
                                    trigger=period)
    if not (fit_lag(build, settings, replace(descriptor), period) <= FIRST_PERIOD_LAG
            <= fit_lag(build, settings, replace(descriptor), period, late=True)):
        raise ValueError("the first-period firing would read outside the ring")
    case.write_descriptor(1, descriptor)
    enable(case)
    for _ in range(early):
        case.timeline.append((BEFORE_TIMEBASE, "TRIGGER", 1))
    case.trigger(period, 1, transmit, slot)
    case.scatterers = scatterers
    return _finish(case, Firing(1, descriptor, settings, period).last_step_period)


def early_trigger(build):
    """Three triggers before the first strobe, then one in period 0, slot 3."""
    return _first_period(build, 3, 0)


def early_trigger_period_1(build):
    """Three triggers before the first strobe, then one in period 1, slot 3."""
    return _first_period(build, 3, 1)


def trigger_period_0(build):
    """The first trigger of the run in period 0, slot 3."""
    return _first_period(build, 0, 0)


CONTROL_CASES = {
    "commit_held": commit_held,
    "early_trigger": early_trigger,
    "early_trigger_period_1": early_trigger_period_1,
    "trigger_period_0": trigger_period_0,
}
