"""Pulse-echo simulation of a linear array, independent of the beamformer arithmetic."""

from dataclasses import dataclass

import numpy as np

from formats import SAMPLE_MAX, SAMPLE_MIN

SAMPLE_RATE = 37.5e6
CENTRE_FREQUENCY = 5.0e6
SPEED_OF_SOUND = 1540.0  # m/s


@dataclass(frozen=True)
class Probe:
    """Linear array with its element pitch in millimetres."""

    pitch_mm: float = 0.2
    speed: float = SPEED_OF_SOUND

    @property
    def pitch(self):
        """Pitch in sample units (c / fs)."""
        return self.pitch_mm * 1e-3 * SAMPLE_RATE / self.speed


@dataclass
class Pulse:
    """Gaussian-windowed sinusoid centred on its arrival time."""

    frequency: float = CENTRE_FREQUENCY / SAMPLE_RATE  # cycles per sample
    sigma: float = 6.0  # samples
    phase: float = 0.0

    @property
    def support(self):
        return 4.5 * self.sigma

    def __call__(self, t):
        t = np.asarray(t, dtype=float)
        envelope = np.exp(-0.5 * (t / self.sigma) ** 2)
        envelope[np.abs(t) > self.support] = 0.0
        return envelope * np.cos(2 * np.pi * self.frequency * t + self.phase)


@dataclass
class Scatterers:
    """Point scatterers. ``velocity`` is the axial speed of each one in sample units per
    sample period (v / c), and a firing sees them where they are at its trigger."""

    x: np.ndarray  # lateral, sample units
    z: np.ndarray  # depth, sample units
    amplitude: np.ndarray
    velocity: np.ndarray = None

    def __post_init__(self):
        if self.velocity is None:
            self.velocity = np.zeros(len(self.x))

    @classmethod
    def points(cls, positions, amplitude=1.0, velocity=0.0):
        positions = np.asarray(positions, dtype=float).reshape(-1, 2)
        return cls(positions[:, 0], positions[:, 1], np.full(len(positions), amplitude),
                   np.full(len(positions), float(velocity)))

    @classmethod
    def speckle(cls, rng, count, x_range, z_range, velocity=0.0):
        return cls(rng.uniform(*x_range, count), rng.uniform(*z_range, count),
                   rng.normal(0.0, 1.0, count), np.full(count, float(velocity)))

    @property
    def moving(self):
        return bool(np.any(self.velocity != 0))

    def at(self, period):
        """The scatterers as a firing triggered in ``period`` sees them."""
        return Scatterers(self.x, self.z + self.velocity * period, self.amplitude,
                          self.velocity)

    def __add__(self, other):
        return Scatterers(np.concatenate([self.x, other.x]), np.concatenate([self.z, other.z]),
                          np.concatenate([self.amplitude, other.amplitude]),
                          np.concatenate([self.velocity, other.velocity]))


class FocusedTransmit:
    """Converging wave through a focal point, fired at `fire` samples after the trigger.

    The wave passes the array centre line at depth z at time fire + z, exactly on the
    axis through the focus, and follows the focal distance elsewhere.
    """

    def __init__(self, focus_x, focus_z, fire=0.0):
        self.focus_x = focus_x
        self.focus_z = focus_z
        self.fire = fire

    def arrival(self, x, z):
        distance = np.hypot(x - self.focus_x, z - self.focus_z)
        return self.fire + self.focus_z + np.sign(z - self.focus_z) * distance


class PlaneWaveTransmit:
    """Plane wave steered by `angle` radians, crossing x = reference at depth 0 at `fire`."""

    def __init__(self, angle, reference=0.0, fire=0.0):
        self.angle = angle
        self.reference = reference
        self.fire = fire

    def arrival(self, x, z):
        return self.fire + z * np.cos(self.angle) + (x - self.reference) * np.sin(self.angle)


def echo_traces(element_x, scatterers, transmit, trigger_period, periods, pulse, gain):
    """Sum of all echoes of one firing on every element, sampled at absolute periods.

    Each echo arrives at trigger_period + transmit delay + receive path, in samples.
    Returns an array of shape (elements, periods) in AFE units before quantization.
    """
    traces = np.zeros((len(element_x), periods))
    transmit_delay = transmit.arrival(scatterers.x, scatterers.z)
    support = int(np.ceil(pulse.support))
    offsets = np.arange(-support, support + 2)

    for e, xe in enumerate(element_x):
        arrival = trigger_period + transmit_delay + np.hypot(scatterers.x - xe, scatterers.z)
        base = np.floor(arrival).astype(np.int64)
        index = base[:, None] + offsets[None, :]
        values = scatterers.amplitude[:, None] * pulse(index - arrival[:, None])
        inside = (index >= 0) & (index < periods)
        traces[e] += np.bincount(index[inside], values[inside], minlength=periods)

    return gain * traces


def quantize(traces, rng=None, noise=0.0):
    """AFE quantization to 12-bit two's complement with saturation."""
    if rng is not None and noise > 0:
        traces = traces + rng.normal(0.0, noise, traces.shape)
    return np.clip(np.floor(traces + 0.5), SAMPLE_MIN, SAMPLE_MAX).astype(np.int64)
