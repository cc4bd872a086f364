"""Code generation model"""
import numpy as np

DEFAULT_TAPS = 0x00010004
DEFAULT_DEGREE = 17
DEFAULT_INIT = 0x1FFFF
DEFAULT_LENGTH = 131071


class CodeConfig:
    def __init__(self, taps=DEFAULT_TAPS, degree=DEFAULT_DEGREE, init=DEFAULT_INIT, length=DEFAULT_LENGTH):
        self.taps = taps & 0x1FFFFFF
        self.degree = degree & 0x1F
        self.init = init & 0x1FFFFFF
        self.length = length & 0x1FFFFFF

    def tap_list(self):
        return [t for t in range(1, self.degree + 1) if (self.taps >> (t - 1)) & 1]

    def valid(self):
        return 5 <= self.degree <= 25 and 1 <= self.length <= (1 << 25) - 1

    def bus(self):
        """Pack as the 80-bit code_cfg bus {length, init, degree, taps}."""
        return self.taps | (self.degree << 25) | (self.init << 30) | (self.length << 55)

    def __repr__(self):
        return "CodeConfig(taps=0x%x, degree=%d, init=0x%x, length=%d)" % (
            self.taps, self.degree, self.init, self.length)


def lfsr_sequence(cfg, count):
    """Return a(0 .. count-1) as uint8 from the Fibonacci recurrence."""
    degree = cfg.degree
    taps = cfg.tap_list()
    out = np.zeros(max(count, degree), dtype=np.uint8)
    out[:degree] = [(cfg.init >> n) & 1 for n in range(degree)]
    if not taps:
        return out[:count]
    smallest = min(taps)
    # Extend in blocks using the squared recurrence a(n) = XOR g_t a(n - t*2^k), valid for n >= D*2^k
    filled = degree
    while filled < count:
        scale = 1
        while degree * scale * 2 <= filled:
            scale *= 2
        block = min(smallest * scale, count - filled)
        acc = np.zeros(block, dtype=np.uint8)
        for t in taps:
            start = filled - t * scale
            acc ^= out[start:start + block]
        out[filled:filled + block] = acc
        filled += block
    return out[:count]


_cache = {}


def code_chips(cfg):
    """Return one code period c(0 .. L-1) as chip values 0/1 (cached)."""
    key = (cfg.taps, cfg.degree, cfg.init, cfg.length)
    if key not in _cache:
        if len(_cache) > 8:
            _cache.clear()
        _cache[key] = lfsr_sequence(cfg, cfg.length)
    return _cache[key]


def code_signs(cfg):
    """Return one code period as +1/-1 (chip 0 maps to +1)."""
    return 1 - 2 * code_chips(cfg).astype(np.int8)


def code_at(cfg, phases):
    """Chip values c(n) = a(n mod L) for an array of integer phases."""
    chips = code_chips(cfg)
    return chips[np.mod(np.asarray(phases, dtype=np.int64), cfg.length)]


def jump_state(cfg, phase):
    """Register content at phase m = phase mod L: bit i = a(m + i), i < D."""
    m = phase % cfg.length
    seq = lfsr_sequence(cfg, m + cfg.degree)
    state = 0
    for i in range(cfg.degree):
        state |= int(seq[m + i]) << i
    return state, m


def galois_sequence(cfg, count):
    """Reference sequence from the galois package's Fibonacci LFSR."""
    import galois
    field = galois.GF(2)
    poly = galois.Poly.Degrees([0] + cfg.tap_list(), field=field)
    init = [(cfg.init >> n) & 1 for n in range(cfg.degree)]
    lfsr = galois.FLFSR(poly, state=field(init[::-1]))
    return np.array(lfsr.step(count), dtype=np.uint8)


def fold_replica(cfg, base, n, folds):
    """Folded replica r(m) = sum_j c(base + j*n + m mod L) in +1/-1, m < n, then n zeros."""
    signs = code_signs(cfg)
    index = np.mod(base + np.arange(folds)[:, None] * n + np.arange(n)[None, :], cfg.length)
    folded = signs[index].sum(axis=0).astype(np.int32)
    return np.concatenate([folded, np.zeros(n, dtype=np.int32)])
