"""DC removal loop against a slot-0 carrier"""

import numpy as np
from scipy import integrate, optimize

from filters import RRC_ROLLOFF
from params import BEAM_RATE, SYMBOL_RATES

# Cost limit and the symbol error rate of the operating point
COST_MAX_DB = 0.1
OPERATING_SER = 1e-2


def lowpass(shift, frequency):
    """Response of the estimate d to the input, a z^-1 / (1 - (1 - a) z^-1) with a = 2^-shift."""
    step = 2.0**-shift
    delay = np.exp(-2j * np.pi * frequency / BEAM_RATE)
    return step * delay / (1.0 - (1.0 - step) * delay)


def raised_cosine(frequency, rate):
    """Raised-cosine spectrum of the transmit and matched filters, 1 at 0 Hz."""
    edge = abs(frequency) / rate
    low = (1.0 - RRC_ROLLOFF) / 2.0
    high = (1.0 + RRC_ROLLOFF) / 2.0
    if edge <= low:
        return 1.0
    if edge >= high:
        return 0.0
    return 0.5 * (1.0 + np.cos(np.pi / RRC_ROLLOFF * (edge - low)))


def carrier_terms(shift, rate):
    """Gain loss and distortion power at the decisions, per unit symbol energy.

    The loop subtracts the low-pass part of the carrier. At the on-time
    sample this lowers the symbol gain by e(0) and adds the other symbols'
    low-pass parts, whose power is T times the integral of |H P|^2.
    """
    edge = rate * (1.0 + RRC_ROLLOFF) / 2.0
    corner = BEAM_RATE * 2.0**-shift / (2.0 * np.pi)
    points = [0.0, corner, 10.0 * corner, 100.0 * corner]
    points = [point for point in points if point < edge]

    def gain_part(frequency):
        return lowpass(shift, frequency).real * raised_cosine(frequency, rate)

    def power_part(frequency):
        return abs(lowpass(shift, frequency)) ** 2 * raised_cosine(frequency, rate) ** 2

    gain = 2.0 * integrate.quad(gain_part, 0.0, edge, points=points, limit=400)[0] / rate
    power = 2.0 * integrate.quad(power_part, 0.0, edge, points=points, limit=400)[0] / rate
    return gain, power


def mpsk_ser(points, esn0):
    """Coherent M-PSK symbol error rate, Craig's integral."""
    spread = np.sin(np.pi / points) ** 2

    def part(theta):
        return np.exp(-esn0 * spread / np.sin(theta) ** 2)

    return integrate.quad(part, 0.0, np.pi * (points - 1) / points)[0] / np.pi


def de_ser(points, esn0_db):
    """Symbol error rate of differentially encoded M-PSK with coherent detection."""
    single = mpsk_ser(points, 10.0 ** (esn0_db / 10.0))
    return 2.0 * single - single * single


def operating_esn0_db(points, ser=OPERATING_SER):
    return optimize.brentq(lambda esn0_db: de_ser(points, esn0_db) - ser, 0.0, 30.0)


def cost_db(shift, rate, esn0_db):
    """Es/N0 lost by a carrier centred at 0 Hz, the distortion taken as noise."""
    gain, power = carrier_terms(shift, rate)
    esn0 = 10.0 ** (esn0_db / 10.0)
    return -20.0 * np.log10(1.0 - gain) + 10.0 * np.log10(1.0 + power * esn0)


def narrowest_rate():
    return min(SYMBOL_RATES.values())


def least_shift(esn0_db, shifts=range(8, 25)):
    """Smallest shift whose cost on the narrowest carrier is below the limit."""
    for shift in shifts:
        if cost_db(shift, narrowest_rate(), esn0_db) < COST_MAX_DB:
            return shift
    return None
