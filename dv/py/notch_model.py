#!/usr/bin/env python3
"""Floating-point model of the adaptive notch filters behind the quantizer and AGC."""

import argparse
import math
import os
import sys
import time
import zlib

import numpy as np

CHIP_RATE = 1.023e6
BUILDS = {
    "survey": {"fs": 40.92e6, "level_power": 72.0, "noise_gain": 6.0},
    "lite": {"fs": 16.368e6, "level_power": 2.0 ** (15 / 8), "noise_gain": 2.0},
}
AGC_LEVEL_SURVEY = 9
DEFAULTS = {"a": 6, "step_shift": 10, "on": 0.5, "off": 0.25, "hold": 2048}

START = time.time()


def say(text):
    print(f"[{time.time() - START:6.1f} s] {text}", flush=True)


def rng_for(name):
    return np.random.default_rng(zlib.crc32(name.encode()))


# Quantizers and AGC

def quantize_survey(v):
    def rail(u):
        return 2.0 * np.clip(np.floor(u / 2.0), -8, 7) + 1.0
    return rail(v.real) + 1j * rail(v.imag)


def quantize_lite(v):
    return np.where(v < 0, -1.0, 1.0) * np.where(np.abs(v) >= 2.0, 3.0, 1.0)


def occupancy(build, v):
    if build == "survey":
        q = quantize_survey(v)
        return np.mean((np.abs(q.real) >= AGC_LEVEL_SURVEY) | (np.abs(q.imag) >= AGC_LEVEL_SURVEY), axis=0)
    return np.mean(np.abs(v) >= 2.0, axis=0)


def agc_gain(build, v, target):
    """Gain per column that puts the quantizer's occupancy at the target (bisection in log gain)."""
    low = np.full(v.shape[1], -12.0)
    high = np.full(v.shape[1], 6.0)
    for _ in range(40):
        mid = 0.5 * (low + high)
        above = occupancy(build, v * np.exp(mid)) > target
        high = np.where(above, mid, high)
        low = np.where(above, low, mid)
    return np.exp(0.5 * (low + high))


def agc_target(build):
    rng = rng_for("agc-target-" + build)
    n = 1 << 18
    if build == "survey":
        noise = (rng.normal(size=(n, 1)) + 1j * rng.normal(size=(n, 1))) * BUILDS[build]["noise_gain"]
    else:
        noise = rng.normal(size=(n, 1)) * BUILDS[build]["noise_gain"]
    return float(occupancy(build, noise)[0])


def front_end(build, raw, gain, dc_offset=0.0, blank_threshold=None):
    """Quantize, remove DC and mix (lite), blank. Returns the notch input and the held flags."""
    if build == "survey":
        q = quantize_survey(raw * gain)
    else:
        q = quantize_lite(raw * gain + dc_offset)
        q = q - np.round(q.mean(axis=0, keepdims=True))
        k = np.arange(q.shape[0])[:, None]
        q = q * (-1j) ** (k % 4)
    held = np.zeros(q.shape, dtype=bool)
    if blank_threshold is not None:
        held = (np.abs(q.real) > blank_threshold) | (np.abs(q.imag) > blank_threshold)
        q = np.where(held, 0.0, q)
    return q, held


# Notch cascade and requantizer

class Notch:
    """Cascade of units in auto (or off) over a batch of columns, one sample at a time."""

    def __init__(self, build, columns, units=2, a=6, step_shift=10, on=0.5, off=0.25, hold=2048, mode="auto",
                 pair_rule="leader", real_floor=None):
        self.lite = build == "lite"
        self.pair_rule = pair_rule
        self.real_floor = real_floor
        self.units = units
        self.ka = 1.0 - 2.0 ** -a
        self.mu = 2.0 ** -max(step_shift, a)
        self.on, self.off, self.hold = on, off, max(hold, 1)
        self.mode = mode
        self.target = BUILDS[build]["level_power"]
        shape = (units, columns)
        self.z = np.zeros(shape, complex)
        self.pending = np.zeros(shape, complex)
        self.xf = np.zeros(shape, complex)
        self.xf_follow = np.zeros(shape, complex)
        self.power = np.zeros(shape)
        self.engaged = np.zeros(shape, dtype=bool)
        self.run = np.zeros(shape, dtype=np.int64)
        self.q = np.zeros(columns)
        if real_floor is not None:
            self.z[:] = real_floor
        self.xf_passenger = np.zeros(shape, complex)
        self.xf_passenger_follow = np.zeros(shape, complex)

    def step(self, x, live, passenger=None):
        """One sample. Returns the cascade output, the passenger's output and the per-unit notching flags."""
        keep = np.where(live, self.ka, 1.0)
        notching = self.engaged.copy() if self.mode == "auto" else np.full(self.engaged.shape, self.mode == "forced")
        for u in range(self.units):
            z = self.z[u].copy()

            # Run the leader section
            prev = self.xf[u].copy()
            p = z * prev
            xf = x + keep * p
            y = (xf - p) * live
            self.xf[u] = xf
            out = np.where(notching[u], y, x)

            # Move the passenger through the same filter
            if passenger is not None:
                prev_p = self.xf_passenger[u].copy()
                pp = z * prev_p
                xfp = passenger + keep * pp
                self.xf_passenger[u] = xfp
                passenger_out = np.where(notching[u], (xfp - pp) * live, passenger)

            # Run the follower at the image of the zero
            if self.lite:
                image = -np.conj(z)
                prev_follow = self.xf_follow[u].copy()
                pf = image * prev_follow
                xff = (y if self.pair_rule == "pair" else out) + keep * pf
                self.xf_follow[u] = xff
                y_pair = (xff - pf) * live
                out = np.where(notching[u], y_pair, out)
                if passenger is not None:
                    pfp = image * self.xf_passenger_follow[u]
                    xffp = passenger_out + keep * pfp
                    self.xf_passenger_follow[u] = xffp
                    passenger_out = np.where(notching[u], (xffp - pfp) * live, passenger_out)

            # Apply the pending update within the unit circle
            trial = z + self.pending[u]
            inside = trial.real ** 2 + trial.imag ** 2 <= 1.0
            if self.real_floor is not None:
                inside &= trial.real >= self.real_floor
            self.z[u] = np.where(inside, trial, z)

            # Form the next update from the power of earlier xf
            adapt = live & (notching[0] if (u > 0 and self.mode == "auto") else True)
            _, exponent = np.frexp(self.power[u] * 16.0)
            scale = np.where(self.power[u] * 16.0 < 2.0, 16.0, 16.0 * 2.0 ** -(exponent - 1.0))
            if self.lite and self.pair_rule == "pair":
                gradient = y_pair * np.conj(prev) - np.conj(y_pair) * prev_follow
            else:
                gradient = y * np.conj(prev)
            update = gradient * (self.mu * scale)
            update = np.clip(update.real, -0.5, 0.5) + 1j * np.clip(update.imag, -0.5, 0.5)
            self.pending[u] = np.where(adapt, update, 0.0)
            self.power[u] = np.where(adapt, self.power[u] + ((xf.real ** 2 + xf.imag ** 2) - self.power[u]) / 32.0,
                                     self.power[u])

            # Count the engage run on this sample's zero
            if self.mode == "auto":
                m = z.real ** 2 + z.imag ** 2
                cond = np.where(self.engaged[u], m < self.off, m > self.on)
                run = np.where(cond, self.run[u] + 1, 0)
                flip = run >= self.hold
                self.engaged[u] = self.engaged[u] ^ flip
                self.run[u] = np.where(flip, 0, run)

            x = out
            if passenger is not None:
                passenger = passenger_out
        return x, passenger, notching

    def run_block(self, x, held, passenger=None, record_z=False, record_every=1):
        """Run a block of samples. Returns the requantized output (and the passenger's) and traces."""
        n, columns = x.shape
        live_all = ~held
        out = np.zeros((n, columns), complex)
        cascade = np.zeros((n, columns), complex)
        out_passenger = np.zeros((n, columns), complex) if passenger is not None else None
        any_notch = np.zeros((n, columns), dtype=bool)
        first_notch = np.full((self.units, columns), -1, dtype=np.int64)
        z_trace = np.zeros((-(-n // record_every), self.units, columns), complex) if record_z else None
        for k in range(n):
            if record_z and k % record_every == 0:
                z_trace[k // record_every] = self.z
            live = live_all[k]
            c, c_passenger, notching = self.step(x[k], live, None if passenger is None else passenger[k])
            first_notch = np.where((first_notch < 0) & notching, k, first_notch)
            notch_now = notching.any(axis=0)
            any_notch[k] = notch_now

            # Requantize with the gain of the power before this sample
            cascade[k] = c
            gain = np.sqrt(self.target / np.maximum(self.q, 0.5))
            out[k] = np.where(notch_now, requantize(c * gain), x[k])
            if passenger is not None:
                out_passenger[k] = np.where(notch_now, requantize((c + c_passenger) * gain), x[k] + passenger[k])
            self.q = np.where(live, self.q + ((c.real ** 2 + c.imag ** 2) - self.q) / 32.0, self.q)
        return {"out": out, "cascade": cascade, "out_passenger": out_passenger, "notch": any_notch, "first": first_notch, "z": z_trace}


def requantize(v):
    def rail(u):
        return np.clip(np.floor(u + 0.5), -31, 31)
    return rail(v.real) + 1j * rail(v.imag)


# Interferers

def cw(n, fs, freq, amplitude, phase, start=0):
    t = np.arange(n)[:, None]
    tone = amplitude * np.exp(1j * (2 * np.pi * freq * t / fs + phase))
    return np.where(t >= start, tone, 0.0)


def noise(rng, build, n, columns):
    if build == "survey":
        return rng.normal(size=(n, columns)) + 1j * rng.normal(size=(n, columns))
    return rng.normal(size=(n, columns)).astype(complex)


def interferer(build, n, offsets, jn_db, phases, start=0):
    """CW at the offsets (Hz from the carrier), J/N in dB over the sample band, from sample start."""
    fs = BUILDS[build]["fs"]
    jn = 10.0 ** (np.asarray(jn_db) / 10.0)
    if build == "survey":
        return cw(n, fs, np.asarray(offsets), np.sqrt(2.0 * jn), phases, start)
    return cw(n, fs, fs / 4 + np.asarray(offsets), np.sqrt(2.0 * jn), phases, start).real.astype(complex)


# Engage time and frequency error

def wrap(freq, fs):
    return np.mod(freq + fs / 2, fs) - fs / 2


def engage_runs(build, jn_list, offsets, seeds, settings, after_ms=2.0, before=4096, **options):
    fs = BUILDS[build]["fs"]
    after = int(after_ms * 1e-3 * fs)
    n = before + after
    grid = [(jn, off, s) for jn in jn_list for off in offsets for s in range(seeds)]
    columns = len(grid)
    rng = rng_for(f"engage-{build}")
    jn_col = np.array([g[0] for g in grid], float)
    off_col = np.array([g[1] for g in grid], float)
    phases = rng.uniform(0, 2 * np.pi, columns)
    raw = noise(rng, build, n, columns) + interferer(build, n, off_col, jn_col, phases, before)
    target = agc_target(build)
    gain = agc_gain(build, raw[before:before + 16384], target)
    gains = np.where(np.arange(n)[:, None] < before, BUILDS[build]["noise_gain"], gain[None, :])
    x, held = front_end(build, raw, gains)
    notch = Notch(build, columns, units=1, **settings, **options)
    result = notch.run_block(x, held, record_z=True)
    first = result["first"][0]
    engage_ms = np.where(first >= 0, (first - before) / fs * 1e3, np.inf)

    # Take the frequency of the zero over the last millisecond
    tail = result["z"][-int(1e-3 * fs):, 0, :]
    freq = np.angle(tail) * fs / (2 * np.pi)
    error = wrap(freq - off_col[None, :], fs)
    image_error = wrap(freq - (fs / 2 - off_col[None, :]), fs)
    return grid, engage_ms, error, image_error, np.abs(tail[-1])


def report_engage(build, settings, jn_list, offsets, seeds, lines, **options):
    say(f"{build}: engage time after a CW onset, {seeds} seeds per point")
    grid, engage_ms, error, image_error, radius = engage_runs(build, jn_list, offsets, seeds, settings, **options)
    rows = []
    for jn in jn_list:
        for off in offsets:
            sel = np.array([g[0] == jn and g[1] == off for g in grid])
            times = engage_ms[sel]
            err = error[:, sel]
            if build == "lite":
                # The leader may settle on either tone of the pair
                on_image = np.abs(np.mean(image_error[:, sel], axis=0)) < np.abs(np.mean(err, axis=0))
                err = np.where(on_image[None, :], image_error[:, sel], err)
                images = int(on_image.sum())
            else:
                images = 0
            rows.append((jn, off, np.max(times), np.mean(times), err.mean(), np.sqrt(np.mean(err ** 2)), images))
            line = (f"{build} J/N {jn:4.0f} dB offset {off / 1e6:+5.2f} MHz: engage mean {np.mean(times):.3f} ms, "
                    f"worst {np.max(times):.3f} ms, frequency error mean {err.mean():+8.1f} Hz, "
                    f"RMS {np.sqrt(np.mean(err ** 2)):7.1f} Hz")
            if build == "lite":
                line += f", on the image {images} of {sel.sum()}"
            say(line)
            lines.append(line)
    return rows


def false_engage(build, settings, runs, lines, chunk_ms=2.5, overlap=8192, **options):
    """Noise alone: each 100 ms run is cut into chunks that overlap by more than a hold, run side by side."""
    fs = BUILDS[build]["fs"]
    chunk = int(chunk_ms * 1e-3 * fs)
    chunks = int(math.ceil(0.1 * fs / chunk))
    columns = runs * chunks
    rng = rng_for(f"noise-only-{build}")
    n = chunk + overlap
    say(f"{build}: noise alone, {runs} runs of 100 ms as {columns} columns of {n} samples")
    raw = noise(rng, build, n, columns)
    x, held = front_end(build, raw, BUILDS[build]["noise_gain"])
    notch = Notch(build, columns, units=1, **settings, **options)
    result = notch.run_block(x, held, record_z=True, record_every=16)
    m = np.abs(result["z"][overlap // 16:, 0, :]) ** 2
    engages = int((result["first"][0] >= overlap).sum())
    line = (f"{build} noise alone: {engages} engages in {runs} x 100 ms, |z|^2 mean {m.mean():.4f}, "
            f"above on-threshold {np.mean(m > settings['on']):.2e} of samples, largest {m.max():.3f}")
    say(line)
    lines.append(line)
    return engages, m


# Sweep rate

def chirp(n, fs, start_freq, rate_hz_per_s, amplitude, start=0):
    # Hold the tone at start_freq until the sweep starts
    t = np.arange(n)[:, None] / fs
    swept = np.maximum(np.arange(n)[:, None] - start, 0) / fs
    return amplitude * np.exp(2j * np.pi * (start_freq * t + 0.5 * rate_hz_per_s * swept ** 2))


def sweep_limit(rates_khz_ms, lines, jn_db=30.0, offset=0.3e6):
    """Residual CW at the notch output against the sweep rate, J/N 30 dB, survey."""
    build = "survey"
    fs = BUILDS[build]["fs"]
    static = int(0.5e-3 * fs)
    n = static + int(1.5e-3 * fs)
    columns = len(rates_khz_ms)
    rng = rng_for("sweep")
    amplitude = math.sqrt(2.0 * 10.0 ** (jn_db / 10.0))
    tone = chirp(n, fs, offset, np.asarray(rates_khz_ms) * 1e6, amplitude, static)
    raw = noise(rng, build, n, columns)
    gain = agc_gain(build, raw[:16384] + tone[:16384], agc_target(build))
    x, held = front_end(build, raw + tone, gain)
    notch = Notch(build, columns, units=1, mode="forced", **DEFAULTS)
    result = notch.run_block(x, held)
    window = slice(static + int(0.5e-3 * fs), n)
    power_in = np.mean(np.abs(x[window]) ** 2, axis=0)
    power_out = np.mean(np.abs(result["cascade"][window]) ** 2, axis=0)
    suppression = 10 * np.log10(power_in / power_out)
    rows = []
    for rate, value in zip(rates_khz_ms, suppression):
        line = (f"sweep {rate:6.1f} kHz/ms at J/N {jn_db:.0f} dB: output power {value:5.1f} dB below the input, "
                f"{suppression[0] - value:4.1f} dB above the static case")
        lines.append(line)
        say(line)
        rows.append((rate, value))
    limit = max([r for r, v in rows if v >= suppression[0] - 3.0])
    line = f"largest sweep rate within 3 dB of the static suppression: {limit} kHz/ms"
    lines.append(line)
    say(line)
    return limit, rows


# Post-correlation C/N0 loss

def b1c_signal(build, n, cn0_dbhz, rng):
    """Baseband B1C (data BOC(1,1), pilot QMBOC) and the prompt replica of the lane's PLL tap."""
    fs = BUILDS[build]["fs"]
    chips = int(math.ceil(n * CHIP_RATE / fs)) + 1
    data = np.where(rng.random(chips) < 0.5, 1.0, -1.0)
    pilot = np.where(rng.random(chips) < 0.5, 1.0, -1.0)
    phase = np.arange(n) * CHIP_RATE / fs
    index = phase.astype(np.int64)
    frac = phase - index
    sc11 = np.where(frac < 0.5, 1.0, -1.0)
    sc61 = np.where(np.floor(frac * 12) % 2 == 0, 1.0, -1.0)
    amplitude = math.sqrt(10.0 ** (cn0_dbhz / 10.0) * 2.0 / fs)
    signal = amplitude * (0.5 * data[index] * sc11 + math.sqrt(1 / 11) * pilot[index] * sc61
                          + 1j * math.sqrt(29 / 44) * pilot[index] * sc11)
    if build == "survey":
        replica = pilot[index] * (3 * sc61 + 8j * sc11)
    else:
        replica = 1j * pilot[index] * sc11
        signal = math.sqrt(2.0) * (signal * (1j) ** (np.arange(n) % 4)).real
    return signal, replica


def post_correlation_snr(clean, with_signal, replica):
    """SNR of the prompt: the signal's share from the difference of two runs, the noise from the spectrum."""
    n = clean.shape[0]
    mean = np.abs((with_signal - clean).T @ np.conj(replica)) ** 2
    kernel = np.ones(256) / 256
    replica_power = np.convolve(np.abs(np.fft.fft(replica)) ** 2, kernel, mode="same")
    variance = np.array([np.sum(np.convolve(np.abs(np.fft.fft(column)) ** 2, kernel, mode="same") * replica_power)
                         for column in clean.T]) / n
    return mean / variance


def cn0_cases(build, cases, n, seed_name, lines, options=None):
    """Run every case with the notch off and in auto, and the loss against the same front end without interference."""
    fs = BUILDS[build]["fs"]
    rng = rng_for(seed_name)
    signal, replica = b1c_signal(build, n, 45.0, rng)
    base = noise(rng, build, n, 1)[:, 0]
    target = agc_target(build)
    results = []
    columns_x, columns_xs, columns_held, names = [], [], [], []
    for case in cases:
        raw = base.copy()
        for jn, offset in case.get("cw", []):
            raw = raw + interferer(build, n, [offset], [jn], [rng.uniform(0, 2 * np.pi)])[:, 0]
        if "sweep" in case:
            jn, rate = case["sweep"]
            t = np.arange(n) / fs
            span = 1.0e6
            freq_path = -span + np.abs(((rate * t + span) % (4 * span)) - 2 * span)
            phase = 2 * np.pi * np.cumsum(freq_path) / fs
            raw = raw + math.sqrt(2.0 * 10.0 ** (jn / 10.0)) * np.exp(1j * phase)
        if "pulses" in case:
            width, period, level = case["pulses"]
            on = (np.arange(n) % period) < width
            raw = raw + np.where(on, level * (1 + 1j), 0.0)
        for with_interference in (False, True):
            source = raw if with_interference else base
            gain = agc_gain(build, source[:1 << 16, None], target)
            blank = case.get("blank")
            x, held = front_end(build, source[:, None], gain, case.get("dc", 0.0), blank)
            xs, _ = front_end(build, (source + signal)[:, None], gain, case.get("dc", 0.0), blank)
            xs = np.where(held, 0.0, xs)
            columns_x.append(x[:, 0])
            columns_xs.append(xs[:, 0])
            columns_held.append(held[:, 0])
            names.append((case["name"], with_interference))
    x = np.stack(columns_x, axis=1)
    xs = np.stack(columns_xs, axis=1)
    held = np.stack(columns_held, axis=1)
    say(f"{build}: C/N0 runs, {x.shape[1]} columns of {n} samples")
    off_snr = post_correlation_snr(x, xs, replica)
    auto = {}
    for label, extra in (options or {"auto": {}}).items():
        notch = Notch(build, x.shape[1], units=2, **DEFAULTS, **extra)
        result = notch.run_block(x, held, passenger=xs - x)
        settle = min(int(2e-3 * fs), n // 4)
        auto[label] = (post_correlation_snr(result["out"][settle:], result["out_passenger"][settle:], replica[settle:]),
                       result["notch"][settle:].mean(axis=0))
        say(f"{build}: notch {label} done")
    for i in range(0, len(names), 2):
        name = names[i][0]
        row = [build, name, 10 * np.log10(off_snr[i] / off_snr[i + 1])]
        for label in auto:
            snr, notching = auto[label]
            row += [10 * np.log10(off_snr[i] / snr[i + 1]), notching[i + 1]]
        results.append(row)
    return results, list(auto)


# Code and carrier bias of a fixed notch

def bias_table(offsets, a_values, lines, code_spacing=32, subc_spacing=32):
    """DLL on the chip edges, SLL on the subcarrier and PLL on a BOC(1,1) pilot through a notch fixed at each offset."""
    per_chip = 320
    chips = 1024
    n = chips * per_chip
    rate = per_chip * CHIP_RATE
    rng = rng_for("bias-code")
    code = np.repeat(np.where(rng.random(chips) < 0.5, 1.0, -1.0), per_chip)
    sub = np.where(np.arange(n) % per_chip < per_chip // 2, 1.0, -1.0)
    code_f = np.fft.fft(code)
    sub_f = np.fft.fft(sub)
    bins = np.fft.fftfreq(n)
    freq = bins * rate
    metres = 299792458.0 / CHIP_RATE / per_chip
    code_half = code_spacing / 256 * per_chip
    subc_half = subc_spacing / 256 * per_chip

    def delayed(spectrum, tau):
        return np.fft.ifft(spectrum * np.exp(-2j * np.pi * bins * tau)).real

    def zero_crossing(product_f, replica_f, half, centre, span):
        corr = np.fft.ifft(product_f * np.conj(replica_f))
        grid = np.arange(int(np.floor(centre)) - span, int(np.ceil(centre)) + span + 1)
        early = np.abs(np.interp(grid - half, np.arange(-n // 2, n // 2), np.fft.fftshift(corr.real))
                       + 1j * np.interp(grid - half, np.arange(-n // 2, n // 2), np.fft.fftshift(corr.imag)))
        late = np.abs(np.interp(grid + half, np.arange(-n // 2, n // 2), np.fft.fftshift(corr.real))
                      + 1j * np.interp(grid + half, np.arange(-n // 2, n // 2), np.fft.fftshift(corr.imag)))
        d = early - late
        i = np.nonzero(np.sign(d[:-1]) != np.sign(d[1:]))[0]
        i = i[np.argmin(np.abs(grid[i] - centre))]
        return grid[i] + d[i] / (d[i] - d[i + 1])

    def track(y):
        tau_code = tau_sub = 0.0
        for _ in range(4):
            tau_code = zero_crossing(np.fft.fft(y * delayed(sub_f, tau_sub)), code_f, code_half, tau_code, 40)
            tau_sub = zero_crossing(np.fft.fft(y * delayed(code_f, tau_code)), sub_f, subc_half, tau_sub, 40)
        prompt = np.sum(y * delayed(code_f, tau_code) * delayed(sub_f, tau_sub))
        return tau_code, tau_sub, np.angle(prompt)

    signal_f = np.fft.fft(code * sub)
    code0, sub0, carrier0 = track(code * sub + 0j)
    table = {}
    for build in ("survey", "lite"):
        fs = BUILDS[build]["fs"]
        delay = np.exp(-2j * np.pi * freq / fs)
        for a in a_values:
            ka = 1.0 - 2.0 ** -a
            for offset in offsets:
                z0 = np.exp(2j * np.pi * offset / fs)
                y = np.fft.ifft(signal_f * (1 - z0 * delay) / (1 - ka * z0 * delay))
                tau_code, tau_sub, carrier = track(y)
                table[(build, a, offset)] = ((tau_code - code0) * metres, (tau_sub - sub0) * metres,
                                             np.degrees(np.angle(np.exp(1j * (carrier - carrier0)))))
        say(f"{build}: bias table done")
    for build in ("survey", "lite"):
        header = (f"{build} bias, code m / subcarrier m / carrier deg, rows a, columns "
                  + ", ".join(f"{o / 1e6:g}" for o in offsets) + " MHz")
        lines.append(header)
        say(header)
        for a in a_values:
            row = f"  a={a}: " + "  ".join("{:+6.2f}/{:+6.2f}/{:+6.2f}".format(*table[(build, a, o)]) for o in offsets)
            lines.append(row)
            say(row)
    return table

def write_cn0_table(table, path, arguments):
    header = ["build", "case", "loss_off_db", "loss_auto_db", "notching_auto", "loss_auto_floor_db", "notching_auto_floor"]
    text = [f"# Generated by dv/py/notch_model.py (make notch-model, arguments: {arguments or 'none'}). C/N0 45 dB-Hz, loss against the",
            "# same front end without interference, notch off and in auto; auto_floor is lite with the leader kept at Re(z0) >= 0.5",
            " ".join(header)]
    for row in table:
        text.append(" ".join([row[0], row[1]] + [f"{v:.2f}" for v in row[2:]]))
        say(text[-1])
    os.makedirs(os.path.dirname(path), exist_ok=True)
    with open(path, "w") as handle:
        handle.write("\n".join(text) + "\n")


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--seeds", type=int, default=8)
    parser.add_argument("--noise-runs", type=int, default=4)
    parser.add_argument("--only", default="engage,noise,sweep,bias,cn0,pair")
    parser.add_argument("--sweep-rate", type=float, default=100.0, help="swept case, kHz/ms")
    parser.add_argument("--cn0-samples", type=int, default=1 << 18)
    parser.add_argument("--cn0-table", default="dv/tests/cases/notch_cn0.txt")
    parser.add_argument("--out")
    args = parser.parse_args()
    steps = args.only.split(",")
    lines = []
    settings = dict(DEFAULTS)
    jn_list = [10.0, 20.0, 30.0]

    if "engage" in steps:
        report_engage("survey", settings, jn_list, [0.3e6, 0.7e6, 1.0e6], args.seeds, lines)
        report_engage("lite", settings, jn_list, [0.3e6, -0.7e6, 1.0e6], args.seeds, lines)
        report_engage("lite", settings, jn_list, [0.3e6, -0.7e6, 1.0e6, 2.0e6], args.seeds, lines, real_floor=0.5)
    if "noise" in steps:
        for build in BUILDS:
            false_engage(build, settings, args.noise_runs, lines)
        false_engage("lite", settings, args.noise_runs, lines, real_floor=0.5)

    if "sweep" in steps:
        sweep_limit([0, 10, 50, 200, 300, 400, 500, 1000, 2000, 5000], lines)
    if "bias" in steps:
        bias_table([0.1e6, 0.3e6, 0.5e6, 1.0e6, 2.0e6], range(3, 9), lines)

    if "cn0" in steps:
        table = []
        survey_cases = [
            {"name": "cw_10db", "cw": [(10.0, 0.5e6)]},
            {"name": "cw_20db", "cw": [(20.0, 0.5e6)]},
            {"name": "cw_30db", "cw": [(30.0, 0.5e6)]},
            {"name": "two_cw", "cw": [(20.0, 0.3e6), (25.0, -1.2e6)]},
            {"name": "cw_pulsed", "cw": [(20.0, 0.7e6)], "pulses": (41, 410, 30.0), "blank": 14},
            {"name": "swept_cw", "sweep": (20.0, args.sweep_rate * 1e6)},
        ]
        rows, labels = cn0_cases("survey", survey_cases, args.cn0_samples, "cn0-survey", lines)
        table += [row + [math.nan, math.nan] for row in rows]
        lite_cases = [
            {"name": "cw_10db", "cw": [(10.0, 0.5e6)]},
            {"name": "two_cw_dc", "cw": [(15.0, 0.4e6), (20.0, -1.1e6)], "dc": 0.3},
        ]
        rows, labels = cn0_cases("lite", lite_cases, args.cn0_samples // 2, "cn0-lite", lines,
                                 {"auto": {}, "auto_floor": {"real_floor": 0.5}})
        table += rows
        write_cn0_table(table, args.cn0_table, " ".join(sys.argv[1:]))

    if args.out:
        with open(args.out, "w") as handle:
            handle.write("\n".join(lines) + "\n")
    return 0


if __name__ == "__main__":
    sys.exit(main())
