#!/usr/bin/env python3
"""Jitter bounds for the loop engine testbench."""

import argparse
import math
import sys

import numpy as np

import loop_corr as corr

BUILDS = {
    # sample rate, samples per 10 ms dump, apply delay, full QMBOC prompt
    "survey": (40.92e6, 409200, 240, True),
    "lite": (16.368e6, 163680, 96, False),
}

CN0_DBHZ = 45.0
PLL_BN = 10.0
FLL_BN = 10.0
DLL_BN = 0.5
SLL_BN = 2.0
SUBC_SPACING = 16
CODE_SPACING = 32
DUMP_PERIOD = 0.010
BASE_PERIOD = 0.001
MEASURE_DUMPS = 300
TRIALS = 400
SETTLE_DUMPS = 150
AID_FACTOR = 2788940

# Coherent pilot integration once synchronized: name, period and PLL bandwidth
COHERENT_MODES = (("coh20", 0.020, 4.0), ("coh100", 0.100, 0.5))


def coefficients(sample_rate, half_spacing, pll_bn=PLL_BN):
    """Integer loop coefficients, mapped from bandwidths as the engine specifies."""
    rate_per_hz = 2.0 ** 32 / sample_rate
    omega = pll_bn / 0.7845
    omega_fll = FLL_BN / 0.53
    slope = 1.0 / (1.0 - half_spacing)
    return {
        "pll_k1": int(2.4 * omega * rate_per_hz),
        "pll_k2": int(1.1 * omega ** 2 * BASE_PERIOD * rate_per_hz * 256.0),
        "pll_k3": int(omega ** 3 * BASE_PERIOD ** 2 * rate_per_hz * 32768.0),
        "fll_k1": int(1.414 * omega_fll * rate_per_hz),
        "fll_k2": int(omega_fll ** 2 * BASE_PERIOD * rate_per_hz * 128.0),
        "dll_k1": int(32.0 * DLL_BN * rate_per_hz / slope),
        "sll_k1": int(4.0 * SLL_BN * BASE_PERIOD * 2.0 ** 21 / (4.0 / (1.0 - 4.0 * SUBC_SPACING / 256.0))),
    }


def effective_fraction(geometry, prompt_tap):
    """Share of the total C/N0 that the PLL prompt sees."""
    mean = corr.tap_means(geometry, 0.0, [prompt_tap])[0]
    variance = corr.tap_covariance(geometry, [prompt_tap])[0, 0].real
    return abs(mean) ** 2 / variance


def pll_theory(bn, cn0, period):
    """Linearized PLL phase jitter in radians."""
    return math.sqrt(bn / cn0 * (1.0 + 1.0 / (2.0 * period * cn0)))


def tap_tables(taps, code_grid, subc_grid):
    """Tap means over code error and subcarrier lead of the replica, both in chips."""
    table = np.zeros((len(code_grid), len(subc_grid), len(taps)), dtype=complex)
    for i, code in enumerate(code_grid):
        for j, lead in enumerate(subc_grid):
            geometry = corr.TapGeometry(CODE_SPACING / 256.0, SUBC_SPACING / 256.0, subc_offset=lead - code)
            table[i, j] = corr.tap_means(geometry, code, taps, with_boc61=True)
    return table


def interpolate(table, code_grid, subc_grid, code, lead):
    """Bilinear look-up of every tap for arrays of errors."""
    step_c = code_grid[1] - code_grid[0]
    step_s = subc_grid[1] - subc_grid[0]
    x = np.clip((code - code_grid[0]) / step_c, 0, len(code_grid) - 1.001)
    y = np.clip((lead - subc_grid[0]) / step_s, 0, len(subc_grid) - 1.001)
    i = np.floor(x).astype(int)
    j = np.floor(y).astype(int)
    fx = (x - i)[:, None]
    fy = (y - j)[:, None]
    return (table[i, j] * (1 - fx) * (1 - fy) + table[i + 1, j] * fx * (1 - fy)
            + table[i, j + 1] * (1 - fx) * fy + table[i + 1, j + 1] * fx * fy)


def float_loops(build, coef, rng):
    """All three loops in floating point at 10 ms, started locked, on the same tap model."""
    sample_rate, samples, delay, full_qmboc = BUILDS[build]
    prompt = corr.TAP_QMBOC_P if full_qmboc else corr.TAP_PILOT_P
    taps = [prompt, corr.TAP_PILOT_E, corr.TAP_PILOT_L, corr.TAP_PILOT_SE, corr.TAP_PILOT_SL]
    code_grid = np.linspace(-0.15, 0.15, 31)
    subc_grid = np.linspace(-0.15, 0.15, 31)
    table = tap_tables(taps, code_grid, subc_grid)
    geometry = corr.TapGeometry(CODE_SPACING / 256.0, SUBC_SPACING / 256.0)
    cov = corr.tap_covariance(geometry, taps)
    factor = np.linalg.cholesky(cov + 1e-9 * np.eye(len(taps)))
    cn0 = 10.0 ** (CN0_DBHZ / 10.0)
    amplitude = math.sqrt(cn0 * samples / sample_rate)

    trials = TRIALS
    dumps = SETTLE_DUMPS + MEASURE_DUMPS
    phase = rng.uniform(-0.02, 0.02, trials)            # replica minus signal, cycles
    code = rng.uniform(-0.01, 0.01, trials)             # replica minus signal, chips
    subc = -code.copy()                                 # subcarrier offset, chips
    freq_error = np.zeros(trials)                       # replica minus signal, cycles per sample
    acc_freq = np.zeros(trials)
    acc_accel = np.zeros(trials)
    code_rate_error = np.zeros(trials)                  # chips per sample
    pending_freq = freq_error
    pending_code = code_rate_error
    pending_subc = subc
    phase_log = np.zeros((trials, dumps))
    code_log = np.zeros((trials, dumps))

    for k in range(dumps):
        # Interval: D samples at the old rates and offset, then the new ones
        old_freq, old_code, old_subc = freq_error, code_rate_error, subc
        new_freq, new_code, new_subc = pending_freq, pending_code, pending_subc
        n1 = delay
        n2 = samples - delay
        mid1 = phase + old_freq * (n1 - 1) / 2.0
        mid2 = phase + old_freq * n1 + new_freq * (n2 - 1) / 2.0
        phasor = (n1 * np.exp(-2j * np.pi * mid1) + n2 * np.exp(-2j * np.pi * mid2)) / samples
        mean_phase = -np.angle(phasor) / (2 * np.pi)
        mean_code = code + (old_code * n1 * n1 / 2.0 + (old_code * n1 + new_code * n2 / 2.0) * n2) / samples
        phase = phase + old_freq * n1 + new_freq * n2
        code = code + old_code * n1 + new_code * n2
        freq_error, code_rate_error, subc = new_freq, new_code, new_subc
        phase_log[:, k] = (mean_phase + 0.25) % 0.5 - 0.25
        code_log[:, k] = mean_code

        # Taps, weighted over the two subcarrier offsets of the interval
        means = (n1 * interpolate(table, code_grid, subc_grid, mean_code, mean_code + old_subc)
                 + n2 * interpolate(table, code_grid, subc_grid, mean_code, mean_code + new_subc)) / samples
        means = means * phasor[:, None] * amplitude
        white = (rng.standard_normal((trials, len(taps))) + 1j * rng.standard_normal((trials, len(taps)))) / math.sqrt(2)
        values = means + white @ factor.T

        # Discriminators
        e_p = np.angle(values[:, 0]) / (2 * np.pi)
        e_p = (e_p + 0.25) % 0.5 - 0.25
        mags = np.abs(values)
        e_d = (mags[:, 1] - mags[:, 2]) / (mags[:, 1] + mags[:, 2])
        e_s = (mags[:, 3] - mags[:, 4]) / (mags[:, 3] + mags[:, 4])

        # Filters in engine units at M2 = 10, M3 = 100
        p1 = e_p * coef["pll_k1"]
        p2 = e_p * coef["pll_k2"] * 10 / 256.0
        p3 = e_p * coef["pll_k3"] * 100 / 32768.0
        acc_accel = acc_accel + p3
        acc_freq = acc_freq + p2 + acc_accel
        carr_offset = acc_freq + p1
        pending_freq = carr_offset / 2.0 ** 32
        pending_code = (carr_offset * AID_FACTOR / 2.0 ** 32 + e_d * 32768.0 * coef["dll_k1"] / 2.0 ** 18) / 2.0 ** 32
        pending_subc = subc + e_s * 32768.0 * coef["sll_k1"] * 10 / 16.0 / 2.0 ** 32

    measured = slice(SETTLE_DUMPS, dumps)
    pll_sigma = np.mean(np.std(phase_log[:, measured], axis=1)) * 2 * np.pi
    dll_sigma = np.mean(np.std(code_log[:, measured], axis=1))
    return pll_sigma, dll_sigma


def main():
    parser = argparse.ArgumentParser(description="Write the jitter test settings and bounds.")
    parser.add_argument("--build", choices=sorted(BUILDS), required=True)
    parser.add_argument("--out", required=True)
    parser.add_argument("--seed", type=int, default=12345)
    args = parser.parse_args()

    sample_rate, _, _, full_qmboc = BUILDS[args.build]
    geometry = corr.TapGeometry(CODE_SPACING / 256.0, SUBC_SPACING / 256.0)
    coef = coefficients(sample_rate, CODE_SPACING / 256.0)
    prompt = corr.TAP_QMBOC_P if full_qmboc else corr.TAP_PILOT_P
    fraction = effective_fraction(geometry, prompt)
    cn0_eff = 10.0 ** (CN0_DBHZ / 10.0) * fraction
    rate_per_hz = 2.0 ** 32 / sample_rate
    bn_from_k1 = coef["pll_k1"] / (2.4 * rate_per_hz) * 0.7845
    theory = pll_theory(bn_from_k1, cn0_eff, DUMP_PERIOD)
    print(f"loop_bounds {args.build}: prompt share {fraction:.4f}, effective C/N0 {10 * math.log10(cn0_eff):.2f} dB-Hz")
    print(f"loop_bounds {args.build}: Bn from pll_k1 {bn_from_k1:.3f} Hz, PLL theory {theory:.5f} rad")

    rng = np.random.default_rng(args.seed)
    pll_float, dll_float = float_loops(args.build, coef, rng)
    print(f"loop_bounds {args.build}: floating-point PLL {pll_float:.5f} rad, DLL {dll_float:.5f} chip")

    with open(args.out, "w") as out:
        out.write(f"cn0_dbhz {CN0_DBHZ}\n")
        out.write(f"code_spacing {CODE_SPACING}\n")
        out.write(f"subc_spacing {SUBC_SPACING}\n")
        for name, value in coef.items():
            out.write(f"{name} {value}\n")
        out.write(f"settle_dumps {SETTLE_DUMPS}\n")
        out.write(f"measure_dumps {MEASURE_DUMPS}\n")
        out.write(f"pll_bn_hz {bn_from_k1:.6f}\n")
        out.write(f"pll_sigma_theory_rad {theory:.8f}\n")
        out.write(f"pll_sigma_float_rad {pll_float:.8f}\n")
        out.write(f"dll_sigma_model_chip {dll_float:.8f}\n")
        for name, period, bandwidth in COHERENT_MODES:
            mode = coefficients(sample_rate, CODE_SPACING / 256.0, bandwidth)
            mode_bn = mode["pll_k1"] / (2.4 * rate_per_hz) * 0.7845
            mode_theory = pll_theory(mode_bn, cn0_eff, period)
            print(f"loop_bounds {args.build}: {name} Bn {mode_bn:.3f} Hz, PLL theory {mode_theory:.5f} rad")
            for key in ("pll_k1", "pll_k2", "pll_k3"):
                out.write(f"{name}_{key} {mode[key]}\n")
            out.write(f"{name}_bn_hz {mode_bn:.6f}\n")
            out.write(f"{name}_sigma_theory_rad {mode_theory:.8f}\n")
    print(f"loop_bounds {args.build}: wrote {args.out}")
    return 0


if __name__ == "__main__":
    sys.exit(main())
