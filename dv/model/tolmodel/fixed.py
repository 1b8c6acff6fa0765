# =============================================================================
# fixed.py : integer formats, lse tables and the GKP LLR
# =============================================================================
"""Integer arithmetic of Toliman-BP shared by the block model and decoder.

Every function accepts Python ints or numpy integer arrays. ``>>`` on a
signed numpy or Python integer rounds toward minus infinity, which is the
``>>>`` of the specification.
"""

from __future__ import annotations

import math

import numpy as np

LLR_MAX = 511
MSG_MAX = 127
NOISE_C_MIN = 1986
NOISE_C_MAX = 17872

LLR_FRAC, LLR_RES = 8, 5
SP_FRAC, SP_RES = 4, 4


# =============================================================================
# Saturation
# =============================================================================

def sat10(value):
    if isinstance(value, np.ndarray):
        return np.minimum(np.maximum(value, -LLR_MAX), LLR_MAX)
    return max(-LLR_MAX, min(LLR_MAX, int(value)))


def sat8(value):
    if isinstance(value, np.ndarray):
        return np.minimum(np.maximum(value, -MSG_MAX), MSG_MAX)
    return max(-MSG_MAX, min(MSG_MAX, int(value)))


def signed(value, width):
    """Two's complement reading of the low width bits."""
    value &= (1 << width) - 1
    return value - (1 << width) if value >> (width - 1) else value


def clamp_noise(code):
    return max(NOISE_C_MIN, min(NOISE_C_MAX, int(code)))


# =============================================================================
# Log-sum-exp
# =============================================================================

_TABLES = {}


def lse_table(frac, res):
    """TAB[i] = round(ln(1 + exp(-(i + 0.5) / 2^res)) 2^frac), i < 8 2^res."""
    key = (frac, res)
    if key not in _TABLES:
        _TABLES[key] = np.array(
            [math.floor(math.log1p(math.exp(-(i + 0.5) / (1 << res)))
                        * (1 << frac) + 0.5) for i in range(8 << res)],
            dtype=np.int64)
    return _TABLES[key]


def lse(a, b, frac, res):
    """max(a, b) + T(|a - b|) with the table of (frac, res)."""
    table = lse_table(frac, res)
    if isinstance(a, np.ndarray) or isinstance(b, np.ndarray):
        a = np.asarray(a, dtype=np.int64)
        b = np.asarray(b, dtype=np.int64)
        index = np.abs(a - b) >> (frac - res)
        near = index < len(table)
        return np.maximum(a, b) + np.where(
            near, table[np.minimum(index, len(table) - 1)], 0)
    index = abs(a - b) >> (frac - res)
    return max(a, b) + (int(table[index]) if index < len(table) else 0)


# =============================================================================
# GKP LLR
# =============================================================================

def wrap13(code):
    """Low 13 bits of a 16-bit sample code as a signed Q1.12 value."""
    if isinstance(code, np.ndarray):
        low = code.astype(np.int64) & 0x1FFF
        return low - ((low & 0x1000) << 1)
    return signed(int(code), 13)


def llr_int(x13, cq):
    """Q8.2 LLR of a wrapped sample x13 under noise entry cq (Q8.8)."""
    if isinstance(x13, np.ndarray) or isinstance(cq, np.ndarray):
        x13 = np.asarray(x13, dtype=np.int64)
        cq = np.asarray(cq, dtype=np.int64)
    energy = {n: -((cq * (x13 + 4096 * n) ** 2) >> 24) for n in range(-2, 3)}
    even = lse(lse(energy[-2], energy[0], LLR_FRAC, LLR_RES), energy[2],
               LLR_FRAC, LLR_RES)
    odd = lse(energy[-1], energy[1], LLR_FRAC, LLR_RES)
    return sat10((even - odd + 32) >> 6)


def llr_float(x, c, terms=2):
    """Float64 LLR in nats of a wrapped sample x (sqrt(pi) units)."""
    from scipy.special import logsumexp

    x = np.asarray(x, dtype=np.float64)[..., None]
    c = np.asarray(c, dtype=np.float64)[..., None]
    shifts = np.arange(-terms, terms + 1, dtype=np.float64)
    energy = -c * (x + shifts) ** 2
    even = np.abs(shifts) % 2 == 0
    return (logsumexp(energy[..., even], axis=-1)
            - logsumexp(energy[..., ~even], axis=-1))

