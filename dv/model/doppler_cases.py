"""Doppler ensemble cases: wall-filtered ensembles over still and moving scatterers, commits,
history breaks and the Doppler descriptor checks."""

from dataclasses import dataclass, field

import numpy as np

from beamformer import Firing
from capture_cases import capture_descriptor, end_period
from cases import (FIRST_TRIGGER, PROBE, PlaneWaveTransmit, Scatterers, _finish, base_settings,
                   beam_line, begin, enable, focused_descriptor)
from compound import CompoundCase, write_expected
from compound_cases import Frame, steering
from doppler import canceller, residual_db
from echo import CENTRE_FREQUENCY, SAMPLE_RATE
from formats import (CTRL_ENABLE, CTRL_SHADOW_COMMIT, FLAG_ENSEMBLE_SEQUENCE, REG_CTRL,
                     REG_DOPPLER_TAPS, REG_OUTPUT_MODE, WALL_TAPS_MAX, Settings)
from settings_cases import tie_outputs

RAW_BASE = 0x1000_0000
FILTERED_BASE = 0x2000_0000

# An axial move of this many samples between two firings of one position turns the echo
# phase by a quarter cycle, where every binomial canceller passes at least 0 dB
QUARTER_TURN = 1.0 / (8.0 * CENTRE_FREQUENCY / SAMPLE_RATE)

# Limits of the figures, filtered against raw power over the filtered lines. A still scene
# must be cancelled to the noise, and a quarter turn per firing passes with gain
STILL_LIMIT_DB = -30.0
MOVING_LIMIT_DB = 0.0


def doppler_settings(taps, coefs=None, decimation=2, gain_shift=3, base=RAW_BASE,
                     filtered_base=FILTERED_BASE, **fields):
    settings = base_settings(decimation=decimation, gain_shift=gain_shift, base=base, **fields)
    settings.doppler_base = filtered_base >> 12
    settings.wall_taps = taps
    coefs = canceller(taps) if coefs is None else list(coefs)
    settings.wall_coef = coefs + [0] * (WALL_TAPS_MAX - len(coefs))
    return settings


@dataclass
class DopplerCase(CompoundCase):
    """A compounded case with Doppler members.

    ``figure`` names the scene ("still" or "moving") whose filtered-to-raw power is printed
    and held to its limit. ``saturating`` requires SATURATED in a filtered header, or
    forbids it when False, or leaves it open when None.
    ``doppler.txt`` gives each filtered block's filter and history terms for the
    testbench, which recomputes the filtered block from the raw blocks in memory, and
    ``bit_exact.txt`` the twin's value of every sample that no pair near a tie reaches.
    """

    figure: str = None
    saturating: bool = False
    # Firings whose filtered line must carry ENSEMBLE_SEQUENCE, when the case states them,
    # and the number of triggers that must be rejected with DESCRIPTOR_ERROR
    expected_flags: set = None
    rejected: int = 0
    # Bands of output samples (all beams) whose filtered-to-raw power over the filtered
    # lines is printed and held to a limit, by the model and by the testbench from memory:
    # (name, first output, last output, "max" or "min", limit in dB)
    regions: list = None

    def capture(self, period, index, descriptor):
        self.write_descriptor(index, descriptor)
        self.timeline.append((period, "TRIGGER", index))

    def finish(self, build, outcome, blocks, ring):
        blocks = super().finish(build, outcome, blocks, ring)
        filtered = [b for b in blocks if getattr(b, "filtered", False)]
        if self.saturating is False and any(b.saturated for b in filtered):
            raise ValueError("a filtered halfword saturates, lower the gain")
        if self.saturating and not any(b.saturated for b in filtered):
            raise ValueError("no filtered halfword saturates")
        if filtered:
            power = sum(_power(b.exact) for b in filtered)
            reference = sum(_power(b.raw.exact) for b in filtered)
            figure = 10 * np.log10(power / reference) if power else -np.inf
            worst = max(residual_db(b.exact, b.raw.exact) for b in filtered)
            print(f"doppler: {len(filtered)} filtered lines, filtered against raw power "
                  f"{figure:.1f} dB, highest line {worst:.1f} dB")
            if self.figure == "still":
                print(f"doppler: still scene cancelled to {figure:.1f} dB "
                      f"(limit {STILL_LIMIT_DB:.0f} dB)")
                if not figure <= STILL_LIMIT_DB:
                    raise ValueError("the wall filter does not cancel the still scene")
            elif self.figure == "moving":
                print(f"doppler: moving scene passed at {figure:.1f} dB "
                      f"(limit {MOVING_LIMIT_DB:.0f} dB)")
                if not figure >= MOVING_LIMIT_DB:
                    raise ValueError("the wall filter does not pass the moving scene")
        for name, first, last, bound, limit in self.regions or ():
            figure = region_db(filtered, first, last)
            print(f"doppler: {name}, outputs {first} to {last} of {len(filtered)} filtered "
                  f"lines: filtered against raw power {figure:.1f} dB (limit "
                  f"{'at most' if bound == 'max' else 'at least'} {limit:.0f} dB)")
            if not (figure <= limit if bound == "max" else figure >= limit):
                raise ValueError(f"region {name} is outside its limit")
        flagged = [b.firing.index for b in filtered if b.header[2] & FLAG_ENSEMBLE_SEQUENCE]
        print(f"doppler: ENSEMBLE_SEQUENCE on the filtered lines of firings {flagged}")
        if self.expected_flags is not None and set(flagged) != self.expected_flags:
            raise ValueError(f"ENSEMBLE_SEQUENCE expected on firings "
                             f"{sorted(self.expected_flags)}")
        if outcome.counts.get("DESCRIPTOR_ERROR", 0) != self.rejected:
            raise ValueError(f"{outcome.counts.get('DESCRIPTOR_ERROR', 0)} triggers rejected, "
                             f"the case needs {self.rejected}")
        return blocks

    def write_extra(self, out, blocks, exact):
        super().write_extra(out, blocks, exact)
        if not exact:
            # The testbench's checker self-test fills memory from the twin's integers
            write_expected(out / "exact.txt", blocks, exact=True)
        number = {id(block): k for k, block in enumerate(blocks)}
        with open(out / "doppler.txt", "w") as file:
            for k, block in enumerate(blocks):
                if not getattr(block, "filtered", False):
                    continue
                coefs = " ".join(str(c) for c in block.coefs + [0] * (WALL_TAPS_MAX
                                                                      - len(block.coefs)))
                file.write(f"FILTER {k} {number[id(block.raw)]} {len(block.coefs)} {coefs}\n")
                for term in block.terms:
                    writes = sum(1 for b in blocks[:k] if b.address == term.address)
                    file.write(f"TERM {term.j} {int(term.counts)} {term.address:08x} {writes}\n")
                    for beat in sorted(term.zero_beats):
                        file.write(f"ZERO {term.j} {beat}\n")
                for beat in sorted(block.skip_beats):
                    file.write(f"SKIP {beat}\n")
                file.write("END\n")
        write_bit_exact(out / "bit_exact.txt", self.build, blocks)
        if self.regions:
            with open(out / "regions.txt", "w") as file:
                for name, first, last, bound, limit in self.regions:
                    file.write(f"REGION {name.replace(' ', '_')} {first} {last} {bound} "
                               f"{limit:.1f}\n")
        # STATUS is compared with ENSEMBLE_SEQUENCE included
        path = out / "status.txt"
        lines = path.read_text().splitlines()
        lines = [(line[:-8] + f"{0xFFF:08x}") if line.startswith("STATUS") else line
                 for line in lines]
        path.write_text("\n".join(lines) + "\n")


def region_db(filtered, first, last):
    """Filtered against raw power of the filtered lines over outputs first to last."""
    power = sum(_power(tuple(x[first:last + 1] for x in b.exact)) for b in filtered)
    reference = sum(_power(tuple(x[first:last + 1] for x in b.raw.exact)) for b in filtered)
    return 10 * np.log10(power / reference) if power else -np.inf


def _power(pair):
    return float(np.sum(np.square(pair[0].astype(float))) + np.sum(np.square(pair[1].astype(float))))


def write_bit_exact(path, build, blocks):
    """The twin's value of every sample that no pair near a tie reaches, in the raw line
    or in a counted history line."""
    ties = {}
    compared = excluded = 0
    with open(path, "w") as file:
        for number, block in enumerate(blocks):
            if getattr(block, "capture", False):
                continue
            firing = block.firing
            if id(firing) not in ties:
                ties[id(firing)] = tie_outputs(build, firing)
            near = ties[id(firing)]
            if getattr(block, "filtered", False):
                if not block.exact_known:
                    continue
                for term in block.terms:
                    if term.counts:
                        other = term.firing
                        if id(other) not in ties:
                            ties[id(other)] = tie_outputs(build, other)
                        near = near | _fit(ties[id(other)], near.shape)
            fixed = block.defined & ~near
            in_phase, quadrature = block.exact
            for k, b in zip(*np.nonzero(fixed)):
                file.write(f"E {number} {k} {b} {int(in_phase[k, b])} {int(quadrature[k, b])}\n")
            compared += int(fixed.sum())
            excluded += int(block.defined.sum() - fixed.sum())
    print(f"bit-exact samples: {compared}, {excluded} left beside a tie")


def _fit(values, shape):
    kept = values[:shape[0]]
    extra = np.zeros((shape[0] - kept.shape[0],) + kept.shape[1:], dtype=bool)
    return np.concatenate([kept, extra])


class Ensemble:
    """Descriptors of the members of one ensemble: one beam position fired again and again
    under a plane wave, on consecutive line slots."""

    def __init__(self, case, settings, members, first_slot, first_index, centre=0.0, n0=120,
                 count=128, wait=100, hold=False, ends_frame=False):
        build = case.build
        spacing = PROBE.pitch / 2
        x0 = beam_line(build, centre, spacing)
        self.transmit = PlaneWaveTransmit(0.0, reference=0.0, fire=8.0)
        self.indices = [first_index + e for e in range(members)]
        self.slots = [(first_slot + e) % 1024 for e in range(members)]
        self.descriptors = []
        for e in range(members):
            descriptor = focused_descriptor(build, settings, self.transmit, x0, spacing, n0,
                                            count, wait=wait, line_slot=(first_slot + e) % 1024,
                                            angle=e, frame_end=int(ends_frame
                                                                   and e == members - 1))
            descriptor.doppler = 1
            descriptor.hold_commit = int(hold and e > 0)
            case.write_descriptor(self.indices[e], descriptor)
            self.descriptors.append(descriptor)
        self.settings = settings

    def rewrite(self, case, e, **fields):
        for name, value in fields.items():
            setattr(self.descriptors[e], name, value)
        case.write_descriptor(self.indices[e], self.descriptors[e])

    def last_step(self, e, period):
        return Firing(self.indices[e], self.descriptors[e], self.settings,
                      period).last_step_period

    def fire(self, case, e, period):
        """Trigger member e in `period` and return the first period after its last step."""
        case.trigger(period, self.indices[e], self.transmit)
        return self.last_step(e, period) + 1


def _scene(build, seed, velocity, depth=(55.0, 130.0)):
    """Speckle and bright points over the lines of every ensemble, all at one axial speed."""
    rng = np.random.default_rng(seed)
    spacing = PROBE.pitch / 2
    x0 = beam_line(build, 0.0, spacing)
    points = [(x0 + b * spacing, z) for b, z in
              zip([0, 2, build.beams // 2, build.beams - 1], [70.0, 88.0, 104.0, 120.0])]
    scatterers = Scatterers.speckle(rng, 1200, (-40.0, 40.0), depth, velocity=velocity)
    scatterers.amplitude *= 0.5
    return scatterers + Scatterers.points(points, velocity=velocity)


def _new(build, settings, seed, **fields):
    case = DopplerCase(build, seed=seed, **fields)
    begin(case, settings)
    return case


def _ensemble_case(build, members, taps, motion, seed):
    settings = doppler_settings(taps, gain_shift=3)
    case = _new(build, settings, seed, figure=motion)
    ensemble = Ensemble(case, settings, members, 0, 16, ends_frame=True)
    enable(case)
    period = FIRST_TRIGGER
    starts = []
    for e in range(members):
        starts.append(period)
        period = ensemble.fire(case, e, period)
    interval = starts[1] - starts[0]
    velocity = QUARTER_TURN / interval if motion == "moving" else 0.0
    case.scatterers = _scene(build, seed + 1, velocity)
    return _finish(case, period)


def _named(members, taps, motion):
    return lambda build: _ensemble_case(build, members, taps, motion,
                                        100 + 10 * members + taps + (5 if motion == "moving"
                                                                     else 0))


def _interleaved(case, ensembles, period, members=None):
    """Fire the members of the ensembles in turn, A0, B0, A1, B1, ... Returns the first
    period after the last step and the trigger period of every firing by (ensemble, e)."""
    members = len(ensembles[0].indices) if members is None else members
    starts = {}
    for e in range(members):
        for k, ensemble in enumerate(ensembles):
            starts[(k, e)] = period
            period = ensemble.fire(case, e, period)
    return period, starts


def _mixed_scene(build, seed, velocity):
    """Still tissue in front of blood moving at `velocity`, over both positions."""
    rng = np.random.default_rng(seed)
    tissue = Scatterers.speckle(rng, 800, (-50.0, 50.0), (55.0, 92.0))
    tissue.amplitude *= 0.5
    blood = Scatterers.speckle(rng, 800, (-50.0, 50.0), (95.0, 130.0), velocity=velocity)
    blood.amplitude *= 0.5
    return tissue + blood + Scatterers.points([(-10.0, 75.0), (10.0, 110.0)])


def _pair(case, settings, members, hold=False):
    """Ensembles A (slots 0 up, descriptors 16 up) and B (slots 32 up, descriptors 48 up)
    at two beam positions. The last member of B ends the frame."""
    a = Ensemble(case, settings, members, 0, 16, centre=-10.0, hold=hold)
    b = Ensemble(case, settings, members, 32, 48, centre=10.0, hold=hold, ends_frame=True)
    return a, b


def doppler_interleaved(build):
    """Ensembles A and B of eight members fired A0, B0, A1, B1, ..., T = 3. Every member
    of one position takes the slots of its own run, so every filtered line is clean."""
    settings = doppler_settings(3)
    case = _new(build, settings, 120)
    a, b = _pair(case, settings, 8)
    enable(case)
    period, starts = _interleaved(case, [a, b], FIRST_TRIGGER)
    interval = starts[(0, 1)] - starts[(0, 0)]
    case.scatterers = _mixed_scene(build, 121, QUARTER_TURN / interval)
    return _finish(case, period)


def _gain_commit(case, period, gain_shift, settings):
    """A new gain in OUTPUT_MODE and a SHADOW_COMMIT from `period` on."""
    changed = Settings(**{**settings.__dict__, "gain_shift": gain_shift})
    case.write(REG_OUTPUT_MODE, changed.output_mode(), period)
    case.write(REG_CTRL, CTRL_ENABLE | CTRL_SHADOW_COMMIT, period + 6)
    return changed


def doppler_commit_interleaved(build):
    """A gain change committed after A2 without HOLD_COMMIT lands at B2 (E = 8, T = 3,
    [1, -2, 1]). B2 and B3 are flagged ENSEMBLE_SEQUENCE, B4 is clean, and so are A3 and
    A4 flagged and A5 clean."""
    settings = doppler_settings(3)
    case = _new(build, settings, 122)
    a, b = _pair(case, settings, 8)
    enable(case)
    period = FIRST_TRIGGER
    starts = {}
    for e in range(8):
        for k, ensemble in enumerate([a, b]):
            starts[(k, e)] = period
            after = ensemble.fire(case, e, period)
            if (k, e) == (0, 2):
                _gain_commit(case, period + 20, 2, settings)
            period = after
    interval = starts[(0, 1)] - starts[(0, 0)]
    case.scatterers = _mixed_scene(build, 123, QUARTER_TURN / interval)
    case.expected_flags = {48 + 2, 48 + 3, 16 + 3, 16 + 4}
    return _finish(case, period)


def doppler_commit_held(build):
    """As doppler_commit_interleaved, with HOLD_COMMIT on every firing but A0. The commit
    stays pending through the whole frame, and every filtered line is clean. The next
    frame's A0 applies it, and its first three members of each position are fired under
    the new gain."""
    settings = doppler_settings(3)
    case = _new(build, settings, 124)
    a, b = _pair(case, settings, 8, hold=True)
    enable(case)
    period = FIRST_TRIGGER
    starts = {}
    for e in range(8):
        for k, ensemble in enumerate([a, b]):
            starts[(k, e)] = period
            after = ensemble.fire(case, e, period)
            if (k, e) == (0, 2):
                _gain_commit(case, period + 20, 2, settings)
            period = after
    period, _ = _interleaved(case, [a, b], period, members=3)
    interval = starts[(0, 1)] - starts[(0, 0)]
    case.scatterers = _mixed_scene(build, 125, QUARTER_TURN / interval)
    case.expected_flags = set()
    return _finish(case, period)


def doppler_commit_compound(build):
    """A gain change committed between angles 1 and 2 of a four-angle compounded frame,
    without HOLD_COMMIT, starts a new run at angle 2, which is flagged ANGLE_SEQUENCE and
    holds its own samples. Angle 3 continues it. In the next frame every angle but the
    first holds the commit, so the frame is clean and the commit lands at the third
    frame's first angle."""
    settings = doppler_settings(3)
    case = _new(build, settings, 126)
    frames = [Frame(case, settings, steering(4), 120, 128, line_slot=slot, first_index=index)
              for slot, index in ((0, 16), (1, 32), (2, 64))]
    for k in range(1, 4):
        frames[1].descriptors[k].hold_commit = 1
        case.write_descriptor(frames[1].indices[k], frames[1].descriptors[k])
    enable(case)
    period = FIRST_TRIGGER
    for k in range(4):
        period = frames[0].fire(case, k, period)
        if k == 1:
            _gain_commit(case, period + 2, 2, settings)
            period += 16
    for k in range(4):
        period = frames[1].fire(case, k, period)
        if k == 1:
            _gain_commit(case, period + 2, 3, settings)
            period += 16
    for k in range(2):
        period = frames[2].fire(case, k, period)
    case.scatterers = _scene(build, 127, 0.0)
    return _finish(case, period)


def doppler_saturating(build):
    """A two-tap filter of the largest coefficients, [4 - 2^-13, -4], over a moving scene,
    so filtered halfwords clip in both directions and set SATURATED."""
    settings = doppler_settings(2, coefs=[32767, -32768], gain_shift=1)
    case = _new(build, settings, 128, saturating=True)
    ensemble = Ensemble(case, settings, 4, 0, 16, ends_frame=True)
    enable(case)
    period = FIRST_TRIGGER
    starts = []
    for e in range(4):
        starts.append(period)
        period = ensemble.fire(case, e, period)
    case.scatterers = _scene(build, 129, QUARTER_TURN / (starts[1] - starts[0]))
    return _finish(case, period)


def doppler_capture_between(build):
    """Captures between the members of an ensemble (E = 8, T = 3). A capture of A2's slot
    after A3 clears its slot record and overwrites its raw block, so A4 takes no term 2
    and is flagged. A capture of another slot after A5 breaks nothing."""
    settings = doppler_settings(3)
    case = _new(build, settings, 130)
    ensemble = Ensemble(case, settings, 8, 0, 16, ends_frame=True)
    enable(case)
    period = FIRST_TRIGGER
    starts = []
    for e in range(8):
        starts.append(period)
        period = ensemble.fire(case, e, period)
        if e in (3, 5):
            index = 8 + e
            capture = capture_descriptor(64, 0, 2 if e == 3 else 40)
            case.capture(period, index, capture)
            period = end_period(build, period, capture) + 2
    case.scatterers = _scene(build, 131, 0.0)
    case.expected_flags = {20}
    return _finish(case, period)


def doppler_compound_between(build):
    """Compounded lines between the members of an ensemble (E = 8, T = 2).

    A two-angle frame on slot 20 after A3 does not end the frame, so A4 and A5 are clean.
    Then an accumulating angle 2 onto slot 1, which holds A1 of the same frame and run
    with index 1, must not continue a Doppler member and is flagged ANGLE_SEQUENCE. A
    two-angle frame on slot 21 that ends the frame follows, so A6 is in the next frame,
    takes no term from A5 and is flagged. A7 is clean.
    """
    settings = doppler_settings(2)
    case = _new(build, settings, 132)
    ensemble = Ensemble(case, settings, 8, 0, 16)
    plain = Frame(case, settings, steering(2, 5.0), 120, 128, line_slot=20, first_index=40,
                  ends_frame=False)
    onto = Frame(case, settings, steering(3, 5.0), 120, 128, line_slot=1, first_index=44,
                 ends_frame=False)
    ending = Frame(case, settings, steering(2, 5.0), 120, 128, line_slot=21, first_index=48)
    enable(case)
    period = FIRST_TRIGGER
    for e in range(8):
        period = ensemble.fire(case, e, period)
        if e == 3:
            period = plain.fire(case, 0, period)
            period = plain.fire(case, 1, period)
        if e == 5:
            period = onto.fire(case, 2, period)
            period = ending.fire(case, 0, period)
            period = ending.fire(case, 1, period)
    case.scatterers = _scene(build, 133, 0.0)
    case.expected_flags = {22}
    return _finish(case, period)


def doppler_member_skipped(build):
    """Member A3 of an ensemble (E = 8, T = 3) has ``accumulate`` set and is skipped with
    DESCRIPTOR_ERROR. A4 finds no line on A3's slot and A5 none for its term 2, so both
    are flagged ENSEMBLE_SEQUENCE. A6 and A7 are clean."""
    settings = doppler_settings(3)
    case = _new(build, settings, 134)
    ensemble = Ensemble(case, settings, 8, 0, 16, ends_frame=True)
    ensemble.rewrite(case, 3, accumulate=1)
    enable(case)
    period = FIRST_TRIGGER
    starts = []
    for e in range(8):
        starts.append(period)
        if e == 3:
            case.trigger(period, ensemble.indices[e], ensemble.transmit)
            period += 10
            continue
        period = ensemble.fire(case, e, period)
    case.scatterers = _scene(build, 135, QUARTER_TURN / (starts[1] - starts[0]))
    case.expected_flags = {20, 21}
    case.rejected = 1
    return _finish(case, period)


def doppler_descriptor_errors(build):
    """Every Doppler descriptor check, each rejection followed by an accepted member.

    The descriptor itself: ``accumulate`` and ``capture``. The settings from a pending
    commit taken without hold: RF_MODE, DECIMATION of 0 and 1, DOPPLER_TAPS of 0, 1, 5
    and 7. The shadow set with no commit pending, and with a commit pending under
    HOLD_COMMIT, both ways. A rejected member leaves the commit pending.
    """
    settings = doppler_settings(3)
    case = _new(build, settings, 136)
    good = Ensemble(case, settings, 2, 0, 16)
    held = Ensemble(case, settings, 1, 4, 20, hold=False)
    held.rewrite(case, 0, hold_commit=1)
    accumulating = Ensemble(case, settings, 1, 8, 24)
    accumulating.rewrite(case, 0, accumulate=1)
    capturing = Ensemble(case, settings, 1, 9, 25)
    capturing.rewrite(case, 0, capture=1)
    plain = Ensemble(case, settings, 1, 12, 28)
    plain.rewrite(case, 0, doppler=0)
    enable(case)
    period = FIRST_TRIGGER
    live = Settings(**{**settings.__dict__})
    rejected = []

    def reject(ensemble):
        nonlocal period
        case.trigger(period, ensemble.indices[0], ensemble.transmit)
        rejected.append(period)
        period += 10

    def accept(ensemble, e=0):
        nonlocal period
        period = ensemble.fire(case, e, period) + 2

    def change(**fields):
        nonlocal period, live
        live = Settings(**{**live.__dict__, **fields})
        writes = [(REG_OUTPUT_MODE, live.output_mode()), (REG_DOPPLER_TAPS, live.wall_taps)]
        for address, data in writes:
            case.write(address, data, period)
            period += 4
        case.write(REG_CTRL, CTRL_ENABLE | CTRL_SHADOW_COMMIT, period)
        period += 8

    reject(accumulating)
    reject(capturing)
    accept(good)
    for fields in (dict(rf_mode=1), dict(rf_mode=0, decimation=0), dict(decimation=1),
                   dict(decimation=2, wall_taps=0), dict(wall_taps=1), dict(wall_taps=5),
                   dict(wall_taps=7)):
        change(**fields)
        reject(good)
    change(wall_taps=3)
    accept(good)

    # The shadow set, with no commit pending and under a held commit
    change(wall_taps=5)
    accept(plain)
    reject(good)
    change(wall_taps=3)
    reject(held)
    accept(good)
    change(wall_taps=7)
    accept(held)
    reject(good)
    change(wall_taps=2)
    accept(good, 0)
    accept(good, 1)
    case.scatterers = _scene(build, 137, 0.0)
    case.rejected = len(rejected)
    return _finish(case, period)


def random_doppler(build, seed):
    """Interleaved ensembles drawn on a fixed seed: taps and coefficients, ensemble size,
    positions, slots that may wrap past 1,023, block bases and stride, a commit inside
    the frame with or without HOLD_COMMIT, a member skipped in both frames and a second
    frame over the same slots."""
    rng = np.random.default_rng(seed)
    taps = int(rng.integers(2, WALL_TAPS_MAX + 1))
    coefs = (canceller(taps) if rng.random() < 0.5
             else [int(c) for c in rng.integers(-2 << 13, 2 << 13, taps)])
    stride = int(rng.choice([0x800, 0x1000, 0x1800, 0x4000]))
    base = 0x1000_0000 + 16 * int(rng.integers(0, 256))
    filtered_base = 0x3000_0000 + 0x1000 * int(rng.integers(0, 64))
    settings = doppler_settings(taps, coefs, decimation=int(rng.integers(2, 4)), gain_shift=2,
                                base=base, filtered_base=filtered_base, stride=stride)
    case = _new(build, settings, seed, saturating=None)
    members = int(rng.integers(taps, 9))
    positions = int(rng.integers(1, 4))
    hold = bool(rng.random() < 0.5)
    ensembles = []
    for k in range(positions):
        first = int(rng.integers(0, 1024)) if k == 0 else (ensembles[-1].slots[-1] + 1
                                                            + int(rng.integers(0, 4)))
        ensemble = Ensemble(case, settings, members, first % 1024, 16 + 16 * k,
                            centre=float(rng.uniform(-20.0, 20.0)), count=int(rng.choice(
                                [64, 96, 128])), hold=hold, ends_frame=k == positions - 1)
        ensembles.append(ensemble)
    skipped = (int(rng.integers(0, positions)), int(rng.integers(1, members))) \
        if rng.random() < 0.5 else None
    if skipped is not None:
        ensembles[skipped[0]].rewrite(case, skipped[1], accumulate=1)
    commit_at = (int(rng.integers(0, members)), int(rng.integers(0, positions))) \
        if rng.random() < 0.7 else None
    enable(case)
    period = FIRST_TRIGGER
    starts = []
    for frame in range(2):
        for e in range(members):
            for k, ensemble in enumerate(ensembles):
                starts.append(period)
                if (k, e) == skipped:
                    case.trigger(period, ensemble.indices[e], ensemble.transmit)
                    case.rejected += 1
                    period += 10
                    continue
                after = ensemble.fire(case, e, period)
                if frame == 0 and (e, k) == commit_at:
                    _gain_commit(case, period + 20, 3, settings)
                period = after + int(rng.choice([1, 1, 2, 30]))
    print(f"random Doppler case {seed}: T = {taps}, coefficients {coefs}, {positions} "
          f"positions of {members} members from slot {ensembles[0].slots[0]}, stride "
          f"{stride:#x}, hold {hold}, commit after {commit_at}, skipped {skipped}")
    interval = (starts[positions] - starts[0])
    rng_scene = int(rng.integers(1, 1 << 30))
    case.scatterers = _mixed_scene(build, rng_scene, float(rng.uniform(0.1, 1.0)) * 2
                                   * QUARTER_TURN / interval)
    return _finish(case, period)


def doppler_zero_sum(build):
    """The zero-sum canceller [1, -2, 1] over one ensemble of eight members with two point
    scatterers on the beams' axis: one still at depth 70 and one 36 samples deeper that moves
    a quarter turn per member. The still point's band of the filtered lines must be
    cancelled below -30 dB of the raw lines, and the moving point's band must pass above
    0 dB. The model and the testbench, from the blocks in memory, print both figures."""
    settings = doppler_settings(3)
    case = _new(build, settings, 142)
    ensemble = Ensemble(case, settings, 8, 0, 16, count=160, ends_frame=True)
    enable(case)
    period = FIRST_TRIGGER
    starts = []
    for e in range(8):
        starts.append(period)
        period = ensemble.fire(case, e, period)
    velocity = QUARTER_TURN / (starts[1] - starts[0])
    # Output k of these lines (n0 = 120, dr = 0.5, decimation 4) lies near depth 60 + 2k.
    # The moving point goes from depth 106 to 112.6 over the ensemble.
    still = Scatterers.points([(0.0, 70.0)])
    moving = Scatterers.points([(0.0, 106.0 - velocity * starts[0])], velocity=velocity)
    case.scatterers = still + moving
    case.regions = [("still point", 0, 13, "max", STILL_LIMIT_DB),
                    ("moving point", 16, 39, "min", MOVING_LIMIT_DB)]
    return _finish(case, period)


def doppler_small(build):
    """An eight-member ensemble with T = 3 over a moving scene, for the small build."""
    return _ensemble_case(build, 8, 3, "moving", 140)


DOPPLER_CASES = {
    f"doppler_e{members}_t{taps}_{motion}": _named(members, taps, motion)
    for members in (8, 16) for taps in (2, 3, 4) for motion in ("still", "moving")
}
DOPPLER_CASES.update({
    "doppler_interleaved": doppler_interleaved,
    "doppler_commit_interleaved": doppler_commit_interleaved,
    "doppler_commit_held": doppler_commit_held,
    "doppler_commit_compound": doppler_commit_compound,
    "doppler_saturating": doppler_saturating,
    "doppler_capture_between": doppler_capture_between,
    "doppler_compound_between": doppler_compound_between,
    "doppler_member_skipped": doppler_member_skipped,
    "doppler_descriptor_errors": doppler_descriptor_errors,
    "doppler_zero_sum": doppler_zero_sum,
    "doppler_small": doppler_small,
    "random_doppler_small": lambda build: random_doppler(build, 159),
    "random_doppler_interleaved_small": lambda build: random_doppler(build, 171),
})


def self_check(check, generate):
    """Cancellation of a still scene and pass of a moving one for every binomial canceller,
    the filtered lines against the filter rebuilt from the raw lines, and the history
    flags of the commit, capture, compounding and skipped-member cases."""
    for taps in (2, 3, 4):
        figures = {}
        for motion in ("still", "moving"):
            case, outcome, samples, blocks = generate(f"doppler_e8_t{taps}_{motion}", "large")
            filtered = [b for b in blocks if getattr(b, "filtered", False)]
            figures[motion] = 10 * np.log10(sum(_power(b.exact) for b in filtered)
                                            / sum(_power(b.raw.exact) for b in filtered))
        print(f"doppler: {canceller(taps)} over eight members, still scene "
              f"{figures['still']:.1f} dB, moving scene {figures['moving']:.1f} dB")
        check(figures["still"] <= STILL_LIMIT_DB and figures["moving"] >= MOVING_LIMIT_DB,
              f"doppler: the {taps}-tap canceller cancels the still scene below "
              f"{STILL_LIMIT_DB:.0f} dB and passes the moving one above {MOVING_LIMIT_DB:.0f} dB")

    case, outcome, samples, blocks = generate("doppler_e8_t3_moving", "large")
    raws = [b for b in blocks if not getattr(b, "filtered", False)]
    filtered = [b for b in blocks if getattr(b, "filtered", False)]
    ok = len(raws) == 8 and len(filtered) == 6
    for k, block in enumerate(filtered):
        total = [8192 * raws[k + 2].exact[q] - 16384 * raws[k + 1].exact[q]
                 + 8192 * raws[k].exact[q] for q in (0, 1)]
        rebuilt = [np.clip(np.floor_divide(t + 4096, 8192), -32768, 32767) for t in total]
        ok &= all(np.array_equal(a, b) for a, b in zip(rebuilt, block.exact))
        ok &= block.header[2] & 0x7F == 0 and (block.header[1] >> 26) & 0x1F == 0x1B
        ok &= block.address == FILTERED_BASE + 0x1_0000 * block.firing.descriptor.line_slot
    check(ok and all(b.header[1] >> 26 & 0x1F == 0x10 for b in raws),
          "doppler: filtered lines equal [1, -2, 1] over the raw lines, with clean headers "
          "at the filtered base")

    expected = {
        "doppler_commit_interleaved": {50, 51, 19, 20},
        "doppler_commit_held": set(),
        "doppler_capture_between": {20},
        "doppler_compound_between": {22},
        "doppler_member_skipped": {20, 21},
    }
    for name, flags in expected.items():
        case, outcome, samples, blocks = generate(name, "large")
        flagged = {b.firing.index for b in blocks if getattr(b, "filtered", False)
                   and b.header[2] & FLAG_ENSEMBLE_SEQUENCE}
        status = bool(outcome.status >> 11 & 1)
        extra = True
        if name == "doppler_compound_between":
            onto = [b for b in blocks if b.firing.index == 46]
            extra = len(onto) == 1 and onto[0].header[2] & 0x10 != 0
        check(flagged == flags and status == bool(flags) and extra,
              f"doppler: {name} flags ENSEMBLE_SEQUENCE on firings {sorted(flags)}")

    case, outcome, samples, blocks = generate("doppler_commit_compound", "large")
    flags = [b.header[2] & 0x10 for b in blocks]
    check(flags == [0, 0, 0x10, 0x10] + [0] * 6,
          "doppler: a commit inside a compounded frame flags the next angle ANGLE_SEQUENCE, "
          "a held one flags nothing")

    case, outcome, samples, blocks = generate("doppler_descriptor_errors", "large")
    verdicts = [d.verdict == "ACCEPTED" for d in outcome.decisions]
    check(verdicts == [False, False, True] + [False] * 7 + [True, True, False, False, True, True,
                                                             False, True, True]
          and outcome.counts.get("DESCRIPTOR_ERROR") == 12,
          "doppler: the Doppler descriptor checks take the live set under an unheld pending "
          "commit and the shadow set otherwise")
