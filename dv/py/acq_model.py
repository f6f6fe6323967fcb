#!/usr/bin/env python3
"""Decimated B1C samples and floating-point search peaks for the acquisition testbench."""

import argparse
import hashlib
import math
import os
import sys

import numpy as np

PRIMARY_N = 10243
PRIMARY_LEN = 10230
SECONDARY_N = 3607
SECONDARY_LEN = 1800
CHIP_RATE = 1.023e6
CARRIER_PER_CHIP = 1540.0
DECIM_RATE = 4.092e6
FINE_BIN_HZ = 62.5
CODE_PHASES = 4 * PRIMARY_LEN
SAMPLES_PER_MS = 4092
PARTIALS = 10
SNAPSHOT = SAMPLES_PER_MS * PARTIALS
FFT_POINTS = 16
RATE_PER_FINE_BIN = 65600
POWER_MAX = 2**32 - 1
HYPOTHESES = {"survey": 1024, "lite": 1024, "pnr": 128}
DECIMATION = {"survey": 10, "lite": 4, "pnr": 10}
ANTENNA1_SHIFT = 20000

# Thresholds in 8.8 fixed point
T1 = 16 * 256
T2 = 2 * 256

# Largest wipe-table amplitude the engine may use, for the choice of power shift
WIPE_AMPLITUDE_MAX = 64


def seed_of(*names):
    digest = hashlib.sha256("/".join(names).encode()).digest()
    return int.from_bytes(digest[:8], "little")


def legendre(n):
    table = np.zeros(n, dtype=np.uint8)
    x = np.arange(1, n, dtype=np.int64)
    table[(x * x) % n] = 1
    return table


def weil_code(w, p, n, length):
    table = legendre(n)
    a = (np.arange(length) + p - 1) % n
    return table[a] ^ table[(a + w) % n]


def signs(bits):
    return 1.0 - 2.0 * bits.astype(np.float64)


class Prn:
    def __init__(self, rng):
        self.pilot = (int(rng.integers(1, 5122)), int(rng.integers(1, PRIMARY_N + 1)))
        self.data = (int(rng.integers(1, 5122)), int(rng.integers(1, PRIMARY_N + 1)))
        self.secondary = (int(rng.integers(1, 1804)), int(rng.integers(1, SECONDARY_N + 1)))
        self.pilot_chips = signs(weil_code(*self.pilot, PRIMARY_N, PRIMARY_LEN))
        self.data_chips = signs(weil_code(*self.data, PRIMARY_N, PRIMARY_LEN))
        self.secondary_chips = signs(weil_code(*self.secondary, SECONDARY_N, SECONDARY_LEN))

    def replica(self):
        """Pilot code times sine BOC(1,1) at four samples per chip, indexed by quarter-chip phase."""
        phase = np.arange(CODE_PHASES)
        subcarrier = np.where(phase % 4 < 2, 1.0, -1.0)
        return self.pilot_chips[phase // 4] * subcarrier


class Satellite:
    """One signal, placed so that its code phase at file sample `anchor` is `phase` quarter chips."""

    def __init__(self, prn, rng, cn0_dbhz, doppler_hz, phase, anchor, flip_epoch=None, flip=True):
        self.prn = prn
        self.cn0_dbhz = cn0_dbhz
        self.doppler_hz = doppler_hz
        self.code_rate = CHIP_RATE + doppler_hz / CARRIER_PER_CHIP
        self.chips0 = phase / 4.0 - self.code_rate * anchor / DECIM_RATE
        self.carrier0 = float(rng.random())
        self.symbol_seed = int(rng.integers(0, 2**62))
        self.secondary0 = int(rng.integers(0, SECONDARY_LEN))
        self.anchor = anchor
        self.phase = phase
        if flip_epoch is not None:
            self.force_flip(flip_epoch, flip)

    def force_flip(self, sample, flip):
        """Pick the secondary start so that the pilot sign changes, or holds, at the first epoch after `sample`."""
        period = math.floor(self.chips(sample) / PRIMARY_LEN)
        chips = self.prn.secondary_chips
        for start in range(SECONDARY_LEN):
            index = (period + start) % SECONDARY_LEN
            if (chips[index] != chips[(index + 1) % SECONDARY_LEN]) == flip:
                self.secondary0 = start
                return
        raise ValueError("no secondary start gives the wanted sign")

    def chips(self, sample):
        return self.chips0 + self.code_rate * sample / DECIM_RATE

    def baseband(self, first, count, noise_sigma):
        # Leave out the pilot's BOC(6,1) part, which the 4.092 Msps band does not pass
        sample = np.arange(first, first + count, dtype=np.float64)
        chips = self.chips(sample)
        whole = np.floor(chips).astype(np.int64)
        fraction = chips - whole
        period = np.floor_divide(whole, PRIMARY_LEN)
        chip = whole - period * PRIMARY_LEN
        secondary = self.prn.secondary_chips[(period + self.secondary0) % SECONDARY_LEN]
        symbol_rng = np.random.default_rng(self.symbol_seed)
        symbols = signs(symbol_rng.integers(0, 2, 4096))
        symbol = symbols[period % 4096]
        boc11 = np.where(fraction < 0.5, 1.0, -1.0)
        amplitude = math.sqrt(10 ** (self.cn0_dbhz / 10) * 2 * noise_sigma**2 / DECIM_RATE)
        base_i = 0.5 * self.prn.data_chips[chip] * symbol * boc11
        base_q = math.sqrt(29 / 44) * self.prn.pilot_chips[chip] * secondary * boc11
        angle = 2 * np.pi * (self.carrier0 + self.doppler_hz * sample / DECIM_RATE)
        return amplitude * (base_i + 1j * base_q) * np.exp(1j * angle)

    def truth(self, window_start):
        """Code phase (quarter chips) at a window's sample 0 and Doppler in fine bins."""
        return (4.0 * self.chips(window_start)) % CODE_PHASES, self.doppler_hz / FINE_BIN_HZ


def quantize(x, threshold):
    """Two-bit code c of level 2c+1, one rail."""
    level = np.where(x < 0, -1, 1) * np.where(np.abs(x) >= threshold, 3, 1)
    return ((level - 1) // 2).astype(np.int64)


def make_samples(satellites, count, rng, present_from=0):
    noise_sigma = 1.0
    x = noise_sigma * (rng.standard_normal(count) + 1j * rng.standard_normal(count))
    for satellite in satellites:
        x[present_from:] += satellite.baseband(present_from, count - present_from, noise_sigma)
    code_i = quantize(x.real, noise_sigma)
    code_q = quantize(x.imag, noise_sigma)
    return ((code_i & 3) << 2) | (code_q & 3)


def levels(nibbles):
    code_i = (nibbles >> 2) & 3
    code_q = nibbles & 3
    code_i = np.where(code_i >= 2, code_i - 4, code_i)
    code_q = np.where(code_q >= 2, code_q - 4, code_q)
    return (2 * code_i + 1) + 1j * (2 * code_q + 1)


def partials(snapshot, replica, carr_rate):
    """Partial sums p[m][q] for every code phase q, wiped at the pass rate, in floating point."""
    k = np.arange(SNAPSHOT, dtype=np.int64)
    theta = ((k * carr_rate) % 2**32) / 2.0**32
    wiped = snapshot * np.exp(-2j * np.pi * theta)
    replica_spectrum = np.fft.fft(replica)
    result = np.empty((PARTIALS, CODE_PHASES), dtype=np.complex128)
    for m in range(PARTIALS):
        block = np.zeros(CODE_PHASES, dtype=np.complex128)
        block[m * SAMPLES_PER_MS:(m + 1) * SAMPLES_PER_MS] = wiped[m * SAMPLES_PER_MS:(m + 1) * SAMPLES_PER_MS]
        result[m] = np.fft.ifft(CODE_PHASES * np.fft.ifft(block) * replica_spectrum)
    return result


def epoch_partial():
    """Last partial kept in the second run, which negates every partial that lies mostly after the epoch."""
    q = np.arange(CODE_PHASES)
    k_e = (CODE_PHASES - q) % CODE_PHASES
    half = SAMPLES_PER_MS // 2
    return (k_e - half) // SAMPLES_PER_MS, k_e < half


def powers(p, power_shift):
    """max(|X|^2, |Y|^2) per phase and fine bin index b, shifted."""
    m_e, no_flip = epoch_partial()
    m = np.arange(PARTIALS)[:, None]
    flipped = np.where((m > m_e[None, :]) & ~no_flip[None, :], -p, p)
    padded = np.zeros((FFT_POINTS, CODE_PHASES), dtype=np.complex128)
    padded[:PARTIALS] = p
    x = np.fft.fft(padded, axis=0)
    padded[:PARTIALS] = flipped
    y = np.fft.fft(padded, axis=0)
    return np.maximum(np.abs(x) ** 2, np.abs(y) ** 2).T / 2.0**power_shift


def job_tiles(job, blocks_total):
    first, last = job["first_block"], job["last_block"]
    count = (last - first) % blocks_total + 1
    blocks = [(first + i) % blocks_total for i in range(count)]
    bins = max(job["coarse_bins"], 1)
    coarse = [-(bins // 2) + i for i in range(bins)]
    return blocks, coarse


def fine_of(b):
    return b if b < 8 else b - 16


def circular_distance(a, b):
    d = abs(a - b) % CODE_PHASES
    return min(d, CODE_PHASES - d)


def search(job, nibbles, prn, hypotheses):
    """Noncoherent sums of every tile, peak, runner-up and noise mean of one job."""
    blocks_total = (CODE_PHASES + hypotheses - 1) // hypotheses
    blocks, coarse = job_tiles(job, blocks_total)
    replica = prn.replica()
    windows = job["windows"]
    tiles = {}
    for k in coarse:
        rate = ((job["centre"] + 16 * k) * RATE_PER_FINE_BIN) % 2**32
        total = np.zeros((CODE_PHASES, FFT_POINTS))
        for start in windows:
            snapshot = levels(nibbles[start:start + SNAPSHOT])
            total += powers(partials(snapshot, replica, rate), job["power_shift"])
        total = np.minimum(total, POWER_MAX)
        for block in blocks:
            q = block * hypotheses + np.arange(hypotheses)
            keep = q < CODE_PHASES
            tiles[(block, k)] = (q[keep], total[q[keep] % CODE_PHASES])

    # Noise mean over every unmasked cell and bin
    values = np.concatenate([t[1].ravel() for t in tiles.values()])
    mean = float(values.mean())

    # Candidates with absolute labels, edge bin resolved by the stronger neighbour
    candidates = []
    for (block, k), (q, s) in tiles.items():
        for b in range(FFT_POINTS):
            column = s[:, b]
            top = np.argsort(column)[-8:]
            for i in top:
                d_rel = 16 * k + fine_of(b)
                if fine_of(b) == -8:
                    below = tiles.get((block, k - 1))
                    above = tiles.get((block, k + 1))
                    low = below[1][i, 8] if below is not None else 0.0
                    high = above[1][i, 8] if above is not None else 0.0
                    if high > low:
                        d_rel = 16 * k + 8
                candidates.append((float(column[i]), k, int(q[i]), d_rel))
    candidates.sort(key=lambda c: (c[0], c[1]), reverse=True)
    peak = candidates[0]

    # Runner-up outside the merge zone of the peak
    runner = 0.0
    for power, _, q, d_rel in candidates[1:]:
        near_code = circular_distance(q, peak[2]) <= 4
        gap = abs(d_rel - peak[3])
        if near_code and (gap <= 2 or abs(gap - 16) <= 2):
            continue
        runner = power
        break
    return {
        "peak": peak[0],
        "code_phase": peak[2],
        "doppler": job["centre"] + peak[3],
        "runner": runner,
        "mean": mean,
        "passes": len(blocks) * len(coarse) * len(windows),
    }


def ratio_pass(result, t1, t2):
    return result["peak"] * 256 >= t1 * result["mean"] and result["peak"] * 256 >= t2 * result["runner"]


def power_shift(noncoh):
    """Shift that keeps a 10 ms peak at 50 dB-Hz under 2^31 for any wipe amplitude up to the limit."""
    peak = (WIPE_AMPLITUDE_MAX * 3 * SNAPSHOT) ** 2 * 0.05 * noncoh
    return max(0, math.ceil(math.log2(peak / 2**31)))


def new_job(prn, centre, coarse_bins, first_block, last_block, noncoh=1, new_snapshot=1, push_after=0):
    return {
        "prn": prn,
        "centre": centre,
        "coarse_bins": coarse_bins,
        "first_block": first_block,
        "last_block": last_block,
        "noncoh": noncoh,
        "power_shift": power_shift(noncoh),
        "new_snapshot": new_snapshot,
        "push_after": push_after,
        "t1": T1,
        "t2": T2,
    }


def scenario(test, hypotheses, rng):
    """Signals, sample count and jobs of one directed test."""
    blocks_total = (CODE_PHASES + hypotheses - 1) // hypotheses
    prn_a, prn_b = Prn(rng), Prn(rng)

    def block_of(phase):
        return int(phase) // hypotheses

    def random_phase(block_count=1):
        return float(rng.integers(0, min(block_count * hypotheses, CODE_PHASES) - 8)) + 0.5

    if test == "acq_present_absent":
        phase = random_phase(blocks_total)
        doppler = float(rng.uniform(-4000, 4000))
        centre = int(round(doppler / FINE_BIN_HZ + rng.uniform(-4, 4)))
        sats = [Satellite(prn_a, rng, 45.0, doppler, phase, 0)]
        jobs = [new_job(prn_a, centre, 3, block_of(phase), block_of(phase)),
                new_job(prn_b, centre, 3, block_of(phase), block_of(phase), new_snapshot=0)]
        jobs[0]["windows"] = jobs[1]["windows"] = [0]
        jobs[0]["expect_pass"], jobs[1]["expect_pass"] = 1, 0
        jobs[0]["satellite"], jobs[1]["satellite"] = sats[0], None
        return sats, SNAPSHOT + 64, jobs

    if test in ("acq_sign_flip", "acq_fine_30hz"):
        epoch_ms = 5 if test == "acq_sign_flip" else 3
        phase = float(CODE_PHASES - (epoch_ms * SAMPLES_PER_MS + 2046)) + 0.5
        centre = int(rng.integers(-60, 60))
        if test == "acq_sign_flip":
            doppler = (centre + 2) * FINE_BIN_HZ + 10.0
        else:
            doppler = (centre + 3) * FINE_BIN_HZ + 30.0
        sats = [Satellite(prn_a, rng, 42.0, doppler, phase, 0, flip_epoch=0)]
        jobs = [new_job(prn_a, centre, 1, block_of(phase), block_of(phase))]

    elif test == "acq_epoch_early":
        # The sign changes 61 samples into partial 4, so the second run must negate partial 4 too
        phase = float(CODE_PHASES - (4 * SAMPLES_PER_MS + 61)) + 0.5
        centre = int(rng.integers(-60, 60))
        doppler = (centre + 3) * FINE_BIN_HZ + 25.0
        sats = [Satellite(prn_a, rng, 45.0, doppler, phase, 0, flip_epoch=0)]
        jobs = [new_job(prn_a, centre, 1, block_of(phase), block_of(phase))]
        jobs[0]["t2"] = 4 * 256

    elif test == "acq_coarse_edge":
        phase = random_phase(blocks_total)
        centre = int(rng.integers(-60, 60))
        doppler = (centre + 8) * FINE_BIN_HZ
        sats = [Satellite(prn_a, rng, 45.0, doppler, phase, 0, flip_epoch=0, flip=False)]
        jobs = [new_job(prn_a, centre, 3, block_of(phase), block_of(phase))]

    elif test == "acq_bin_480hz":
        phase = random_phase(blocks_total)
        centre = int(rng.integers(-60, 60))
        doppler = centre * FINE_BIN_HZ + 480.0
        sats = [Satellite(prn_a, rng, 45.0, doppler, phase, 0, flip_epoch=0, flip=False)]
        jobs = [new_job(prn_a, centre, 3, block_of(phase), block_of(phase))]

    elif test == "acq_coarse_alias":
        # The weaker alias comes from the tile searched first
        phase = random_phase(blocks_total)
        centre = int(rng.integers(-60, 60))
        doppler = centre * FINE_BIN_HZ - 450.0
        sats = [Satellite(prn_a, rng, 45.0, doppler, phase, 0, flip_epoch=0, flip=False)]
        jobs = [new_job(prn_a, centre, 3, block_of(phase), block_of(phase))]

    elif test == "acq_wipe_image":
        # Wipe at -125 Hz in the tile that holds the signal
        phase = random_phase(blocks_total)
        centre = -2
        sats = [Satellite(prn_a, rng, 50.0, centre * FINE_BIN_HZ - 450.0, phase, 0, flip_epoch=0, flip=False)]
        jobs = [new_job(prn_a, centre, 3, block_of(phase), block_of(phase))]

    elif test == "acq_short_follow":
        phase_a, phase_b = random_phase(), random_phase()
        centre = int(rng.integers(-60, 60))
        sats = [Satellite(prn_a, rng, 45.0, (centre - 3) * FINE_BIN_HZ + 5.0, phase_a, 0),
                Satellite(prn_b, rng, 45.0, (centre + 5) * FINE_BIN_HZ - 7.0, phase_b, SNAPSHOT)]
        jobs = [new_job(prn_a, centre, 1, block_of(phase_a), block_of(phase_a)),
                new_job(prn_b, centre, 1, block_of(phase_b), block_of(phase_b))]
        jobs[0]["windows"], jobs[1]["windows"] = [0], [SNAPSHOT]
        for job, sat in zip(jobs, sats):
            job["expect_pass"], job["satellite"] = 1, sat
        return sats, 2 * SNAPSHOT + 64, jobs

    elif test == "acq_four_after_long":
        extra = 20000
        phase = random_phase()
        centre = int(rng.integers(-60, 60))
        sats = [Satellite(prn_a, rng, 40.0, (centre + 1) * FINE_BIN_HZ + 12.0, phase, extra)]
        jobs = [new_job(prn_a, centre, 1, block_of(phase), block_of(phase), noncoh=4,
                        push_after=4 * SNAPSHOT + extra)]
        jobs[0]["windows"] = [extra + j * SNAPSHOT for j in range(4)]
        jobs[0]["expect_pass"], jobs[0]["satellite"] = 1, sats[0]
        return sats, 4 * SNAPSHOT + extra, jobs

    elif test == "acq_phase_edges":
        centre = int(rng.integers(-60, 60))
        sats = [Satellite(prn_a, rng, 45.0, (centre - 2) * FINE_BIN_HZ, 20.5, 0),
                Satellite(prn_b, rng, 45.0, (centre + 4) * FINE_BIN_HZ, CODE_PHASES - 0.5, 0)]
        jobs = [new_job(prn_a, centre, 1, 0, 0),
                new_job(prn_b, centre, 1, blocks_total - 1, 0, new_snapshot=0)]
        for job, sat in zip(jobs, sats):
            job["windows"], job["expect_pass"], job["satellite"] = [0], 1, sat
        return sats, SNAPSHOT + 64, jobs

    elif test == "acq_code_doppler":
        centre = int(rng.integers(-4, 4))
        phase_a, phase_b = random_phase(), random_phase()
        sats = [Satellite(prn_a, rng, 45.0, centre * FINE_BIN_HZ - 4000.0, phase_a, 0),
                Satellite(prn_b, rng, 45.0, centre * FINE_BIN_HZ + 4000.0, phase_b, 0)]
        jobs = [new_job(prn_a, centre - 64, 1, block_of(phase_a), block_of(phase_a)),
                new_job(prn_b, centre + 64, 1, block_of(phase_b), block_of(phase_b), new_snapshot=0)]
        for job, sat in zip(jobs, sats):
            job["windows"], job["expect_pass"], job["satellite"], job["exact"] = [0], 1, sat, 1
        return sats, SNAPSHOT + 64, jobs

    elif test == "acq_busy_counters":
        phase = random_phase()
        centre = int(rng.integers(-60, 60))
        sats = [Satellite(prn_a, rng, 45.0, (centre + 4) * FINE_BIN_HZ, phase, 0)]
        jobs = [new_job(prn_a, centre, 2, block_of(phase), block_of(phase))]

    elif test == "acq_reset_mid_job":
        restart = SNAPSHOT + 4000
        phase_a, phase_b = random_phase(), random_phase()
        centre = int(rng.integers(-60, 60))
        sats = [Satellite(prn_a, rng, 45.0, (centre + 2) * FINE_BIN_HZ, phase_a, 0),
                Satellite(prn_b, rng, 45.0, (centre - 5) * FINE_BIN_HZ, phase_b, restart)]
        jobs = [new_job(prn_a, centre, 2, block_of(phase_a), block_of(phase_a)),
                new_job(prn_b, centre, 1, block_of(phase_b), block_of(phase_b), push_after=restart)]
        jobs[0]["windows"], jobs[1]["windows"] = [0], [restart]
        jobs[0]["expect_pass"], jobs[0]["satellite"] = 1, sats[0]
        jobs[1]["expect_pass"], jobs[1]["satellite"] = 1, sats[1]
        return sats, restart + SNAPSHOT + 64, jobs

    elif test == "acq_busy_target":
        first = int(rng.integers(0, blocks_total - 4))
        phase_a = float(first * hypotheses + rng.integers(hypotheses, 2 * hypotheses)) + 0.5
        phase_b = float(first * hypotheses + rng.integers(2 * hypotheses, 3 * hypotheses)) + 0.5
        centre = int(rng.integers(-20, 20))
        sats = [Satellite(prn_a, rng, 45.0, centre * FINE_BIN_HZ + 2100.0, phase_a, 0),
                Satellite(prn_b, rng, 45.0, centre * FINE_BIN_HZ - 1450.0, phase_b, 0)]
        # Push after the capture so that the counters see search time alone
        jobs = [new_job(prn_a, centre, 11, first, first + 3, push_after=SNAPSHOT),
                new_job(prn_b, centre, 11, first, first + 3, new_snapshot=0)]
        for job, sat in zip(jobs, sats):
            job["windows"], job["expect_pass"], job["satellite"] = [0], 1, sat
        return sats, SNAPSHOT, jobs

    else:
        raise SystemExit(f"unknown test {test}")

    jobs[0]["windows"], jobs[0]["expect_pass"], jobs[0]["satellite"] = [0], 1, sats[0]
    return sats, SNAPSHOT + 64, jobs


TESTS = ["acq_present_absent", "acq_sign_flip", "acq_coarse_edge", "acq_coarse_alias", "acq_wipe_image", "acq_bin_480hz", "acq_fine_30hz",
         "acq_short_follow", "acq_four_after_long", "acq_phase_edges", "acq_code_doppler", "acq_busy_counters",
         "acq_reset_mid_job", "acq_busy_target", "acq_epoch_early"]


def run(test, build, seed_name, out):
    hypotheses = HYPOTHESES[build]
    rng = np.random.default_rng(seed_of(test, seed_name))
    sats, count, jobs = scenario(test, hypotheses, rng)
    print(f"{test}: build {build}, {hypotheses} hypotheses, {count} samples, {len(jobs)} jobs", flush=True)
    nibbles = make_samples(sats, count, rng)
    os.makedirs(out, exist_ok=True)
    with open(os.path.join(out, "samples.hex"), "w", encoding="ascii") as handle:
        handle.write("\n".join(f"{v:x}" for v in nibbles))
        handle.write("\n")

    lines = [f"samples {count} {ANTENNA1_SHIFT}"]
    ok = True
    for index, job in enumerate(jobs):
        prn = job["prn"]
        result = search(job, nibbles, prn, hypotheses)
        ratio = result["peak"] / result["mean"]
        spread = result["peak"] / max(result["runner"], 1e-30)
        predicted = int(ratio_pass(result, job["t1"], job["t2"]))
        sat = job["satellite"]
        if sat is not None:
            truth_q, truth_d = sat.truth(job["windows"][0])
        else:
            truth_q, truth_d = -1.0, 0.0
        print(f"{test}: job {index} passes {result['passes']}, peak at phase {result['code_phase']} "
              f"doppler {result['doppler']}, truth {truth_q:.2f} / {truth_d:.2f}, peak/mean {ratio:.1f}, "
              f"peak/runner-up {spread:.2f}, predicted pass {predicted}", flush=True)
        if predicted != job["expect_pass"]:
            print(f"{test}: job {index} model does not give the intended ratio-test outcome", flush=True)
            ok = False
        if sat is not None and (circular_distance(result["code_phase"], int(math.floor(truth_q))) > 1
                                or abs(result["doppler"] - truth_d) > 1.0):
            print(f"{test}: job {index} model peak is more than one cell or bin from the truth", flush=True)
            ok = False
        lines.append(" ".join(str(v) for v in (
            "job", index, 16 + index, *prn.pilot, *prn.data, *prn.secondary, job["centre"], job["coarse_bins"],
            job["first_block"], job["last_block"], job["noncoh"], job["power_shift"], job["t1"], job["t2"],
            job["new_snapshot"], job["push_after"], job["windows"][0], result["passes"])))
        lines.append(" ".join(str(v) for v in (
            "expect", index, predicted, result["code_phase"], result["doppler"], int(round(ratio * 1000)),
            int(round(truth_q * 1000)), int(round(truth_d * 1000)), 1 if sat is not None else 0,
            job.get("exact", 0))))
    with open(os.path.join(out, "plan.txt"), "w", encoding="ascii") as handle:
        handle.write("\n".join(lines) + "\n")
    print(f"{test}: wrote {out}", flush=True)
    return ok


# Reacquisition thresholds of the outage test, 8.8 fixed point
REACQ_T1 = 20 * 256
REACQ_T2 = 2 * 256


def partial_window(build, seed_name, cn0_dbhz=45.0, trials=25):
    """Peak 1 of a narrow search on a snapshot whose signal starts m ms in, for m = 1 to 10 ms of signal."""
    hypotheses = HYPOTHESES[build]
    blocks_total = (CODE_PHASES + hypotheses - 1) // hypotheses
    rng = np.random.default_rng(seed_of("partial_window", build, seed_name))
    prn = Prn(rng)
    offsets = tuple(i / 8 for i in range(8))
    print(f"partial window: build {build}, {cn0_dbhz} dB-Hz, {len(offsets) * trials} searches per length, "
          f"thresholds {REACQ_T1 / 256:g} and {REACQ_T2 / 256:g}", flush=True)
    print("signal ms  passed  Doppler all  Doppler passed  code all  code passed  peak/mean min  peak/runner-up min",
          flush=True)
    for present_ms in range(1, PARTIALS + 1):
        present_from = (PARTIALS - present_ms) * SAMPLES_PER_MS
        passed = 0
        worst = {"doppler": 0.0, "doppler_passed": 0.0, "code": 0.0, "code_passed": 0.0}
        low_ratio, low_spread = math.inf, math.inf
        for offset in offsets:
            for _ in range(trials):
                # Place the signal a few bins off a narrow job's centre, anywhere in the code
                centre = int(rng.integers(-40, 41))
                doppler = (centre + int(rng.integers(-3, 4)) + offset) * FINE_BIN_HZ
                phase = float(rng.uniform(0, CODE_PHASES))
                block = int(phase) // hypotheses
                satellite = Satellite(prn, rng, cn0_dbhz, doppler, phase, 0)
                nibbles = make_samples([satellite], SNAPSHOT, rng, present_from)
                job = new_job(prn, centre, 1, (block - 1) % blocks_total, (block + 1) % blocks_total)
                job["windows"] = [0]
                result = search(job, nibbles, prn, hypotheses)

                # Errors of peak 1 against the truth at the window start
                truth_q, truth_d = satellite.truth(0)
                doppler_error = abs(result["doppler"] - truth_d)
                code_error = circular_distance(result["code_phase"] + 0.5, truth_q) / 4.0
                ok = ratio_pass(result, REACQ_T1, REACQ_T2)
                worst["doppler"] = max(worst["doppler"], doppler_error)
                worst["code"] = max(worst["code"], code_error)
                if ok:
                    passed += 1
                    worst["doppler_passed"] = max(worst["doppler_passed"], doppler_error)
                    worst["code_passed"] = max(worst["code_passed"], code_error)
                    low_ratio = min(low_ratio, result["peak"] / result["mean"])
                    low_spread = min(low_spread, result["peak"] / max(result["runner"], 1e-30))
        print(f"{present_ms:9d}  {passed:3d}/{len(offsets) * trials:<3d}  {worst['doppler']:11.2f}  "
              f"{worst['doppler_passed']:14.2f}  {worst['code']:8.3f}  {worst['code_passed']:11.3f}  "
              f"{low_ratio:13.1f}  {low_spread:18.2f}", flush=True)


def main(argv):
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--build", choices=sorted(HYPOTHESES), required=True)
    parser.add_argument("--test", help="test name, or 'all'")
    parser.add_argument("--seed", default="amber", help="seed name")
    parser.add_argument("--out", help="folder of the test's plan and samples")
    parser.add_argument("--partial-window", action="store_true",
                        help="print peak 1 errors and ratios of searches on a partly covered window")
    args = parser.parse_args(argv)
    if args.partial_window:
        partial_window(args.build, args.seed)
        return 0
    if args.test is None or args.out is None:
        parser.error("--test and --out are needed without --partial-window")
    tests = TESTS if args.test == "all" else [args.test]
    ok = True
    for test in tests:
        out = args.out if len(tests) == 1 else os.path.join(args.out, test)
        ok = run(test, args.build, args.seed, out) and ok
    return 0 if ok else 1


if __name__ == "__main__":
    sys.exit(main(sys.argv[1:]))
