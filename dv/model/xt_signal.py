"""Received signal generator"""
import numpy as np

from xt_code import CodeConfig, code_signs


class SignalConfig:
    """Signal at the sample port.

    code_phase is the code phase in chips (with fraction) of sample 0 of the
    generated block, fcw the carrier offset in cycles per sample, snr_db the
    per-sample ratio of signal power to complex noise power, and scale the rms
    of one 8-bit component before clipping.
    """

    def __init__(self, code=None, k=1, snr_db=-10.0, code_phase=0.0, fcw=0.0, carrier_phase=0.0,
                 data_flips=(), scale=24.0, seed=1, noise=True, amplitude=None, integrate=True):
        self.code = code or CodeConfig()
        self.k = k
        self.snr_db = snr_db
        self.code_phase = code_phase
        self.fcw = fcw
        self.carrier_phase = carrier_phase
        self.data_flips = tuple(data_flips)
        self.scale = scale
        self.seed = seed
        self.noise = noise
        self.amplitude = amplitude
        self.integrate = integrate


def generate(sig, count, start=0):
    """Return (complex float signal, int8 I, int8 Q) for samples start .. start+count-1."""
    rng = np.random.default_rng(sig.seed)
    t = np.arange(start, start + count, dtype=np.float64)
    start_phase = sig.code_phase + t / sig.k
    chip_phase = np.floor(start_phase).astype(np.int64)
    signs = code_signs(sig.code)
    code = signs[np.mod(chip_phase, sig.code.length)].astype(np.float64)
    if sig.integrate:
        # Integrate over the sample period, which covers at most two chips
        weight = np.minimum(1.0, (chip_phase + 1 - start_phase) * sig.k)
        following = signs[np.mod(chip_phase + 1, sig.code.length)].astype(np.float64)
        code = weight * code + (1.0 - weight) * following
    data = np.ones(count)
    for flip in sig.data_flips:
        data[t >= flip] *= -1.0
    carrier = np.exp(1j * (2 * np.pi * sig.fcw * t + sig.carrier_phase))
    snr = 10.0 ** (sig.snr_db / 10.0)
    if sig.noise:
        # Split the total power 2*scale^2 between signal and complex noise
        total = 2.0 * sig.scale ** 2
        amp = np.sqrt(total * snr / (1.0 + snr)) if sig.amplitude is None else sig.amplitude
        sigma = np.sqrt(total / (1.0 + snr))
        noise = (rng.standard_normal(count) + 1j * rng.standard_normal(count)) * sigma / np.sqrt(2.0)
    else:
        amp = sig.scale if sig.amplitude is None else sig.amplitude
        noise = 0.0
    x = amp * data * code * carrier + noise
    i8 = np.clip(np.round(x.real), -128, 127).astype(np.int8)
    q8 = np.clip(np.round(x.imag), -128, 127).astype(np.int8)
    return x, i8, q8


class Segment:
    """A run of beats on the sample port: a slot of a link or idle time."""

    def __init__(self, length, link=0, active=False, last=True):
        self.length = length
        self.link = link
        self.active = active
        self.last = last


def stream(segments, sig_by_link, start_time=0):
    """Build the beat arrays for a sequence of segments.

    sig_by_link maps a link to a SignalConfig whose code_phase is the phase at
    sample time 0; links without an entry carry noise only. Returns a dict of
    arrays: i8, q8, link, active, last, time.
    """
    total = sum(seg.length for seg in segments)
    i8 = np.zeros(total, dtype=np.int8)
    q8 = np.zeros(total, dtype=np.int8)
    link = np.zeros(total, dtype=np.int8)
    active = np.zeros(total, dtype=bool)
    last = np.zeros(total, dtype=bool)
    position = 0
    noise_rng = np.random.default_rng(12345)
    for index, seg in enumerate(segments):
        span = slice(position, position + seg.length)
        link[span] = seg.link
        active[span] = seg.active
        if seg.active and seg.last:
            last[position + seg.length - 1] = True
        sig = sig_by_link.get(seg.link) if seg.active else None
        if sig is not None:
            local = SignalConfig(sig.code, sig.k, sig.snr_db, sig.code_phase, sig.fcw, sig.carrier_phase,
                                 sig.data_flips, sig.scale, sig.seed * 1000 + index, sig.noise, sig.amplitude,
                                 sig.integrate)
            _, i8[span], q8[span] = generate(local, seg.length, start_time + position)
        else:
            i8[span] = np.clip(np.round(noise_rng.standard_normal(seg.length) * 20), -128, 127)
            q8[span] = np.clip(np.round(noise_rng.standard_normal(seg.length) * 20), -128, 127)
        position += seg.length
    time = np.arange(start_time, start_time + total, dtype=np.int64)
    return {"i8": i8, "q8": q8, "link": link, "active": active, "last": last, "time": time}


def write_stream(path, beats):
    """Write one beat per line as hex: tdata tuser tlast."""
    with open(path, "w") as handle:
        for i, q, l, a, t in zip(beats["i8"], beats["q8"], beats["link"], beats["active"], beats["last"]):
            tdata = ((int(q) & 0xFF) << 8) | (int(i) & 0xFF)
            tuser = (int(a) << 3) | (int(l) & 7)
            handle.write("%04x %x %x\n" % (tdata, tuser, int(t)))
