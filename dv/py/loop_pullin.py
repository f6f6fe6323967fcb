#!/usr/bin/env python3
"""Pull-in model of the carrier loop after a handoff."""

import argparse
import math
import sys

import numpy as np

BUILDS = {
    # sample rate, apply delay
    "survey": (40.92e6, 240),
    "lite": (16.368e6, 96),
}

BASE_PERIOD = 0.001
LOCK_COUNT = 10
PLL_GOOD = 4096
FLL_GOOD = 910
HOLD_PLL = False
PLL_SHIFT = 0
FLL_STOP = False


def fold(x):
    return ((x + 2 ** 14) % 2 ** 15) - 2 ** 14


def coefficients(sample_rate, pll_bn, fll_bn):
    """Carrier coefficients, mapped from bandwidths as the engine specifies."""
    rate_per_hz = 2.0 ** 32 / sample_rate
    omega = pll_bn / 0.7845
    omega_fll = fll_bn / 0.53
    return {
        "pll_k1": int(2.4 * omega * rate_per_hz),
        "pll_k2": int(1.1 * omega ** 2 * BASE_PERIOD * rate_per_hz * 256.0),
        "pll_k3": int(omega ** 3 * BASE_PERIOD ** 2 * rate_per_hz * 32768.0),
        "fll_k1": int(1.414 * omega_fll * rate_per_hz),
        "fll_k2": int(omega_fll ** 2 * BASE_PERIOD * rate_per_hz * 128.0),
    }


class Detector:
    def __init__(self, limit):
        self.limit, self.count, self.flag = limit, 0, False

    def step(self, good):
        self.count = min(self.count + 1, self.limit) if good else max(self.count - 1, 0)
        if self.count == self.limit:
            self.flag = True
        elif self.count == 0:
            self.flag = False


class Channel:
    """Carrier filter, detectors and mode of one channel, in the engine's integers."""

    def __init__(self, build, coef, schedule=None):
        self.sample_rate, self.apply_delay = BUILDS[build]
        self.per_ms = int(round(self.sample_rate * BASE_PERIOD))
        self.coef = coef
        self.schedule = schedule or (0, 0)
        self.hold_pll = False
        self.acc_freq = 0
        self.acc_accel = 0
        self.rate = 0
        self.ref = 0
        self.prev_valid = False
        self.pll_avg = 8192
        self.fll_avg = 0
        self.pll = Detector(LOCK_COUNT)
        self.fll = Detector(LOCK_COUNT)
        self.locked = False
        self.dumps = 0

    def fll_gains(self):
        """FLL gains, widened by 2^shift for the first dumps of a pull-in schedule."""
        shift, dumps = self.schedule
        scale = 1 << shift if self.dumps < dumps else 1
        return self.coef["fll_k1"] * scale, self.coef["fll_k2"] * scale * scale

    def update(self, e):
        m2 = 10 if self.locked else 1
        e_f = fold(e - self.ref) if self.prev_valid else 0
        fll_on = 0 if self.locked or (FLL_STOP and self.fll.flag) else 1
        fll_k1, fll_k2 = self.fll_gains()
        wide = self.dumps < self.schedule[1]
        ps = PLL_SHIFT if wide else 0
        k1, k2, k3 = self.coef["pll_k1"] << ps, self.coef["pll_k2"] << (2 * ps), self.coef["pll_k3"] << (3 * ps)
        p1 = e * k1
        pll_int = 0 if (self.hold_pll and self.dumps < self.schedule[1]) else 1
        self.acc_accel += pll_int * e * k3 * m2 * m2 + fll_on * e_f * fll_k2 * 256
        self.acc_freq += pll_int * e * k2 * m2 + fll_on * e_f * fll_k1 * 256 + (self.acc_accel >> 7)
        self.rate = (self.acc_freq + (p1 << 8) + (1 << 23)) >> 24
        self.ref = e - ((p1 * self.per_ms) >> 32) if not self.locked else e
        shift = 1 if self.locked else 4
        self.pll_avg += (abs(e) - self.pll_avg) >> shift
        self.pll.step(self.pll_avg <= PLL_GOOD)
        if self.prev_valid:
            self.fll_avg += (e_f - self.fll_avg) >> shift
            self.fll.step(abs(self.fll_avg) <= FLL_GOOD)
        self.prev_valid = True
        self.dumps += 1


def run(build, coef, doppler_error, phase_error, amplitude_loss_db, cn0_dbhz, rng, limit_ms=400, schedule=None,
        trace=None):
    """Milliseconds from the start to TRACK_LOCKED with PLL lock, -1 for none, and whether it held."""
    ch = Channel(build, coef, schedule)
    ch.hold_pll = HOLD_PLL
    fs = ch.sample_rate
    rate_lsb_hz = fs / 2.0 ** 32
    cn0 = 10.0 ** ((cn0_dbhz + amplitude_loss_db) / 10.0)
    epoch_offset = int(rng.integers(0, 10))
    # Replica starts at the true rate plus the error, so the signal sits below it
    offset_hz = -doppler_error
    phase = phase_error
    rate_old = 0
    elapsed = 0
    lock_ms = -1
    held = True
    while elapsed < limit_ms * ch.per_ms:
        count = ch.per_ms * (10 if ch.locked else 1)
        early = ch.apply_delay if elapsed else 0
        step_old = offset_hz / fs - rate_old * rate_lsb_hz / fs
        step_new = offset_hz / fs - ch.rate * rate_lsb_hz / fs
        mid = phase + step_old * early + step_new * (count - early) / 2.0
        phase += step_old * early + step_new * (count - early)
        rate_old = ch.rate
        amplitude = math.sqrt(2.0 * cn0 * count / fs)
        freq = step_new * fs
        amplitude *= abs(np.sinc(freq * count / fs))
        re = amplitude * math.cos(2.0 * math.pi * mid) + rng.normal()
        im = amplitude * math.sin(2.0 * math.pi * mid) + rng.normal()
        e = fold(int(round(math.atan2(im, re) / (2.0 * math.pi) * 65536.0)))
        ch.update(e)
        elapsed += count
        ms = elapsed // ch.per_ms
        if trace is not None:
            trace.append((ms, freq, e / 65536.0, ch.pll_avg, ch.fll_avg, ch.pll.flag, ch.fll.flag, ch.locked))
        if ch.locked:
            if not ch.pll.flag and not ch.fll.flag:
                held = False
            continue
        epoch = (ms + epoch_offset) % 10 == 0
        if ch.pll.flag and ch.fll.flag and epoch:
            ch.locked = True
            ch.prev_valid = False
            lock_ms = elapsed / ch.per_ms
            # Keep the averages of 10 ms dumps short from the switch on
    return lock_ms, held


def code_error_at(dll_bn, dll_shift, code_error, lock_ms, cn0_dbhz, rng, spacing=0.125):
    """Code error in chips at lock_ms of pull-in, with the DLL widened by 2^dll_shift on 1 ms dumps.

    The early and late taps are taken with the subcarrier aligned. A start a quarter chip off has its subcarrier a
    quarter period out, where the taps are equal until the SLL has turned it, so the errors found here are lower
    bounds.
    """
    slope = 1.0 / (1.0 - spacing)
    gain = 4.0 * dll_bn * (1 << dll_shift) / slope * BASE_PERIOD
    amplitude = math.sqrt(2.0 * 10.0 ** (cn0_dbhz / 10.0) * BASE_PERIOD)
    tau = code_error
    for _ in range(int(lock_ms)):
        early = amplitude * max(0.0, 1.0 - abs(tau - spacing)) + rng.normal()
        late = amplitude * max(0.0, 1.0 - abs(tau + spacing)) + rng.normal()
        total = abs(early) + abs(late)
        disc = (abs(early) - abs(late)) / total if total else 0.0
        tau -= gain * disc
    return tau


def code_table(args, rng):
    """Worst code error left at the switch to 10 ms dumps, over the start range and lock times."""
    for shift in range(0, 6):
        row = []
        for lock_ms in (20, 30, 40, 60, 90):
            worst = max(abs(code_error_at(args.dll, shift, error, lock_ms, 45.0, rng)) for error in (-0.25, 0.25)
                        for _ in range(20))
            row.append("%2d ms %.3f" % (lock_ms, worst))
        print("DLL %5.1f Hz (2^%d): code error at the switch, %s chip" % (args.dll * (1 << shift), shift,
                                                                          ", ".join(row)), flush=True)
    return 0


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--build", default="survey", choices=sorted(BUILDS))
    parser.add_argument("--pll", type=float, default=10.0)
    parser.add_argument("--fll", type=float, default=10.0)
    parser.add_argument("--fll-k2-scale", type=float, default=1.0, help="scale of the FLL's second gain")
    parser.add_argument("--shift", type=int, default=0, help="FLL widening, 2^shift")
    parser.add_argument("--wide-dumps", type=int, default=0, help="dumps at the widened FLL")
    parser.add_argument("--loss", type=float, default=0.0, help="prompt loss in dB")
    parser.add_argument("--trials", type=int, default=200)
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--trace", type=float, default=None, help="trace one start with this Doppler error")
    parser.add_argument("--pll-shift", type=int, default=0, help="PLL widening, 2^shift")
    parser.add_argument("--hold-pll", action="store_true", help="PLL integrators off while the FLL is wide")
    parser.add_argument("--fll-stop", action="store_true", help="FLL off once its lock flag is set")
    parser.add_argument("--dll", type=float, default=None, help="tabulate code pull-in of a DLL of this bandwidth")
    args = parser.parse_args()
    global HOLD_PLL, PLL_SHIFT, FLL_STOP
    FLL_STOP = args.fll_stop
    PLL_SHIFT = args.pll_shift
    HOLD_PLL = args.hold_pll

    rng = np.random.default_rng(args.seed)
    if args.dll is not None:
        return code_table(args, rng)
    coef = coefficients(BUILDS[args.build][0], args.pll, args.fll)
    coef["fll_k2"] = int(coef["fll_k2"] * args.fll_k2_scale)
    schedule = (args.shift, args.wide_dumps)
    print("coefficients", coef, "schedule", schedule, flush=True)
    if args.trace is not None:
        trace = []
        lock, held = run(args.build, coef, args.trace, rng.uniform(-0.5, 0.5), args.loss, 45.0, rng,
                         schedule=schedule, trace=trace)
        for row in trace[:200]:
            print("%4d ms  f %7.2f Hz  e %6.3f  pll_avg %5d  fll_avg %5d  pll %d fll %d locked %d" % row)
        print("lock", lock, "held", held)
        return 0
    worst = 0
    misses = 0
    times = []
    for doppler in np.linspace(-62.5, 62.5, 11):
        row = []
        for _ in range(args.trials // 11 + 1):
            lock, held = run(args.build, coef, doppler, rng.uniform(-0.5, 0.5), args.loss, 45.0, rng,
                             schedule=schedule)
            if lock < 0 or not held:
                misses += 1
                lock = 400
            row.append(lock)
        times += row
        worst = max(worst, max(row))
        print("Doppler error %6.1f Hz: lock median %.0f ms, worst %.0f ms" % (doppler, np.median(row), max(row)),
              flush=True)
    print("worst %.0f ms, 99th percentile %.0f ms, misses %d" % (worst, np.percentile(times, 99), misses))
    return 0


if __name__ == "__main__":
    sys.exit(main())
