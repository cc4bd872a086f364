#!/usr/bin/env python3
"""Captures and every expected stage of excision from the bit-exact model."""
import argparse
import sys
from pathlib import Path

import numpy as np

sys.path.insert(0, str(Path(__file__).resolve().parents[2] / "model"))
import xt_excise as xe  # noqa: E402
import xt_model as xm  # noqa: E402


def capture(rng, n, k, p, mode):
    """4-bit capture of 2(P+1)*N*K samples (qi, qq)."""
    total = 2 * (p + 1) * n * k
    if mode == "zeros":
        return np.zeros(total, dtype=np.int64), np.zeros(total, dtype=np.int64)
    if mode == "fullscale":
        return rng.choice([-7, 7], total), rng.choice([-7, 7], total)
    t = np.arange(total)
    noise = 3.0 if mode == "noise" else 1.0
    x = rng.normal(0, noise, total) + 1j * rng.normal(0, noise, total)
    if mode == "carrier":
        # Carrier well above the noise, between bins, plus a weaker one
        x = x + 5.0 * np.exp(2j * np.pi * (rng.uniform(0.05, 0.45) * t + rng.uniform()))
        x = x + 2.0 * np.exp(2j * np.pi * (rng.uniform(-0.45, -0.05) * t + rng.uniform()))
    qi = np.clip(np.floor(x.real + 0.5), -7, 7).astype(np.int64)
    qq = np.clip(np.floor(x.imag + 0.5), -7, 7).astype(np.int64)
    return qi, qq


def skew_times(rng, result, n, k, p):
    """Scale every time frame and move its exponent, as a stand-in engine may, and pack again."""
    qi = np.zeros(2 * (p + 1) * n * k, dtype=np.int64)
    qq = np.zeros(2 * (p + 1) * n * k, dtype=np.int64)
    for i in range(k):
        times = []
        for f in range(xe.frame_count(p)):
            fr = result["frames"][(i, f)]
            yr, yi, ey, ymax = fr["time"]
            # Bring the frame to full scale, so that alignment and scaling reach their limits
            gain = 32767 // max(1, ymax)
            yr, yi = yr * gain, yi * gain
            fr["time"] = (yr, yi, int(np.clip(ey + rng.integers(-20, 21), -128, 127)), ymax * gain)
            times.append(fr["time"])
        pi, pq = xe.pack_phase(times, n, result["G"])
        s = xe.phase_samples(n, k, i, p)
        qi[s] = pi
        qq[s] = pq
    result["words"] = xe.capture_words(qi, qq, n, k, p)


def word(re, im):
    return ((int(re) & 0xFFFF) << 16) | (int(im) & 0xFFFF)


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--out", required=True)
    parser.add_argument("--seed", type=int, required=True)
    args, plusargs = parser.parse_known_args()
    opts = dict(a[1:].split("=", 1) for a in plusargs if a.startswith("+") and "=" in a)
    log2n = int(opts.get("LOG2N", 10))
    log2k = int(opts.get("LOG2K", 0))
    log2p = int(opts.get("LOG2P", 0))
    thr = int(opts.get("THR", "0x60"), 0)
    modes = opts.get("MODE", "carrier").split(",")
    epochs = int(opts.get("EPOCHS", 1))
    skew = opts.get("SKEW", "0") == "1"
    n, k, fold = 1 << log2n, 1 << log2k, 1 << log2p
    per_phase = xe.frame_count(fold)
    if k * fold > 4 or n * k * fold > 16384 or not xe.fits(n, fold):
        sys.exit("N %d K %d P %d is not a legal excision job" % (n, k, fold))
    rng = np.random.default_rng(args.seed)
    out = Path(args.out)
    out.mkdir(parents=True, exist_ok=True)
    print("excision cases: N %d K %d P %d thr 0x%02x modes %s epochs %d seed %d%s"
          % (n, k, fold, thr, ",".join(modes), epochs, args.seed, ", time exponents moved" if skew else ""))

    files = {name: open(out / (name + ".hex"), "w") for name in ["wipe", "window", "spectrum", "kept", "time",
                                                                  "capture"]}
    plan = ["%d %d %d %d %d" % (log2n, log2k, thr, epochs, log2p)]
    for epoch in range(epochs):
        mode = modes[epoch % len(modes)]
        qi, qq = capture(rng, n, k, fold, mode)
        result = xe.excise(qi, qq, n, k, thr, fold)
        if skew:
            skew_times(rng, result, n, k, fold)
        plan.append("%d %d %d" % (result["shift"], result["max_zeroed"], result["G"]))
        for t in range(per_phase * k):
            i, f = t // per_phase, t % per_phase
            fr = result["frames"][(i, f)]
            s = xe.phase_samples(n, k, i, fold)[f * n:f * n + 2 * n]
            di, dq = xm.wipe_samples(qi[s], qq[s], 0, s)
            wr, wi, _ = fr["window"]
            xr, xi, ex, _ = fr["spectrum"]
            kr, ki, _ = fr["kept"]
            yr, yi, ey, _ = fr["time"]
            for b in range(n):
                files["wipe"].write("%08x%08x\n" % (word(di[b + n], dq[b + n]), word(di[b], dq[b])))
                files["window"].write("%08x%08x\n" % (word(wr[b + n], wi[b + n]), word(wr[b], wi[b])))
                files["kept"].write("%08x%08x\n" % (word(kr[b + n], ki[b + n]), word(kr[b], ki[b])))
            for p in range(2 * n):
                files["spectrum"].write("%08x\n" % word(xr[p], xi[p]))
                files["time"].write("%08x\n" % word(yr[p], yi[p]))
            plan.append("%d %d %x %x %x %x %d %d" % (i, f, ex & 0xFF, ey & 0xFF, fr["S"], fr["F"], fr["C"],
                                                       fr["Z"]))
        words = result["words"]
        for lane in range(2):
            for a in range(0x2000):
                files["capture"].write("%08x\n" % int(words[lane][a]))
        print("epoch %d: mode %s shift %d G %d largest zeroed %d, zeroed per frame %s"
              % (epoch, mode, result["shift"], result["G"], result["max_zeroed"],
                 [fr["Z"] for fr in (result["frames"][(t // per_phase, t % per_phase)]
                                     for t in range(per_phase * k))]))
    for handle in files.values():
        handle.close()
    (out / "plan.txt").write_text("\n".join(plan) + "\n")


if __name__ == "__main__":
    main()
