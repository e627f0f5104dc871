"""Builds, fixed-point formats, register map and descriptor packing of Unau-BF."""

from dataclasses import dataclass, field

import numpy as np


@dataclass(frozen=True)
class Build:
    name: str
    channels: int
    beams: int
    lanes: int
    ring_depth: int = 512
    fifo_beats: int = 768
    capture_burst_beats: int = 256


BUILDS = {
    "large": Build("large", channels=128, beams=8, lanes=64),
    "small": Build("small", channels=64, beams=4, lanes=16),
}

SAMPLE_W = 12
SAMPLE_MIN = -(1 << (SAMPLE_W - 1))
SAMPLE_MAX = (1 << (SAMPLE_W - 1)) - 1
OUT_MIN = -(1 << 15)
OUT_MAX = (1 << 15) - 1
DEPTH_MAX = 1 << 14
RATE_ONE = 1 << 15
WINDOW_ENTRIES = 64
FILTER_COEFS = 8
BEAT_BYTES = 16

# Widths and fraction bits of the fixed-point fields
POS_W = 20
POS_FRAC = 8
PITCH_W = 30
PITCH_FRAC = 26
SIN_W = 14
SIN_FRAC = 12
TX_T0_W = 33
TX_T0_FRAC = 19
TX_DT0_W = 29
TX_DT0_FRAC = 22
TX_T1_W = 34
TX_T1_FRAC = 32
RANGE_STEP_W = 9
RANGE_STEP_FRAC = 8
RATE_FRAC = 15
WINDOW_FRAC = 15
WEIGHT_FRAC = 10
WEIGHT_MAX = (1 << (WEIGHT_FRAC + 1)) - 1
FILTER_COEF_FRAC = 15
APERTURE_SLOPE_FRAC = 16
APERTURE_MIN_FRAC = 4

# Register map
REG_CTRL = 0x008
REG_STATUS = 0x00C
REG_IRQ_ENABLE = 0x010
REG_OUTPUT_BASE = 0x040
REG_OUTPUT_STRIDE = 0x044
REG_OUTPUT_MODE = 0x048
REG_NCO_STEP = 0x04C
REG_ELEMENT_PITCH = 0x050
REG_APERTURE_SLOPE = 0x054
REG_APERTURE_MIN = 0x058
REG_DC_CONTROL = 0x05C
REG_DEAD_MASK = 0x060
REG_FILTER_COEF = 0x080
REG_DOPPLER_BASE = 0x0E8
REG_DOPPLER_TAPS = 0x0EC
REG_DOPPLER_COEF = 0x0F0
REG_WINDOW = 0x100
REG_DESCRIPTOR = 0x8000

CTRL_ENABLE = 1 << 0
CTRL_SHADOW_COMMIT = 1 << 1

STATUS_BITS = {
    "TRIGGER_OVERRUN": 0,
    "TRIGGER_DISABLED": 1,
    "DESCRIPTOR_ERROR": 2,
    "CONTEXT_FULL": 3,
    "WINDOW_ERROR": 4,
    "ALIGN_ERROR": 5,
    "OVERFLOW": 6,
    "WRITE_ERROR": 7,
    "READ_ERROR": 8,
    "ANGLE_SEQUENCE": 9,
    "LINE_DONE": 10,
    "ENSEMBLE_SEQUENCE": 11,
}

# Header word 1 of a capture line, and word 2 flags
HEADER_CAPTURE = 1 << 31
FLAG_WINDOW_ERROR = 1 << 3

# Doppler ensemble: header word 1 bits, word 2 flag, wall filter format and limits
HEADER_TAPS_SHIFT = 26
HEADER_FILTERED = 1 << 29
HEADER_DOPPLER = 1 << 30
FLAG_ENSEMBLE_SEQUENCE = 1 << 6
WALL_TAPS_MAX = 4
WALL_COEF_FRAC = 13
DOPPLER_BASE_LOW = 12
ENSEMBLE_MAX = 16

# OUTPUT_BASE and OUTPUT_STRIDE keep bits 31:4 only
BLOCK_ALIGN = 0xFFFF_FFF0


def to_fixed(value, frac, width, signed=True):
    """Round a real value to a fixed-point field, raising if it does not fit."""
    code = int(np.floor(value * (1 << frac) + 0.5))
    low = -(1 << (width - 1)) if signed else 0
    high = (1 << (width - 1)) - 1 if signed else (1 << width) - 1
    if not low <= code <= high:
        raise ValueError(f"{value} does not fit {width} bits with {frac} fraction bits")
    return code


def to_unsigned(code, width):
    return code & ((1 << width) - 1)


def to_signed(code, width):
    code &= (1 << width) - 1
    return code - (1 << width) if code >> (width - 1) else code


def lane_weight(window):
    """Weight that the lanes apply, UQ1.10 rounded half up from a UQ1.15 window entry."""
    shift = WINDOW_FRAC - WEIGHT_FRAC
    return np.minimum((np.asarray(window, dtype=np.int64) + (1 << (shift - 1))) >> shift,
                      WEIGHT_MAX)


def element_offsets(build):
    return np.arange(build.channels, dtype=np.int64) - build.channels // 2


def element_positions(build, pitch):
    """Element positions in sample units for a pitch given in samples."""
    return element_offsets(build) * pitch


def element_pos(build, pitch_code):
    """Element positions for the apodization, signed Q11.8 from the Q4.26 pitch, half up."""
    shift = PITCH_FRAC - POS_FRAC
    return (element_offsets(build) * pitch_code + (1 << (shift - 1))) >> shift


@dataclass
class Descriptor:
    """One firing descriptor as integer field codes (layout ubf_desc_t).

    `physical` holds the unrounded transmit terms (T0, dT0, T1) that the fields were rounded
    from, when the descriptor was derived from a physical transmit. It is not programmed.
    """

    beam_origin: int = 0
    angle: int = 0
    accumulate: int = 0
    frame_end: int = 0
    beam_spacing: int = 0
    line_slot: int = 0
    tx_offset: int = 0
    tx_beam_offset: int = 0
    tx_slope: int = 0
    range_step: int = 128
    start_depth: int = 0
    sample_count: int = 0
    capture_delay: int = 0
    output_lag: int = 0
    sin_theta: int = 0
    step_rate: int = RATE_ONE
    capture: int = 0
    doppler: int = 0
    hold_commit: int = 0
    physical: tuple = field(default=None, compare=False)

    @classmethod
    def from_geometry(cls, x0, dx, sin_theta, t0, dt0, t1, dr, n0, count, wait, lag,
                      rate=1.0, line_slot=0, angle=0, accumulate=0, frame_end=0):
        return cls(
            beam_origin=to_fixed(x0, POS_FRAC, POS_W),
            beam_spacing=to_fixed(dx, POS_FRAC, POS_W),
            sin_theta=to_fixed(sin_theta, SIN_FRAC, SIN_W),
            tx_offset=to_fixed(t0, TX_T0_FRAC, TX_T0_W),
            tx_beam_offset=to_fixed(dt0, TX_DT0_FRAC, TX_DT0_W),
            tx_slope=to_fixed(t1, TX_T1_FRAC, TX_T1_W),
            range_step=to_fixed(dr, RANGE_STEP_FRAC, RANGE_STEP_W, signed=False),
            start_depth=n0,
            sample_count=count,
            capture_delay=wait,
            output_lag=lag,
            step_rate=to_fixed(rate, RATE_FRAC, 16, signed=False),
            line_slot=line_slot,
            angle=angle,
            accumulate=accumulate,
            frame_end=frame_end,
            physical=(float(t0), float(dt0), float(t1)),
        )

    # Real values of the programmed fields
    @property
    def x0(self):
        return self.beam_origin / (1 << POS_FRAC)

    @property
    def dx(self):
        return self.beam_spacing / (1 << POS_FRAC)

    @property
    def sin(self):
        return self.sin_theta / (1 << SIN_FRAC)

    @property
    def t0(self):
        return self.tx_offset / (1 << TX_T0_FRAC)

    @property
    def dt0(self):
        return self.tx_beam_offset / (1 << TX_DT0_FRAC)

    @property
    def t1(self):
        return self.tx_slope / (1 << TX_T1_FRAC)

    @property
    def dr(self):
        return self.range_step / (1 << RANGE_STEP_FRAC)

    @property
    def rate(self):
        return self.step_rate / (1 << RATE_FRAC)

    def transmit_terms(self):
        """T0, dT0 and T1 of the reference: the physical values, else the programmed ones."""
        if self.physical is not None:
            return self.physical
        return self.t0, self.dt0, self.t1

    def words(self):
        offset = to_unsigned(self.tx_offset, TX_T0_W)
        slope = to_unsigned(self.tx_slope, TX_T1_W)
        word = [0] * 8
        word[0] = offset & 0xFFFF_FFFF
        word[1] = slope & 0xFFFF_FFFF
        word[2] = (to_unsigned(self.tx_beam_offset, TX_DT0_W) | (offset >> 32) << 29
                   | (slope >> 32) << 30)
        word[3] = (to_unsigned(self.beam_origin, POS_W) | (self.line_slot & 0x3FF) << 20
                   | (self.accumulate & 1) << 30 | (self.frame_end & 1) << 31)
        word[4] = (to_unsigned(self.beam_spacing, POS_W) | (self.range_step & 0x1FF) << 20
                   | (self.doppler & 1) << 29 | (self.hold_commit & 1) << 30
                   | (self.capture & 1) << 31)
        word[5] = ((self.start_depth & 0x3FFF) | to_unsigned(self.sin_theta, SIN_W) << 14
                   | (self.angle & 0xF) << 28)
        word[6] = (self.capture_delay & 0xFFFF) | (self.output_lag & 0xFFFF) << 16
        word[7] = (self.sample_count & 0x7FFF) | (self.step_rate & 0xFFFF) << 16
        return word

    @classmethod
    def from_words(cls, word):
        return cls(
            tx_offset=to_signed(word[0] | ((word[2] >> 29) & 1) << 32, TX_T0_W),
            tx_slope=to_signed(word[1] | ((word[2] >> 30) & 3) << 32, TX_T1_W),
            tx_beam_offset=to_signed(word[2], TX_DT0_W),
            beam_origin=to_signed(word[3], POS_W),
            line_slot=(word[3] >> 20) & 0x3FF,
            accumulate=(word[3] >> 30) & 1,
            frame_end=(word[3] >> 31) & 1,
            beam_spacing=to_signed(word[4], POS_W),
            range_step=(word[4] >> 20) & 0x1FF,
            doppler=(word[4] >> 29) & 1,
            hold_commit=(word[4] >> 30) & 1,
            capture=(word[4] >> 31) & 1,
            start_depth=word[5] & 0x3FFF,
            sin_theta=to_signed(word[5] >> 14, SIN_W),
            angle=(word[5] >> 28) & 0xF,
            capture_delay=word[6] & 0xFFFF,
            output_lag=(word[6] >> 16) & 0xFFFF,
            sample_count=word[7] & 0x7FFF,
            step_rate=(word[7] >> 16) & 0xFFFF,
        )


def descriptor_address(index, word):
    return REG_DESCRIPTOR + 32 * index + 4 * word


def block_address(base, stride, line_slot):
    """Line block address from the register values as written, modulo 2^32."""
    return ((base & BLOCK_ALIGN) + line_slot * (stride & BLOCK_ALIGN)) & 0xFFFF_FFFF


@dataclass
class Settings:
    """The shadowed register set that a firing captures at acceptance; zero after reset."""

    output_base: int = 0
    output_stride: int = 0
    rf_mode: int = 0
    decimation: int = 0
    gain_shift: int = 0
    nco_step: int = 0
    element_pitch: int = 0
    aperture_slope: int = 0
    aperture_min: int = 0
    dead_mask: int = 0
    filter_coef: list = field(default_factory=lambda: [0] * FILTER_COEFS)
    window: list = field(default_factory=lambda: [0] * WINDOW_ENTRIES)
    # Filtered block base (bits 31:12), wall filter taps T and coefficients (signed Q3.13)
    doppler_base: int = 0
    wall_taps: int = 0
    wall_coef: list = field(default_factory=lambda: [0] * WALL_TAPS_MAX)

    def output_mode(self):
        return (self.rf_mode & 1) | (self.decimation & 3) << 4 | (self.gain_shift & 0xF) << 8

    def register_writes(self, channels):
        """Writes of the whole set; DEAD_MASK words past the build's channels do not exist."""
        writes = [
            (REG_OUTPUT_BASE, self.output_base),
            (REG_OUTPUT_STRIDE, self.output_stride),
            (REG_OUTPUT_MODE, self.output_mode()),
            (REG_NCO_STEP, self.nco_step),
            (REG_ELEMENT_PITCH, self.element_pitch),
            (REG_APERTURE_SLOPE, self.aperture_slope),
            (REG_APERTURE_MIN, self.aperture_min),
        ]
        writes += [(REG_DEAD_MASK + 4 * i, (self.dead_mask >> (32 * i)) & 0xFFFF_FFFF)
                   for i in range(channels // 32)]
        writes += [(REG_FILTER_COEF + 4 * i, c & 0xFFFF) for i, c in enumerate(self.filter_coef)]
        writes += [(REG_WINDOW + 4 * i, w & 0xFFFF) for i, w in enumerate(self.window)]
        # A set that leaves the Doppler registers at zero does not write them, so the
        # timelines of the older cases keep their spacing
        if self.doppler_base or self.wall_taps or any(self.wall_coef):
            writes += self.doppler_writes()
        return writes

    def doppler_writes(self):
        writes = [(REG_DOPPLER_BASE, self.doppler_base << DOPPLER_BASE_LOW),
                  (REG_DOPPLER_TAPS, self.wall_taps)]
        writes += [(REG_DOPPLER_COEF + 4 * i, c & 0xFFFF) for i, c in enumerate(self.wall_coef)]
        return writes

    def filtered_base(self):
        """Base of the filtered blocks: DOPPLER_BASE bits 31:12 and OUTPUT_BASE bits 11:0."""
        return ((self.doppler_base << DOPPLER_BASE_LOW)
                | (self.output_base & ((1 << DOPPLER_BASE_LOW) - 1)))

    def apply_write(self, address, data):
        """Update the live set for one APB write. Returns False for other registers."""
        if address == REG_OUTPUT_BASE:
            self.output_base = data & BLOCK_ALIGN
        elif address == REG_OUTPUT_STRIDE:
            self.output_stride = data & BLOCK_ALIGN
        elif address == REG_OUTPUT_MODE:
            self.rf_mode = data & 1
            self.decimation = (data >> 4) & 3
            self.gain_shift = (data >> 8) & 0xF
        elif address == REG_NCO_STEP:
            self.nco_step = data
        elif address == REG_ELEMENT_PITCH:
            self.element_pitch = data & ((1 << PITCH_W) - 1)
        elif address == REG_APERTURE_SLOPE:
            self.aperture_slope = data & 0xFFFF
        elif address == REG_APERTURE_MIN:
            self.aperture_min = data & 0xFFFF
        elif REG_DEAD_MASK <= address < REG_DEAD_MASK + 16:
            shift = 32 * ((address - REG_DEAD_MASK) // 4)
            self.dead_mask = (self.dead_mask & ~(0xFFFF_FFFF << shift)) | (data << shift)
        elif REG_FILTER_COEF <= address < REG_FILTER_COEF + 4 * FILTER_COEFS:
            self.filter_coef[(address - REG_FILTER_COEF) // 4] = to_signed(data, 16)
        elif REG_WINDOW <= address < REG_WINDOW + 4 * WINDOW_ENTRIES:
            self.window[(address - REG_WINDOW) // 4] = data & 0xFFFF
        elif address == REG_DOPPLER_BASE:
            self.doppler_base = (data & 0xFFFF_FFFF) >> DOPPLER_BASE_LOW
        elif address == REG_DOPPLER_TAPS:
            self.wall_taps = data & 0x7
        elif REG_DOPPLER_COEF <= address < REG_DOPPLER_COEF + 4 * WALL_TAPS_MAX:
            self.wall_coef[(address - REG_DOPPLER_COEF) // 4] = to_signed(data, 16)
        else:
            return False
        return True

    def copy(self):
        return Settings(**{**self.__dict__, "filter_coef": list(self.filter_coef),
                           "window": list(self.window), "wall_coef": list(self.wall_coef)})
