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

JUMP_ARM_FIXED = 1024
JUMP_FACTOR_FIXED = 26
JUMP_FLOOR = 64
JUMP_WATCH_FIXED = 6
JUMP_HOLD_FIXED = 16


def rnd(x, s):
    return (x + (1 << (s - 1))) >> s if s > 0 else x


def sat(x, w):
    return max(-(1 << (w - 1)), min((1 << (w - 1)) - 1, x))


class FixedWindowJump:
    """The window rule on the slicer's integer error and decision."""

    def __init__(self):
        self.reset()

    def reset(self):
        self.e = [(0, 0)] * 6        # e[1] to e[6], narrowed
        self.d = [(0, 0)] * 3        # d[1] to d[3]
        self.total = 0
        self.mag = 0
        self.peak = 0
        self.watch = 0
        self.hold = 0
        self.fill = 0
        self.widest = {"q": 0, "turn": 0, "total": 0, "mag": 0}

    def update(self, err, dec):
        a, b = sat(rnd(err[0], 2), 12), sat(rnd(err[1], 2), 12)
        e = [(a, b)] + self.e
        d = [dec] + self.d
        u0 = rnd(a * a + b * b, 4)
        u6 = rnd(e[6][0] ** 2 + e[6][1] ** 2, 4)
        total = self.total + u0 - u6
        mag = self.mag + ((256 * u6 - self.mag) >> 8)
        fill = min(self.fill + 1, JUMP_ARM_FIXED)
        q = [e[2][k] - e[4][k] - ((e[1][k] - e[5][k]) >> 1) + ((e[0][k] - e[6][k]) >> 2)
             for k in range(2)]
        turn = q[1] * d[3][0] - q[0] * d[3][1]
        for key, value in (("q", max(abs(q[0]), abs(q[1]))), ("turn", abs(turn)),
                           ("total", total), ("mag", mag)):
            self.widest[key] = max(self.widest[key], value)
        report = None
        watch, hold, peak = self.watch, self.hold, self.peak
        if self.watch > 0:
            if abs(turn) > abs(self.peak):
                peak = turn
            watch = self.watch - 1
            if self.watch == 1:
                report = 1 if peak > 0 else -1
                hold = JUMP_HOLD_FIXED
        elif self.hold > 0:
            hold = self.hold - 1
        elif fill == JUMP_ARM_FIXED and 256 * total > JUMP_FACTOR_FIXED * mag and total > JUMP_FLOOR:
            watch = JUMP_WATCH_FIXED
            peak = turn
        self.e, self.d = e[:6], d[:3]
        self.total, self.mag, self.fill = total, mag, fill
        self.watch, self.hold, self.peak = watch, hold, peak
        return report


def fixed_inputs(y, decision, scale):
    """Slicer error and decision of the design's scale, 512 per half spacing."""
    level = np.rint(decision * scale)
    error = np.rint(512.0 * (y * scale - level))
    return ((sat(int(error.real), 16), sat(int(error.imag), 16)),
            (int(level.real), int(level.imag)))


# =============================================================================
# Replay
# =============================================================================

def replay(trace, rule):
    """Run a detector over a trace; returns the symbols and signs of its reports."""
    slicer = rx.Slicer(int(trace["qam"]))
    detector = FixedWindowJump() if rule == "fixed" else rx.jump_detector(rule)
    reports = []
    for n, active in enumerate(trace["active"]):
        if not active:
            detector.reset()
            continue
        if rule == "fixed":
            report = detector.update(*fixed_inputs(trace["y"][n], trace["decision"][n],
                                                   slicer.scale))
        else:
            report = rx.jump_update(detector, trace["phase_error"][n], trace["y"][n],
                                    trace["decision"][n], slicer.scale)
        if report is not None:
            reports.append((n, report))
    return reports


def score(folder, fields, trace_dir, rule):
    channel = fields["channel"]
    with np.load(trace_dir / f"ch{channel}.npz") as stored:
        trace = {key: stored[key] for key in stored.files}
    active = trace["active"].astype(bool)
    row = {"channel": channel, "qam": int(trace["qam"]), "esn0_db": float(fields["esn0_db"]),
           "jumps": 0, "detected": 0, "right": 0, "alarms": 0, "locked": int(active.sum())}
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
                row["right"] += sign == np.sign(degrees)
                break
    row["alarms"] = len(reports) - len(matched)
    return row


def main():
    parser = argparse.ArgumentParser(description="phase-jump detector study")
    parser.add_argument("command", choices=("trace", "table"))
    parser.add_argument("folders", nargs="+", help="case folders written by tqm_stim.py")
    parser.add_argument("--traces", default="build/jump", help="parent of the trace folders")
    parser.add_argument("--rule", default=rx.JUMP_RULE, choices=("burst", "window", "fixed"))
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
          f"{'right':>5} {'alarms':>6} {'locked':>8}")
    for folder, fields, trace_dir in tasks:
        if float(fields["esn0_db"]) < args.min_esn0:
            continue
        row = score(folder, fields, trace_dir, args.rule)
        print(f"{folder.name:<20} {row['channel']:>2} {row['qam']:>4} {row['esn0_db']:>5.1f} "
              f"{row['jumps']:>5} {row['detected']:>5} {row['right']:>5} {row['alarms']:>6} "
              f"{row['locked']:>8}" + ("  never locked" if row.get("never_locked") else ""))
        total = totals.setdefault(row["qam"], dict.fromkeys(("jumps", "detected", "right", "alarms",
                                                             "locked", "unlocked"), 0))
        for key in ("jumps", "detected", "right", "alarms", "locked"):
            total[key] += row[key]
        total["unlocked"] += bool(row.get("never_locked"))
    for qam, total in sorted(totals.items()):
        print(f"{qam}-QAM: {total['detected']} of {total['jumps']} jumps reported, "
              f"{total['right']} with the right direction, {total['alarms']} false alarms in "
              f"{total['locked']} locked symbols, {total['unlocked']} channels never locked")
    return 0


if __name__ == "__main__":
    sys.exit(main())
