"""Bluefish-MCD channelizer arithmetic, bit exact and floating point"""

import numpy as np

from params import (
    BRANCHES,
    BRANCH_TAPS,
    FFT_POINTS,
    FFT_W,
    IN_MAX,
    PFB_W,
    PROTO_TAPS,
    TICK_CYCLES,
    TICK_POINT,
    TWIDDLE_FRAC,
)


def rnd(value, shift):
    """Round half up by an arithmetic right shift."""
    if shift == 0:
        return value
    return (value + (1 << (shift - 1))) >> shift


class Saturator:
    """Clamps to a signed width and counts clamped values."""

    def __init__(self, width):
        self.low = -(1 << (width - 1))
        self.high = (1 << (width - 1)) - 1
        self.count = 0

    def __call__(self, value):
        clamped = np.clip(value, self.low, self.high)
        self.count += int(np.count_nonzero(clamped != value))
        return clamped


def bmcd_in(adc, gain=4096):
    """bmcd_in with DC removal disabled, one rail of 10-bit ADC samples."""
    error = np.asarray(adc, dtype=np.int64) << 24
    value = rnd(error, 20)
    scaled = rnd(value * gain, 14)
    return np.clip(scaled, -IN_MAX, IN_MAX)


def tick_count(samples):
    """Ticks whose newest sample lies inside a record of this length."""
    return (samples - 1 - TICK_POINT) // TICK_CYCLES + 1


def tick_windows(rail, ticks):
    """Rows of y[m_n - i], i = 0..1023, samples before index 0 taken as zero."""
    padded = np.concatenate([np.zeros(PROTO_TAPS - 1, dtype=rail.dtype), rail])
    windows = np.lib.stride_tricks.sliding_window_view(padded, PROTO_TAPS)
    newest = TICK_CYCLES * np.arange(ticks) + TICK_POINT
    return windows[newest, ::-1]


def branch_sums(rail, taps, ticks):
    """Branch accumulators acc[n, p] for one rail."""
    windows = tick_windows(rail, ticks).reshape(ticks, BRANCH_TAPS, BRANCHES)
    rows = np.asarray(taps).reshape(BRANCH_TAPS, BRANCHES)
    return np.einsum("nkp,kp->np", windows, rows)


def commutate(branches, ticks):
    """Reorder branch outputs into FFT inputs, u[r] = v[(s_n - r) mod 64]."""
    shift = (TICK_CYCLES * np.arange(ticks) + TICK_POINT) % BRANCHES
    order = (shift[:, None] - np.arange(BRANCHES)[None, :]) % BRANCHES
    return np.take_along_axis(branches, order, axis=1)


def pfb_fixed(y_re, y_im, taps, shift, counter=None):
    """Bit-exact branch outputs v[n, p] of both rails, as FFT inputs."""
    counter = counter if counter is not None else Saturator(PFB_W)
    ticks = tick_count(len(y_re))
    taps = np.asarray(taps, dtype=np.int64)
    outputs = []
    for rail in (y_re, y_im):
        acc = branch_sums(np.asarray(rail, dtype=np.int64), taps, ticks)
        outputs.append(commutate(counter(rnd(acc, shift)), ticks))
    return outputs[0], outputs[1], counter


def pfb_float(y_re, y_im, taps, shift):
    """Floating-point branch outputs with exact scaling, as FFT inputs."""
    ticks = tick_count(len(y_re))
    rail = np.asarray(y_re, dtype=float) + 1j * np.asarray(y_im, dtype=float)
    acc = branch_sums(rail, np.asarray(taps, dtype=float), ticks)
    return commutate(acc / 2.0**shift, ticks)


def twiddle(span, exponent):
    """Twiddle round(2^14 exp(-j 2 pi e / Ns)) as integer parts."""
    angle = -2.0 * np.pi * exponent / span
    scale = 2.0**TWIDDLE_FRAC
    return (
        np.round(scale * np.cos(angle)).astype(np.int64),
        np.round(scale * np.sin(angle)).astype(np.int64),
    )


def bitreverse(value, bits):
    result = 0
    for bit in range(bits):
        result |= ((value >> bit) & 1) << (bits - 1 - bit)
    return result


BIN_POSITION = np.array([bitreverse(k, 6) for k in range(FFT_POINTS)])


def fft_fixed(u_re, u_im, counter=None):
    """Bit-exact radix-2^2 FFT of every tick, outputs in bin order."""
    counter = counter if counter is not None else Saturator(FFT_W)
    ticks = u_re.shape[0]
    re = np.array(u_re, dtype=np.int64)
    im = np.array(u_im, dtype=np.int64)

    def halve(value):
        return counter(rnd(value, 1))

    for stage in range(3):
        span = FFT_POINTS >> (2 * stage)
        quarter = span // 4
        blocks = FFT_POINTS // span

        # Run butterfly I on distance h
        re = re.reshape(ticks, blocks, 2, span // 2)
        im = im.reshape(ticks, blocks, 2, span // 2)
        re = np.stack([halve(re[:, :, 0] + re[:, :, 1]), halve(re[:, :, 0] - re[:, :, 1])], axis=2)
        im = np.stack([halve(im[:, :, 0] + im[:, :, 1]), halve(im[:, :, 0] - im[:, :, 1])], axis=2)

        # Multiply lower operand of second half by -j
        re = re.reshape(ticks, blocks, 2, 2, quarter)
        im = im.reshape(ticks, blocks, 2, 2, quarter)
        lower_re = re[:, :, :, 1].copy()
        lower_im = im[:, :, :, 1].copy()
        lower_re[:, :, 1], lower_im[:, :, 1] = im[:, :, 1, 1], -re[:, :, 1, 1]

        # Run butterfly II on distance q
        upper_re = re[:, :, :, 0]
        upper_im = im[:, :, :, 0]
        re = np.stack([halve(upper_re + lower_re), halve(upper_re - lower_re)], axis=3)
        im = np.stack([halve(upper_im + lower_im), halve(upper_im - lower_im)], axis=3)

        # Apply twiddles after stages 0 and 1
        if stage < 2:
            k1 = np.arange(2)[:, None, None]
            k2 = np.arange(2)[None, :, None]
            index = np.arange(quarter)[None, None, :]
            w_re, w_im = twiddle(span, index * (k1 + 2 * k2))
            product_re = re * w_re - im * w_im
            product_im = re * w_im + im * w_re
            re = counter(rnd(product_re, TWIDDLE_FRAC))
            im = counter(rnd(product_im, TWIDDLE_FRAC))

        re = re.reshape(ticks, FFT_POINTS)
        im = im.reshape(ticks, FFT_POINTS)

    return re[:, BIN_POSITION], im[:, BIN_POSITION], counter


def fft_float(u):
    """Exact DFT scaled by 1/64."""
    return np.fft.fft(u, axis=1) / FFT_POINTS


def channelizer_fixed(y_re, y_im, taps, shift):
    """Bit-exact slot outputs X[n, k] as a complex array, and saturation counts."""
    v_re, v_im, pfb_counter = pfb_fixed(y_re, y_im, taps, shift)
    x_re, x_im, fft_counter = fft_fixed(v_re, v_im)
    slots = x_re.astype(float) + 1j * x_im.astype(float)
    return slots, pfb_counter.count, fft_counter.count


def channelizer_float(y_re, y_im, taps, shift):
    """Floating-point slot outputs X[n, k]."""
    return fft_float(pfb_float(y_re, y_im, taps, shift))
