"""Expected line blocks: header words with their masks and the output samples."""

from dataclasses import dataclass

import numpy as np

from beamformer import beamform, demodulate, output_count
from formats import BEAT_BYTES, FLAG_WINDOW_ERROR, HEADER_DOPPLER, block_address


@dataclass
class LineBlock:
    firing: object
    address: int
    beats: int
    header: list
    mask: list
    in_phase: np.ndarray  # (outputs, beams)
    quadrature: np.ndarray
    window_error_pairs: int
    clipped: bool


def data_beats(build, firing, depths):
    bytes_per_beam = 2 if firing.settings.rf_mode else 4
    return -(-depths * build.beams * bytes_per_beam // BEAT_BYTES)


def line_block(build, firing, samples, table):
    desc = firing.descriptor
    settings = firing.settings
    summed = beamform(build, firing, samples, table)
    in_phase, quadrature, clipped = demodulate(firing, summed.rf)
    beats = data_beats(build, firing, in_phase.shape[0])
    expected = data_beats(build, firing, output_count(firing))

    flags = (FLAG_WINDOW_ERROR if summed.window_error else 0)
    flags |= (settings.rf_mode & 1) << 8 | (settings.decimation & 3) << 9
    flags |= (build.beams & 0xF) << 12 | (expected & 0xFFFF) << 16
    header = [
        (beats & 0xFFFF) | (firing.frame & 0xFFFF) << 16,
        (firing.index & 0x3FF) | (desc.angle & 0xF) << 10 | (desc.accumulate & 1) << 14
        | (desc.frame_end & 1) << 15 | (desc.line_slot & 0x3FF) << 16
        | (HEADER_DOPPLER if desc.doppler else 0),
        flags,
        (desc.start_depth & 0x3FFF) | (desc.sample_count & 0x7FFF) << 16,
    ]

    # Word 1 bit 31 is the CAPTURE bit, 0 for a beamformed line, and bits 30:26 are those
    # of a Doppler member
    mask = [0xFFFF_FFFF, 0xFFFF_FFFF, 0xFFFF_F77F, 0x7FFF_3FFF]

    address = block_address(settings.output_base, settings.output_stride, desc.line_slot)
    return LineBlock(firing=firing, address=address, beats=beats, header=header, mask=mask,
                     in_phase=in_phase, quadrature=quadrature,
                     window_error_pairs=summed.window_error_pairs, clipped=clipped)
