"""Bluefish-MCD filter designs"""

import numpy as np
from scipy import signal

from params import BEAM_RATE, COEF_MAX, PFB_DELAY_TICKS, PROTO_TAPS

# Prototype
PROTO_PASS_HZ = 2.56e6
PROTO_STOP_HZ = 5.632e6
PROTO_CUTOFF_HZ = 0.5 * (PROTO_PASS_HZ + PROTO_STOP_HZ)
PROTO_ATTENUATION_DB = 100.0

# Halfbands, passband edge as a fraction of the input rate
HB_PASS_FRACTION = 0.15625
HB_FRAC = 15
HB1_K = 5
HB2_K = 4

# Matched filter
RRC_ROLLOFF = 0.25
RRC_SPAN = 8
RRC_FRAC = 15
RRC_WINDOW_BETA = 2.0


def proto_float():
    """Kaiser-window prototype with unit branch gain (taps sum to 64)."""
    beta = signal.kaiser_beta(PROTO_ATTENUATION_DB)
    taps = signal.firwin(
        PROTO_TAPS,
        PROTO_CUTOFF_HZ,
        window=("kaiser", beta),
        fs=BEAM_RATE,
    )
    return taps * 64.0


def proto_scale(taps):
    """Largest scale that keeps every coefficient inside 16 bits."""
    return COEF_MAX / np.max(np.abs(taps))


def proto_fixed():
    """16-bit prototype and the float taps at the same scale."""
    taps = proto_float()
    scaled = taps * proto_scale(taps)
    return np.round(scaled).astype(np.int64), scaled


def halfband_float(k):
    """Equiripple halfband of 4K-1 taps, centre tap 0.5."""
    # Design the nonzero side taps as a type II lowpass on every second sample
    half = signal.remez(2 * k, [0.0, 2.0 * HB_PASS_FRACTION], [1.0], fs=1.0)

    taps = np.zeros(4 * k - 1)
    taps[0::2] = half / 2.0
    taps[2 * k - 1] = 0.5
    return taps


def quantize(taps, frac):
    """Round to 16-bit signed coefficients with frac fraction bits."""
    values = np.round(np.asarray(taps, dtype=float) * 2.0**frac).astype(np.int64)
    if np.max(np.abs(values)) > COEF_MAX:
        raise ValueError("coefficient exceeds 16 bits")
    return values


def halfband_fixed(k):
    return quantize(halfband_float(k), HB_FRAC)


def rrc_pulse(time, rolloff):
    """Root-raised-cosine pulse, time in symbols, value 1 - b + 4 b / pi at 0."""
    time = np.asarray(time, dtype=float)
    pulse = np.empty_like(time)
    centre = np.isclose(time, 0.0)
    edge = np.isclose(np.abs(time), 1.0 / (4.0 * rolloff))
    other = ~(centre | edge)
    t = time[other]
    numerator = np.sin(np.pi * t * (1 - rolloff)) + 4 * rolloff * t * np.cos(np.pi * t * (1 + rolloff))
    pulse[other] = numerator / (np.pi * t * (1 - (4 * rolloff * t) ** 2))
    pulse[centre] = 1 - rolloff + 4 * rolloff / np.pi
    angle = np.pi / (4 * rolloff)
    pulse[edge] = rolloff / np.sqrt(2) * ((1 + 2 / np.pi) * np.sin(angle) + (1 - 2 / np.pi) * np.cos(angle))
    return pulse


def rrc_float(span=RRC_SPAN, beta=RRC_WINDOW_BETA):
    """Matched filter at two samples per symbol, 4S+1 taps, unit DC gain."""
    time = (np.arange(4 * span + 1) - 2 * span) / 2.0
    taps = rrc_pulse(time, RRC_ROLLOFF) * np.kaiser(4 * span + 1, beta)
    return taps / np.sum(taps)


def rrc_fixed(span=RRC_SPAN, beta=RRC_WINDOW_BETA):
    """Quantized matched filter, centre tap trimmed for a DC gain of exactly 1."""
    taps = quantize(rrc_float(span, beta), RRC_FRAC)
    taps[2 * span] += 2**RRC_FRAC - np.sum(taps)
    return taps


def response_db(taps, frequency, rate):
    """Magnitude response in dB relative to DC."""
    taps = np.asarray(taps, dtype=float)
    omega = 2.0 * np.pi * np.asarray(frequency) / rate
    phasor = np.exp(-1j * np.outer(omega, np.arange(len(taps))))
    magnitude = np.abs(phasor @ taps) / abs(np.sum(taps))
    return 20.0 * np.log10(np.maximum(magnitude, 1e-12))


def halfband_delay_ticks(k, stage):
    """Halfband delay of 2K-1 input samples, in ticks (stage 1 or 2)."""
    return (2 * k - 1) * 2 ** (stage - 1)


def chain_delay_ticks(rate_code):
    """Whole-tick delay from the beam input to the matched-filter output."""
    delay = PFB_DELAY_TICKS + 2 * RRC_SPAN * 2**rate_code
    if rate_code >= 1:
        delay += halfband_delay_ticks(HB1_K, 1)
    if rate_code >= 2:
        delay += halfband_delay_ticks(HB2_K, 2)
    return delay

