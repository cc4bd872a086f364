"""Sample stream, requantization and capture layout model"""
import numpy as np

CAPTURE_BASE = 0x0000
CHANNEL_WORDS = 0x1000
START_GUARD = 4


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


def capture_starts(active, link, last, cap_link, length, answer=True):
    """Beats, one per cycle, that start a capture of cap_link, armed from beat 0.

    A slot start of the armed link starts a capture when no capture runs and no
    capture started at any of the four beats before it. With answer set, cap_arm
    falls five beats after each start (the cycle after cap_start), as the
    sequencer lowers it, and stays low. A capture runs until its length, tlast or
    the end of its slot.
    """
    first = slot_starts(active, link, last)
    starts = []
    running = False
    taken = 0
    arm_end = len(first)
    for t in range(len(first)):
        if running:
            if active[t] and not first[t] and link[t] == cap_link:
                taken += 1
                running = taken < length and not last[t]
            else:
                running = False
            continue
        guarded = bool(starts) and t - starts[-1] <= START_GUARD
        if first[t] and link[t] == cap_link and t < arm_end and not guarded:
            starts.append(t)
            taken = 1
            running = taken < length and not last[t]
            if answer:
                arm_end = t + START_GUARD + 1
    return starts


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


def capture_length(n, k, p=1):
    """Samples in a capture: 2*(P+1)*N*K (channel 1, then channel 2)."""
    return 2 * (p + 1) * n * k


def capture_time(c, m, i, n, k, p=1):
    """Capture sample (time after the capture start) of channel c, position m and phase i."""
    return (c * (p + 1) * n + m) * k + i


def capture_address(s, n, k, p=1):
    """Lane, word address from CAPTURE_BASE and byte of capture samples s.

    Channel c holds positions m = 0 .. (P+1)*N - 1 of each phase i, in blocks
    b = m / N. Block b goes to lane b & 1 at row group b >> 1, so the two
    positions m and m + N of an engine beat are in different lanes. At P = 1
    this is the layout of release 1.1.
    """
    s = np.asarray(s, dtype=np.int64)
    half = (p + 1) * n * k
    c = s // half
    i = s % k
    m = (s % half) // k
    b = m // n
    lane = b & 1
    address = c * CHANNEL_WORDS + (b >> 1) * (n * k // 4) + i * (n // 4) + (m % n) // 4
    return lane, address, m % 4


def capture_words(qi, qq, n, k, p=1):
    """Pack 2*(P+1)*N*K requantized samples into the capture layout.

    Returns an array of shape (2, 2*CHANNEL_WORDS) holding the lane words from
    CAPTURE_BASE. Channel c starts at word c*CHANNEL_WORDS of each lane, so the
    two channels are in different banks; words a capture does not use stay 0.
    """
    total = capture_length(n, k, p)
    qi = np.asarray(qi[:total], dtype=np.int32)
    qq = np.asarray(qq[:total], dtype=np.int32)
    lane, address, byte = capture_address(np.arange(total), n, k, p)
    value = ((qq & 0xF) << 4) | (qi & 0xF)
    words = np.zeros((2, 2 * CHANNEL_WORDS), dtype=np.int64)
    np.add.at(words, (lane, address), value.astype(np.int64) << (8 * byte))
    return words


def unpack_capture(words, n, k, p=1):
    """Inverse of capture_words: return qi, qq arrays of 2*(P+1)*N*K samples."""
    total = capture_length(n, k, p)
    lane, address, byte = capture_address(np.arange(total), n, k, p)
    value = (words[lane, address] >> (8 * byte)) & 0xFF
    qi = ((value & 0xF) ^ 8) - 8
    qq = (((value >> 4) & 0xF) ^ 8) - 8
    return qi.astype(np.int8), qq.astype(np.int8)


def capture_marks(n, k, p=1):
    """Capture samples whose word write pulses cap_half and cap_done."""
    half = (p + 1) * n * k
    return half - 1, 2 * half - 1


def blocks(x, n, k):
    """Split a complex capture of 4*N*K samples into blocks [c][i] of 2N samples."""
    x = np.asarray(x)[:4 * n * k]
    return x.reshape(2, 2 * n, k).transpose(0, 2, 1)


def windows(x, n, k, p=1):
    """Windows [c][u] of 2N samples of a capture, term u = window*K + phase.

    Window w of channel c and phase i holds positions w*N .. w*N + 2N - 1.
    """
    x = np.asarray(x)[:capture_length(n, k, p)]
    positions = x.reshape(2, (p + 1) * n, k).transpose(0, 2, 1)
    terms = [positions[:, u % k, (u // k) * n:(u // k) * n + 2 * n] for u in range(k * p)]
    return np.stack(terms, axis=1)
