#!/usr/bin/env python3
"""Floating-point model of B1C correlation peaks and tracking jitter bounds."""

import argparse
import json
import math
import sys

import numpy as np

PRIMARY_N = 10243
PRIMARY_LEN = 10230
CHIP_RATE = 1.023e6
BUILDS = {
    "survey": {"fs": 40.92e6, "real_if": False, "nominal_rms": 6.0, "full_qmboc": True},
    "lite": {"fs": 16.368e6, "real_if": True, "nominal_rms": 2.0, "full_qmboc": False},
}
COS_TABLE = [13, 12, 11, 10, 8, 6, 4, 1]
SIN_TABLE = [1, 4, 6, 8, 10, 11, 12, 13]


def legendre(n):
    table = np.zeros(n, dtype=np.uint8)
    x = np.arange(1, n, dtype=np.int64)
    table[(x * x) % n] = 1
    return table


def weil_code(w, p, n=PRIMARY_N, length=PRIMARY_LEN):
    table = legendre(n)
    a = (np.arange(length) + p - 1) % n
    return table[a] ^ table[(a + w) % n]


def carrier_lut(phase):
    """Lane wipe-off table, indexed by the top five phase bits."""
    k = (phase >> 27) & 31
    cos = np.array([COS_TABLE[i % 8] for i in range(32)])
    sin = np.array([SIN_TABLE[i % 8] for i in range(32)])
    for quarter in range(1, 4):
        for i in range(8 * quarter, 8 * quarter + 8):
            c, s = cos[i], sin[i]
            for _ in range(quarter):
                c, s = -s, c
            cos[i], sin[i] = c, s
    return cos[k], sin[k]


def quantize(x, build):
    if build["real_if"]:
        return np.where(x < 0, -1, 1) * np.where(np.abs(x) >= 2.0, 3, 1)
    return 2 * np.clip(np.floor(x / 2.0), -8, 7) + 1


def prompt_statistics(build_name, cn0_dbhz, ms=1, trials=40, seed=1):
    """Mean and deviation of the PLL prompt's in-phase tap for one dump, from the lane's integer replica."""
    build = BUILDS[build_name]
    fs = build["fs"]
    rng = np.random.default_rng(seed)
    samples = int(round(fs * 1e-3 * ms))
    n = np.arange(samples)
    chips = n * CHIP_RATE / fs
    chip = np.floor(chips).astype(np.int64) % PRIMARY_LEN
    frac = chips - np.floor(chips)
    pilot = 1 - 2 * weil_code(796, 7575).astype(np.int64)
    data = 1 - 2 * weil_code(2678, 699).astype(np.int64)
    cp = pilot[chip]
    cd = data[chip]
    boc11 = np.where(frac < 0.5, 1, -1)
    boc61 = np.where(np.floor(frac * 12).astype(np.int64) % 2 == 0, 1, -1)
    amplitude = math.sqrt(10 ** (cn0_dbhz / 10))
    noise_rms = math.sqrt(fs / 2)
    gain = build["nominal_rms"] / noise_rms
    signal_i = 0.5 * cd * boc11 + math.sqrt(1 / 11) * cp * boc61
    signal_q = math.sqrt(29 / 44) * cp * boc11
    c, s = carrier_lut(np.zeros(samples, dtype=np.int64))
    values = []
    for _ in range(trials):
        if build["real_if"]:
            quarter = n % 4
            mixed = np.choose(quarter, [signal_i, -signal_q, -signal_i, signal_q])
            raw = quantize((math.sqrt(2) * amplitude * mixed + noise_rms * rng.standard_normal(samples)) * gain, build)
            x_i = np.choose(quarter, [raw, 0 * raw, -raw, 0 * raw])
            x_q = np.choose(quarter, [0 * raw, -raw, 0 * raw, raw])
        else:
            x_i = quantize((amplitude * signal_i + noise_rms * rng.standard_normal(samples)) * gain, build)
            x_q = quantize((amplitude * signal_q + noise_rms * rng.standard_normal(samples)) * gain, build)
        w_i = x_i * c + x_q * s
        w_q = x_q * c - x_i * s
        if build["full_qmboc"]:
            prompt = np.sum(cp * (3 * boc61 * w_i + 8 * boc11 * w_q))
        else:
            prompt = np.sum(w_q * cp * boc11)
        values.append(prompt)
    values = np.array(values, dtype=float)
    return float(values.mean()), float(values.std(ddof=1))


def boc11_correlation(tau):
    tau = np.abs(tau)
    return np.where(tau < 0.5, 1 - 3 * tau, np.where(tau < 1.0, tau - 1.0, 0.0))


def pll_jitter(cn0_dbhz, bandwidth_hz, integration_s):
    """Linearized Costas PLL phase jitter in cycles."""
    cn0 = 10 ** (cn0_dbhz / 10)
    variance = bandwidth_hz / cn0 * (1 + 1 / (2 * integration_s * cn0))
    return math.sqrt(variance) / (2 * math.pi)


def dll_jitter(cn0_dbhz, bandwidth_hz, integration_s, spacing_chips, steps=20000, seed=2):
    """First-order DLL with the normalized early-minus-late envelope discriminator, in chips."""
    rng = np.random.default_rng(seed)
    cn0 = 10 ** (cn0_dbhz / 10)
    amplitude = math.sqrt(2 * cn0 * integration_s)
    half = spacing_chips / 2
    slope = 2 * 3.0 / (2 * boc11_correlation(half))
    gain = 4 * bandwidth_hz * integration_s / slope
    rho = float(boc11_correlation(np.array(spacing_chips)))
    tau = 0.0
    history = []
    for _ in range(steps):
        shared = rng.standard_normal(2)
        own = rng.standard_normal((2, 2))
        noise_e = math.sqrt(max(rho, 0)) * shared + math.sqrt(1 - max(rho, 0)) * own[0]
        noise_l = math.sqrt(max(rho, 0)) * shared + math.sqrt(1 - max(rho, 0)) * own[1]
        early = np.hypot(amplitude * boc11_correlation(tau - half) + noise_e[0], noise_e[1])
        late = np.hypot(amplitude * boc11_correlation(tau + half) + noise_l[0], noise_l[1])
        tau -= gain * (early - late) / (early + late)
        history.append(tau)
    settled = np.array(history[steps // 10:])
    return float(settled.std())


def main(argv):
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--cn0", type=float, default=45.0, help="C/N0 in dB-Hz")
    parser.add_argument("--pll-bw", type=float, default=10.0, help="PLL noise bandwidth in Hz")
    parser.add_argument("--dll-bw", type=float, default=2.0, help="DLL noise bandwidth in Hz")
    parser.add_argument("--integration", type=float, default=0.01, help="coherent integration in seconds")
    parser.add_argument("--spacing", type=float, default=0.25, help="early-late spacing in chips")
    parser.add_argument("--trials", type=int, default=40, help="Monte Carlo dumps per build")
    parser.add_argument("--out", help="write the figures as JSON to this file")
    args = parser.parse_args(argv)

    result = {"cn0_dbhz": args.cn0}
    for name, build in BUILDS.items():
        print(f"{name}: correlating {args.trials} dumps of 1 ms at {args.cn0} dB-Hz", flush=True)
        mean, deviation = prompt_statistics(name, args.cn0, trials=args.trials)
        snr = (mean / deviation) ** 2 if deviation > 0 else float("inf")
        result[name] = {
            "prompt_mean": mean,
            "prompt_deviation": deviation,
            "effective_cn0_dbhz": 10 * math.log10(snr / (2 * 1e-3)),
        }
        print(f"{name}: prompt {mean:.0f} +/- {deviation:.0f}, effective C/N0 "
              f"{result[name]['effective_cn0_dbhz']:.2f} dB-Hz", flush=True)
    pll = pll_jitter(args.cn0 + 10 * math.log10(29 / 44), args.pll_bw, args.integration)
    print(f"PLL: linearized jitter {pll:.5f} cycle, bound {1.3 * pll:.5f} cycle", flush=True)
    dll = dll_jitter(args.cn0 + 10 * math.log10(29 / 44), args.dll_bw, args.integration, args.spacing)
    print(f"DLL: floating-point jitter {dll:.5f} chip, bound {1.3 * dll:.5f} chip", flush=True)
    result["pll_jitter_cycles"] = pll
    result["pll_bound_cycles"] = 1.3 * pll
    result["dll_jitter_chips"] = dll
    result["dll_bound_chips"] = 1.3 * dll
    if args.out:
        with open(args.out, "w", encoding="utf-8") as handle:
            json.dump(result, handle, indent=2)
        print(f"wrote {args.out}")
    return 0


if __name__ == "__main__":
    sys.exit(main(sys.argv[1:]))
