# =============================================================================
# tables.py : sector trigonometry and pair mass tables
# =============================================================================
import math

import numpy as np

SECTORS = 18
TRIG_SCALE = 2047
MASS_ETA_ROWS = 32
MASS_PHI_COLS = 10
MASS_SCALE = 128
MASS_ETA_STEP = 0.35
FEATURE_MAX = 0xFFFF


def sector_trig():
    """COS and SIN of the sector centres, round(2047 cos a) and round(2047 sin a)."""
    cos_table = []
    sin_table = []
    for phi in range(SECTORS):
        angle = math.radians((phi + 0.5) * 20.0)
        cos_table.append(_round_half_away(TRIG_SCALE * math.cos(angle)))
        sin_table.append(_round_half_away(TRIG_SCALE * math.sin(angle)))
    return np.array(cos_table, dtype=np.int64), np.array(sin_table, dtype=np.int64)


def _round_half_away(value):
    return int(math.floor(abs(value) + 0.5)) * (1 if value >= 0 else -1)


def mass_table():
    """M[d][q] = min(65535, floor(128 (cosh(0.35 d) - cos(20 q deg)) + 0.5))."""
    table = np.zeros((MASS_ETA_ROWS, MASS_PHI_COLS), dtype=np.int64)
    for d in range(MASS_ETA_ROWS):
        for q in range(MASS_PHI_COLS):
            value = MASS_SCALE * (math.cosh(MASS_ETA_STEP * d) - math.cos(math.radians(20.0 * q)))
            table[d, q] = min(FEATURE_MAX, math.floor(value + 0.5))
    return table


# Normative values of the specification, checked against sector_trig()
COS = np.array([2016, 1773, 1316, 700, 0, -700, -1316, -1773, -2016,
                -2016, -1773, -1316, -700, 0, 700, 1316, 1773, 2016], dtype=np.int64)
SIN = np.array([355, 1023, 1568, 1924, 2047, 1924, 1568, 1023, 355,
                -355, -1024, -1568, -1924, -2047, -1924, -1568, -1024, -355], dtype=np.int64)
MASS = mass_table()
