"""Named compounding cases: plane-wave frames onto shared line slots, with bus events."""

import numpy as np

from beamformer import Firing
from cases import (FIRST_TRIGGER, PROBE, Scatterers, _finish, base_settings, beam_line, begin,
                   enable, fit_lag, focused_descriptor)
from compound import ANGLES, CompoundCase, LineFaults, data_burst
from echo import PlaneWaveTransmit
from formats import (BEAT_BYTES, CTRL_ENABLE, CTRL_SHADOW_COMMIT, REG_CTRL, REG_ELEMENT_PITCH,
                     REG_OUTPUT_BASE, Descriptor, block_address)
from sequencer import INIT_PERIODS

# Descriptors of a frame start here, one per angle
FRAME_INDEX = 16


def steering(count, span=7.5):
    """Angles of a frame in radians, spread evenly over +-span degrees."""
    if count == 1:
        return [0.0]
    return list(np.radians(np.linspace(-span, span, count)))


class Frame:
    """Descriptors and transmits of one frame of plane-wave angles on one line slot."""

    def __init__(self, case, settings, angles, n0, count, line_slot=0, first_index=FRAME_INDEX,
                 wait=100, minimum=False, trigger=FIRST_TRIGGER, ends_frame=True):
        build = case.build
        spacing = PROBE.pitch / 2
        x0 = beam_line(build, 0.0, spacing)
        self.transmits = [PlaneWaveTransmit(angle, reference=0.0, fire=8.0) for angle in angles]
        self.indices = [first_index + k for k in range(len(angles))]
        self.descriptors = []
        for k, transmit in enumerate(self.transmits):
            lag = INIT_PERIODS[build.name] - wait if minimum else None
            descriptor = focused_descriptor(build, settings, transmit, x0, spacing, n0, count,
                                            wait=wait, lag=lag, line_slot=line_slot,
                                            trigger=trigger, angle=k, accumulate=int(k > 0),
                                            frame_end=int(ends_frame and k == len(angles) - 1))
            if minimum:
                needed = fit_lag(build, settings, Descriptor(**descriptor.__dict__), trigger)
                assert needed <= lag, "the line reads outside the ring at the smallest W + L"
            case.write_descriptor(self.indices[k], descriptor)
            self.descriptors.append(descriptor)
        self.settings = settings

    def last_step(self, k, period):
        return Firing(self.indices[k], self.descriptors[k], self.settings, period).last_step_period

    def fire(self, case, k, period):
        """Trigger angle k in `period` and return the first period after its last step."""
        case.trigger(period, self.indices[k], self.transmits[k])
        return self.last_step(k, period) + 1


def _points(build, settings):
    spacing = PROBE.pitch / 2
    x0 = beam_line(build, 0.0, spacing)
    beams = [0, 2, build.beams // 2, build.beams - 1, 1, build.beams - 2, 3, build.beams // 2]
    depths = [70, 95, 120, 150, 82, 108, 140, 160]
    return Scatterers.points([(x0 + b * spacing, z) for b, z in zip(beams, depths)]
                             + [(10.0, 105.0), (-12.0, 135.0), (6.0, 75.0), (-4.0, 165.0)])


def _speckle(seed, depth=(40.0, 200.0), count=3000, width=60.0):
    rng = np.random.default_rng(seed)
    return Scatterers.speckle(rng, count, (-width, width), depth)


def _new(build, settings, seed):
    case = CompoundCase(build, seed=seed)
    begin(case, settings)
    return case


def _run_frame(case, frame, period, stalls=()):
    """Fire every angle back to back. `stalls` holds (angle, kind, cycles), each stall
    starting 100 periods after that angle's trigger."""
    for k in range(len(frame.indices)):
        for angle, kind, cycles in stalls:
            if angle == k:
                case.bus.append((kind, period + 100, cycles))
        period = frame.fire(case, k, period)
    return period


FRAME_STALLS = ((5, "STALL_WRITES", 1500), (9, "STALL", 600))


def compound_points(build):
    settings = base_settings(decimation=2, gain_shift=5)
    case = _new(build, settings, 31)
    case.afe_peak = 2000.0
    frame = Frame(case, settings, steering(ANGLES), 120, 256)
    enable(case)
    end = _run_frame(case, frame, FIRST_TRIGGER, FRAME_STALLS)
    case.scatterers = _points(build, settings)
    return _finish(case, end)


def compound_speckle(build):
    settings = base_settings(decimation=2, gain_shift=4)
    case = _new(build, settings, 32)
    case.afe_peak = 2000.0
    frame = Frame(case, settings, steering(ANGLES), 120, 256)
    enable(case)
    end = _run_frame(case, frame, FIRST_TRIGGER, FRAME_STALLS)
    case.scatterers = _speckle(33)
    return _finish(case, end)


def compound_eight_angles(build):
    """An eight-angle frame of points over speckle, IQ at decimation 4, with a write
    stall in the third angle and a stall of the whole port in the sixth. Sized for the
    small build, where a 16-angle frame at this gain would saturate."""
    settings = base_settings(decimation=2, gain_shift=3)
    case = _new(build, settings, 70)
    case.afe_peak = 2000.0
    frame = Frame(case, settings, steering(8), 120, 256)
    enable(case)
    end = _run_frame(case, frame, FIRST_TRIGGER,
                     ((2, "STALL_WRITES", 1500), (5, "STALL", 600)))
    case.scatterers = _speckle(71) + _points(build, settings)
    return _finish(case, end)


def compound_rf(build):
    settings = base_settings(rf_mode=1, gain_shift=5)
    case = _new(build, settings, 34)
    frame = Frame(case, settings, steering(2, 5.0), 120, 256)
    enable(case)
    end = _run_frame(case, frame, FIRST_TRIGGER)
    scatterers = _speckle(35)
    scatterers.amplitude *= 0.2
    case.scatterers = scatterers + _points(build, settings)
    return _finish(case, end)


def compound_sizing(build):
    """Four angles on one slot back to back at the smallest W + L and decimation 1.

    One 2,048-cycle stall of the whole port starts while the third angle waits for
    its partial sums, when the FIFO already holds the most.
    """
    settings = base_settings(decimation=0, gain_shift=4)
    case = _new(build, settings, 36)
    frame = Frame(case, settings, steering(4, 4.0), 40, 256, wait=24, minimum=True)
    enable(case)
    period = FIRST_TRIGGER
    for k in range(4):
        if k == 2:
            case.bus.append(("STALL", period + INIT_PERIODS[build.name] + 40, 2048))
        period = frame.fire(case, k, period)
    case.scatterers = _speckle(37, depth=(10.0, 160.0)) + _points(build, settings)
    return _finish(case, period)


def compound_overrun(build):
    """A full two-angle frame, then the next frame's first angle lost to a trigger overrun."""
    settings = base_settings(decimation=2, gain_shift=1)
    case = _new(build, settings, 38)
    first = Frame(case, settings, steering(2, 5.0), 120, 128, first_index=16)
    second = Frame(case, settings, steering(3), 120, 128, first_index=32)
    enable(case)
    period = _run_frame(case, first, FIRST_TRIGGER)
    # The lost trigger falls in the last step period of the first frame
    case.trigger(period - 1, second.indices[0], second.transmits[0])
    period = second.fire(case, 1, period + 4)
    period = second.fire(case, 2, period)
    case.scatterers = _speckle(39) + _points(build, settings)
    return _finish(case, period)


def compound_skipped(build):
    """As compound_overrun, but the next frame's first angle is skipped at acceptance
    because its descriptor has N = 0 (DESCRIPTOR_ERROR)."""
    settings = base_settings(decimation=2, gain_shift=1)
    case = _new(build, settings, 38)
    first = Frame(case, settings, steering(2, 5.0), 120, 128, first_index=16)
    second = Frame(case, settings, steering(3), 120, 128, first_index=32)
    broken = Descriptor(**second.descriptors[0].__dict__)
    broken.sample_count = 0
    case.write_descriptor(second.indices[0], broken)
    enable(case)
    period = _run_frame(case, first, FIRST_TRIGGER)
    case.trigger(period, second.indices[0], second.transmits[0])
    period = second.fire(case, 1, period + 10)
    period = second.fire(case, 2, period)
    case.scatterers = _speckle(39) + _points(build, settings)
    return _finish(case, period)


def compound_disabled(build):
    """Two-angle frames with ENABLE cleared after the first angle.

    The second angle of frame 0 and the first of frame 1 are ignored. The frame
    number still advances on the ignored frame end, so the second angle of frame 1
    finds frame 0's line and flags ANGLE_SEQUENCE instead of joining it. Frame 2 is
    whole again.
    """
    settings = base_settings(decimation=2, gain_shift=2)
    case = _new(build, settings, 40)
    frame = Frame(case, settings, steering(2), 120, 128)
    enable(case)
    period = frame.fire(case, 0, FIRST_TRIGGER)
    case.write(REG_CTRL, 0, period + 2)
    case.trigger(period + 10, frame.indices[1], frame.transmits[1])
    case.trigger(period + 20, frame.indices[0], frame.transmits[0])
    case.write(REG_CTRL, CTRL_ENABLE, period + 24)
    period = frame.fire(case, 1, period + 34)
    period = frame.fire(case, 0, period)
    period = frame.fire(case, 1, period)
    case.scatterers = _speckle(41) + _points(build, settings)
    return _finish(case, period)


def compound_truncated(build):
    """The first angle overflows the FIFO under a long stall of the whole port."""
    settings = base_settings(decimation=0, gain_shift=4)
    case = _new(build, settings, 42)
    frame = Frame(case, settings, steering(2), 120, 512)
    enable(case)
    first_step = frame.last_step(0, FIRST_TRIGGER) - 511
    case.bus.append(("STALL", first_step + 4, 9000))
    case.faults[0] = LineFaults(truncated=True)
    end = _run_frame(case, frame, FIRST_TRIGGER)
    case.scatterers = _speckle(43, depth=(60.0, 360.0)) + _points(build, settings)
    return _finish(case, end)


def _error_frame(build, seed):
    settings = base_settings(decimation=2, gain_shift=3)
    case = _new(build, settings, seed)
    frame = Frame(case, settings, steering(4), 120, 256)
    enable(case)
    end = _run_frame(case, frame, FIRST_TRIGGER)
    case.scatterers = _speckle(seed + 1) + _points(build, settings)
    return case, frame, settings, end


def _block_address(settings, slot):
    return block_address(settings.output_base, settings.output_stride, slot)


def compound_write_error(build):
    """SLVERR on a data burst of the third angle. The burst's beats stay undefined."""
    case, frame, settings, end = _error_frame(build, 44)
    beat = 40
    block = _block_address(settings, 0)
    address = block + BEAT_BYTES * (1 + beat)
    case.bus.append(("WRITE_ERROR", address, address + BEAT_BYTES - 1, "SLVERR", 2))
    start, burst = data_burst(block, beat)
    case.faults[2] = LineFaults(write_error_beats=burst)
    case.captures.append(("WRITE", start, frame.indices[2]))
    return _finish(case, end)


def compound_read_error(build):
    """SLVERR on one partial-sum beat read by the third angle."""
    case, frame, settings, end = _error_frame(build, 46)
    beat = 37
    address = _block_address(settings, 0) + BEAT_BYTES * (1 + beat)
    case.bus.append(("READ_ERROR", address, address + BEAT_BYTES - 1, "SLVERR", 1))
    case.faults[2] = LineFaults(read_error_beats={beat})
    case.captures.append(("READ", address, frame.indices[2]))
    return _finish(case, end)


def compound_header_read_error(build):
    """SLVERR on the header beat read by the third of four angles. Its partial sums
    all count as zero, and the fourth angle continues from the third."""
    case, frame, settings, end = _error_frame(build, 54)
    address = _block_address(settings, 0)
    case.bus.append(("READ_ERROR", address, address + BEAT_BYTES - 1, "SLVERR", 1))
    case.faults[2] = LineFaults(header_read_error=True)
    case.captures.append(("READ", address, frame.indices[2]))
    return _finish(case, end)


def compound_drain(build):
    """Short lines back to back onto one slot, run with 2 us of latency, so every trigger
    is accepted while the previous line of its slot is still on its way to memory."""
    settings = base_settings(decimation=2, gain_shift=3)
    case = _new(build, settings, 48)
    frame = Frame(case, settings, steering(3), 120, 64)
    enable(case)
    end = _run_frame(case, frame, FIRST_TRIGGER)
    case.scatterers = _speckle(49, depth=(40.0, 120.0)) + _points(build, settings)
    return _finish(case, end)


def compound_throughput(build):
    """Two slots of four angles each, interleaved, IQ at decimation 4 (300 MB/s)."""
    settings = base_settings(decimation=2, gain_shift=3)
    case = _new(build, settings, 50)
    frames = [Frame(case, settings, steering(4), 120, 256, line_slot=slot,
                    first_index=16 + 16 * slot, ends_frame=slot == 1) for slot in range(2)]
    enable(case)
    period = FIRST_TRIGGER
    for k in range(4):
        for frame in frames:
            period = frame.fire(case, k, period)
    case.scatterers = _speckle(51) + _points(build, settings)
    return _finish(case, period)


def compound_reset(build):
    """Three angles on one slot. The testbench resets the core in the third angle's
    read-add-write and then runs the whole case again from its setup."""
    settings = base_settings(decimation=2, gain_shift=3)
    case = _new(build, settings, 52)
    frame = Frame(case, settings, steering(3), 120, 256)
    enable(case)
    end = _run_frame(case, frame, FIRST_TRIGGER)
    case.scatterers = _speckle(53) + _points(build, settings)
    return _finish(case, end)


# Cases across a core reset. The run before the reset is a case of its own, and
# memory keeps its blocks. The testbench writes the main case's descriptors
# before the reset, because the table is not reset, and its registers after it.

def _stale_before(build, base=0x1000_0000):
    """Angle 0 of frame 0 on slot 0, the block that the main run finds after the reset."""
    settings = base_settings(decimation=2, gain_shift=3, base=base)
    case = _new(build, settings, 60)
    frame = Frame(case, settings, steering(3), 120, 128)
    enable(case)
    end = frame.fire(case, 0, FIRST_TRIGGER)
    case.scatterers = _speckle(61) + _points(build, settings)
    return _finish(case, end)


def compound_stale_header(build):
    """After the reset, angle 1 of frame 0 finds the header of angle 0 of frame 0 from
    before the reset. The slot record is empty, so the line is flagged ANGLE_SEQUENCE and
    holds its own samples only. Angle 2 then continues it."""
    settings = base_settings(decimation=2, gain_shift=3)
    case = _new(build, settings, 62)
    frame = Frame(case, settings, steering(3), 120, 128)
    enable(case)
    period = frame.fire(case, 1, FIRST_TRIGGER)
    period = frame.fire(case, 2, period)
    case.scatterers = _speckle(63) + _points(build, settings)
    case.before = _stale_before(build)
    return _finish(case, period)


def _switch_base(case, base, period):
    """Move OUTPUT_BASE to the other buffer for the firings after `period`."""
    case.write(REG_OUTPUT_BASE, base, period)
    case.write(REG_CTRL, CTRL_ENABLE | CTRL_SHADOW_COMMIT, period + 4)
    return period + 10


PING = 0x1000_0000
PONG = 0x2000_0000


def _ping_pong_before(build):
    """Frame 0 whole in the first buffer, then angle 0 of frame 1 in the second."""
    settings = base_settings(decimation=2, gain_shift=3, base=PING)
    case = _new(build, settings, 64)
    frame = Frame(case, settings, steering(2, 5.0), 120, 128)
    enable(case)
    period = _run_frame(case, frame, FIRST_TRIGGER)
    period = _switch_base(case, PONG, period)
    period = frame.fire(case, 0, period)
    case.scatterers = _speckle(65) + _points(build, settings)
    return _finish(case, period)


def compound_ping_pong(build):
    """Frames alternate between two buffers. After the reset frame 0 is whole in the first
    buffer, and angle 0 of frame 1 is lost to a trigger overrun. Angle 1 finds the header
    of angle 0 of frame 1 from before the reset in the second buffer, but the slot record
    gives frame 0, so the line is flagged and holds its own samples only."""
    settings = base_settings(decimation=2, gain_shift=3, base=PING)
    case = _new(build, settings, 66)
    frame = Frame(case, settings, steering(2, 5.0), 120, 128)
    enable(case)
    period = _run_frame(case, frame, FIRST_TRIGGER)
    # The lost trigger falls in the last step period of frame 0
    case.trigger(period - 1, frame.indices[0], frame.transmits[0])
    period = _switch_base(case, PONG, period + 2)
    period = frame.fire(case, 1, period)
    case.scatterers = _speckle(67) + _points(build, settings)
    case.before = _ping_pong_before(build)
    return _finish(case, period)


# The trigger during the sweep lands this many periods after period 0
SWEEP_PERIOD = 8


def compound_sweep_trigger(build):
    """A trigger in the first cycle after the reset, with ENABLE clear, is ignored. After
    the reset only ELEMENT_PITCH and CTRL are written before the strobes start, so a
    trigger of angle 1 is accepted during the record sweep with the reset settings
    (block at address 0, zero weights). It finds the header of angle 0 from before the
    reset at address 0, is flagged and holds zeros. Once the settings are written, a
    first angle and two accumulating angles follow on the same block."""
    settings = base_settings(decimation=2, gain_shift=3, base=0)
    case = _new(build, settings, 68)
    case.setup.clear()
    frame = Frame(case, settings, steering(3), 120, 128)
    case.write(REG_ELEMENT_PITCH, settings.element_pitch)
    enable(case)
    case.reset_trigger = frame.indices[1]
    case.sweep_trigger = SWEEP_PERIOD
    period = frame.fire(case, 1, SWEEP_PERIOD)
    period = max(period, 40)
    period = case.write_settings(settings, period)
    case.write(REG_CTRL, CTRL_ENABLE | CTRL_SHADOW_COMMIT, period)
    period = max(period + 10, FIRST_TRIGGER)
    period = _run_frame(case, frame, period)
    case.scatterers = _speckle(69) + _points(build, settings)
    case.before = _stale_before(build, base=0)
    return _finish(case, period)


COMPOUND_CASES = {
    "compound_points": compound_points,
    "compound_speckle": compound_speckle,
    "compound_eight_angles": compound_eight_angles,
    "compound_rf": compound_rf,
    "compound_sizing": compound_sizing,
    "compound_overrun": compound_overrun,
    "compound_skipped": compound_skipped,
    "compound_disabled": compound_disabled,
    "compound_truncated": compound_truncated,
    "compound_write_error": compound_write_error,
    "compound_read_error": compound_read_error,
    "compound_header_read_error": compound_header_read_error,
    "compound_drain": compound_drain,
    "compound_throughput": compound_throughput,
    "compound_reset": compound_reset,
    "compound_stale_header": compound_stale_header,
    "compound_ping_pong": compound_ping_pong,
    "compound_sweep_trigger": compound_sweep_trigger,
}
