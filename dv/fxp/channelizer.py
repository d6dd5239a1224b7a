#!/usr/bin/env python3
"""Bluefish-MCD channelizer figures"""

import argparse
import sys
import time

import numpy as np
from scipy import signal

import dc_loop
import filters
import test_tables
from fixed_point import (
    bmcd_in,
    channelizer_fixed,
    channelizer_float,
    tick_count,
)
from params import (
    ADC_W,
    BEAM_RATE,
    DC_SHIFT_MAX,
    DC_SHIFT_MIN,
    IN_MAX,
    PFB_SHIFT,
    PFB_W,
    PROTO_TAPS,
    SLOTS,
    SYMBOL_CYCLES,
    SYMBOL_RATES,
    TICK_CYCLES,
    TICK_POINT,
    TICK_RATE,
)

REJECTION_MIN_DB = 50.0
ERROR_MAX_DB = -54.0

# The on-time picks use the stated chain delays, so a wrong delay shows as a low MER
MER_MIN_DB = 35.0

DESIRED_SLOT = 21
START_TICK = 64
TX_SPAN = 32
TX_WINDOW_BETA = 8.0
CARRIER_RMS = IN_MAX / 8.0
SEED = 20


def log(text):
    print(text, flush=True)


def carrier(rng, rate_code, slot, symbols, samples):
    """RRC-shaped QPSK carrier of unit RMS, pulse centres on the symbol epoch."""
    period = SYMBOL_CYCLES[rate_code]
    half = TX_SPAN * period
    time_axis = (np.arange(2 * half) - half + 0.5) / period
    pulse = filters.rrc_pulse(time_axis, filters.RRC_ROLLOFF) * np.kaiser(2 * half, TX_WINDOW_BETA)

    # Place symbol j at 40 b + j T - 0.5
    data = (rng.integers(0, 4, symbols) * 2 + 1) * np.pi / 4
    values = np.exp(1j * data)
    impulses = np.zeros(samples + 2 * half, dtype=complex)
    positions = TICK_CYCLES * START_TICK + period * np.arange(symbols) + half
    keep = positions < len(impulses)
    impulses[positions[keep]] = values[keep]
    wave = signal.fftconvolve(impulses, pulse)[2 * half : 2 * half + samples]

    wave *= np.exp(1j * (2 * np.pi * slot * np.arange(samples) / SLOTS + rng.uniform(0, 2 * np.pi)))
    active = slice(TICK_CYCLES * START_TICK + half, TICK_CYCLES * START_TICK + period * symbols - half)
    wave /= np.sqrt(np.mean(np.abs(wave[active]) ** 2))
    return wave, values


def to_input(wave):
    """Round a beam waveform to 12-bit bmcd_in output samples."""
    y_re = np.clip(np.round(wave.real), -IN_MAX, IN_MAX).astype(np.int64)
    y_im = np.clip(np.round(wave.imag), -IN_MAX, IN_MAX).astype(np.int64)
    return y_re, y_im


def post_chain(series, rate_code, coefs):
    """Halfbands and matched filter at the tick rate, quantized coefficients."""
    hb1, hb2, rrc = coefs
    output = series
    if rate_code >= 1:
        output = np.convolve(output, hb1 / 2.0**filters.HB_FRAC)[: len(series)]
    if rate_code >= 2:
        spread = np.zeros(2 * len(hb2) - 1)
        spread[::2] = hb2 / 2.0**filters.HB_FRAC
        output = np.convolve(output, spread)[: len(series)]
    spread = np.zeros((len(rrc) - 1) * 2**rate_code + 1)
    spread[:: 2**rate_code] = rrc / 2.0**filters.RRC_FRAC
    return np.convolve(output, spread)[: len(series)]


def on_time_ticks(rate_code, symbols, ticks):
    """Matched-filter output ticks of symbols fully inside the record."""
    period = SYMBOL_CYCLES[rate_code]
    index = START_TICK + np.arange(symbols) * period // TICK_CYCLES + filters.chain_delay_ticks(rate_code)
    margin = (TX_SPAN + filters.RRC_SPAN) * period // TICK_CYCLES
    return index[(index > index[0] + margin) & (index < ticks - margin)]


def rejection(rate_code, taps, shift, coefs, symbols):
    """Adjacent-slot rejection and desired MER at the on-time outputs."""
    rng = np.random.default_rng(SEED + rate_code)
    period = SYMBOL_CYCLES[rate_code]
    samples = TICK_CYCLES * START_TICK + period * symbols
    ticks = tick_count(samples)

    desired, values = carrier(rng, rate_code, DESIRED_SLOT, symbols, samples)
    neighbour_symbols = samples // SYMBOL_CYCLES[0] + 1
    neighbours = sum(carrier(rng, 0, DESIRED_SLOT + side, neighbour_symbols, samples)[0] for side in (-1, 1))

    picks = on_time_ticks(rate_code, symbols, ticks)
    outputs = []
    for wave in (desired, neighbours):
        slots, pfb_sat, fft_sat = channelizer_fixed(*to_input(CARRIER_RMS * wave), taps, shift)
        if pfb_sat or fft_sat:
            raise RuntimeError(f"saturation in rejection run ({pfb_sat} pfb, {fft_sat} fft)")
        filtered = post_chain(slots[:, DESIRED_SLOT], rate_code, coefs)
        outputs.append(filtered[picks])

    # Compare with the sent symbols for the MER
    wanted, leak = outputs
    sent = (picks - START_TICK - filters.chain_delay_ticks(rate_code)) * TICK_CYCLES // period
    reference = values[sent]
    gain = np.vdot(reference, wanted) / np.vdot(reference, reference)
    mer = np.mean(np.abs(gain * reference) ** 2) / np.mean(np.abs(wanted - gain * reference) ** 2)
    ratio = np.mean(np.abs(wanted) ** 2) / np.mean(np.abs(leak) ** 2)
    return 10 * np.log10(ratio), 10 * np.log10(mer)


def full_scale_power(scaled, shift):
    """Slot output power of a complex tone at the slot centre with rails at 2047."""
    return (IN_MAX * np.sum(scaled) / 2.0**shift / SLOTS) ** 2


def channel_error(taps, scaled, shift, ticks):
    """RMS fixed-point error against the float chain, fully loaded beam."""
    rng = np.random.default_rng(SEED + 7)
    samples = TICK_CYCLES * ticks
    symbols = samples // SYMBOL_CYCLES[0] + 1
    beam = sum(carrier(rng, 0, slot, symbols, samples)[0] for slot in range(SLOTS))

    # Load the ADC 12 dB below full scale per rail
    adc_max = 2 ** (ADC_W - 1)
    beam *= adc_max / 4.0 / np.sqrt(np.mean(beam.real**2))
    adc_re = np.clip(np.round(beam.real), -adc_max, adc_max - 1).astype(np.int64)
    adc_im = np.clip(np.round(beam.imag), -adc_max, adc_max - 1).astype(np.int64)
    y_re, y_im = bmcd_in(adc_re), bmcd_in(adc_im)

    exact, pfb_sat, fft_sat = channelizer_fixed(y_re, y_im, taps, shift)
    ideal = channelizer_float(y_re, y_im, scaled, shift)
    error = np.mean(np.abs(exact - ideal) ** 2)
    return 10 * np.log10(error / full_scale_power(scaled, shift)), pfb_sat + fft_sat


def overflow_margins(taps, shift):
    """Headroom in dB of the branch outputs and of a full-scale tone at the FFT."""
    limit = 2.0 ** (PFB_W - 1) - 1
    rows = np.abs(taps.reshape(-1, SLOTS)).sum(axis=0)
    worst = IN_MAX * rows.max() / 2.0**shift

    # Sweep full-scale tones through the bit-exact chain
    samples = TICK_CYCLES * 48
    index = np.arange(samples)
    peak = 0.0
    saturated = 0
    for offset in np.linspace(-0.5, 0.5, 9):
        wave = IN_MAX * np.exp(2j * np.pi * (DESIRED_SLOT + offset) * index / SLOTS)
        slots, pfb_sat, fft_sat = channelizer_fixed(*to_input(wave), taps, shift)
        saturated += pfb_sat + fft_sat
        peak = max(peak, np.max(np.abs(slots.real)), np.max(np.abs(slots.imag)))
    return 20 * np.log10(limit / worst), 20 * np.log10(limit / peak), saturated


def band_figures(taps, rate, pass_hz, stop_hz):
    """Peak-to-peak passband ripple and worst stopband level, both in dB."""
    passband = filters.response_db(taps, np.linspace(0.0, pass_hz, 400), rate)
    stopband = filters.response_db(taps, np.linspace(stop_hz, rate / 2, 20000), rate)
    return passband.max() - passband.min(), stopband.max()


def mixing_check(taps, shift):
    """Compare the float chain with direct mixing and filtering of one beam."""
    rng = np.random.default_rng(SEED + 11)
    samples = TICK_CYCLES * 40
    y_re = rng.integers(-IN_MAX, IN_MAX + 1, samples)
    y_im = rng.integers(-IN_MAX, IN_MAX + 1, samples)
    slots = channelizer_float(y_re, y_im, taps, shift)
    beam = y_re + 1j * y_im
    worst = 0.0
    for tick in (30, 33, 38):
        index = TICK_CYCLES * tick + TICK_POINT - np.arange(PROTO_TAPS)
        for slot in (0, 5, 40, 63):
            mixed = beam[index] * np.exp(-2j * np.pi * slot * index / SLOTS)
            direct = np.sum(taps * mixed) / 2.0**shift / SLOTS
            worst = max(worst, abs(direct - slots[tick, slot]) / abs(direct))
    return worst


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--check", action="store_true", help="fail when a figure misses its limit")
    parser.add_argument("--shift", type=int, default=PFB_SHIFT, help="pfb output shift")
    parser.add_argument("--symbols", type=int, default=4000, help="symbols per rejection run")
    parser.add_argument("--ticks", type=int, default=4000, help="ticks in the error run")
    args = parser.parse_args()

    start = time.time()
    failures = []

    # Design the filters
    log(f"designing filters, pfb shift {args.shift}")
    taps, scaled = filters.proto_fixed()
    coefs = (
        filters.halfband_fixed(filters.HB1_K),
        filters.halfband_fixed(filters.HB2_K),
        filters.rrc_fixed(),
    )

    # Report each filter's bands
    hb_stop = 0.5 - filters.HB_PASS_FRACTION
    designs = (
        ("prototype", taps, BEAM_RATE, filters.PROTO_PASS_HZ, filters.PROTO_STOP_HZ),
        ("hb1", coefs[0], TICK_RATE, filters.HB_PASS_FRACTION * TICK_RATE, hb_stop * TICK_RATE),
        ("hb2", coefs[1], TICK_RATE / 2, filters.HB_PASS_FRACTION * TICK_RATE / 2, hb_stop * TICK_RATE / 2),
    )
    for name, design, rate, pass_hz, stop_hz in designs:
        ripple_db, stop_db = band_figures(design, rate, pass_hz, stop_hz)
        log(f"MEASURE {name}_passband_ripple_db {ripple_db:.4f}")
        log(f"MEASURE {name}_stopband_db {stop_db:.2f}")

    # Check the chain against direct mixing
    mismatch = mixing_check(scaled, args.shift)
    log(f"float chain against direct mixing: worst relative error {mismatch:.2e}")
    if mismatch > 1e-9:
        failures.append("float channelizer does not match direct mixing")

    # Check overflow margins
    branch_db, tone_db, saturated = overflow_margins(taps, args.shift)
    log(f"MEASURE pfb_worst_case_headroom_db {branch_db:.2f}")
    log(f"MEASURE fft_full_scale_tone_headroom_db {tone_db:.2f}")
    if branch_db < 0 or saturated:
        failures.append(f"overflow at pfb shift {args.shift} ({saturated} saturated values)")

    # Measure adjacent-slot rejection at every rate
    worst = None
    for rate_code in sorted(SYMBOL_CYCLES):
        symbols = max(args.symbols >> rate_code, 300)
        reject_db, mer_db = rejection(rate_code, taps, args.shift, coefs, symbols)
        log(f"rate code {rate_code}: rejection {reject_db:.2f} dB, desired MER {mer_db:.2f} dB ({time.time() - start:.1f} s)")
        log(f"MEASURE adjacent_slot_rejection_rate{rate_code}_db {reject_db:.2f}")
        log(f"MEASURE desired_mer_rate{rate_code}_db {mer_db:.2f}")
        worst = reject_db if worst is None else min(worst, reject_db)
        if mer_db < MER_MIN_DB:
            failures.append(f"rate code {rate_code} MER {mer_db:.2f} dB, chain delay does not meet the symbols")
    log(f"MEASURE adjacent_slot_rejection_db {worst:.2f}")
    if worst < REJECTION_MIN_DB:
        failures.append(f"adjacent-slot rejection {worst:.2f} dB below {REJECTION_MIN_DB} dB")

    # Measure channelizer error on a fully loaded beam
    log(f"running fully loaded beam, {args.ticks} ticks")
    error_db, saturated = channel_error(taps, scaled, args.shift, args.ticks)
    log(f"MEASURE channelizer_error_db {error_db:.2f}")
    if saturated:
        failures.append(f"{saturated} saturated values in the loaded beam")
    if error_db > ERROR_MAX_DB:
        failures.append(f"channelizer error {error_db:.2f} dB above {ERROR_MAX_DB} dB")

    # Cost of the DC loop on a slot-0 carrier at the 8PSK operating point
    operating_db = dc_loop.operating_esn0_db(8)
    log(f"DE-8PSK at symbol error rate {dc_loop.OPERATING_SER:g}: Es/N0 {operating_db:.2f} dB")
    for shift in range(DC_SHIFT_MIN - 2, DC_SHIFT_MAX + 1):
        costs = [dc_loop.cost_db(shift, SYMBOL_RATES[code], operating_db) for code in sorted(SYMBOL_RATES)]
        log(f"dc shift {shift}: cost " + ", ".join(f"{cost:.3f}" for cost in costs) + " dB at rate codes 0, 1, 2")
    least = dc_loop.least_shift(operating_db)
    log(f"MEASURE dc_shift_least {least}")
    log(f"MEASURE dc_loop_cost_db {dc_loop.cost_db(DC_SHIFT_MIN, dc_loop.narrowest_rate(), operating_db):.3f}")
    if least != DC_SHIFT_MIN:
        failures.append(f"DC shift range starts at {DC_SHIFT_MIN}, the least shift under {dc_loop.COST_MAX_DB} dB is {least}")

    # Compare the committed tables with a fresh run
    stale = test_tables.stale_tables()
    if stale:
        failures.append("stale generated tables: " + ", ".join(str(name) for name in stale))

    log(f"done in {time.time() - start:.1f} s")
    for failure in failures:
        log(f"FAIL {failure}")
    if args.check and failures:
        return 1
    if args.check:
        log("TEST PASSED")
    return 0


if __name__ == "__main__":
    sys.exit(main())
