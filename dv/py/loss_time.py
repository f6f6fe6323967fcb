#!/usr/bin/env python3
"""Time to loss of lock of a locked channel whose signal is removed, from the loop engine's detector rules."""

import argparse
import math
import sys

import numpy as np

DUMP_S = 0.010
HALF_CYCLE = 32768
PLL_GOOD = 4096
FLL_GOOD = 910
PLL_INIT_LOCKED = 300.0


def count_step(count, flag, good, limit):
    count = np.where(good, np.minimum(count + 1, limit), np.maximum(count - 1, 0))
    flag = np.where(count == limit, True, np.where(count == 0, False, flag))
    return count, flag


def cn0_dbhz(mean, step):
    return 20.0 * np.log10(mean / step) + 10.0 * math.log10(2.0 / (math.pi * DUMP_S))


def loss_times(cn0_in, cn0_lock_min, lock_count, trials, max_dumps, rng, code_only=False):
    """Loss time in ms from the start of the outage, or inf when no loss within max_dumps dumps."""
    amplitude = math.sqrt(2.0 * 10.0 ** (cn0_in / 10.0) * DUMP_S)

    # Start from the locked steady state, the outage starting at a random point of the first dump
    offset = rng.uniform(0.0, 1.0, trials)
    mean = np.full(trials, amplitude)
    step = np.full(trials, 2.0 / math.sqrt(math.pi))
    prev = np.full(trials, amplitude)
    pll_avg = np.full(trials, PLL_INIT_LOCKED)
    fll_avg = np.zeros(trials)
    counts = [np.full(trials, lock_count) for _ in range(3)]
    flags = [np.ones(trials, dtype=bool) for _ in range(3)]
    times = np.full(trials, np.inf)

    for dump in range(max_dumps):
        # Take the signal's share of this dump and the noise
        share = (1.0 - offset) if dump == 0 else np.zeros(trials)
        prompt = amplitude * share + rng.normal(size=trials) + 1j * rng.normal(size=trials)
        magnitude = np.abs(prompt)
        phase_error = np.angle(prompt) / (2.0 * math.pi) * 2.0 * HALF_CYCLE
        phase_error = np.mod(phase_error + HALF_CYCLE / 2, HALF_CYCLE) - HALF_CYCLE / 2
        freq_error = rng.uniform(-HALF_CYCLE / 2, HALF_CYCLE / 2, trials) if dump > 0 else phase_error

        # Update the estimator and the three detectors
        mean = mean + (magnitude - mean) / 16.0
        step = step + (np.abs(magnitude - prev) - step) / 16.0
        prev = magnitude
        pll_avg = pll_avg + (np.abs(phase_error) - pll_avg) / 2.0
        fll_avg = fll_avg + (freq_error - fll_avg) / 2.0
        goods = [pll_avg <= PLL_GOOD, np.abs(fll_avg) <= FLL_GOOD, cn0_dbhz(mean, step) >= cn0_lock_min]
        if code_only:
            goods[0] = np.ones(trials, dtype=bool)
            goods[1] = np.ones(trials, dtype=bool)
        for k in range(3):
            counts[k], flags[k] = count_step(counts[k], flags[k], goods[k], lock_count)

        # Note the first dump that declares the loss
        lost = ~flags[2] | (~flags[0] & ~flags[1])
        end_ms = (dump + 1.0 - offset) * DUMP_S * 1000.0
        times = np.where(lost & np.isinf(times), end_ms, times)
    return times


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--cn0", type=float, default=45.0)
    parser.add_argument("--cn0-lock-min", type=float, default=30.0)
    parser.add_argument("--lock-count", type=int, default=2)
    parser.add_argument("--trials", type=int, default=100_000)
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--out")
    args = parser.parse_args()
    rng = np.random.default_rng(args.seed)

    lines = [f"C/N0 {args.cn0} dB-Hz, cn0_lock_min {args.cn0_lock_min} dB-Hz, lock_count {args.lock_count}, "
             f"{args.trials} trials, 10 ms dumps"]
    print(lines[0], flush=True)
    for name, code_only in (("all detectors", False), ("code lock alone", True)):
        times = loss_times(args.cn0, args.cn0_lock_min, args.lock_count, args.trials, 100, rng, code_only)
        if np.isinf(times).any():
            print(f"{name}: {int(np.isinf(times).sum())} trials without a loss in 1 s", file=sys.stderr)
            return 1
        quantiles = np.percentile(times, [50, 99, 99.9])
        lines.append(f"{name}: loss after the outage's start, median {quantiles[0]:.0f} ms, 99 % {quantiles[1]:.0f} ms, "
                     f"99.9 % {quantiles[2]:.0f} ms, longest {times.max():.0f} ms")
        for limit in (60, 120):
            lines.append(f"{name}: no loss within {limit} ms in {np.mean(times > limit):.2e} of trials")
        for line in lines[-3:]:
            print(line, flush=True)

    if args.out:
        with open(args.out, "w") as handle:
            handle.write("\n".join(lines) + "\n")
    return 0


if __name__ == "__main__":
    sys.exit(main())
