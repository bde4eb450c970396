#!/usr/bin/env python3
# =============================================================================
# tqm_stim.py : channel stimulus generator
# =============================================================================

import argparse
import pathlib
import sys
import time
import tomllib

import numpy as np
from scipy import signal

from tqm_theory import constellation, mean_energy

# =============================================================================
# Constants
# =============================================================================

OVERSAMPLE       = 8        # samples per symbol of the channel model
TX_SPAN          = 32       # transmit RRC half span in symbols
ECHO_HALF_TAPS   = 32       # fractional-delay sinc half length
LPF_STOP_DB      = 90.0     # channelizer stopband attenuation
LPF_TRANSITION   = 0.25     # channelizer transition band in units of Rs
RESAMPLE_TAPS    = 16       # windowed-sinc interpolator length
RESAMPLE_PHASES  = 1024
RESAMPLE_BETA    = 9.0
GUARD_SYMBOLS    = 4        # output before the first and after the last symbol
FULL_SCALE       = 2048
SAMPLE_MIN       = -2048
SAMPLE_MAX       = 2047
HUM_HZ           = 120.0
FM_HZ            = 120.0
CHUNK            = 1 << 18

MODES = (16, 32, 64, 128, 256)
RATE_LIMITS = (1.0e6, 7.0e6)
FS_MAX = 20.0e6
PPM_MAX = 400.0

# Tables 3-4 to 3-6 of "Performance of a 256-QAM Demodulator/Equalizer in a
# Cable Environment". The main path (0 ns, 0 dB) is always present and is not
# listed. Entries are (delay ns, power dB, phase degrees).
ECHO_PRESETS = {
    "cablelabs1":        [(300.0, -18.0, 0.0)],
    "cablelabs2":        [(2500.0, -20.0, 0.0)],
    "cablelabs3":        [(600.0, -20.0, 0.0)],
    "strong_reflection": [(600.0, -13.0, 0.0)],
    "micro_ensemble":    [(-200.0, -19.0, 0.0), (80.0, -22.0, 0.0), (150.0, -17.0, 0.0),
                          (300.0, -22.0, 0.0), (600.0, -19.0, 0.0)],
}

CHANNEL_KEYS = {
    "index", "qam", "rs_hz", "ppm", "fs_hz", "present_hz", "nsym", "rolloff", "esn0_db",
    "carrier_hz", "level_dbfs", "echo_preset", "echoes", "hum", "fm_pp_hz", "fm_phase_deg",
    "impulses", "dropouts", "phase_jumps", "phase_jump_fraction", "level_steps",
}


# =============================================================================
# Case file
# =============================================================================

def load_case(path):
    """Read a case file and return (name, seed, list of channel dicts)."""
    with open(path, "rb") as handle:
        case = tomllib.load(handle)
    name = case.get("name", pathlib.Path(path).stem)
    seed = int(case["seed"])
    defaults = case.get("defaults", {})
    unknown = (set(case) - {"name", "seed", "defaults", "channel"}) | (set(defaults) - CHANNEL_KEYS)
    if unknown:
        raise ValueError(f"{path}: unknown keys {sorted(unknown)}")
    if not case.get("channel"):
        raise ValueError(f"{path}: no channel")

    channels = []
    for entry in case.get("channel", []):
        config = dict(defaults)
        config.update(entry)
        unknown = set(config) - CHANNEL_KEYS
        if unknown:
            raise ValueError(f"{path}: unknown channel keys {sorted(unknown)}")
        channels.append(check_channel(config))

    indices = [config["index"] for config in channels]
    if len(set(indices)) != len(indices):
        raise ValueError(f"{path}: channel index used twice")
    return name, seed, channels


def check_channel(config):
    """Fill defaults and check the limits of one channel."""
    config.setdefault("ppm", 0.0)
    config.setdefault("rolloff", 0.12 if config["qam"] == 256 else 0.18)
    config.setdefault("carrier_hz", 0.0)
    config.setdefault("level_dbfs", -12.0)
    config.setdefault("present_hz", config["fs_hz"])
    config.setdefault("echoes", [])
    config.setdefault("impulses", [])
    config.setdefault("dropouts", [])
    config.setdefault("phase_jumps", [])
    config.setdefault("level_steps", [])
    config.setdefault("fm_pp_hz", 0.0)

    index = config["index"]
    rs = config["rs_hz"]
    fs = config["fs_hz"]
    checks = [
        (0 <= index < 16, "channel index must be 0 to 15"),
        (config["qam"] in MODES, "qam must be one of 16, 32, 64, 128, 256"),
        (RATE_LIMITS[0] <= rs <= RATE_LIMITS[1], "rs_hz must be 1 to 7 MBd"),
        (abs(config["ppm"]) <= PPM_MAX, "ppm must be within 400"),
        (2.5 * rs <= fs * (1 + 1e-9) and fs <= FS_MAX, "fs_hz must be 2.5 Rs to 20 Msps"),
        (0 < config["present_hz"] <= FS_MAX, "present_hz must be at most 20 Msps"),
        (0.0 < config["rolloff"] <= 1.0, "rolloff must be in (0, 1]"),
        (config["nsym"] > 0, "nsym must be positive"),
        (config.get("phase_jump_fraction", 0.0) == "random"
         or 0.0 <= config.get("phase_jump_fraction", 0.0) < 1.0,
         "phase_jump_fraction must be \"random\" or in [0, 1)"),
    ]
    for ok, message in checks:
        if not ok:
            raise ValueError(f"channel {index}: {message}")
    return config


def echo_list(config):
    echoes = list(ECHO_PRESETS[config["echo_preset"]]) if "echo_preset" in config else []
    for echo in config["echoes"]:
        delay, power = echo[0], echo[1]
        phase = echo[2] if len(echo) > 2 else 0.0
        echoes.append((float(delay), float(power), float(phase)))
    return echoes


# =============================================================================
# Filters
# =============================================================================

def jump_fractions(config, seed):
    """Part of a symbol after the symbol instant at which each phase jump falls.

    The random fractions come from a generator of their own, so that adding
    them moves none of the draws of the channel.
    """
    count = len(config["phase_jumps"])
    if config.get("phase_jump_fraction", 0.0) != "random":
        return [float(config.get("phase_jump_fraction", 0.0))] * count
    rng = np.random.default_rng([seed, config["index"], 1])
    return list(rng.uniform(0.0, 1.0, size=count))


def rrc_pulse(t, rolloff):
    """Root-raised-cosine pulse at times t in symbols, peak near 1."""
    t = np.asarray(t, dtype=float)
    pulse = np.empty_like(t)
    special = 1.0 / (4.0 * rolloff)
    for k, x in enumerate(t):
        if abs(x) < 1e-12:
            pulse[k] = 1.0 - rolloff + 4.0 * rolloff / np.pi
        elif abs(abs(x) - special) < 1e-9:
            pulse[k] = (rolloff / np.sqrt(2.0)) * (
                (1.0 + 2.0 / np.pi) * np.sin(np.pi * special)
                + (1.0 - 2.0 / np.pi) * np.cos(np.pi * special))
        else:
            numerator = (np.sin(np.pi * x * (1.0 - rolloff))
                         + 4.0 * rolloff * x * np.cos(np.pi * x * (1.0 + rolloff)))
            pulse[k] = numerator / (np.pi * x * (1.0 - (4.0 * rolloff * x) ** 2))
    return pulse


def rrc_taps(rolloff, sps, span):
    """Root-raised-cosine FIR, span symbols each side, unit energy."""
    taps = rrc_pulse(np.arange(-span * sps, span * sps + 1) / sps, rolloff)
    return taps / np.sqrt(np.sum(taps ** 2))


def echo_taps(echoes, fos):
    """Multipath FIR at the oversampled rate and the delay of its main path."""
    delays = [0.0] + [delay * 1e-9 * fos for delay, _, _ in echoes]
    gains = [1.0 + 0.0j] + [10.0 ** (power / 20.0) * np.exp(1j * np.deg2rad(phase))
                            for _, power, phase in echoes]
    offset = ECHO_HALF_TAPS - min(delays)
    length = int(np.ceil(max(delays) - min(delays))) + 2 * ECHO_HALF_TAPS + 1
    n = np.arange(length)
    window = np.kaiser(2 * ECHO_HALF_TAPS + 1, 8.0)
    taps = np.zeros(length, dtype=complex)
    for delay, gain in zip(delays, gains):
        centre = offset + delay
        k = n - centre
        inside = np.abs(k) <= ECHO_HALF_TAPS
        taps[inside] += gain * np.sinc(k[inside]) * np.interp(
            k[inside], np.arange(-ECHO_HALF_TAPS, ECHO_HALF_TAPS + 1), window)
    return taps, offset


def channelizer_taps(config, fos):
    """Low-pass filter that band-limits the channel ahead of resampling."""
    rs = config["rs_hz"]
    fs = config["fs_hz"]
    passband = (0.5 * (1.0 + config["rolloff"]) * rs + abs(config["carrier_hz"])
                + 0.5 * config["fm_pp_hz"])
    # Noise beyond fs - passband would fold into the occupied band at Fs.
    stopband = min(passband + LPF_TRANSITION * rs, fs - passband, 0.45 * fos)
    if stopband < passband + 0.05 * rs:
        raise ValueError(f"channel {config['index']}: Fs too low for the carrier offset")
    numtaps, beta = signal.kaiserord(LPF_STOP_DB, (stopband - passband) / (0.5 * fos))
    numtaps |= 1
    taps = signal.firwin(numtaps, 0.5 * (passband + stopband), window=("kaiser", beta), fs=fos)
    return taps / np.sum(taps), passband, stopband


def resampler_table():
    """Windowed-sinc interpolator, one row of taps per fractional phase."""
    half = RESAMPLE_TAPS // 2
    mu = np.arange(RESAMPLE_PHASES) / RESAMPLE_PHASES
    offsets = np.arange(-half + 1, half + 1)
    x = offsets[None, :] - mu[:, None]
    window = np.i0(RESAMPLE_BETA * np.sqrt(np.clip(1.0 - (x / half) ** 2, 0.0, None)))
    table = np.sinc(x) * window / np.i0(RESAMPLE_BETA)
    return table / table.sum(axis=1, keepdims=True), offsets


# =============================================================================
# Channel model
# =============================================================================

def hum_envelope(shape, depth_pct, t, phase):
    theta = 2.0 * np.pi * HUM_HZ * t + phase
    if shape == "sine":
        wave = np.sin(theta)
    elif shape == "triangle":
        wave = (2.0 / np.pi) * np.arcsin(np.sin(theta))
    elif shape == "square":
        wave = np.where(np.sin(theta) >= 0.0, 1.0, -1.0)
    else:
        raise ValueError(f"unknown hum shape {shape}")
    return 1.0 + 0.01 * depth_pct * wave


def resample(x, start, step, jumps, count, table, offsets):
    """Sample x at start + n step (plus timing jumps) for n < count."""
    out = np.empty(count, dtype=complex)
    for first in range(0, count, CHUNK):
        n = np.arange(first, min(first + CHUNK, count))
        position = start + n * step
        for at, amount in jumps:
            position = position + np.where(start + n * step >= at, amount, 0.0)
        base = np.floor(position).astype(np.int64)
        phase = np.rint((position - base) * RESAMPLE_PHASES).astype(np.int64)
        base += phase // RESAMPLE_PHASES
        phase %= RESAMPLE_PHASES
        index = base[:, None] + offsets[None, :]
        out[first:first + n.size] = np.sum(x[index] * table[phase], axis=1)
    return out


def make_channel(config, rng, table, offsets, fractions):
    """Run one channel through the model; returns samples, symbols and notes."""
    order = config["qam"]
    rs = config["rs_hz"]
    fs = config["fs_hz"]
    nsym = int(config["nsym"])
    rs_actual = rs * (1.0 + 1e-6 * config["ppm"])
    fos = OVERSAMPLE * rs_actual

    # symbols and transmit shaping
    points = constellation(order)
    symbols = points[rng.integers(order, size=nsym)]
    pulse = rrc_taps(config["rolloff"], OVERSAMPLE, TX_SPAN)
    impulses = np.zeros(nsym * OVERSAMPLE, dtype=complex)
    impulses[::OVERSAMPLE] = symbols
    x = signal.oaconvolve(impulses, pulse)
    delay = TX_SPAN * OVERSAMPLE

    # echoes
    echoes = echo_list(config)
    pulse_gain = 1.0
    if echoes:
        taps, offset = echo_taps(echoes, fos)
        x = signal.oaconvolve(x, taps)
        delay += offset
        pulse_gain = float(np.sum(np.abs(np.convolve(pulse, taps)) ** 2))
    es = mean_energy(order) * pulse_gain
    power = es / OVERSAMPLE
    t = np.arange(x.size) / fos

    def symbol_sample(k):
        return delay + int(round(k * OVERSAMPLE))

    # AM hum
    hum = config.get("hum")
    if hum:
        x *= hum_envelope(hum.get("shape", "sine"), hum["depth_pct"], t,
                          rng.uniform(0.0, 2.0 * np.pi))

    # dropouts blank the signal, then restart at a new phase and timing
    phase_steps = [(symbol_sample(k + fraction), np.deg2rad(deg))
                   for (k, deg), fraction in zip(config["phase_jumps"], fractions)]
    timing_jumps = []
    for start_symbol, length_us in config["dropouts"]:
        first = symbol_sample(start_symbol)
        last = min(first + int(round(length_us * 1e-6 * fos)), x.size)
        x[first:last] = 0.0
        phase_steps.append((last, rng.uniform(0.0, 2.0 * np.pi)))
        timing_jumps.append((float(last), rng.uniform(0.0, OVERSAMPLE)))

    # AWGN, referred to the received symbol energy
    if "esn0_db" in config:
        sigma = np.sqrt(es / 10.0 ** (config["esn0_db"] / 10.0) / 2.0)
        x += sigma * (rng.standard_normal(x.size) + 1j * rng.standard_normal(x.size))

    # impulse bursts, level set in the channel band
    lpf, passband, stopband = channelizer_taps(config, fos)
    for start_symbol, length_us, level_db in config["impulses"]:
        first = symbol_sample(start_symbol)
        last = min(first + int(round(length_us * 1e-6 * fos)), x.size)
        scale = np.sqrt(power * 10.0 ** (level_db / 10.0) / np.sum(lpf ** 2) / 2.0)
        x[first:last] += scale * (rng.standard_normal(last - first)
                                  + 1j * rng.standard_normal(last - first))

    # level steps scale signal, noise and bursts alike, as a gain step ahead
    # of the block would
    for start_symbol, step_db in config["level_steps"]:
        x[symbol_sample(start_symbol):] *= 10.0 ** (step_db / 20.0)

    # carrier offset, residual FM and phase steps
    phase = rng.uniform(0.0, 2.0 * np.pi) + 2.0 * np.pi * config["carrier_hz"] * t
    if config["fm_pp_hz"]:
        deviation = 0.5 * config["fm_pp_hz"]
        fm_phase = rng.uniform(0.0, 2.0 * np.pi)
        # The draw is kept when the phase is given, so that later draws do not move.
        if "fm_phase_deg" in config:
            fm_phase = np.deg2rad(config["fm_phase_deg"]) - 2.0 * np.pi * FM_HZ * delay / fos
        phase -= (deviation / FM_HZ) * np.cos(2.0 * np.pi * FM_HZ * t + fm_phase)
    for at, step in phase_steps:
        phase[at:] += step
    x *= np.exp(1j * phase)

    # channelizer filter, then resampling to Fs
    x = signal.oaconvolve(x, lpf)
    delay += lpf.size // 2
    step = fos / fs
    start = delay - GUARD_SYMBOLS * OVERSAMPLE + rng.uniform(0.0, 1.0)
    timing_jumps = [(at + lpf.size // 2, amount) for at, amount in timing_jumps]
    end = delay + (nsym - 1 + GUARD_SYMBOLS) * OVERSAMPLE
    count = int(np.floor((end - start) / step)) + 1
    y = resample(x, start, step, timing_jumps, count, table, offsets)

    # level and 12-bit quantization
    gain = FULL_SCALE * 10.0 ** (config["level_dbfs"] / 20.0) / np.sqrt(power)
    rails = np.rint(np.column_stack([y.real, y.imag]) * gain)
    clips = int(np.count_nonzero((rails < SAMPLE_MIN) | (rails > SAMPLE_MAX)))
    samples = np.clip(rails, SAMPLE_MIN, SAMPLE_MAX).astype("<i2")

    notes = {
        "rs_actual_hz": rs_actual,
        "fs_over_rs": fs / rs_actual,
        "lpf_taps": lpf.size,
        "lpf_passband_hz": passband,
        "lpf_stopband_hz": stopband,
        "echo_power_gain_db": 10.0 * np.log10(pulse_gain),
        "first_symbol_s": (delay - start) / fos,
        "clips": clips,
        "rms_dbfs": 20.0 * np.log10(np.sqrt(np.mean(samples.astype(float) ** 2) * 2.0)
                                    / FULL_SCALE),
    }
    return samples, symbols, notes


# =============================================================================
# Output files
# =============================================================================

def format_value(value):
    if isinstance(value, float):
        return f"{value:.10g}"
    return str(value)


def write_channel(folder, config, samples, symbols, notes):
    index = config["index"]
    samples.tofile(folder / f"ch{index}.iq")
    np.savetxt(folder / f"ch{index}.sym",
               np.column_stack([symbols.real, symbols.imag]).astype(int), fmt="%d %d")

    lines = [f"channel {index}"]
    for key in sorted(config):
        if key != "index":
            lines.append(f"{key} = {config[key]}")
    for key, value in notes.items():
        lines.append(f"{key} = {format_value(value)}")
    lines.append(f"nsamples = {len(samples)}")
    (folder / f"ch{index}.txt").write_text("\n".join(lines) + "\n")


def manifest_line(config, nsamples):
    index = config["index"]
    esn0 = config.get("esn0_db", float("inf"))
    return (f"channel {index} qam {config['qam']} rs_hz {format_value(float(config['rs_hz']))} "
            f"fs_hz {format_value(float(config['fs_hz']))} "
            f"present_hz {format_value(float(config['present_hz']))} nsamples {nsamples} "
            f"nsym {int(config['nsym'])} esn0_db {format_value(float(esn0))} "
            f"iq ch{index}.iq sym ch{index}.sym")


def generate(case_path, out_dir):
    name, seed, channels = load_case(case_path)
    folder = pathlib.Path(out_dir)
    folder.mkdir(parents=True, exist_ok=True)
    for stale in list(folder.glob("ch*.iq")) + list(folder.glob("ch*.sym")) + \
            list(folder.glob("ch*.txt")):
        stale.unlink()

    table, offsets = resampler_table()
    lines = [f"case {name} seed {seed}"]
    clips = 0
    for config in sorted(channels, key=lambda item: item["index"]):
        rng = np.random.default_rng([seed, config["index"]])
        fractions = jump_fractions(config, seed)
        samples, symbols, notes = make_channel(config, rng, table, offsets, fractions)
        if "phase_jump_fraction" in config:
            notes["phase_jump_fractions"] = " ".join(f"{value:.4f}" for value in fractions)
        write_channel(folder, config, samples, symbols, notes)
        lines.append(manifest_line(config, len(samples)))
        clips += notes["clips"]
    lines.append("# rs_hz is the nominal rate; ch<c>.txt gives the ppm offset and the model")
    (folder / "manifest.txt").write_text("\n".join(lines) + "\n")
    return name, len(channels), clips


def main():
    parser = argparse.ArgumentParser(description="Tanzanite-QAM channel stimulus generator")
    parser.add_argument("cases", nargs="+", help="case files (TOML)")
    parser.add_argument("--out", help="output folder (one case only)")
    parser.add_argument("--root", default="build/stim", help="parent of the case folders")
    args = parser.parse_args()
    if args.out and len(args.cases) > 1:
        parser.error("--out takes one case; use --root for several")

    total = time.perf_counter()
    for case_path in args.cases:
        started = time.perf_counter()
        out_dir = args.out or pathlib.Path(args.root) / pathlib.Path(case_path).stem
        name, count, clips = generate(case_path, out_dir)
        print(f"{name:<20} {count:>2} channels  {clips:>7} clips  "
              f"{time.perf_counter() - started:6.1f} s  -> {out_dir}")
    if len(args.cases) > 1:
        print(f"total {time.perf_counter() - total:.1f} s")
    return 0


if __name__ == "__main__":
    sys.exit(main())
