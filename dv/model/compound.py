"""Coherent compounding of angles in the line blocks, and the bus events of a compounded case."""

import math
from dataclasses import dataclass, field, replace

import numpy as np

from capture import capture_block
from cases import Case
from doppler import filtered_block, member_terms
from fixed_point import exact_line
from formats import BEAT_BYTES, OUT_MAX, OUT_MIN, RATE_ONE, STATUS_BITS

# Header word 2 flags
FLAG_OVERFLOW = 1 << 0
FLAG_WRITE_ERROR = 1 << 1
FLAG_READ_ERROR = 1 << 2
FLAG_WINDOW_ERROR = 1 << 3
FLAG_ANGLE_SEQUENCE = 1 << 4
FLAG_SATURATED = 1 << 5
FLAG_ENSEMBLE_SEQUENCE = 1 << 6
FLAGS = 0x7F

ANGLES = 16
PAGE_BYTES = 4096
MAX_BURST_BEATS = 16

AXI_RESP = {"SLVERR": 2, "DECERR": 3}

# The testbench target is 60 dB, and the twin of a case must keep 3 dB of it
TWIN_SER_DB = 63.0


@dataclass
class LineFaults:
    """What the bus does to one accepted firing's line, known when the case is made.

    Beats are data beats counted from 0 at byte 16 of the block. A truncated line
    overflows the FIFO at a point that only the run shows, so its valid length is
    taken from its header, and the next angle's values beyond it from `alone`.
    """

    read_error_beats: set = field(default_factory=set)
    header_read_error: bool = False
    write_error_beats: set = field(default_factory=set)
    truncated: bool = False
    # Whole blocks a capture line holds when its reader stopped with OVERFLOW
    capture_blocks: int = None
    # Doppler member: data beats of the failed bursts of its filtered block, the data
    # beats of history line j that came with an error response, and the j whose header
    # read had one
    filtered_write_error_beats: set = field(default_factory=set)
    history_read_error_beats: dict = field(default_factory=dict)
    history_header_read_error: set = field(default_factory=set)
    # The B response of the line's header, or of either header of a Doppler member, had
    # an error, so the slot record forgets the line
    header_write_error: bool = False


@dataclass
class StoredLine:
    frame: int
    angle: int
    valid: object  # beats, or None when the run decides
    flags: int
    in_phase: np.ndarray
    quadrature: np.ndarray
    exact: tuple
    defined: np.ndarray
    doppler: bool = False
    capture: bool = False
    firing: object = None


def data_beat(build, rf_mode, shape):
    """Data beat of every (output, beam) sample of a line."""
    depth = np.arange(shape[0])[:, None]
    beam = np.arange(shape[1])[None, :]
    return (depth * build.beams + beam) * (2 if rf_mode else 4) // BEAT_BYTES


def conform(previous, shape):
    """A stored line cut or padded to the depths of a line of another length.

    Angles of a frame may differ in N. Depths past the stored line's end lie in the
    zero padding of its last beat or at or beyond its valid length, so they count as
    zero either way.
    """
    depths = shape[0]
    if previous.in_phase.shape[0] == depths:
        return previous

    def fit(values, fill):
        kept = values[:depths]
        extra = np.full((depths - kept.shape[0],) + values.shape[1:], fill, dtype=values.dtype)
        return np.concatenate([kept, extra])

    return replace(previous, in_phase=fit(previous.in_phase, 0),
                   quadrature=fit(previous.quadrature, 0),
                   exact=(fit(previous.exact[0], 0), fit(previous.exact[1], 0)),
                   defined=fit(previous.defined, True))


def data_burst(block_address, beat):
    """Address and data beats of the burst that writes a data beat in the middle of a line.

    Bursts run from byte 16 of the block, 16 beats long, cut at every 4 KB boundary.
    """
    address = block_address + BEAT_BYTES
    first = 0
    while True:
        room = (PAGE_BYTES - address % PAGE_BYTES) // BEAT_BYTES
        length = min(MAX_BURST_BEATS, room)
        if beat < first + length:
            return address & 0xFFFF_FFFF, set(range(first, first + length))
        first += length
        address += length * BEAT_BYTES


def saturate(value):
    clipped = np.clip(value, OUT_MIN, OUT_MAX)
    return clipped, bool((clipped != value).any())


def ser_db(reference, value):
    error = float(np.sum((value - reference) ** 2))
    return math.inf if error == 0 else 10 * math.log10(float(np.sum(reference ** 2)) / error)


def compound(build, outcome, blocks, ring, faults, stored=None):
    """Turn the per-firing line blocks into the blocks memory holds after each firing.

    Each block gets the compounded real values, the bit-exact twin's values, a mask of
    the samples whose value the rules define, and its final header. A Doppler member
    with a filtered block is followed by that block. The outcome's STATUS bits and
    counts are updated with the compounding, Doppler and bus events. `stored` holds the
    blocks that memory kept from before the last reset, by address, and is updated in
    place. The slot record starts empty, as after the sweep, and holds (run, angle or
    ensemble index, Doppler) of every slot.
    """
    stored = {} if stored is None else stored
    record = {}
    out = []
    run = -1
    before = None
    for order, block in enumerate(blocks):
        fault = faults.get(order, LineFaults())
        firing = block.firing
        desc = firing.descriptor
        out.append(block)
        if (before is None or firing.frame != before.frame or firing.commit
                or firing.advances - before.advances >= 1 << 16):
            run += 1
        before = firing
        if desc.capture:
            # The capture's block no longer holds a partial line, and the slot record of
            # its line slot is cleared
            out[-1] = block = capture_block(build, firing, ring, fault.capture_blocks,
                                            fault.write_error_beats)
            if block.overflow:
                outcome.flag("OVERFLOW")
            if block.failed_bursts:
                outcome.status |= 1 << STATUS_BITS["WRITE_ERROR"]
            record.pop(desc.line_slot, None)
            stored.pop(block.address, None)
            continue
        rf_mode = firing.settings.rf_mode
        beat = data_beat(build, rf_mode, block.in_phase.shape)
        own_i, own_q = exact_line(build, firing, ring)

        flags = block.header[2] & FLAGS
        valid = None if fault.truncated else block.beats
        if fault.truncated:
            flags |= FLAG_OVERFLOW
            outcome.flag("OVERFLOW")
        if fault.write_error_beats or fault.filtered_write_error_beats:
            flags |= FLAG_WRITE_ERROR
            outcome.status |= 1 << STATUS_BITS["WRITE_ERROR"]

        in_phase, quadrature = block.in_phase, block.quadrature
        exact = (own_i, own_q)
        defined = np.ones(beat.shape, dtype=bool)
        block.alone = None
        previous = stored.get(block.address)
        if previous is not None:
            previous = conform(previous, in_phase.shape)
        recorded = record.get(desc.line_slot)
        if desc.doppler:
            # The history terms see the record as it stood before this line
            terms, history = member_terms(firing, run, record, stored, fault)
        record[desc.line_slot] = (run, desc.angle, bool(desc.doppler))
        if fault.header_write_error:
            del record[desc.line_slot]

        if desc.accumulate:
            # A compounding line never continues a Doppler member
            continues = (previous is not None and not fault.header_read_error
                         and previous.frame == firing.frame and desc.angle > 0
                         and previous.angle == desc.angle - 1 and not previous.doppler
                         and recorded == (run, desc.angle - 1, False))
            if fault.header_read_error:
                flags |= FLAG_READ_ERROR
            elif not continues:
                flags |= FLAG_ANGLE_SEQUENCE
                outcome.status |= 1 << STATUS_BITS["ANGLE_SEQUENCE"]
            if fault.read_error_beats or fault.header_read_error:
                outcome.status |= 1 << STATUS_BITS["READ_ERROR"]

            if continues:
                use = ~np.isin(beat, sorted(fault.read_error_beats))
                if fault.read_error_beats:
                    flags |= FLAG_READ_ERROR
                if previous.valid is None:
                    # The previous angle was truncated: keep the values both ways
                    block.alone = (in_phase, quadrature, own_i, own_q)
                else:
                    use &= beat < previous.valid
                flags |= previous.flags
                valid = (previous.valid if valid is None or previous.valid is None
                         else min(valid, previous.valid))
                in_phase = np.where(use, previous.in_phase + in_phase, in_phase)
                quadrature = np.where(use, previous.quadrature + quadrature, quadrature)
                exact = (np.where(use, previous.exact[0] + own_i, own_i),
                         np.where(use, previous.exact[1] + own_q, own_q))
                defined &= ~use | previous.defined

            in_phase, clip_i = saturate(in_phase)
            quadrature, clip_q = saturate(quadrature)
            exact = (saturate(exact[0])[0], saturate(exact[1])[0])
            if clip_i or clip_q:
                flags |= FLAG_SATURATED

        if fault.write_error_beats:
            defined &= ~np.isin(beat, sorted(fault.write_error_beats))

        block.in_phase, block.quadrature, block.exact, block.defined = (in_phase, quadrature,
                                                                        exact, defined)
        block.truncated = fault.truncated
        block.header = list(block.header)
        block.mask = list(block.mask)
        block.header[2] = (block.header[2] & ~FLAGS) | flags
        if valid is None:
            block.mask[0] &= ~0xFFFF
        else:
            block.header[0] = (block.header[0] & ~0xFFFF) | valid
        stored[block.address] = StoredLine(firing.frame, desc.angle, valid, flags, in_phase,
                                           quadrature, exact, defined, bool(desc.doppler),
                                           False, firing)
        if desc.doppler and desc.angle >= firing.settings.wall_taps - 1:
            filtered = filtered_block(block, exact, valid, flags, terms, history,
                                      data_beat(build, rf_mode, in_phase.shape), fault, outcome)
            out.append(filtered)
            stored[filtered.address] = StoredLine(firing.frame, desc.angle, valid,
                                                  filtered.header[2] & FLAGS, filtered.in_phase,
                                                  filtered.quadrature, filtered.exact,
                                                  filtered.defined, True, False, firing)
    blocks[:] = out
    return blocks


def write_expected(path, blocks, exact=False):
    """expected.txt with the extensions of compounded cases.

    ``TRUNCATED`` after a header means the line's own valid length is decided by the
    run, so samples beyond its header's valid count are not compared. ``A`` lines give
    a sample's value for when its beat is at or beyond the block's header valid count.
    Samples whose value the rules leave undefined are left out.
    """
    with open(path, "w") as file:
        for block in blocks:
            if getattr(block, "capture", False):
                block.write(file)
                continue
            file.write(f"BLOCK {block.firing.index} {block.address:08x} {block.beats}\n")
            words = " ".join(f"{word:08x}" for word in block.header)
            masks = " ".join(f"{mask:08x}" for mask in block.mask)
            file.write(f"HEADER {words} {masks}\n")
            if block.truncated:
                file.write("TRUNCATED\n")
            in_phase, quadrature = block.exact if exact else (block.in_phase, block.quadrature)
            depths, beams = in_phase.shape
            for k in range(depths):
                for b in range(beams):
                    if not block.defined[k, b]:
                        continue
                    file.write(f"S {k} {b} {in_phase[k, b]:.4f} {quadrature[k, b]:.4f}\n")
                    if block.alone is not None:
                        alone_i, alone_q = block.alone[2:] if exact else block.alone[:2]
                        file.write(f"A {k} {b} {alone_i[k, b]:.4f} {alone_q[k, b]:.4f}\n")
            file.write("END\n")


@dataclass
class CompoundCase(Case):
    """A case whose line blocks are compounded, with its bus events for the testbench.

    ``faults`` maps the order of an accepted firing to its LineFaults. ``bus`` holds
    testbench actions: ("STALL_WRITES" or "STALL", period, cycles) and
    ("WRITE_ERROR" or "READ_ERROR", low, high, response name, skip), and the step
    schedule of every line goes with them, where the error answers
    the first burst touching [low, high] after `skip` such bursts. ``captures`` are the
    expected error capture registers, (kind, address, firing).
    """

    faults: dict = field(default_factory=dict)
    bus: list = field(default_factory=list)
    captures: list = field(default_factory=list)
    before: object = None
    reset_trigger: object = None
    sweep_trigger: object = None

    def finish(self, build, outcome, blocks, ring):
        stored = {}
        self.before_run = None
        if self.before is not None:
            # Memory keeps the blocks of the run before the core reset
            self.before_run = run_case(self.before, build)
            stored = self.before.stored
        if self.reset_trigger is not None:
            # Fired in the first cycle after the reset, with ENABLE clear
            if self.descriptors[self.reset_trigger].frame_end:
                raise ValueError("the trigger after the reset must not end a frame")
            outcome.flag("TRIGGER_DISABLED")
        self.stored = stored
        blocks = compound(build, outcome, blocks, ring, self.faults, stored)
        lines = [b for b in blocks if not getattr(b, "capture", False)]
        worst = min((ser_db(np.concatenate([b.in_phase[b.defined], b.quadrature[b.defined]]),
                            np.concatenate([b.exact[0][b.defined], b.exact[1][b.defined]]))
                     for b in lines), default=math.inf)
        if lines:
            print(f"lowest SER of the bit-exact twin over the blocks: {worst:.1f} dB")
        if worst < TWIN_SER_DB:
            raise ValueError(f"the bit-exact twin reaches only {worst:.1f} dB on this case")
        if any(b.header[2] & FLAG_SATURATED for b in lines if not getattr(b, "filtered", False)):
            raise ValueError("a compounded sum saturates, lower the gain")
        return blocks

    def write_extra(self, out, blocks, exact):
        if self.before_run is not None:
            from make_case import write_case
            write_case(out / "before", self.before, *self.before_run, exact)
        write_expected(out / "expected.txt", blocks)
        if exact:
            write_expected(out / "exact.txt", blocks, exact=True)
        with open(out / "bus.txt", "w") as file:
            # Step schedule of every line, for the testbench's estimate of the data held
            # between the datapath and the port
            for block in blocks:
                firing = block.firing
                settings = firing.settings
                # The schedule assumes S = 1, and only the +rates cases read it
                if firing.descriptor.capture or firing.descriptor.step_rate != RATE_ONE:
                    continue
                depth_steps = 1 if settings.rf_mode else 1 << settings.decimation
                depth_bytes = self.build.beams * (2 if settings.rf_mode else 4)
                first = int(firing.step_periods()[0])
                file.write(f"LINE {first} {firing.descriptor.sample_count} {depth_steps} "
                           f"{depth_bytes} {block.beats}\n")
            for action in self.bus:
                if action[0] in ("WRITE_ERROR", "READ_ERROR"):
                    kind, low, high, response, skip = action
                    file.write(f"{kind} {low:08x} {high:08x} {AXI_RESP[response]} {skip}\n")
                else:
                    kind, period, cycles = action
                    file.write(f"{kind} {period} {cycles}\n")
            if self.reset_trigger is not None:
                file.write(f"RESET_TRIGGER {self.reset_trigger}\n")
            if self.sweep_trigger is not None:
                file.write(f"SWEEP_TRIGGER {self.sweep_trigger}\n")
        with open(out / "status.txt", "a") as file:
            for kind, address, firing in self.captures:
                file.write(f"CAPTURE {kind} {address:08x} {firing}\n")


def run_case(case, build):
    """Sequencer, samples and compounded blocks of a case that runs before a core reset,
    as make_case does for a named case."""
    from beamformer import dc_removal, load_interp_table
    from line_block import line_block
    from make_case import attach_physical, check_timeline
    from sequencer import run_sequencer

    check_timeline(case)
    outcome = run_sequencer(build, case.setup, case.timeline, case.holds)
    attach_physical(case, outcome.firings)
    samples = case.samples()
    ring = dc_removal(samples, case.dc_shift)
    table = load_interp_table()
    blocks = [line_block(build, firing, ring, table) for firing in outcome.firings]
    if any(block.clipped for block in blocks):
        raise ValueError("an output of the case saturates, lower its gain")
    blocks = case.finish(build, outcome, blocks, ring)
    return outcome, samples, blocks


def self_check(check, generate):
    """Compounded blocks against sums rebuilt from the plain lines, and the slot record."""
    from line_block import line_block
    from beamformer import dc_removal, load_interp_table

    case, outcome, samples, blocks = generate("compound_read_error", "large")
    ring = dc_removal(samples, case.dc_shift)
    table = load_interp_table()
    plain = [line_block(case.build, block.firing, ring, table) for block in blocks]
    beat = data_beat(case.build, 0, plain[0].in_phase.shape)
    error_beat = next(iter(case.faults[2].read_error_beats))
    running = np.zeros(plain[0].in_phase.shape)
    worst = 0.0
    for k, block in enumerate(blocks):
        running = running + plain[k].in_phase
        if k == 2:
            running = np.where(beat == error_beat, plain[2].in_phase, running)
        worst = max(worst, float(np.abs(block.in_phase - running).max()))
    flags = [block.header[2] & FLAGS for block in blocks]
    check(worst < 1e-9 and flags == [0, 0, FLAG_READ_ERROR, FLAG_READ_ERROR],
          "compounding: sums, a zeroed partial-sum beat and READ_ERROR carried on")

    case, outcome, samples, blocks = generate("compound_overrun", "large")
    flags = [block.header[2] & FLAGS for block in blocks]
    frames = [block.header[0] >> 16 for block in blocks]
    check(flags == [0, 0, FLAG_ANGLE_SEQUENCE, FLAG_ANGLE_SEQUENCE] and frames == [0, 0, 1, 1]
          and outcome.counts.get("TRIGGER_OVERRUN") == 1,
          "compounding: a lost first angle gives ANGLE_SEQUENCE and no sum with the old frame")
    ring = dc_removal(samples, case.dc_shift)
    table = load_interp_table()
    own = line_block(case.build, blocks[2].firing, ring, table)
    check(np.array_equal(blocks[2].in_phase, own.in_phase),
          "compounding: the line after ANGLE_SEQUENCE holds its own samples only")

    # Across a core reset the slot record refuses a matching header from before it
    for name, expected in (("compound_stale_header", [FLAG_ANGLE_SEQUENCE, FLAG_ANGLE_SEQUENCE]),
                           ("compound_ping_pong", [0, 0, FLAG_ANGLE_SEQUENCE])):
        case, outcome, samples, blocks = generate(name, "large")
        flags = [block.header[2] & FLAGS for block in blocks]
        flagged = next(k for k, flag in enumerate(flags) if flag)
        before = case.before_run[2]
        stale = any(old.address == blocks[flagged].address
                    and (old.header[0] >> 16) == blocks[flagged].firing.frame
                    and ((old.header[1] >> 10) & 0xF) == blocks[flagged].firing.descriptor.angle - 1
                    for old in before)
        ring = dc_removal(samples, case.dc_shift)
        own = line_block(case.build, blocks[flagged].firing, ring, load_interp_table())
        check(flags == expected and stale and np.array_equal(blocks[flagged].in_phase, own.in_phase),
              f"compounding: {name} flags the angle after the reset and keeps its own samples")
