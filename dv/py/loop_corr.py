"""B1C tap correlation model."""

import math

import numpy as np

AMP_DATA = 0.5
AMP_PILOT_BOC11 = math.sqrt(29.0 / 44.0)
AMP_PILOT_BOC61 = math.sqrt(1.0 / 11.0)

CODE_DATA = 0
CODE_PILOT = 1

TAP_DATA_P = 0
TAP_PILOT_P = 1
TAP_PILOT_E = 2
TAP_PILOT_L = 3
TAP_PILOT_SE = 4
TAP_PILOT_SL = 5
TAP_QMBOC_P = 6


def subcarrier_sign(order, phase):
    return 1 if math.floor(phase * 2.0 * order) % 2 == 0 else -1


def boc_corr(order1, sub1, order2, code_lead, sub2):
    """Mean product of two code-and-subcarrier waveforms on a random code."""
    if code_lead >= 1.0 or code_lead <= -1.0:
        return 0.0
    low = -code_lead if code_lead < 0.0 else 0.0
    high = 1.0 - code_lead if code_lead > 0.0 else 1.0
    points = [low, high]
    for order, sub in ((order1, sub1), (order2, sub2)):
        first = math.floor((low + sub) * 2.0 * order)
        last = math.ceil((high + sub) * 2.0 * order)
        for k in range(first, last + 1):
            point = k / (2.0 * order) - sub
            if low < point < high:
                points.append(point)
    points.sort()
    total = 0.0
    for a, b in zip(points[:-1], points[1:]):
        if b > a:
            mid = 0.5 * (a + b)
            total += (b - a) * subcarrier_sign(order1, mid + sub1) * subcarrier_sign(order2, mid + sub2)
    return total


def wave_corr(a, b):
    """Per-sample correlation sum(a * conj(b)); a wave is a list of
    (code, order, code_lead, subc_lead, weight) terms."""
    total = 0.0 + 0.0j
    for code_a, order_a, lead_a, sub_a, weight_a in a:
        for code_b, order_b, lead_b, sub_b, weight_b in b:
            if code_a == code_b:
                rho = boc_corr(order_a, sub_a - lead_a, order_b, lead_b - lead_a, sub_b - lead_a)
                total += weight_a * np.conj(weight_b) * rho
    return total


class TapGeometry:
    def __init__(self, code_half_spacing, subc_half_spacing, subc_offset=0.0, qmboc=(8, 3),
                 early_moves_subcarrier=False):
        self.code_half_spacing = code_half_spacing
        self.subc_half_spacing = subc_half_spacing
        self.subc_offset = subc_offset
        self.qmboc = qmboc
        self.early_moves_subcarrier = early_moves_subcarrier


def tap_wave(tap, geometry):
    sub = geometry.subc_offset
    if tap == TAP_DATA_P:
        return [(CODE_DATA, 1, 0.0, sub, 1.0 + 0.0j)]
    if tap == TAP_QMBOC_P:
        return [(CODE_PILOT, 1, 0.0, sub, 1j * geometry.qmboc[0]),
                (CODE_PILOT, 6, 0.0, sub, geometry.qmboc[1] + 0.0j)]
    lead = 0.0
    if tap in (TAP_PILOT_E, TAP_PILOT_L):
        lead = geometry.code_half_spacing if tap == TAP_PILOT_E else -geometry.code_half_spacing
        if geometry.early_moves_subcarrier:
            sub += lead
    elif tap == TAP_PILOT_SE:
        sub += geometry.subc_half_spacing
    elif tap == TAP_PILOT_SL:
        sub -= geometry.subc_half_spacing
    return [(CODE_PILOT, 1, lead, sub, 1j)]


def signal_wave(code_error, data_symbol=1, secondary_chip=1, with_boc61=True):
    wave = [(CODE_DATA, 1, -code_error, -code_error, AMP_DATA * data_symbol + 0.0j),
            (CODE_PILOT, 1, -code_error, -code_error, 1j * AMP_PILOT_BOC11 * secondary_chip)]
    if with_boc61:
        wave.append((CODE_PILOT, 6, -code_error, -code_error, AMP_PILOT_BOC61 * secondary_chip + 0.0j))
    return wave


def tap_means(geometry, code_error, taps, data_symbol=1, secondary_chip=1, with_boc61=True):
    signal = signal_wave(code_error, data_symbol, secondary_chip, with_boc61)
    return np.array([wave_corr(signal, tap_wave(tap, geometry)) for tap in taps])


def tap_covariance(geometry, taps):
    """E[n_i conj(n_j)] per unit noise power and sample."""
    waves = [tap_wave(tap, geometry) for tap in taps]
    return np.array([[wave_corr(waves[j], waves[i]) for j in range(len(taps))] for i in range(len(taps))])
