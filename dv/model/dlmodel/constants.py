"""Constellation tables and fixed constants of the detection datapath."""

import math

# qm code 0..3: QPSK, 16QAM, 64QAM, 256QAM
QM_BITS = (2, 4, 6, 8)
PAM_BITS = (1, 2, 3, 4)
PAM_M = (2, 4, 8, 16)
PAM_MAX = (1, 3, 7, 15)

# Column scale c = 1/sqrt(2), 1/sqrt(10), 1/sqrt(42), 1/sqrt(170) as round(c * 2^16)
COL_SCALE_FRAC = 16
COL_SCALE = (46341, 20724, 10112, 5026)

# c^2 = 1/2, 1/10, 1/42, 1/170 as round(c^2 * 2^20)
COL_POWER_FRAC = 20
COL_POWER = (524288, 104858, 24966, 6168)

# Exact values for the double model
ENERGY = (2, 10, 42, 170)


def pam_value(bits):
    """Grid value of one real coordinate from its bits (b0, b2, ... or b1, b3, ...), TS 38.211 5.1."""
    k = len(bits)
    t = 1
    if k >= 2:
        t = 2 - (1 - 2 * bits[k - 1])
        for j in range(k - 2, 0, -1):
            t = (1 << (k - j)) - (1 - 2 * bits[j]) * t
    return (1 - 2 * bits[0]) * t


def _pam_tables():
    grids, labels = [], []
    for k in PAM_BITS:
        by_value = {}
        for code in range(1 << k):
            bits = [(code >> (k - 1 - i)) & 1 for i in range(k)]
            by_value[pam_value(bits)] = tuple(bits)
        grid = sorted(by_value)
        grids.append(tuple(grid))
        labels.append(tuple(by_value[v] for v in grid))
    return tuple(grids), tuple(labels)


# PAM_GRID[q]: odd grid values in increasing order; PAM_LABEL[q][i]: bits of PAM_GRID[q][i]
PAM_GRID, PAM_LABEL = _pam_tables()


def label_of(q, value):
    return PAM_LABEL[q][PAM_GRID[q].index(value)]


# log2(1 + (k + 0.5)/256) in units of 2^-12, for the SINR record
LOG2_FRAC = 12
LOG2_TABLE = tuple(round(math.log2(1 + (k + 0.5) / 256) * 4096) for k in range(256))

# 10*log10(2) * 2^12
DB_PER_LOG2 = 12330
