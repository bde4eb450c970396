#!/usr/bin/env python3
# =============================================================================
# tqm_jump_study.py : phase-jump detector rates on receiver traces
# =============================================================================

import argparse
import ast
import multiprocessing
import pathlib
import sys

import numpy as np
from scipy import signal

import tqm_float_rx as rx

REPORT_WINDOW = 64          # symbols after a jump in which its report counts

# =============================================================================
# Traces
# =============================================================================


def trace_channel(folder, fields, out_dir):
    """Run one channel from a cold start and keep the jump detector inputs."""
    channel = fields["channel"]
    notes = rx.read_notes(folder / f"ch{channel}.txt")
    samples = rx.read_samples(folder / fields["iq"])
    log = {"state": [], "events": [], "jump_trace": []}
    rx.receive(samples, int(fields["qam"]), float(fields["rs_hz"]), float(fields["fs_hz"]),
               float(notes["rolloff"]), acquire=True, log=log)
    trace = log["jump_trace"]
    np.savez(out_dir / f"ch{channel}.npz",
             y=np.array([row[1] for row in trace]),
             decision=np.array([row[2] for row in trace]),
             phase_error=np.array([row[3] for row in trace]),
             active=np.array([row[4] for row in trace]),
             qam=int(fields["qam"]))
    return channel


def jump_list(folder, channel):
    """Jumps of a channel as (symbol, degrees, fraction) from its notes."""
    notes = {}
    for line in (folder / f"ch{channel}.txt").read_text().splitlines():
        if " = " in line:
            key, value = line.split(" = ", 1)
            notes[key] = value
    jumps = [tuple(pair) for pair in np.array(ast.literal_eval(notes.get("phase_jumps", "[]"))).reshape(-1, 2)]
    fractions = [float(value) for value in notes.get("phase_jump_fractions", "").split()]
    fractions = fractions or [0.0] * len(jumps)
    return [(int(k), float(deg), f) for (k, deg), f in zip(jumps, fractions)]


def symbol_lag(decisions, active, symbols):
    """Receiver symbol index minus transmitted symbol index."""
    first = int(np.argmax(active)) + 100
    probe = decisions[first:first + 2048]
    correlation = signal.correlate(symbols, probe, mode="valid", method="fft")
    return first - int(np.argmax(np.abs(correlation)))


# =============================================================================
# Fixed-point rule
# =============================================================================

JUMP_SPAN = 6               # symbols in the energy window
JUMP_ARM_FIXED = 1024
JUMP_FACTOR_FIXED = {16: 28, 32: 36, 64: 36, 128: 29, 256: 29}   # threshold on S in M'/256
JUMP_FLOOR = 256
JUMP_CELL = 1024            # u of an error of one grid unit
JUMP_WATCH_FIXED = 6
JUMP_HOLD_FIXED = 16
JUMP_TURN_FACTOR = 2        # a turn exceeds twice the mean of |x|
JUMP_DIR_ORDERS = (16, 64)  # constellations that are given a direction


def rnd(x, s):
    return (x + (1 << (s - 1))) >> s if s > 0 else x


def sat(x, w):
    return max(-(1 << (w - 1)), min((1 << (w - 1)) - 1, x))


class FixedJump:
    """The specified rule on the slicer's integer error and phase error."""

    def __init__(self, order):
        self.order = order
        self.reset()

    def reset(self):
        self.x = [0] * JUMP_SPAN
        self.u = [0] * JUMP_SPAN
        self.mag = 0
        self.turn = 0
        self.peak = 0
        self.up = False
        self.valid = False
        self.watch = 0
        self.hold = 0
        self.fill = 0

    def pair(self, w, z):
        """Direction from the two largest energies of the window, or None."""
        first = max(range(JUMP_SPAN), key=lambda i: (w[i], -i))
        second = max((i for i in range(JUMP_SPAN) if i != first), key=lambda i: (w[i], -i))
        newer, older = min(first, second), max(first, second)
        limit = JUMP_TURN_FACTOR * self.turn
        if (older == newer + 1 and w[first] < JUMP_CELL and 3 * (w[first] + w[second]) > 2 * sum(w)
                and z[older] * z[newer] < 0 and 256 * abs(z[older]) > limit
                and 256 * abs(z[newer]) > limit and self.order in JUMP_DIR_ORDERS):
            return z[older] > 0
        return None

    def update(self, err, pd):
        """One active symbol; returns None, or +1, -1 or 0 (direction not valid)."""
        x = sat(rnd(pd, 2), 12)
        a, b = sat(rnd(err[0], 2), 12), sat(rnd(err[1], 2), 12)
        u = (a * a + b * b) >> 4
        w = [u] + self.u[:JUMP_SPAN - 1]
        z = [x] + self.x[:JUMP_SPAN - 1]
        total = sum(w)
        self.mag += (256 * self.u[-1] - self.mag) >> 8
        self.turn += (256 * abs(self.x[-1]) - self.turn) >> 8
        self.fill = min(self.fill + 1, JUMP_ARM_FIXED)
        direction = self.pair(w, z)

        report = None
        if (self.watch == 0 and self.hold == 0 and self.fill == JUMP_ARM_FIXED
                and 256 * total > JUMP_FACTOR_FIXED[self.order] * self.mag and total > JUMP_FLOOR):
            self.watch = JUMP_WATCH_FIXED
            self.peak, self.up, self.valid = total, bool(direction), direction is not None
        elif self.watch > 0:
            if total > self.peak:
                self.peak, self.up, self.valid = total, bool(direction), direction is not None
            if self.watch == 1:
                report = (1 if self.up else -1) if self.valid else 0
            self.watch -= 1
        self.hold = JUMP_HOLD_FIXED if report is not None else max(self.hold - 1, 0)

        self.x, self.u = z, w
        return report


def fixed_inputs(y, decision, scale):
    """Slicer error and phase error of the design's scale, 512 per half spacing."""
    level = np.rint(decision * scale)
    error = np.rint(512.0 * (y * scale - level))
    ei, eq = sat(int(error.real), 16), sat(int(error.imag), 16)
    pd = sat(rnd(eq * int(level.real) - ei * int(level.imag), 4), 16)
    return (ei, eq), pd


# =============================================================================
# Replay
# =============================================================================

def replay(trace, rule):
    """Run a detector over a trace; returns the symbols and signs of its reports."""
    slicer = rx.Slicer(int(trace["qam"]))
    order = int(trace["qam"])
    detector = FixedJump(order) if rule == "fixed" else rx.JumpDetector(order)
    reports = []
    for n, active in enumerate(trace["active"]):
        if not active:
            detector.reset()
            continue
        if rule == "fixed":
            report = detector.update(*fixed_inputs(trace["y"][n], trace["decision"][n],
                                                   slicer.scale))
        else:
            report = rx.jump_update(detector, trace["y"][n], trace["decision"][n], slicer.scale)
        if report is not None:
            reports.append((n, report))
    return reports


def score(folder, fields, trace_dir, rule):
    channel = fields["channel"]
    with np.load(trace_dir / f"ch{channel}.npz") as stored:
        trace = {key: stored[key] for key in stored.files}
    active = trace["active"].astype(bool)
    row = {"channel": channel, "qam": int(trace["qam"]), "esn0_db": float(fields["esn0_db"]),
           "jumps": 0, "detected": 0, "given": 0, "right": 0, "alarms": 0,
           "locked": int(active.sum())}
    if not active.any():
        row["never_locked"] = True
        return row
    reports = replay(trace, rule)
    lag = symbol_lag(trace["decision"], active, rx.read_symbols(folder / fields["sym"]))
    matched = set()
    for symbol, degrees, _ in jump_list(folder, channel):
        at = symbol + lag
        if not active[max(at - 1, 0):at + REPORT_WINDOW].all():
            continue
        row["jumps"] += 1
        for index, (n, sign) in enumerate(reports):
            if index not in matched and at <= n <= at + REPORT_WINDOW:
                matched.add(index)
                row["detected"] += 1
                row["given"] += sign != 0
                row["right"] += sign == np.sign(degrees)
                break
    row["alarms"] = len(reports) - len(matched)
    return row


def main():
    parser = argparse.ArgumentParser(description="phase-jump detector study")
    parser.add_argument("command", choices=("trace", "table"))
    parser.add_argument("folders", nargs="+", help="case folders written by tqm_stim.py")
    parser.add_argument("--traces", default="build/jump", help="parent of the trace folders")
    parser.add_argument("--rule", default="fixed", choices=("float", "fixed"),
                        help="the receiver's floating-point rule or the specified fixed-point one")
    parser.add_argument("--min-esn0", type=float, default=0.0, help="channels below are left out")
    parser.add_argument("--jobs", type=int, default=1)
    args = parser.parse_args()

    tasks = []
    for name in args.folders:
        folder = pathlib.Path(name)
        trace_dir = pathlib.Path(args.traces) / folder.name
        trace_dir.mkdir(parents=True, exist_ok=True)
        for fields in rx.read_manifest(folder):
            tasks.append((folder, fields, trace_dir))

    if args.command == "trace":
        with multiprocessing.Pool(args.jobs) as pool:
            pool.starmap(trace_channel, tasks)
        return 0

    totals = {}
    print(f"{'case':<20} {'ch':>2} {'qam':>4} {'Es/N0':>5} {'jumps':>5} {'found':>5} "
          f"{'given':>5} {'right':>5} {'alarms':>6} {'locked':>8}")
    for folder, fields, trace_dir in tasks:
        if float(fields["esn0_db"]) < args.min_esn0:
            continue
        row = score(folder, fields, trace_dir, args.rule)
        print(f"{folder.name:<20} {row['channel']:>2} {row['qam']:>4} {row['esn0_db']:>5.1f} "
              f"{row['jumps']:>5} {row['detected']:>5} {row['given']:>5} {row['right']:>5} "
              f"{row['alarms']:>6} "
              f"{row['locked']:>8}" + ("  never locked" if row.get("never_locked") else ""))
        total = totals.setdefault(row["qam"], dict.fromkeys(("jumps", "detected", "given", "right",
                                                             "alarms", "locked", "unlocked"), 0))
        for key in ("jumps", "detected", "given", "right", "alarms", "locked"):
            total[key] += row[key]
        total["unlocked"] += bool(row.get("never_locked"))
    for qam, total in sorted(totals.items()):
        print(f"{qam}-QAM: {total['detected']} of {total['jumps']} jumps reported, "
              f"{total['given']} with a direction, {total['right']} of them right, "
              f"{total['alarms']} false alarms in "
              f"{total['locked']} locked symbols, {total['unlocked']} channels never locked")
    return 0


if __name__ == "__main__":
    sys.exit(main())
