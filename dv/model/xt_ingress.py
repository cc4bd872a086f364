"""Sample stream, requantization and capture layout model"""
import numpy as np

CAPTURE_BASE = 0x0000
CHANNEL_WORDS = 0x1000


def requantize(x, shift):
    """Return (q, saturated) for int arrays of 8-bit components and REQUANT shift."""
    s = min(int(shift) & 7, 4)
    x = np.asarray(x, dtype=np.int32)
    if s == 0:
        r = x
    else:
        r = (x + (1 << (s - 1))) >> s
    saturated = (r < -7) | (r > 7)
    q = np.clip(r, -7, 7)
    return q.astype(np.int8), saturated


def slot_starts(active, link, last):
    """Flag every beat that starts a slot (arrays over accepted beats)."""
    active = np.asarray(active, dtype=bool)
    link = np.asarray(link)
    last = np.asarray(last, dtype=bool)
    prev_active = np.concatenate([[False], active[:-1]])
    prev_link = np.concatenate([[-1], link[:-1]])
    prev_last = np.concatenate([[False], last[:-1]])
    return active & (~prev_active | (prev_link != link) | prev_last)


def in_slot(active, link, last):
    """Beats that belong to a slot: every active beat belongs to the slot it starts or continues."""
    return np.asarray(active, dtype=bool)


def saturation_count(i8, q8, active, shifts):
    """Count in-slot samples with a saturated component; shifts is the REQUANT in force per beat."""
    count = 0
    shifts = np.broadcast_to(np.asarray(shifts), np.shape(i8))
    for s in np.unique(shifts):
        sel = shifts == s
        _, si = requantize(np.asarray(i8)[sel], s)
        _, sq = requantize(np.asarray(q8)[sel], s)
        count += int(np.sum((si | sq) & np.asarray(active, dtype=bool)[sel]))
    return min(count, (1 << 32) - 1)


def capture_address(s, n, k):
    """Lane, word address from CAPTURE_BASE and byte of capture samples s."""
    s = np.asarray(s, dtype=np.int64)
    c = s // (2 * n * k)
    i = s % k
    m = (s % (2 * n * k)) // k
    lane = (m >= n).astype(np.int64)
    address = c * CHANNEL_WORDS + i * (n // 4) + (m % n) // 4
    return lane, address, m % 4


def capture_words(qi, qq, n, k):
    """Pack 4*N*K requantized samples into the capture layout.

    Returns an array of shape (2, 2*CHANNEL_WORDS) holding the lane words from
    CAPTURE_BASE. Channel c starts at word c*CHANNEL_WORDS of each lane, so the
    two channels are in different banks; words past a channel's N*K/4 stay 0.
    """
    total = 4 * n * k
    qi = np.asarray(qi[:total], dtype=np.int32)
    qq = np.asarray(qq[:total], dtype=np.int32)
    lane, address, byte = capture_address(np.arange(total), n, k)
    value = ((qq & 0xF) << 4) | (qi & 0xF)
    words = np.zeros((2, 2 * CHANNEL_WORDS), dtype=np.int64)
    np.add.at(words, (lane, address), value.astype(np.int64) << (8 * byte))
    return words


def unpack_capture(words, n, k):
    """Inverse of capture_words: return qi, qq arrays of 4*N*K samples."""
    total = 4 * n * k
    lane, address, byte = capture_address(np.arange(total), n, k)
    value = (words[lane, address] >> (8 * byte)) & 0xFF
    qi = ((value & 0xF) ^ 8) - 8
    qq = (((value >> 4) & 0xF) ^ 8) - 8
    return qi.astype(np.int8), qq.astype(np.int8)


def blocks(x, n, k):
    """Split a complex capture of 4*N*K samples into blocks [c][i] of 2N samples."""
    x = np.asarray(x)[:4 * n * k]
    return x.reshape(2, 2 * n, k).transpose(0, 2, 1)
