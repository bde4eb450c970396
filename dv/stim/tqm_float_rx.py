#!/usr/bin/env python3
# =============================================================================
# tqm_float_rx.py : floating-point reference receiver
# =============================================================================

import argparse
import multiprocessing
import pathlib
import sys

import numpy as np
from scipy import signal

from tqm_fd_fixed import FixedGapDetector
from tqm_stim import rrc_pulse
from tqm_theory import check_ser, constellation, ser

# =============================================================================
# Receiver settings
# =============================================================================

MF_TAPS        = 24
FFE_TAPS       = 16
DFE_TAPS       = 24
MER_WINDOW     = 1024

TIMING_KP      = 4e-3       # timing PI loop, in symbols per unit Gardner error
TIMING_KI      = 4e-6
TIMING_GEAR    = (0.5, 0.25) # proportional and integral factors once LMS starts
AGC_MU         = 2e-4
CMA_MU         = 1e-3
# Reference runs: CMA length, long enough for 256-QAM on the echo models with
# the step geared down as in ACQUIRE
CMA_SYMBOLS    = 12000
PHASE_START    = 3000       # carrier loop starts during CMA
PHASE_KP       = 0.02       # carrier loop, radians per radian of phase error
# The coarse mixer removes the known carrier offset in reference runs, so the
# carrier loop is proportional only. An integrator here wandered off at 256-QAM
# when LMS started from the CMA output.
PHASE_KI       = 0.0
LMS_MU_FFE     = 2e-3
LMS_MU_DFE     = 1e-3
GEAR_SYMBOLS   = 3000       # LMS symbols before the step sizes drop
GEAR_FACTOR    = 0.25
WARMUP_SYMBOLS = 15000      # symbols ignored by MER and SER
LOSS_DB        = 0.5        # SER check allowance for adaptation noise

# =============================================================================
# Acquisition settings
# =============================================================================

LOCK_MER       = {16: 15.0, 32: 18.0, 64: 21.0, 128: 24.0, 256: 27.0}
SAVE_MARGIN    = 2.0        # dB above the lock MER
LOSS_MARGIN    = 3.0        # dB below the lock MER
SWEEP_STEP     = 0.04       # cycles per symbol
SWEEP_RANGE    = 0.16
DWELL          = 8192       # symbols per position without detector lock
FD_AVERAGE     = 16
FD_COHERENCE   = 1024
FD_RUN         = 1024
FD_LOCK_LEVEL  = 0.25       # coherence lock level, part of the clean value
FLL_SHIFT      = {16: 10, 32: 12, 64: 10, 128: 14, 256: 10}
FLL_GATE       = 0.75       # coherence, part of the clean value, that ends the aid
REDUCED_RING   = {16: 14.0, 32: 30.0, 64: 86.0, 128: 158.0, 256: 282.0}
ACQUIRE_WT     = 0.015      # carrier loop natural frequency w_n T per state
TRACK_WT       = 0.015
LOCKED_WT      = 0.03       # also WARM
SLOPE_AVERAGE  = 64
ACQUIRE_MIN    = 2048       # ACQUIRE symbols before the hand-over
HANDOVER_MARGIN = 3.0       # dB below the lock MER for the hand-over
CMA_GEAR       = 0.25       # CMA step factor from CMA_GEAR_SYMBOLS of ACQUIRE on
CMA_GEAR_SYMBOLS = 4096
TRACK_TIMEOUT  = 8192
WARM_TIMEOUT   = 8192
WARM_FD        = 512        # WARM symbols on the reduced detector before DD
ERR_SHORT      = 32
POWER_SHORT    = 4
POWER_LONG     = 256
IMPULSE_RATIO  = 8.0
LOSS_RATIO     = 1.0 / 16.0
ARM_SYMBOLS    = 1024       # AGC settling before impulse detection is armed
HANGOVER       = 48
FREEZE_MAX     = 1024
BAND_AVERAGE   = 256
BAND_WINDOW    = np.radians(22.5)   # half the distance to the quarter-turn alias
JUMP_SPAN      = 6          # symbols in the error energy window
JUMP_ARM       = 1024
JUMP_AVERAGE   = 256
JUMP_FACTOR    = {16: 28.0, 32: 36.0, 64: 36.0, 128: 29.0, 256: 29.0}   # six symbols against one
JUMP_FLOOR     = 0.25       # window energy, squared half spacings
JUMP_WATCH     = 6
JUMP_HOLD      = 16
JUMP_TURN      = 2.0        # a turn exceeds twice the mean of |turn|
JUMP_CELL      = 1.0        # largest pair energy that leaves a point in its cell
JUMP_DIR_ORDERS = (16, 64)  # constellations that are given a direction

# =============================================================================
# Equalizer presets
# =============================================================================

# Offload shift by symbol rate
OFFLOAD_SHIFT  = {1.0e6: 14, 7.0e6: 16}

# Cold-start FFE main tap in T/2 samples from the newest, DFE tap limit under
# CMA in 1/256 per component, and the DFE CMA step shift, so that the DFE step
# is 2^-(shift+14) in grid units with the CMA error scale. A row applies from
# its symbol rate up to the next row, as in the design's programming.
RATE_PRESET = {
    16:  ((0.0, 10, 32, 4),  (2.5e6, 4, 32, 4)),
    32:  ((0.0, 10, 32, 6),  (2.5e6, 4, 32, 6)),
    64:  ((0.0, 10, 32, 8),  (2.5e6, 4, 32, 8)),
    128: ((0.0, 10, 32, 10), (2.5e6, 4, 32, 10)),
    256: ((0.0, 10, 32, 14), (2.5e6, 12, 32, 16)),
}

# limit of the soft DFE line, the largest point radius in 1/16 grid unit
LINE_LIMIT     = {16: 68, 32: 93, 64: 158, 128: 209, 256: 339}

# =============================================================================
# Carrier detector, aid and offload
# =============================================================================

# Selected with --fd: "pair" is the detector on consecutive outer symbols,
# "gap" pairs each outer symbol with the last one up to CARRIER["gap"] symbols
# back, and "fixed" is the fixed-point sketch of the gap detector.
CARRIER = {
    "fd": "pair",
    "gap": 4,
    "fd_step": 16.0,        # gap detector, symbols per unit of gap weight
    "aid_shift": None,      # aid shift per constellation, None keeps FLL_SHIFT
    "rate_shift": None,     # frequency-rate term, None leaves it out
    "track_rate_shift": None,
    "rate_loop": False,
    "lock_level": FD_LOCK_LEVEL,
    "gate": FLL_GATE,
    "coherence": FD_COHERENCE,
    "offload": True,
    "sweep": True,
    # points kept by the gap detector, mag2 in grid units from low to high
    "band": {16: (14.0, 1e9), 32: (30.0, 1e9), 64: (66.0, 1e9), 128: (126.0, 1e9),
             256: (282.0, 1e9)},
}


# =============================================================================
# Case folder
# =============================================================================

def read_manifest(folder):
    channels = []
    for line in (folder / "manifest.txt").read_text().splitlines():
        words = line.split()
        if not words or words[0] != "channel":
            continue
        fields = dict(zip(words[2::2], words[3::2]))
        fields["channel"] = int(words[1])
        channels.append(fields)
    return channels


def read_notes(path):
    notes = {}
    for line in path.read_text().splitlines():
        if "=" in line:
            key, value = line.split("=", 1)
            notes[key.strip()] = value.strip()
    return notes


def read_samples(path):
    raw = np.fromfile(path, dtype="<i2").astype(float).reshape(-1, 2)
    return raw[:, 0] + 1j * raw[:, 1]


def read_symbols(path):
    raw = np.loadtxt(path, dtype=int, ndmin=2)
    return raw[:, 0] + 1j * raw[:, 1]


# =============================================================================
# Slicer
# =============================================================================

class Slicer:
    """Hard decisions on the constellation scaled to unit mean energy."""

    def __init__(self, order):
        points = constellation(order)
        self.scale = np.sqrt(np.mean(np.abs(points) ** 2))
        self.points = points / self.scale
        self.limit = float(np.max(points.real))
        self.cross = order in (32, 128)
        self.r2 = float(np.mean(np.abs(self.points) ** 4) / np.mean(np.abs(self.points) ** 2))
        self.valid = set(complex(point) for point in points)

    def __call__(self, y):
        level = y * self.scale
        i = min(max(2.0 * np.floor(level.real / 2.0) + 1.0, -self.limit), self.limit)
        q = min(max(2.0 * np.floor(level.imag / 2.0) + 1.0, -self.limit), self.limit)
        if self.cross and complex(i, q) not in self.valid:
            return complex(self.points[np.argmin(np.abs(self.points - y))])
        return complex(i, q) / self.scale


# =============================================================================
# Receiver
# =============================================================================

def farrow(window, mu):
    """Cubic Lagrange interpolation between window[1] and window[2]."""
    c0 = -mu * (mu - 1.0) * (mu - 2.0) / 6.0
    c1 = (mu + 1.0) * (mu - 1.0) * (mu - 2.0) / 2.0
    c2 = -(mu + 1.0) * mu * (mu - 2.0) / 2.0
    c3 = (mu + 1.0) * mu * (mu - 1.0) / 6.0
    return c0 * window[0] + c1 * window[1] + c2 * window[2] + c3 * window[3]


class DelayLine:
    """Tapped delay line, newest sample last, kept twice to avoid copies."""

    def __init__(self, length):
        self.length = length
        self.buffer = np.zeros(2 * length, dtype=complex)
        self.head = 0

    def push(self, value):
        self.buffer[self.head] = value
        self.buffer[self.head + self.length] = value
        self.head = (self.head + 1) % self.length

    def view(self):
        return self.buffer[self.head:self.head + self.length]


def loop_gains(wt, zeta=0.707):
    """Proportional and integral gains of the carrier loop for w_n T."""
    kp = 1.0 - np.exp(-2.0 * zeta * wt)
    ki = 1.0 + np.exp(-2.0 * zeta * wt) - 2.0 * np.exp(-zeta * wt) * np.cos(wt * np.sqrt(1.0 - zeta ** 2))
    return kp, ki


class FrequencyDetector:
    """Fourth-power detector on consecutive outer points, with coherence lock."""

    def __init__(self, slicer, order):
        ring = {16: 14.0, 32: 30.0, 64: 66.0, 128: 126.0, 256: 282.0}[order]
        points = slicer.points
        outer = np.abs(points) ** 2 * slicer.scale ** 2 > ring
        self.ring = ring / slicer.scale ** 2
        self.strength = float(np.abs(np.sum(points[outer] ** 4) / points.size) ** 2)
        self.reset()

    def reset(self):
        self.previous = 0.0
        self.freq = 0.0
        self.coherence = 0.0
        self.run = 0

    def update(self, y):
        w = y ** 4 if abs(y) ** 2 > self.ring else 0.0
        product = w * np.conj(self.previous)
        self.previous = w
        detector = product.imag / (8.0 * np.pi * self.strength)
        self.freq += (detector - self.freq) / FD_AVERAGE
        self.coherence += (product.real - self.coherence) / FD_COHERENCE
        self.run = min(self.run + 1, FD_RUN) if self.coherence > self.strength * FD_LOCK_LEVEL else 0
        return self.run == FD_RUN


class GapFrequencyDetector:
    """Fourth-power detector on each outer symbol and the last one before it.

    A pair d symbols apart turns by 4 d times the carrier rotation, so the
    estimate F is moved by the product less d F, which weights each pair by
    its gap. Pairs more than `gap` symbols apart are dropped, because their
    phase wraps within the +-2% that the sweep leaves.
    """

    def __init__(self, slicer, order, gap):
        low, high = CARRIER["band"][order]
        points = slicer.points
        level = np.abs(points) ** 2 * slicer.scale ** 2
        outer = (level > low) & (level < high)
        self.low = low / slicer.scale ** 2
        self.high = high / slicer.scale ** 2
        share = float(np.mean(outer))
        # line strength of one pair, and pair rate per symbol
        self.pair = float(np.abs(np.mean(points[outer] ** 4)) ** 2)
        self.gap = gap
        probability = share * (1.0 - share) ** np.arange(gap)
        self.rate = float(share * np.sum(probability))
        mean_weight = float(share * np.sum(probability * np.arange(1, gap + 1)))
        self.step = 1.0 / (CARRIER["fd_step"] * mean_weight)
        self.strength = 1.0
        self.reset()

    def reset(self):
        self.previous = 0.0
        self.distance = 0
        self.freq = 0.0
        self.coherence = 0.0
        self.run = 0

    def hold(self):
        # no pair spans a freeze
        self.distance = self.gap + 1
        self.previous = 0.0

    def update(self, y):
        self.distance += 1
        correlation = 0.0
        if self.low < abs(y) ** 2 < self.high:
            w = y ** 4
            if self.distance <= self.gap and self.previous != 0.0:
                product = w * np.conj(self.previous) / self.pair
                detector = product.imag / (8.0 * np.pi)
                self.freq += self.step * (detector - self.distance * self.freq)
                correlation = product.real / self.rate
            self.previous = w
            self.distance = 0
        self.coherence += (correlation - self.coherence) / CARRIER["coherence"]
        self.run = min(self.run + 1, FD_RUN) if self.coherence > CARRIER["lock_level"] else 0
        return self.run == FD_RUN


def handover_margin(order):
    return CARRIER.get("handover", {}).get(order, HANDOVER_MARGIN)


def make_frequency_detector(slicer, order):
    if CARRIER["fd"] == "gap":
        return GapFrequencyDetector(slicer, order, CARRIER["gap"])
    if CARRIER["fd"] == "fixed":
        return FixedGapDetector(order, CARRIER["gap"])
    return FrequencyDetector(slicer, order)


def frequency_aid(fd, order, state, rate, loop_step):
    """Aid of ACQUIRE and the frequency-rate term; returns the integrator step,
    the new rate and the rate step of the coarse frequency (cycles per symbol).

    The rate term integrates the detector while the aid is on, and the
    integral step of the carrier loop (radians per symbol) after it or
    throughout with rate_loop set. It feeds the coarse mixer, so that a
    frequency ramp is followed without lag.
    """
    shift = FLL_SHIFT[order] if CARRIER["aid_shift"] is None else CARRIER["aid_shift"][order]
    step = 0.0
    aid = state == "ACQUIRE" and fd.coherence < CARRIER["gate"] * fd.strength
    if aid:
        step = 2.0 * np.pi * fd.freq / 2.0 ** shift
    if CARRIER["rate_shift"] is None:
        return step, 0.0, 0.0
    if aid and not CARRIER.get("rate_loop"):
        rate += fd.freq / 2.0 ** CARRIER["rate_shift"]
    elif state in ("ACQUIRE", "TRACK") and CARRIER["track_rate_shift"] is not None:
        rate += loop_step / (2.0 * np.pi) / 2.0 ** CARRIER["track_rate_shift"]
    elif state not in ("ACQUIRE", "TRACK", "LOCKED", "WARM"):
        rate = 0.0
    return step, rate, rate


class Sweep:
    """Coarse frequency positions 0, +s, -s, +2s, -2s and so on."""

    def __init__(self):
        self.skip = set()
        self.position = 0
        self.count = 0
        self.passed = False
        self.seen = False
        self.good = False

    def offset(self, position=None):
        if not CARRIER["sweep"]:
            return 0.0
        p = self.position if position is None else position
        return SWEEP_STEP * ((p + 1) // 2 if p % 2 else -(p // 2))

    def advance(self):
        if self.seen and not self.good:
            self.skip.add(self.position)
        candidate = self.position + 1
        if candidate > 31 or abs(self.offset(candidate)) > SWEEP_RANGE + 1e-12:
            candidate = 0
        self.passed = candidate in self.skip
        self.skip.discard(candidate)
        self.position = candidate
        self.count = 0
        self.seen = False
        self.good = False

    def update(self, state, fd_lock):
        if state == "LOCKED":
            self.good = True
        if state == "ACQUIRE":
            self.seen |= fd_lock
            self.count += 1 if fd_lock else 2
        if state == "COLD" or self.passed:
            self.advance()

    def expired(self):
        return CARRIER["sweep"] and self.count >= 2 * DWELL


class JumpDetector:
    """Six-symbol error energy, with the direction from a pair of opposite turns.

    The two largest energies of the window must lie on adjacent symbols whose
    turns against their decisions have opposite signs: the older symbol is
    turned forward in the old frame, the newer one backward in the new frame.
    Errors and decisions are in units of half the point spacing.
    """

    def __init__(self, order):
        self.order = order
        self.reset()

    def reset(self):
        self.u = [0.0] * JUMP_SPAN
        self.turns = [0.0] * JUMP_SPAN
        self.magnitude = 0.0
        self.turn_mean = 0.0
        self.peak = 0.0
        self.direction = 0
        self.watch = 0
        self.hold = 0
        self.fill = 0

    def pair(self, u, turns):
        first = max(range(JUMP_SPAN), key=lambda i: (u[i], -i))
        second = max((i for i in range(JUMP_SPAN) if i != first), key=lambda i: (u[i], -i))
        newer, older = min(first, second), max(first, second)
        limit = JUMP_TURN * self.turn_mean
        if (older == newer + 1 and u[first] < JUMP_CELL and 3.0 * (u[first] + u[second]) > 2.0 * sum(u)
                and turns[older] * turns[newer] < 0.0 and abs(turns[older]) > limit
                and abs(turns[newer]) > limit and self.order in JUMP_DIR_ORDERS):
            return 1 if turns[older] > 0.0 else -1
        return 0

    def update(self, error, decision):
        """One locked symbol; returns None, or +1, -1 or 0 for a jump without a direction."""
        u = [abs(error) ** 2] + self.u[:-1]
        turns = [(error * decision.conjugate()).imag] + self.turns[:-1]
        total = sum(u)
        self.magnitude += (self.u[-1] - self.magnitude) / JUMP_AVERAGE
        self.turn_mean += (abs(self.turns[-1]) - self.turn_mean) / JUMP_AVERAGE
        self.fill = min(self.fill + 1, JUMP_ARM)
        direction = self.pair(u, turns)
        report = None
        if self.watch > 0:
            if total > self.peak:
                self.peak, self.direction = total, direction
            self.watch -= 1
            if self.watch == 0:
                report = self.direction
                self.hold = JUMP_HOLD
        elif self.hold > 0:
            self.hold -= 1
        elif (self.fill == JUMP_ARM and total > JUMP_FACTOR[self.order] * self.magnitude
              and total > JUMP_FLOOR):
            self.watch = JUMP_WATCH
            self.peak, self.direction = total, direction
        self.u, self.turns = u, turns
        return report


def jump_update(detector, y, decision, scale):
    return detector.update((y - decision) * scale, decision * scale)


def jump_trace_add(trace, symbol, y, decision, phase_error, active):
    """One symbol of the jump detector's inputs, for the jump study."""
    trace.append((symbol, y, decision, phase_error, active))


def rate_preset(table, rs):
    return table[min(table, key=lambda rate: abs(np.log(rate / rs)))]


def equalizer_preset(order, rs):
    """Main tap, DFE limit and DFE CMA shift of the row that covers rs."""
    return [row for row in RATE_PRESET[order] if row[0] <= rs][-1][1:]


def receive(samples, order, rs, fs, rolloff, carrier_hz=0.0, acquire=False, log=None):
    """Demodulate one channel; returns soft symbols and decisions on the odd grid.

    With acquire set, the carrier is found by the sweep and the frequency
    detector under the lock sequencer, and log receives the per-symbol state
    and the events.
    """
    samples = samples * np.exp(-2j * np.pi * carrier_hz * np.arange(samples.size) / fs)
    samples = samples / np.sqrt(np.mean(np.abs(samples) ** 2))

    slicer = Slicer(order)
    half_step = fs / (2.0 * rs)
    mf = rrc_pulse((np.arange(MF_TAPS) - (MF_TAPS - 1) / 2.0) / 2.0, rolloff)
    mf = mf / np.sqrt(np.sum(mf ** 2))

    mf_line = DelayLine(MF_TAPS)
    ffe_line = DelayLine(FFE_TAPS)
    dfe_line = DelayLine(DFE_TAPS)
    preset_tap, preset_limit, preset_shift = equalizer_preset(order, rs)
    main_tap = FFE_TAPS - 1 - preset_tap
    offload_shift = rate_preset(OFFLOAD_SHIFT, rs)
    ffe = np.zeros(FFE_TAPS, dtype=complex)
    ffe[main_tap] = 1.0
    dfe = np.zeros(DFE_TAPS, dtype=complex)

    # DFE limits and CMA step in the receiver's unit-power scale
    line_limit = LINE_LIMIT[order] / 16.0 / slicer.scale
    dfe_limit = preset_limit / 256.0
    dfe_cma_mu = 2.0 ** -(preset_shift + 14) * slicer.scale ** 4

    timing_kp, timing_ki = TIMING_KP, TIMING_KI
    time = 2.0
    timing_integral = 0.0
    gain = 1.0
    theta = 0.0
    phase_integral = 0.0
    previous_on = 0.0
    mu_ffe, mu_dfe = LMS_MU_FFE, LMS_MU_DFE

    # acquisition state
    lock_mer = LOCK_MER[order]
    save_mer = lock_mer + SAVE_MARGIN
    loss_err = 10.0 ** (-(lock_mer - LOSS_MARGIN) / 10.0)
    acquire_wt = CARRIER.get("acquire_wt", {}).get(order, ACQUIRE_WT)
    gains = {"ACQUIRE": loop_gains(acquire_wt), "TRACK": loop_gains(TRACK_WT)}
    locked_gains = loop_gains(LOCKED_WT)
    fd = make_frequency_detector(slicer, order)
    rate = 0.0              # frequency-rate term, cycles per symbol squared
    sweep = Sweep()
    jump = JumpDetector(order)
    outer_ring = REDUCED_RING[order] / slicer.scale ** 2
    # the reduced detector matches the mean DD slope taken over all points
    outer = np.abs(slicer.points) ** 2 > outer_ring
    reduced_gain = 1.0 / np.mean(outer * (np.abs(slicer.points.real) + np.abs(slicer.points.imag)))
    state = "OFF"
    timer = 0
    coarse = 0.0            # coarse frequency without the sweep, cycles per symbol
    mixer_phase = 0.0       # cycles, at input sample mixer_index
    mixer_index = 0
    err_short = 1.0
    power_short = power_long = 0.0
    armed = 0
    hangover = frozen = 0
    band_corr = 0j
    previous_raw_on = 0j
    window_signal = window_error = 0.0
    saved = None
    mer_db = 0.0
    slope = 0.0             # third integrator, radians per symbol squared

    soft = []
    decisions = []
    last = samples.size - 3
    symbol = 0
    while True:
        # interpolator and matched filter, mid then on-time sample
        outputs = []
        raw = []
        cycles_per_sample = (coarse + sweep.offset()) / (2.0 * half_step)
        for _ in range(2):
            base = int(time)
            if base + 2 > last:
                break
            window = samples[base - 1:base + 3]
            if acquire:
                # coarse mixer on the input sample index
                mixer_phase += cycles_per_sample * (base - mixer_index)
                mixer_index = base
                offsets = np.arange(-1, 3)
                window = window * np.exp(-2j * np.pi * (mixer_phase + cycles_per_sample * offsets))
            mf_line.push(farrow(window, time - base))
            raw.append(mf_line.view()[-1])
            outputs.append(gain * complex(np.dot(mf, mf_line.view())))
            time += half_step
        if len(outputs) < 2:
            break
        mid, on = outputs

        if acquire:
            # sequencer inputs of the symbol
            power = 0.5 * (abs(raw[0]) ** 2 + abs(raw[1]) ** 2)
            power_short += (power - power_short) / POWER_SHORT
            impulse = armed >= ARM_SYMBOLS and power_short > IMPULSE_RATIO * power_long
            loss = armed >= ARM_SYMBOLS and power_short < LOSS_RATIO * power_long
            impulse_start = impulse and hangover == 0
            if impulse:
                hangover = HANGOVER
            elif hangover > 0:
                hangover -= 1
            freeze = hangover > 0
            if freeze and frozen >= FREEZE_MAX:
                # A level step would hold the freeze for good, so end it and
                # take the new level as the long average.
                freeze = False
                hangover = 0
                power_long = power_short
            if not freeze:
                power_long += (power - power_long) / POWER_LONG
                product = raw[0] * np.conj(previous_raw_on) - raw[1] * np.conj(raw[0])
                band_corr += (product - band_corr) / BAND_AVERAGE
            previous_raw_on = raw[1]
            frozen = frozen + 1 if freeze else 0
            armed += 1
        else:
            freeze = False

        # Gardner detector and timing loop
        error = ((previous_on - on) * mid.conjugate()).real
        previous_on = on
        if not freeze:
            timing_integral += timing_ki * error
        time += 2.0 * half_step * ((0.0 if freeze else timing_kp * error) + timing_integral)

        # AGC on the matched-filter output
        if not freeze:
            gain += AGC_MU * gain * (1.0 - abs(on) ** 2)

        # FFE and DFE ahead of the derotator
        ffe_line.push(mid)
        ffe_line.push(on)
        line = ffe_line.view()
        rotor = complex(np.cos(theta), -np.sin(theta))
        if acquire:
            lms = state in ("TRACK", "LOCKED") or (state == "WARM" and timer >= WARM_FD)
            feedback = state in ("ACQUIRE", "TRACK", "LOCKED", "WARM")
            cma = state == "ACQUIRE"
            decision_directed = lms
            if state == "TRACK" and timer == GEAR_SYMBOLS:
                mu_ffe *= GEAR_FACTOR
                mu_dfe *= GEAR_FACTOR
        else:
            tracking = symbol >= PHASE_START
            lms = symbol >= CMA_SYMBOLS
            feedback = True
            if symbol == PHASE_START:
                theta = initial_phase(np.array(soft[-PHASE_START // 2:]), slicer)
                rotor = complex(np.cos(theta), -np.sin(theta))
            if symbol == CMA_SYMBOLS:
                timing_kp *= TIMING_GEAR[0]
                timing_ki *= TIMING_GEAR[1]
            if symbol == CMA_SYMBOLS + GEAR_SYMBOLS:
                mu_ffe *= GEAR_FACTOR
                mu_dfe *= GEAR_FACTOR
        back = dfe_line.view()
        z = complex(np.dot(ffe, line)) + (complex(np.dot(dfe, back)) if feedback else 0.0)
        y = z * rotor
        decision = slicer(y)

        if acquire:
            # carrier loop: reduced detector with the frequency detector, or DD
            if decision_directed:
                phase_error = (y * decision.conjugate()).imag
            elif abs(y) ** 2 > outer_ring:
                phase_error = reduced_gain * (y.imag * np.sign(y.real) - y.real * np.sign(y.imag))
            else:
                phase_error = 0.0
            kp, ki = gains.get(state, locked_gains)
            fd_lock = False
            if state == "ACQUIRE":
                if freeze:
                    fd_lock = fd.run == FD_RUN
                    if hasattr(fd, "hold"):
                        fd.hold()
                else:
                    fd_lock = fd.update(y)
            if state in ("OFF", "COLD"):
                pass
            elif freeze:
                if decision_directed:
                    phase_integral += slope
                coarse += rate
                theta += phase_integral
            else:
                delta = phase_integral / 2.0 ** offload_shift if CARRIER["offload"] else 0.0
                phase_integral -= delta
                coarse += delta / (2.0 * np.pi)
                # The detector frequency is too noisy at 128 and 256 to hand
                # over on, so the reduced loop alone settles once the
                # coherence is close to its clean value.
                aid_step, rate, coarse_step = frequency_aid(fd, order, state, rate,
                                                            ki * phase_error)
                phase_integral += aid_step
                coarse += coarse_step
                step = ki * phase_error
                if decision_directed and state != "TRACK":
                    # The slope feedback makes the loop third order, to
                    # follow residual FM. It is left out in TRACK, because
                    # a third-order loop turns unstable at the low DD gain
                    # of an unconverged equalizer.
                    step += slope
                    slope += ki * phase_error / SLOPE_AVERAGE
                else:
                    slope = 0.0
                phase_integral += step
                theta += kp * phase_error + phase_integral
            jump_report = None
            if state == "LOCKED" and not freeze:
                jump_report = jump_update(jump, y, decision, slicer.scale)
            if log is not None and "jump_trace" in log:
                jump_trace_add(log["jump_trace"], symbol, y, decision, phase_error,
                               state == "LOCKED" and not freeze)
            if state != "LOCKED":
                jump.reset()
        else:
            # decision-directed carrier loop, also during the second half of CMA
            if tracking:
                phase_error = (y * decision.conjugate()).imag / abs(decision) ** 2
                phase_integral += PHASE_KI * phase_error
                theta += PHASE_KP * phase_error + phase_integral

        # LMS on the slicer error turned back, CMA on z
        error = (y - decision) * rotor.conjugate()
        if freeze:
            pass
        elif lms:
            ffe -= mu_ffe * error * line.conjugate()
            if feedback:
                dfe -= mu_dfe * error * back.conjugate()
        elif not acquire or cma:
            cma_time = timer if acquire else symbol
            gear = CMA_GEAR if cma_time >= CMA_GEAR_SYMBOLS else 1.0
            cma_error = z * (abs(z) ** 2 - slicer.r2)
            ffe -= gear * CMA_MU * cma_error * line.conjugate()
            if feedback:
                dfe -= gear * dfe_cma_mu * cma_error * back.conjugate()
                dfe = (np.clip(dfe.real, -dfe_limit, dfe_limit)
                       + 1j * np.clip(dfe.imag, -dfe_limit, dfe_limit))

        # DFE line: the decision turned back under LMS, else z held to the outer radius
        if lms:
            dfe_line.push(z - error)
        else:
            dfe_line.push(complex(np.clip(z.real, -line_limit, line_limit),
                                  np.clip(z.imag, -line_limit, line_limit)))

        if acquire:
            # short error, MER window and the sequencer
            err_short += (abs(y - decision) ** 2 - err_short) / ERR_SHORT
            window_signal += abs(decision) ** 2
            window_error += abs(y - decision) ** 2
            mer_new = (symbol + 1) % MER_WINDOW == 0
            if mer_new:
                mer_db = 10.0 * np.log10(window_signal / max(window_error, 1e-30))
                window_signal = window_error = 0.0
            # lag-T/2 correlation ahead of the matched filter turned back by pi I1
            band_turn = band_corr * np.exp(-0.5j * phase_integral)
            band_ok = band_corr == 0 or abs(np.angle(band_turn)) <= BAND_WINDOW
            locked_now = mer_new and mer_db >= lock_mer
            event = "impulse" if impulse_start else None
            timer += 1
            previous = state
            deciding = locked_now and (state == "TRACK" or
                                       (state == "WARM" and timer >= WARM_FD + MER_WINDOW))
            if log is not None and deciding:
                fine = phase_integral / (2.0 * np.pi)
                log.setdefault("decisions", []).append(
                    (symbol, state, round(float(mer_db), 2), float(np.angle(band_corr) / np.pi), fine,
                     abs(band_corr) / max(power_long, 1e-30), bool(band_ok), coarse + sweep.offset() + fine))
            if state in ("OFF", "COLD"):
                state = "ACQUIRE"
            elif state == "ACQUIRE":
                if fd_lock and timer >= ACQUIRE_MIN and mer_db >= lock_mer - handover_margin(order):
                    state = "TRACK"
                elif sweep.expired():
                    # the loop frequency of this position must not carry over
                    state = "COLD"
            elif state == "TRACK":
                if locked_now and band_ok:
                    state = "LOCKED"
                elif locked_now or timer >= TRACK_TIMEOUT:
                    state = "COLD"
            elif state == "LOCKED":
                if err_short > loss_err or loss:
                    state = "WARM" if saved is not None else "COLD"
                    event = "loss"
                elif mer_new and mer_db >= save_mer and not freeze:
                    saved = (ffe.copy(), dfe.copy(), phase_integral, coarse)
                if jump_report is not None:
                    event = {1: "jump+", -1: "jump-", 0: "jump?"}[jump_report]
            elif state == "WARM":
                if locked_now and timer >= WARM_FD + MER_WINDOW and band_ok:
                    state = "LOCKED"
                elif timer >= WARM_TIMEOUT:
                    state = "COLD"
            sweep.update(previous, fd_lock)
            if state != previous:
                timer = 0
                event = event or state.lower()
                mu_ffe, mu_dfe = LMS_MU_FFE, LMS_MU_DFE
                if state == "TRACK":
                    timing_kp, timing_ki = TIMING_KP * TIMING_GEAR[0], TIMING_KI * TIMING_GEAR[1]
                if state == "COLD":
                    # context init; the sweep keeps its position
                    ffe[:] = 0.0
                    ffe[main_tap] = 1.0
                    dfe[:] = 0.0
                    dfe_line = DelayLine(DFE_TAPS)
                    timing_kp, timing_ki = TIMING_KP, TIMING_KI
                    timing_integral = 0.0
                    gain = 1.0
                    theta = phase_integral = coarse = slope = rate = 0.0
                    fd.reset()
                    saved = None
                    armed = hangover = frozen = 0
                    band_corr = previous_raw_on = 0j
                if state == "WARM":
                    ffe[:], dfe[:], phase_integral, coarse = saved[0], saved[1], saved[2], saved[3]
                    mu_ffe, mu_dfe = LMS_MU_FFE * GEAR_FACTOR, LMS_MU_DFE * GEAR_FACTOR
                if state == "LOCKED":
                    mu_ffe, mu_dfe = LMS_MU_FFE * GEAR_FACTOR, LMS_MU_DFE * GEAR_FACTOR
                if state == "ACQUIRE":
                    fd.reset()
            if log is not None:
                carrier_freq = coarse + sweep.offset() + phase_integral / (2.0 * np.pi)
                log["state"].append(state)
                log.setdefault("freq", []).append(carrier_freq)
                if event is not None:
                    log["events"].append((symbol, event, round(float(mer_db), 2),
                                          round(carrier_freq, 5)))

        soft.append(y)
        decisions.append(decision)
        symbol += 1

    return np.array(soft) * slicer.scale, np.rint(np.array(decisions) * slicer.scale)


def initial_phase(z, slicer):
    """Carrier phase of the CMA output from its fourth power."""
    reference = np.mean(slicer.points ** 4)
    estimate = np.mean(z ** 4) / reference
    return float(np.angle(estimate) / 4.0)


# =============================================================================
# Measurements
# =============================================================================

def mer_windows(soft, decisions, start):
    values = []
    for first in range(start, soft.size - MER_WINDOW + 1, MER_WINDOW):
        part = slice(first, first + MER_WINDOW)
        error = np.sum(np.abs(soft[part] - decisions[part]) ** 2)
        values.append(10.0 * np.log10(np.sum(np.abs(decisions[part]) ** 2) / error))
    return np.array(values)


def align(decisions, symbols, start):
    """Lag and quarter turn that map decisions onto the transmitted symbols."""
    probe = decisions[start:start + 4096]
    correlation = signal.correlate(symbols, probe, mode="valid", method="fft")
    shift = int(np.argmax(np.abs(correlation)))
    quarter = int(np.rint(np.angle(correlation[shift]) / (np.pi / 2.0))) % 4
    return shift - start, quarter


def count_errors(decisions, symbols, start):
    lag, quarter = align(decisions, symbols, start)
    rotated = np.rint(decisions * (1j ** quarter))
    index = np.arange(start, decisions.size)
    index = index[(index + lag >= 0) & (index + lag < symbols.size)]
    errors = int(np.count_nonzero(rotated[index] != symbols[index + lag]))
    return errors, index.size, lag, quarter


def measure_acquisition(fields, samples, order, rs, fs, rolloff, settle):
    """Run one channel from a cold start and return its lock history."""
    log = {"state": [], "events": [], "decisions": []}
    soft, decisions = receive(samples, order, rs, fs, rolloff, acquire=True, log=log)
    locked = np.array([state == "LOCKED" for state in log["state"]])
    first = int(np.argmax(locked)) if locked.any() else -1
    values = []
    if first >= 0:
        error = np.abs(soft - decisions) ** 2
        start = (first + settle + MER_WINDOW - 1) // MER_WINDOW * MER_WINDOW
        for begin in range(start, soft.size - MER_WINDOW + 1, MER_WINDOW):
            part = slice(begin, begin + MER_WINDOW)
            if locked[part].all():
                values.append(np.sum(np.abs(decisions[part]) ** 2) / np.sum(error[part]))
    mer = 10.0 * np.log10(len(values) / np.sum(1.0 / np.array(values))) if values else float("nan")
    return {
        "channel": fields["channel"],
        "qam": order,
        "rs": rs,
        "carrier_hz": float(fields.get("carrier_hz", 0.0)),
        "first_lock": first,
        "mer_db": mer,
        "events": log["events"],
        "decisions": log["decisions"],
    }


def report_acquisition(rows):
    print(f"{'ch':>3} {'qam':>4} {'Rs':>5} {'lock':>7} {'MER':>6}  events")
    for row in rows:
        jumps = [f"{symbol}{name[-1]}" for symbol, name, _, _ in row["events"] if name.startswith("jump")]
        others = [f"{name}@{symbol}({mer},{freq})" for symbol, name, mer, freq in row["events"]
                  if not name.startswith("jump")]
        print(f"{row['channel']:>3} {row['qam']:>4} {row['rs'] / 1e6:>5.2f} {row['first_lock']:>7} "
              f"{row['mer_db']:>6.2f}  {' '.join(others[:14])}"
              + (f" ... {len(others)} events" if len(others) > 14 else "")
              + (f" jumps {' '.join(jumps[:24])} ({len(jumps)})" if jumps else ""))
    print(f"\nband-edge check at every lock decision (angle of Q and offsets in cycles per symbol)")
    print(f"{'ch':>3} {'symbol':>7} {'state':>5} {'MER':>6} {'angle/pi':>9} {'fine':>9} {'apart':>8} "
          f"{'alias':>6} {'|Q|/P':>7} {'band':>5}")
    for row in rows:
        offset = row["carrier_hz"] / row["rs"]
        for symbol, state, mer, angle, fine, magnitude, band, carrier in row["decisions"]:
            apart = (angle - fine + 1.0) % 2.0 - 1.0
            alias = np.rint((carrier - offset) * 4.0) / 4.0
            print(f"{row['channel']:>3} {symbol:>7} {state:>5} {mer:>6.2f} {angle:>+9.4f} {fine:>+9.5f} "
                  f"{apart:>+8.4f} {alias:>+6.2f} {magnitude:>7.4f} {'pass' if band else 'fail':>5}")


# =============================================================================
# Command line
# =============================================================================

def measure(folder, fields, warmup, use_carrier, acquire=False):
    """Run one channel and return its row of results."""
    channel = fields["channel"]
    notes = read_notes(folder / f"ch{channel}.txt")
    order = int(fields["qam"])
    rs = float(fields["rs_hz"])
    fs = float(fields["fs_hz"])
    carrier = float(notes.get("carrier_hz", 0.0)) if use_carrier else 0.0

    samples = read_samples(folder / fields["iq"])
    symbols = read_symbols(folder / fields["sym"])
    if acquire:
        fields["carrier_hz"] = float(notes.get("carrier_hz", 0.0))
        return measure_acquisition(fields, samples, order, rs, fs, float(notes["rolloff"]), warmup)
    soft, decisions = receive(samples, order, rs, fs, float(notes["rolloff"]), carrier)
    if soft.size < warmup + 4096:
        raise ValueError(f"channel {channel}: too short for a {warmup}-symbol warm-up")

    mer = mer_windows(soft, decisions, warmup)
    errors, counted, _, _ = count_errors(decisions, symbols, warmup)
    return {
        "channel": channel,
        "qam": order,
        "ratio": fs / rs,
        "esn0_db": float(fields["esn0_db"]),
        "mer_db": 10.0 * np.log10(1.0 / np.mean(10.0 ** (-mer / 10.0))),
        "mer_min_db": float(mer.min()),
        "errors": errors,
        "symbols": counted,
    }


def main():
    parser = argparse.ArgumentParser(description="floating-point reference receiver")
    parser.add_argument("folder", help="case folder written by tqm_stim.py")
    parser.add_argument("--channels", type=int, nargs="*", help="channels to run (default all)")
    parser.add_argument("--warmup", type=int, default=WARMUP_SYMBOLS,
                        help="symbols ignored by MER and SER")
    parser.add_argument("--no-carrier", action="store_true",
                        help="do not remove the known carrier offset")
    parser.add_argument("--acquire", action="store_true",
                        help="find the carrier from a cold start under the lock sequencer")
    parser.add_argument("--jobs", type=int, default=1, help="channels run in parallel")
    parser.add_argument("--loss-db", type=float, default=LOSS_DB,
                        help="implementation loss allowed in the SER check")
    parser.add_argument("--fd", choices=("pair", "gap", "fixed"), default=CARRIER["fd"],
                        help="carrier frequency detector")
    parser.add_argument("--fd-gap", type=int, default=CARRIER["gap"],
                        help="longest pair of the gap detector, symbols")
    parser.add_argument("--fd-step", type=float, default=CARRIER["fd_step"],
                        help="time constant of the gap detector, symbols")
    parser.add_argument("--aid-shift", type=int, nargs=5, metavar="SHIFT",
                        help="aid shift for 16, 32, 64, 128 and 256-QAM")
    parser.add_argument("--rate-shift", type=int, help="frequency-rate shift of the aid")
    parser.add_argument("--track-rate-shift", type=int,
                        help="frequency-rate shift on the loop's integral step after the aid")
    parser.add_argument("--rate-loop", action="store_true",
                        help="rate term on the loop's integral step throughout ACQUIRE")
    parser.add_argument("--acquire-wt-128", type=float,
                        help="w_n T of the reduced loop in ACQUIRE at 128-QAM")
    parser.add_argument("--handover-128", type=float,
                        help="hand-over margin of 128-QAM below its lock MER, dB")
    parser.add_argument("--cross-band", action="store_true",
                        help="gap detector on a band of aligned points at 32 and 128-QAM")
    parser.add_argument("--no-offload", action="store_true",
                        help="keep the loop frequency out of the coarse mixer")
    parser.add_argument("--no-sweep", action="store_true",
                        help="hold the coarse frequency at sweep position 0 without dwell expiry")
    parser.add_argument("--lock-level", type=float, default=CARRIER["lock_level"],
                        help="coherence lock level, part of the clean value")
    parser.add_argument("--gate", type=float, default=CARRIER["gate"],
                        help="coherence, part of the clean value, that ends the aid")
    args = parser.parse_args()
    CARRIER.update(fd=args.fd, gap=args.fd_gap, fd_step=args.fd_step,
                   rate_shift=args.rate_shift, track_rate_shift=args.track_rate_shift,
                   lock_level=args.lock_level, gate=args.gate, rate_loop=args.rate_loop,
                   offload=not args.no_offload, sweep=not args.no_sweep)
    if args.acquire_wt_128 is not None:
        CARRIER["acquire_wt"] = {128: args.acquire_wt_128}
    if args.handover_128 is not None:
        CARRIER["handover"] = {128: args.handover_128}
    if args.cross_band:
        CARRIER["band"][32] = (14.0, 22.0)
        CARRIER["band"][128] = (70.0, 78.0)
    if args.aid_shift:
        CARRIER["aid_shift"] = dict(zip((16, 32, 64, 128, 256), args.aid_shift))

    folder = pathlib.Path(args.folder)
    selected = [fields for fields in read_manifest(folder)
                if not args.channels or fields["channel"] in args.channels]
    tasks = [(folder, fields, args.warmup, not args.no_carrier, args.acquire) for fields in selected]
    try:
        if args.jobs > 1:
            with multiprocessing.Pool(args.jobs) as pool:
                rows = pool.starmap(measure, tasks)
        else:
            rows = [measure(*task) for task in tasks]
    except ValueError as problem:
        print(f"error: {problem}", file=sys.stderr)
        return 1
    if args.acquire:
        report_acquisition(rows)
        return 0

    print(f"{'ch':>3} {'qam':>4} {'Fs/Rs':>6} {'Es/N0':>6} {'MER':>6} {'min':>6} "
          f"{'errors':>7} {'symbols':>8} {'SER':>9} {'theory':>9}")
    totals = {}
    for row in rows:
        theory = float(ser(row["qam"], row["esn0_db"])) if np.isfinite(row["esn0_db"]) else 0.0
        print(f"{row['channel']:>3} {row['qam']:>4} {row['ratio']:>6.2f} {row['esn0_db']:>6.1f} "
              f"{row['mer_db']:>6.2f} {row['mer_min_db']:>6.2f} {row['errors']:>7} "
              f"{row['symbols']:>8} {row['errors'] / row['symbols']:>9.2e} {theory:>9.2e}")
        key = (row["qam"], row["esn0_db"])
        errors, symbols = totals.get(key, (0, 0))
        totals[key] = (errors + row["errors"], symbols + row["symbols"])

    for (order, esn0_db), (errors, symbols) in totals.items():
        if not np.isfinite(esn0_db):
            continue
        passed, details = check_ser(order, esn0_db, errors, symbols, loss_db=args.loss_db)
        low, high = details["interval"]
        print(f"{order}-QAM at {esn0_db} dB: {errors} errors in {symbols} symbols, "
              f"SER {errors / symbols:.2e} (99% {low:.2e} to {high:.2e}), "
              f"theory {details['theory']:.2e} to {details['theory_with_loss']:.2e}, "
              f"{'agrees' if passed else 'differs'}")
    return 0


if __name__ == "__main__":
    sys.exit(main())
