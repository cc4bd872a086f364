"""Job queue model: arming order, search grid, slot streams and visit checks"""
import os

import numpy as np

from xt_code import code_signs
from xt_ingress import requantize, slot_starts
from xt_model import Acquisition, bin_order, step_bases, window_start

MASK32 = (1 << 32) - 1


def arming_order(submitted, last_armed=None):
    """Links in the order they are armed when every job is queued before the first ends.

    The first submission is armed at once, because nothing else is queued.
    Each later arming takes the next queued link after the last armed one.
    """
    queued = list(submitted)
    order = []
    current = queued.pop(0) if last_armed is None else None
    if current is not None:
        order.append(current)
    else:
        current = last_armed
    while queued:
        for offset in range(1, 9):
            link = (current + offset) % 8
            if link in queued:
                queued.remove(link)
                order.append(link)
                current = link
                break
    return order


def grid_cells(job, code, cap_time=0):
    """Cells (bin value, step) of a pass in search order."""
    steps = len(step_bases(job, code, window_start(job, code, cap_time)))
    return [(b, s) for b in bin_order(job["bins"]) for s in range(steps)]


def check_visits(grid, activations):
    """Check that the accepted cells of all activations cover the grid exactly once, in order.

    activations is a list of lists of (bin value, step). Returns a list of
    problems, empty when the pass is exact.
    """
    problems = []
    flat = [cell for run in activations for cell in run]
    seen = {}
    for cell in flat:
        seen[cell] = seen.get(cell, 0) + 1
    for cell in grid:
        if seen.get(cell, 0) != 1:
            problems.append("cell %s visited %d times" % (cell, seen.get(cell, 0)))
    for cell in seen:
        if cell not in grid:
            problems.append("cell %s is outside the grid" % (cell,))
    if not problems and flat != grid:
        problems.append("cells visited out of order")
    return problems


class LinkSignal:
    """A code signal on one link in continuous sample time (K = 1)."""

    def __init__(self, code, phase0, bin_value=0, step_fcw=0, amplitude=1.0, carrier_phase=0.7):
        self.code = code
        self.phase0 = phase0
        self.bin_value = bin_value
        self.step_fcw = step_fcw
        self.amplitude = amplitude
        self.carrier_phase = carrier_phase

    def samples(self, times, scale):
        """Complex baseband at the given sample times; code phase phase0 + t chips."""
        t = np.asarray(times, dtype=np.float64)
        signs = code_signs(self.code).astype(np.float64)
        chips = np.mod(np.floor(self.phase0 + t).astype(np.int64), self.code.length)
        fcw = ((self.bin_value * self.step_fcw) & MASK32) / 2.0 ** 32
        if fcw >= 0.5:
            fcw -= 1.0
        carrier = np.exp(1j * (2 * np.pi * fcw * t + self.carrier_phase))
        return scale * self.amplitude * signs[chips] * carrier


class SlotStream:
    """Beats of a stream built slot by slot; the beat index is the sample time."""

    def __init__(self, scale, noise_sigma, seed):
        self.scale = scale
        self.noise_sigma = noise_sigma
        self.rng = np.random.default_rng(seed)
        self.i8 = []
        self.q8 = []
        self.user = []
        self.last = []
        self.slots = []
        self.time = 0
        self.gaps = {}
        self.commands = []

    def _append(self, x, user, last):
        if self.noise_sigma > 0:
            x = x + (self.rng.standard_normal(len(x)) + 1j * self.rng.standard_normal(len(x))) * self.noise_sigma
        self.i8.append(np.clip(np.round(x.real), -128, 127).astype(np.int64))
        self.q8.append(np.clip(np.round(x.imag), -128, 127).astype(np.int64))
        self.user.append(np.asarray(user, dtype=np.int64))
        self.last.append(np.asarray(last, dtype=np.int64))
        self.time += len(x)

    def idle(self, count):
        x = np.zeros(count, dtype=np.complex128)
        self._append(x, np.zeros(count), np.zeros(count))

    def slot(self, link, length, signal=None, with_last=True):
        """A slot of link; with_last=False ends it by the next beat instead of tlast."""
        start = self.time
        t = np.arange(start, start + length)
        x = signal.samples(t, self.scale) if signal is not None else np.zeros(length, dtype=np.complex128)
        last = np.zeros(length)
        if with_last:
            last[-1] = 1
        self._append(x, np.full(length, 8 | link), last)
        self.slots.append((start, link, length))
        return start

    def beats(self, count, user, last=False, signal=None):
        """Raw beats with one tuser value; last sets tlast on the final beat. No slot is listed."""
        t = np.arange(self.time, self.time + count)
        x = signal.samples(t, self.scale) if signal is not None else np.zeros(count, dtype=np.complex128)
        flags = np.zeros(count)
        if last:
            flags[-1] = 1
        self._append(x, np.full(count, user), flags)

    def gap(self, cycles):
        """Cycles with tvalid low before the next beat."""
        self.gaps[self.time] = self.gaps.get(self.time, 0) + cycles

    def command(self, name, arg=0, hold=True):
        """A testbench command at the next beat; with hold the stream waits until it has run."""
        self.commands.append((self.time, int(hold), name, str(arg)))

    def derived_slots(self):
        """Slots (start, link, length) by the slot rule of the sample stream."""
        _, _, user, last = self.arrays()
        active = (user & 8) != 0
        link = user & 7
        starts = np.flatnonzero(slot_starts(active, link, last))
        slots = []
        for start in starts:
            end = start
            while not last[end] and end + 1 < len(user) and active[end + 1] and link[end + 1] == link[start]:
                end += 1
            slots.append((int(start), int(link[start]), int(end - start + 1)))
        return slots

    def arrays(self):
        return (np.concatenate(self.i8), np.concatenate(self.q8), np.concatenate(self.user),
                np.concatenate(self.last))

    def write(self, path):
        i8, q8, user, last = self.arrays()
        with open(path, "w") as handle:
            for i, q, u, t in zip(i8, q8, user, last):
                handle.write("%04x %x %x\n" % (((int(q) & 0xFF) << 8) | (int(i) & 0xFF), int(u), int(t)))

    def write_script(self, folder):
        """Gaps (beat, cycles) and commands (beat, hold, name, argument) of the stream."""
        with open(os.path.join(folder, "gaps.txt"), "w") as handle:
            for beat in sorted(self.gaps):
                handle.write("%d %d\n" % (beat, self.gaps[beat]))
        with open(os.path.join(folder, "commands.txt"), "w") as handle:
            for beat, hold, name, arg in self.commands:
                handle.write("%d %d %s %s\n" % (beat, hold, name, arg))

    def capture(self, cap_time, n, shift):
        """Requantized capture of 4N samples from cap_time."""
        i8, q8, _, _ = self.arrays()
        qi, _ = requantize(i8[cap_time:cap_time + 4 * n], shift)
        qq, _ = requantize(q8[cap_time:cap_time + 4 * n], shift)
        return qi, qq


def expected_result(job, code, qi, qq, cap_time):
    """Bit-exact outcome of one activation that searches the whole pass."""
    acq = Acquisition(job, code, qi, qq, cap_time)
    result = acq.run()
    candidates = sum(1 for c in acq.cells if c["candidate"])
    return {"state": result["state"], "chips": result.get("chips", 0), "frac": result.get("frac", 0),
            "bin": result.get("bin", 0) & 0xFF, "fcw": result.get("fcw", 0),
            "segment": result.get("segment", 0) & 0xFF, "ns": result.get("ns", 0),
            "metric": result.get("metric", 0), "cells": result["visited"], "candidates": candidates}
