"""Floating-point model of the tracking loops"""
import numpy as np

from xt_code import code_signs

PULL, TRACK, LOST = 2, 3, 4


def fold(cycles):
    """Costas phase error in cycles, -1/4 .. 1/4."""
    return (cycles + 0.25) % 0.5 - 0.25


def replica(signs, phase, k):
    """Band-limited replica: the share of each chip over the sample interval [phase, phase + 1/K)."""
    length = len(signs)
    chip = np.floor(phase)
    following = np.clip((phase - chip + 1.0 / k - 1.0) * k, 0.0, 1.0)
    index = np.mod(chip.astype(np.int64), length)
    return signs[index] * (1.0 - following) + signs[np.mod(index + 1, length)] * following


class FloatLink:
    """Context of one link in floating point: phases in chips and cycles, rates per sample."""

    def __init__(self, code, k, phase, fcw, time, state=PULL, coarse=True):
        self.code = code
        self.k = k
        self.phase = phase
        self.fcw = fcw
        self.pll_int = fcw
        self.dll = 0.0
        self.cphase = 0.0
        self.time = time
        self.angle = None
        self.state = state
        self.ind = 0.0
        self.carrier_lock = False
        self.carrier_count = 0
        self.sig = 0.0
        self.dev = 0.0
        self.sig_valid = False
        self.cn0 = 0.0
        self.coarse = coarse

    def rate(self, aid):
        return 1.0 / self.k + self.fcw * aid + self.dll

    def steady_rate(self, aid):
        return 1.0 / self.k + self.pll_int * aid

    def at(self, target, aid):
        """Code phase (chips, mod L) and carrier phase (cycles) at a sample time, on the steady rates."""
        d = target - self.time
        return (self.phase + self.steady_rate(aid) * d) % self.code.length, self.cphase + self.pll_int * d


class FloatTracker:
    """Same period structure, update latency, discriminators and filters as the bit-exact model.

    gains holds kd, kp, ki, kf as right shifts, aid the code Doppler per
    carrier cycle, pll_thr the carrier lock threshold in cycles.
    """

    def __init__(self, t=10, t_pull=10, kd=2, kp=2, ki=5, kf=1, aid=0.0, pll_thr=1.0 / 32, lock_count=8, min_shift=2):
        self.t = t
        self.t_pull = t_pull
        self.min_shift = min_shift
        self.kd, self.kp, self.ki, self.kf = kd, kp, ki, kf
        self.aid = aid
        self.pll_thr = pll_thr
        self.lock_count = lock_count
        self.links = {}
        self.dumps = []

    def period_log2(self, state):
        return self.t if state == TRACK else self.t_pull

    def loop(self, link, sums, log2t, count, first, elapsed):
        """Loops on one dump; a short dump counts count/T, and a slot's first dump feeds the integrator
        over the elapsed time since the link's previous dump."""
        period = float(1 << log2t)
        weight = count / period
        early, prompt, late = sums
        angle = np.angle(prompt) / (2 * np.pi)
        phi = fold(angle)
        fll = link.state == PULL and link.angle is not None and not first
        dphi = fold(angle - link.angle) if fll else 0.0
        # Early minus late projected on the prompt
        num = np.real((early - late) * np.conj(prompt))
        den = np.real((early + prompt + late) * np.conj(prompt))
        q = num / den if den > 0 else 0.0
        link.dll = weight * q / (period * 2 ** self.kd)
        if first and (elapsed < 1.5 * period or abs(phi) < 0.125):
            link.pll_int += weight * phi / (max(period, elapsed) * 2 ** self.ki)
        link.pll_int += weight * dphi / (period * 2 ** self.kf)
        link.fcw = link.pll_int + weight * phi / (period * 2 ** self.kp)
        link.angle = angle if first else None
        link.ind += weight * (abs(phi) - link.ind) / 8
        # C/N0 filters, started again on the first live dump after a handoff
        mp = abs(prompt) / count
        if not link.sig_valid or link.coarse:
            link.sig, link.dev = mp, 0.0
        else:
            link.dev += weight * (abs(mp - link.sig) - link.dev) / 8
            link.sig += weight * (mp - link.sig) / 8
        link.sig_valid = True
        link.cn0 = 16 * np.log2(link.sig ** 2 / (link.dev ** 2 * period)) if link.dev > 0 else np.inf
        agree = link.ind < self.pll_thr
        if agree == link.carrier_lock:
            link.carrier_count = 0
        else:
            link.carrier_count += 1
            if link.carrier_count >= self.lock_count:
                link.carrier_lock = not link.carrier_lock
                link.carrier_count = 0
        if link.state == PULL and link.carrier_lock:
            link.state = TRACK
        elif link.state == TRACK and not link.carrier_lock:
            link.state = PULL
        return {"q": q, "phi": phi, "dphi": dphi, "mp": mp, "cn0": link.cn0}

    def slot(self, number, x, t0):
        """Run a slot of complex samples x from sample time t0 on link number; returns the dumps."""
        link = self.links[number]
        signs = code_signs(link.code).astype(np.float64)
        length = link.code.length
        rate = link.steady_rate(self.aid)
        fcw = link.pll_int
        p_prev, theta = link.at(t0 - 1, self.aid)
        p_first = p_prev + rate
        theta += fcw
        log2t_start = self.period_log2(link.state)
        answers = {}
        dumps = []
        position = 0
        period = 0
        while position < len(x):
            if period >= 2 and (period - 2) in answers:
                rate, fcw, log2t = answers[period - 2]
            else:
                log2t = log2t_start
            count = min(1 << log2t, len(x) - position)
            n = np.arange(count + 1)
            phases = p_first + n * rate
            rep = replica(signs, np.concatenate([[p_prev], phases]) % length, link.k)
            carrier = np.exp(-2j * np.pi * (theta + n[:count] * fcw))
            y = x[position:position + count] * carrier
            sums = (np.dot(y, rep[2:count + 2]), np.dot(y, rep[1:count + 1]), np.dot(y, rep[0:count]))
            p_prev, p_first = phases[count - 1], phases[count]
            theta = theta + count * fcw
            dump = {"time": t0 + position + count, "count": count, "full": count == 1 << log2t}
            elapsed = dump["time"] - link.time
            link.phase, link.cphase, link.time = p_first % length, theta, dump["time"]
            if count >= (1 << log2t) / 2 ** self.min_shift:
                dump.update(self.loop(link, sums, log2t, count, period == 0, elapsed))
                if dump["full"]:
                    answers[period] = (link.rate(self.aid), link.fcw, self.period_log2(link.state))
            else:
                link.angle = None
            link.coarse = False
            dump["phase"] = link.phase
            dump["fcw"] = link.fcw
            dump["state"] = link.state
            dumps.append(dump)
            self.dumps.append(dump)
            position += count
            period += 1
        return dumps


def phase_error(estimate, truth, length):
    """Signed difference of two code phases in chips, wrapped to +-L/2."""
    return (estimate - truth + length / 2.0) % length - length / 2.0
