"""Doppler members: the wall filter across an ensemble, its history terms and the filtered block."""

from copy import copy
from dataclasses import dataclass, field

import numpy as np

from formats import (FLAG_ENSEMBLE_SEQUENCE, HEADER_FILTERED, HEADER_TAPS_SHIFT, OUT_MAX,
                     OUT_MIN, STATUS_BITS, WALL_COEF_FRAC, WALL_TAPS_MAX, block_address)

LINE_SLOTS = 1024

# Header word 2 flags that the filtered header takes from the counted history lines
FLAG_OVERFLOW = 1 << 0
FLAG_WRITE_ERROR = 1 << 1
FLAG_READ_ERROR = 1 << 2
FLAG_SATURATED = 1 << 5
CARRIED = FLAG_OVERFLOW | FLAG_WRITE_ERROR


def wall_filter(coefs, terms):
    """Filtered halfwords of one line and whether any was clipped.

    ``terms`` holds x_0 to x_(T-1) as integer arrays, a term that does not count already
    zero. The sum is exact, then rounded once, half up, from Q3.13 to the halfword.
    """
    total = np.zeros(np.shape(terms[0]), dtype=np.int64)
    for h, x in zip(coefs, terms):
        total += int(h) * np.asarray(x, dtype=np.int64)
    rounded = (total + (1 << (WALL_COEF_FRAC - 1))) >> WALL_COEF_FRAC
    clipped = np.clip(rounded, OUT_MIN, OUT_MAX)
    return clipped, bool((clipped != rounded).any())


def canceller(taps):
    """Binomial canceller of T taps in Q3.13: [1, -1], [1, -2, 1] or [1, -3, 3, -1]."""
    row = [1]
    for _ in range(taps - 1):
        row = [a - b for a, b in zip(row + [0], [0] + row)]
    return [value << WALL_COEF_FRAC for value in row]


def history_slot(line_slot, j):
    return (line_slot - j) % LINE_SLOTS


def filtered_address(settings, line_slot):
    return block_address(settings.filtered_base(), settings.output_stride, line_slot)


@dataclass
class HistoryTerm:
    """History term j of a filtered line: whether it counts, the raw block it was read from,
    and the data beats that a read error response zeroed."""

    j: int
    counts: bool
    address: int
    zero_beats: set = field(default_factory=set)
    header_read_error: bool = False
    firing: object = None


def history_counts(firing, run, recorded, stored, j):
    """Whether history term j of a Doppler member counts, by the slot record and the raw
    header in memory. ``recorded`` is the record entry (run, index, Doppler) of slot s - j
    and ``stored`` the line that memory holds there."""
    e = firing.descriptor.angle
    record_ok = recorded == (run, e - j, True)
    header_ok = (stored is not None and stored.doppler and not stored.capture
                 and stored.frame == firing.frame and stored.angle == e - j)
    return record_ok and header_ok


def filtered_block(raw, own, valid, flags, terms, stored_lines, beat, fault, outcome):
    """The filtered block of a Doppler member, from its own twin integers and its history.

    ``raw`` is the member's raw block with its final header, ``own`` its twin I and Q,
    ``valid`` its valid data beats (None when the run decides), ``flags`` its own header
    flags. ``terms`` are its HistoryTerm entries for j = 1 to T - 1 and ``stored_lines``
    the matching StoredLine of each counted term. ``beat`` maps every (depth, beam) to its
    data beat. Returns the block, with the ENSEMBLE_SEQUENCE, READ_ERROR and SATURATED
    outcome applied to STATUS.
    """
    firing = raw.firing
    settings = firing.settings
    taps = settings.wall_taps
    coefs = settings.wall_coef[:taps]
    sequence = False
    read_error = False
    carried = 0
    defined = raw.defined.copy()
    exact = valid is not None
    x_i, x_q = [own[0]], [own[1]]
    for term in terms:
        line = stored_lines.get(term.j)
        if term.header_read_error:
            read_error = True
        if not term.counts or line is None:
            if not term.header_read_error:
                sequence = True
            x_i.append(np.zeros_like(own[0]))
            x_q.append(np.zeros_like(own[1]))
            continue
        use = ~np.isin(beat, sorted(term.zero_beats))
        if term.zero_beats:
            read_error = True
        if line.valid is None:
            # A truncated history line is shorter than a whole own line, and its count is
            # known only from the run
            if valid is None:
                raise ValueError("a truncated member over a truncated history line")
            sequence = True
            exact = False
        else:
            use &= beat < line.valid
            if valid is not None and line.valid < valid:
                sequence = True
        carried |= line.flags & CARRIED
        defined &= ~use | line.defined
        x_i.append(np.where(use, line.exact[0], 0))
        x_q.append(np.where(use, line.exact[1], 0))

    y_i, clip_i = wall_filter(coefs, x_i)
    y_q, clip_q = wall_filter(coefs, x_q)
    if fault.filtered_write_error_beats:
        defined &= ~np.isin(beat, sorted(fault.filtered_write_error_beats))

    filtered_flags = flags | carried
    if read_error:
        filtered_flags |= FLAG_READ_ERROR
        outcome.status |= 1 << STATUS_BITS["READ_ERROR"]
    if clip_i or clip_q:
        filtered_flags |= FLAG_SATURATED
    if sequence:
        filtered_flags |= FLAG_ENSEMBLE_SEQUENCE
        outcome.status |= 1 << STATUS_BITS["ENSEMBLE_SEQUENCE"]

    block = copy(raw)
    block.address = filtered_address(settings, firing.descriptor.line_slot)
    block.header = list(raw.header)
    block.mask = list(raw.mask)
    block.header[1] |= HEADER_FILTERED | (taps & 7) << HEADER_TAPS_SHIFT
    block.header[2] = (raw.header[2] & ~0x7F) | filtered_flags
    block.in_phase = y_i.astype(float)
    block.quadrature = y_q.astype(float)
    block.exact = (y_i, y_q)
    block.defined = defined
    block.alone = None
    block.window_error_pairs = 0
    block.filtered = True
    block.raw = raw
    block.terms = terms
    block.coefs = list(coefs)
    block.exact_known = exact
    block.saturated = clip_i or clip_q
    # Beats whose raw or filtered burst failed, which memory does not hold as written
    block.skip_beats = set(fault.write_error_beats) | set(fault.filtered_write_error_beats)
    return block


def member_terms(firing, run, record, stored, fault):
    """History terms j = 1 to T - 1 of a Doppler member, with the stored line of each."""
    settings = firing.settings
    desc = firing.descriptor
    terms, lines = [], {}
    for j in range(1, settings.wall_taps):
        slot = history_slot(desc.line_slot, j)
        address = block_address(settings.output_base, settings.output_stride, slot)
        line = stored.get(address)
        header_error = j in fault.history_header_read_error
        counts = not header_error and history_counts(firing, run, record.get(slot), line, j)
        term = HistoryTerm(j, counts, address, set(fault.history_read_error_beats.get(j, ())),
                           header_error, line.firing if counts else None)
        terms.append(term)
        if counts:
            lines[j] = line
    return terms, lines


def residual_db(filtered, raw):
    """Power of a filtered line against that of its raw line, in dB."""
    power = float(np.sum(np.square(filtered[0].astype(float)))
                  + np.sum(np.square(filtered[1].astype(float))))
    reference = float(np.sum(np.square(raw[0].astype(float)))
                      + np.sum(np.square(raw[1].astype(float))))
    if power == 0:
        return -np.inf
    return 10 * np.log10(power / reference)


def _reference_filter(coefs, values):
    """One filtered halfword the long way: the exact rational sum, floor of it plus a half,
    then the clip."""
    from fractions import Fraction
    from math import floor

    total = sum(Fraction(h, 1 << WALL_COEF_FRAC) * x for h, x in zip(coefs, values))
    y = floor(total + Fraction(1, 2))
    return min(max(y, OUT_MIN), OUT_MAX), y != min(max(y, OUT_MIN), OUT_MAX)


def self_check(check):
    """The filter arithmetic against the long way on random vectors, with rounding ties
    and clipping in both directions drawn on purpose."""
    rng = np.random.default_rng(2024)
    trials = 4000
    differ = ties = clipped_high = clipped_low = 0
    for trial in range(trials):
        taps = int(rng.integers(2, WALL_TAPS_MAX + 1))
        coefs = [int(c) for c in rng.integers(-(1 << 15), 1 << 15, taps)]
        values = [int(v) for v in rng.integers(OUT_MIN, OUT_MAX + 1, taps)]
        if trial % 4 == 1:
            # A sum exactly halfway between two outputs: h_0 = 1/2 on an odd x_0
            coefs = [1 << (WALL_COEF_FRAC - 1)] + [0] * (taps - 1)
            values[0] |= 1
        elif trial % 4 == 2:
            # Small values, where the halfway sums of several terms come often
            values = [int(v) for v in rng.integers(-8, 9, taps)]
            coefs = [int(c) << 10 for c in rng.integers(-32, 32, taps)]
        expected, clip = _reference_filter(coefs, values)
        got, got_clip = wall_filter(coefs, [np.array([v]) for v in values])
        differ += int(got[0] != expected or got_clip != clip)
        total = sum(h * x for h, x in zip(coefs, values))
        ties += int(total % (1 << WALL_COEF_FRAC) == 1 << (WALL_COEF_FRAC - 1))
        clipped_high += int(clip and expected == OUT_MAX)
        clipped_low += int(clip and expected == OUT_MIN)
    print(f"wall filter: {trials} random vectors, {ties} rounding ties, {clipped_high} clipped "
          f"high, {clipped_low} clipped low")
    check(differ == 0 and ties > 100 and clipped_high > 100 and clipped_low > 100,
          "wall filter: exact sum, one rounding half up and the clip, against the long way")
    check(wall_filter([4096], [np.array([1, -1, 3, -3])])[0].tolist() == [1, 0, 2, -1],
          "wall filter: halves round up, -0.5 to 0 and -1.5 to -1")
    check(all(sum(canceller(taps)) == 0 for taps in (2, 3, 4))
          and canceller(4) == [8192, -24576, 24576, -8192],
          "wall filter: the binomial cancellers are zero-sum in Q3.13")
