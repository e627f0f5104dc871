"""Doppler ensemble cases: wall-filtered ensembles over still and moving scatterers, commits,
history breaks and the Doppler descriptor checks."""

from dataclasses import dataclass, field

import numpy as np

from cases import (FIRST_TRIGGER, PROBE, PlaneWaveTransmit, Scatterers, _finish, base_settings,
                   beam_line, begin, enable, focused_descriptor)
from compound import CompoundCase, conform
from doppler import canceller, residual_db
from echo import CENTRE_FREQUENCY, SAMPLE_RATE
from formats import CTRL_ENABLE, CTRL_SHADOW_COMMIT, REG_CTRL, WALL_TAPS_MAX
from settings_cases import tie_outputs
from beamformer import Firing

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
    and held to its limit. ``saturating`` allows SATURATED in the filtered headers.
    ``doppler.txt`` gives each filtered block's filter and history terms for the
    testbench, which recomputes the filtered block from the raw blocks in memory, and
    ``bit_exact.txt`` the twin's value of every sample that no pair near a tie reaches.
    """

    figure: str = None
    saturating: bool = False
    ensembles: list = field(default_factory=list)

    def finish(self, build, outcome, blocks, ring):
        blocks = super().finish(build, outcome, blocks, ring)
        filtered = [b for b in blocks if getattr(b, "filtered", False)]
        if not self.saturating and any(b.saturated for b in filtered):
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
        flagged = [b.firing.index for b in filtered if b.header[2] & (1 << 6)]
        print(f"doppler: ENSEMBLE_SEQUENCE on the filtered lines of firings {flagged}")
        return blocks

    def write_extra(self, out, blocks, exact):
        super().write_extra(out, blocks, exact)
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
        # STATUS is compared with ENSEMBLE_SEQUENCE included
        path = out / "status.txt"
        lines = path.read_text().splitlines()
        lines = [(line[:-8] + f"{0xFFF:08x}") if line.startswith("STATUS") else line
                 for line in lines]
        path.write_text("\n".join(lines) + "\n")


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
        self.descriptors = []
        for e in range(members):
            descriptor = focused_descriptor(build, settings, self.transmit, x0, spacing, n0,
                                            count, wait=wait, line_slot=first_slot + e,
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


DOPPLER_CASES = {
    f"doppler_e{members}_t{taps}_{motion}": _named(members, taps, motion)
    for members in (8, 16) for taps in (2, 3, 4) for motion in ("still", "moving")
}


def self_check(check, generate):
    """The filtered lines of a still and a moving ensemble against the filter rebuilt
    from the raw lines."""
    for name in ("doppler_e8_t3_still", "doppler_e8_t3_moving"):
        case, outcome, samples, blocks = generate(name, "large")
        raws = [b for b in blocks if not getattr(b, "filtered", False)]
        filtered = [b for b in blocks if getattr(b, "filtered", False)]
        ok = len(raws) == 8 and len(filtered) == 6
        for k, block in enumerate(filtered):
            own = raws[k + 2].exact
            total = [own[0] * 8192 - 2 * 8192 * raws[k + 1].exact[0] + 8192 * raws[k].exact[0],
                     own[1] * 8192 - 2 * 8192 * raws[k + 1].exact[1] + 8192 * raws[k].exact[1]]
            rebuilt = [np.clip(np.floor_divide(t + 4096, 8192), -32768, 32767) for t in total]
            ok &= all(np.array_equal(a, b) for a, b in zip(rebuilt, block.exact))
            ok &= block.header[2] & 0x7F == 0 and (block.header[1] >> 26) & 0x1F == 0x1B
        check(ok, f"doppler: {name} filtered lines equal [1, -2, 1] over the raw lines, "
                  "clean headers")
