"""Band-limited signal generator for tracking tests"""
import numpy as np

from xt_code import CodeConfig, code_signs


class TrackSignal:
    """Signal of one link at the sample port.

    code_phase is the code phase in chips at sample time 0, fcw the carrier
    offset in cycles per sample, and aid_ratio the code Doppler in chips per
    carrier cycle, so the code advances 1/K + aid_ratio*fcw chips per sample.
    amplitude is the peak of one 8-bit component of the clean signal, and
    snr_db the ratio of signal power to complex noise power per sample.
    """

    def __init__(self, code=None, k=1, code_phase=0.0, fcw=0.0, aid_ratio=0.0, carrier_phase=0.0, amplitude=64.0,
                 data_flips=(), noise=False, snr_db=0.0, seed=1):
        self.code = code or CodeConfig()
        self.k = k
        self.code_phase = code_phase
        self.fcw = fcw
        self.aid_ratio = aid_ratio
        self.carrier_phase = carrier_phase
        self.amplitude = amplitude
        self.data_flips = tuple(data_flips)
        self.noise = noise
        self.snr_db = snr_db
        self.seed = seed

    def chip_rate(self):
        return 1.0 / self.k + self.aid_ratio * self.fcw

    def phase_at(self, t):
        """Code phase in chips (mod L) at the start of sample time t."""
        whole = np.floor(self.code_phase)
        return (whole % self.code.length + (self.code_phase - whole) + t * self.chip_rate()) % self.code.length

    def carrier_at(self, t):
        """Carrier phase in cycles at sample time t."""
        return self.fcw * t + self.carrier_phase / (2 * np.pi)


def pulse(sig, t):
    """Integrate-and-dump of the +1/-1 chips over each sample interval, for sample times t."""
    signs = code_signs(sig.code).astype(np.float64)
    length = sig.code.length
    rate = sig.chip_rate()
    start = sig.phase_at(np.asarray(t, dtype=np.float64))
    chip = np.floor(start)
    end = start + rate
    out = np.zeros(len(start))
    # Add the share of each chip the interval covers (at most three)
    for m in range(3):
        low = np.maximum(start, chip + m)
        high = np.minimum(end, chip + m + 1)
        share = np.maximum(0.0, high - low)
        out += share * signs[np.mod(chip.astype(np.int64) + m, length)]
    return out / rate


def generate(sig, count, start=0):
    """Return (complex signal, int8 I, int8 Q) for sample times start .. start+count-1."""
    t = np.arange(start, start + count, dtype=np.float64)
    code = pulse(sig, t)
    data = np.ones(count)
    for flip in sig.data_flips:
        data[t >= flip] *= -1.0
    carrier = np.exp(2j * np.pi * sig.carrier_at(t))
    x = sig.amplitude * data * code * carrier
    if sig.noise:
        rng = np.random.default_rng([sig.seed, int(start)])
        snr = 10.0 ** (sig.snr_db / 10.0)
        sigma = sig.amplitude / np.sqrt(snr)
        x = x + (rng.standard_normal(count) + 1j * rng.standard_normal(count)) * sigma / np.sqrt(2.0)
    i8 = np.clip(np.round(x.real), -128, 127).astype(np.int8)
    q8 = np.clip(np.round(x.imag), -128, 127).astype(np.int8)
    return x, i8, q8


def noise_only(count, sigma, seed):
    """Complex Gaussian noise of rms sigma per component, as int8 I and Q."""
    rng = np.random.default_rng(seed)
    i8 = np.clip(np.round(rng.standard_normal(count) * sigma), -128, 127).astype(np.int8)
    q8 = np.clip(np.round(rng.standard_normal(count) * sigma), -128, 127).astype(np.int8)
    return i8, q8
