# =============================================================================
# test_tables.py : sector trigonometry and mass tables
# =============================================================================
import math

import numpy as np

from pjt_bdt_model import COS, MASS, SIN, mass_table, sector_trig


def test_trig_matches_rounded_sector_centres():
    cos_table, sin_table = sector_trig()
    assert np.array_equal(cos_table, COS)
    assert np.array_equal(sin_table, SIN)


def test_trig_spot_values():
    assert (COS[0], SIN[0]) == (2016, 355)
    assert (COS[4], SIN[4]) == (0, 2047)
    assert (COS[13], SIN[13]) == (0, -2047)
    # Sine of 30 and 210 degrees is not symmetric in double precision
    assert SIN[1] == 1023 and SIN[10] == -1024 and SIN[16] == -1024
    assert COS.dtype == np.int64 and COS.shape == (18,)


def test_mass_table_formula():
    for d in range(32):
        for q in range(10):
            value = 128.0 * (np.cosh(0.35 * d) - np.cos(np.deg2rad(20.0 * q)))
            assert MASS[d, q] == min(65535, int(np.floor(value + 0.5)))
    assert np.array_equal(mass_table(), MASS)


def test_mass_spot_values():
    assert MASS[0, 0] == 0
    assert MASS[1, 0] == 8
    assert MASS[0, 9] == 256
    assert MASS[3, 1] == 85
    assert MASS[2, 3] == 97
    assert MASS[10, 0] == 1993
    assert MASS[5, 4] == 357
    assert MASS[20, 0] == 65535 and (MASS[31] == 65535).all()
    assert MASS.shape == (32, 10) and MASS.min() >= 0


def test_mass_table_monotonic():
    assert (np.diff(MASS, axis=0) >= 0).all()
    assert (np.diff(MASS, axis=1) >= 0).all()
    assert math.isclose(MASS[4, 2], 128 * (math.cosh(1.4) - math.cos(math.radians(40))), abs_tol=0.5)
