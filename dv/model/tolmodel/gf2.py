# =============================================================================
# gf2.py : galois checks on codes, masks and detectors
# =============================================================================
"""GF(2) checks used by the tests, computed with galois.

A detector of check j in round t is d(j, t) = (H e_t)_j xor f(j, t) xor
f(j, t - 1), the last term only for t > 0. Here e_t is the data error (or
correction) that occurs in round t, not the running sum, and f(j, t) is the
measurement error of check j in round t.
"""

from __future__ import annotations

import numpy as np


def _field():
    import galois
    return galois.GF(2)


def _gf(matrix):
    return _field()(np.asarray(matrix, dtype=np.uint8) & 1)


def check_css(h_x, h_z):
    """Assert H_X H_Z^T = 0 over GF(2)."""
    product = _gf(h_x) @ _gf(h_z).T
    assert not np.any(product), "H_X H_Z^T is not zero over GF(2)"


def rank(matrix) -> int:
    return int(np.linalg.matrix_rank(_gf(matrix)))


def check_masks(h_own, h_other, masks):
    """Assert the masks span K independent classes of ker(h_other)/rowspace(h_own)."""
    masks = _gf(masks)
    assert not np.any(_gf(h_other) @ masks.T), "a mask fails a check"
    own = _gf(h_own)
    k = own.shape[1] - rank(h_own) - rank(h_other)
    assert masks.shape[0] == k, f"{masks.shape[0]} masks for K = {k}"
    joint = int(np.linalg.matrix_rank(np.vstack([own, masks])))
    assert joint == rank(h_own) + k, "masks are not independent of the checks"


def pairing(masks_x, masks_z) -> np.ndarray:
    """masks_x masks_z^T over GF(2), as a uint8 array."""
    return np.array(_gf(masks_x) @ _gf(masks_z).T, dtype=np.uint8)


def detectors(h, data_corr, meas_corr) -> np.ndarray:
    """Detectors d[t][j] of per-round data and measurement corrections."""
    field = _field()
    data = _gf(data_corr)
    meas = _gf(meas_corr)
    syndrome = (_gf(h) @ data.T).T
    previous = np.vstack([field.Zeros((1, meas.shape[1])), meas[:-1]])
    return np.array(syndrome + meas + previous, dtype=np.uint8)


def reproduces_detectors(h, w_rounds, data_corr, meas_corr, detectors_in):
    """True when the corrections give the detectors in every (j, t)."""
    data = np.asarray(data_corr, dtype=np.uint8)[:w_rounds]
    meas = np.asarray(meas_corr, dtype=np.uint8)[:w_rounds]
    wanted = np.asarray(detectors_in, dtype=np.uint8)[:w_rounds] & 1
    if data.shape[0] != w_rounds or meas.shape[0] != w_rounds \
            or wanted.shape[0] != w_rounds:
        return False
    return bool(np.array_equal(detectors(h, data, meas), wanted))


def logical_flips(masks, correction) -> np.ndarray:
    """Parity of correction & mask_k for every mask k."""
    return np.array(_gf(masks) @ _gf(correction), dtype=np.uint8)
