"""Bluefish-MCD channelizer parameters"""

import pathlib
import re

ROOT = pathlib.Path(__file__).resolve().parents[2]
DEFS_PATH = ROOT / "rtl" / "common" / "bmcd_defs.vh"


def read_defs(path=DEFS_PATH):
    """Integer localparams of the shared definitions, by name."""
    pattern = re.compile(r"localparam\s+integer\s+(\w+)\s*=\s*(\d+)\s*;")
    values = {}
    for line in path.read_text().splitlines():
        match = pattern.search(line)
        if match:
            values[match.group(1)] = int(match.group(2))
    return values


DEFS = read_defs()

BEAM_RATE = 327.68e6
SLOTS = DEFS["BMCD_SLOTS"]
TICK_CYCLES = DEFS["BMCD_TICK_CYCLES"]
TICK_POINT = DEFS["BMCD_TICK_POINT"]
TICK_RATE = BEAM_RATE / TICK_CYCLES
SLOT_SPACING = BEAM_RATE / SLOTS

ADC_W = DEFS["BMCD_ADC_W"]
IN_W = DEFS["BMCD_IN_W"]
IN_MAX = 2 ** (IN_W - 1) - 1
DC_SHIFT_MIN = DEFS["BMCD_DC_SHIFT_MIN"]
DC_SHIFT_MAX = DEFS["BMCD_DC_SHIFT_MAX"]
COEF_W = DEFS["BMCD_COEF_W"]
COEF_MAX = 2 ** (COEF_W - 1) - 1
PROTO_TAPS = DEFS["BMCD_PROTO_TAPS"]
BRANCHES = DEFS["BMCD_BRANCHES"]
BRANCH_TAPS = DEFS["BMCD_BRANCH_TAPS"]
PFB_W = DEFS["BMCD_PFB_W"]
PFB_SHIFT = DEFS["BMCD_PFB_SHIFT"]
FFT_W = DEFS["BMCD_FFT_W"]
FFT_POINTS = DEFS["BMCD_FFT_POINTS"]
TWIDDLE_W = DEFS["BMCD_TWIDDLE_W"]
TWIDDLE_FRAC = DEFS["BMCD_TWIDDLE_FRAC"]

# Whole ticks of the prototype delay, 40 n + 31 - 511.5 = 40 (n - 12) - 0.5
PFB_DELAY_TICKS = 12
EPOCH_CYCLES = -0.5

# Symbol rates by rate code, symbol period in cycles
SYMBOL_RATES = {0: 4.096e6, 1: 2.048e6, 2: 1.024e6}
SYMBOL_CYCLES = {0: 80, 1: 160, 2: 320}
