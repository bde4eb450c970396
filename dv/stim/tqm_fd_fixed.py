#!/usr/bin/env python3
# =============================================================================
# tqm_fd_fixed.py : fixed-point sketch of the gap frequency detector
# =============================================================================

import argparse
import math
import sys

import numpy as np

from tqm_theory import constellation

# =============================================================================
# Constants
# =============================================================================

GAP_MAX    = 4          # longest pair, symbols
LOCK_RUN   = 1024
RING       = {16: 14, 32: 30, 64: 66, 128: 126, 256: 282}
GRID_SCALE = 512        # y per grid unit at the detector input


def rsq_table():
    return [round(2 ** 15 / math.sqrt((1 + (f + 0.5) / 16) * 2 ** h))
            for h in range(2) for f in range(16)]


RSQ = rsq_table()


def constants(order, gap_max=GAP_MAX):
    """Per-constellation constants of the detector, from the constellation."""
    points = constellation(order)
    energy = float(np.mean(np.abs(points) ** 2))
    kept = np.abs(points) ** 2 > RING[order]
    share = float(np.mean(kept))
    pair = float(np.abs(np.mean(points[kept] ** 4)) ** 2) / energy ** 4
    reach = share * (1 - (1 - share) ** gap_max)
    weight = share * sum(share * (1 - share) ** (g - 1) * g for g in range(1, gap_max + 1))
    return {
        "ring": RING[order],
        "threshold": round(RING[order] * 2 ** 24 / energy),
        "gain": round(2048 / (math.pi * pair)),
        "step": math.ceil(math.log2(16 * weight)),
        "lock": round(2 ** 18 * pair * reach),
        "pair": pair,
        "reach": reach,
        "weight": weight,
        "energy": energy,
    }


# =============================================================================
# Operators
# =============================================================================

def asr(x, s):
    return x >> s


def rnd(x, s):
    return (x + (1 << (s - 1))) >> s if s > 0 else x


def sat(x, w):
    return max(-(1 << (w - 1)), min((1 << (w - 1)) - 1, x))


def rsat(x, s, w):
    return sat(rnd(x, s), w)


def msb(x):
    return x.bit_length() - 1 if x > 0 else 0


# =============================================================================
# Detector
# =============================================================================

class FixedGapDetector:
    """Bit-level sketch of the detector rules of the recovery chapter."""

    def __init__(self, order, gap_max=GAP_MAX):
        self.order = order
        self.gap_max = gap_max
        self.k = constants(order, gap_max)
        self.scale = math.sqrt(self.k["energy"]) * GRID_SCALE
        self.strength = 1.0
        self.reset()

    def reset(self):
        self.wlast = (0, 0)
        self.dist = 0
        self.pfreq = 0
        self.pgap = 0
        self.pcoh = 0
        self.power = 1 << 24
        self.gain = RSQ[0]
        self.shift = 15
        self.F = 0
        self.C = 0
        self.N = 0

    @property
    def freq(self):
        return sat(self.F, 16) / 2.0 ** 16

    @property
    def coherence(self):
        # part of the clean value, for the gate of the floating-point aid
        return self.C / (4.0 * self.k["lock"])

    @property
    def run(self):
        return self.N

    def hold(self):
        self.dist = 0

    def update(self, y):
        yi = int(round(y.real * self.scale))
        yq = int(round(y.imag * self.scale))
        k = self.k

        # averages from the pending terms
        error = asr(self.pfreq * k["gain"], 8) - self.pgap * self.F
        F = sat(self.F + asr(error, k["step"]), 24)
        C = self.C - asr(self.C, 10) + self.pcoh
        N = min(self.N + 1, LOCK_RUN) if C > k["lock"] else 0

        # normalization and fourth power
        ui = rsat(self.gain * yi, self.shift, 16)
        uq = rsat(self.gain * yq, self.shift, 16)
        vi = rsat(ui * ui - uq * uq, 12, 16)
        vq = rsat(ui * uq, 11, 16)
        kept = ui * ui + uq * uq >= k["threshold"]
        wi = rsat(vi * vi - vq * vq, 13, 16) if kept else 0
        wq = rsat(vi * vq, 12, 16) if kept else 0

        # pair with the last kept symbol
        pair = kept and 1 <= self.dist <= self.gap_max
        li, lq = self.wlast
        dn = rsat(wq * li - wi * lq, 12, 16) if pair else 0
        cn = rsat(wi * li + wq * lq, 12, 16) if pair else 0
        gap = self.dist if pair else 0
        if kept:
            self.wlast = (wi, wq)
            self.dist = 1
        elif self.dist != 0:
            self.dist = min(self.dist + 1, 7)

        # power and gain of the next symbol
        P = self.power + asr(yi * yi + yq * yq - self.power, 6)
        L = msb(P)
        f = ((P << 4) >> L) - 16 if P > 0 else 0
        self.gain = RSQ[16 * (L % 2) + f]
        self.shift = L // 2 + 3

        self.power = P
        self.pfreq, self.pgap, self.pcoh = dn, gap, cn
        self.F, self.C, self.N = F, C, N
        return N == LOCK_RUN


# =============================================================================
# Command line
# =============================================================================

def main():
    parser = argparse.ArgumentParser(description="fixed-point sketch of the gap detector")
    parser.add_argument("--table", action="store_true", help="print the constant table")
    parser.add_argument("--gap", type=int, default=GAP_MAX, help="longest pair, symbols")
    parser.add_argument("--scale", action="store_true",
                        help="measure the detector scale on clean rotating symbols")
    args = parser.parse_args()
    if args.table:
        print(f"{'M':>4} {'R_f':>4} {'T_f':>9} {'h_f':>4} {'m_f':>4} {'K_f':>7} "
              f"{'P_f':>7} {'Q_f':>7}")
        for order in (16, 32, 64, 128, 256):
            k = constants(order, args.gap)
            print(f"{order:>4} {k['ring']:>4} {k['threshold']:>9} {k['gain']:>4} {k['step']:>4} "
                  f"{k['lock']:>7} {k['pair']:>7.3f} {k['reach']:>7.4f}")
    if args.scale:
        rng = np.random.default_rng(1)
        for order in (16, 32, 64, 128, 256):
            points = constellation(order)
            points = points / np.sqrt(np.mean(np.abs(points) ** 2))
            row = []
            for offset in (-0.02, -0.005, 0.005, 0.02):
                detector = FixedGapDetector(order, args.gap)
                symbols = rng.choice(points, 40000)
                rotation = np.exp(2j * np.pi * offset * np.arange(symbols.size))
                estimates = []
                for n, y in enumerate(symbols * rotation):
                    detector.update(y)
                    if n >= 10000:
                        estimates.append(detector.freq)
                row.append(f"{offset:+.3f}: {np.mean(estimates):+.5f} sd {np.std(estimates):.5f}"
                           f" C/K {detector.C / detector.k['lock']:.2f}")
            print(order, "  ".join(row))
    return 0


if __name__ == "__main__":
    sys.exit(main())
