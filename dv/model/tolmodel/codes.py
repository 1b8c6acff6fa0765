# =============================================================================
# codes.py : CSS quantum LDPC codes used by the decoder tables
# =============================================================================
"""CSS codes for Toliman-BP and their logical masks.

A code holds the two parity-check matrices ``hx`` and ``hz`` (uint8, one row
per check, one column per data qubit) with ``hx @ hz.T = 0`` over GF(2).
Type 0 (X) and type 1 (Z) follow the tuser type field. The table of type p
holds ``H_p`` and ``K`` logical masks that form a basis of
ker(H_q) modulo rowspace(H_p), q being the other type, so the logical flip of
a correction ``e`` found with ``H_p`` is ``parity(e & mask_k)``. The masks of
the two types are chosen as dual bases (``masks(X) @ masks(Z).T = I_K``).

The codes below are registered in ``CODES`` by name.

=========  ==============  ==================================================
Name       Parameters      Purpose
=========  ==============  ==================================================
gross      [[144,12,12]]   default table, bivariate bicycle l = 12, m = 6
bb72       [[72,12,6]]     bivariate bicycle l = m = 6, same polynomials
bb288      [[288,12,18]]   M = 144 per type, needs 5 groups at NCP = 32
toric8     [[8,2,2]]       2 x 2 toric code, default small instance code
cube8      [[8,3,2]]       X check of weight 8 (5 slots), M_X = 1, M_Z = 6
=========  ==============  ==================================================

The gross code uses A = x^3 + y + y^2 and B = y^3 + x + x^2 with
x = S_l (x) I_m and y = I_l (x) S_m (S_n the cyclic shift of size n),
H_X = [A | B] and H_Z = [B^T | A^T]. Every check matrix has row weight 6 and
column weight 3. The toric8 code is the hypergraph product of the length-2
cyclic repetition code with itself (row weight 4, column weight 2, three
independent checks of four per type). The cube8 code places the qubits on the
vertices of a cube, with one X check on all eight and six Z checks on the
faces (rank 4), so it exercises asymmetric check counts and a 5-slot group.

N and K are computed here. The distances in the table are the published
values of these constructions (bivariate bicycle codes as in "High-threshold
and low-overhead fault-tolerant quantum memory") and are not recomputed.

galois is imported only by ``rank``, ``logical_masks`` and ``dual_masks``.
Their results are cached on the ``Code`` object.
"""

from __future__ import annotations

import itertools

import numpy as np

TYPE_X = 0
TYPE_Z = 1
TYPE_NAMES = ("X", "Z")


def type_index(ptype) -> int:
    """Return 0 for X and 1 for Z, from an int or a letter."""
    if isinstance(ptype, str):
        return TYPE_NAMES.index(ptype.upper())
    if int(ptype) not in (TYPE_X, TYPE_Z):
        raise ValueError(f"bad Pauli type {ptype!r}")
    return int(ptype)


# =============================================================================
# GF(2) helpers on galois
# =============================================================================

def _gf2():
    import galois
    return galois.GF(2)


def rank(matrix) -> int:
    """Rank of a 0/1 matrix over GF(2)."""
    matrix = np.asarray(matrix, dtype=np.uint8) & 1
    if matrix.size == 0:
        return 0
    return int(np.linalg.matrix_rank(_gf2()(matrix)))


def logical_masks(h_own, h_other) -> np.ndarray:
    """Basis of ker(h_other) modulo rowspace(h_own), one mask per row.

    The kernel basis is appended as columns after a basis of rowspace(h_own)
    and the result is row reduced once. The pivot columns that fall on kernel
    vectors are the vectors that extend the span, taken in kernel order.
    """
    field = _gf2()
    h_own = field(np.asarray(h_own, dtype=np.uint8) & 1)
    h_other = field(np.asarray(h_other, dtype=np.uint8) & 1)
    kernel = h_other.null_space()
    span = h_own.row_reduce()
    span = span[np.any(span != 0, axis=1)]
    stacked = np.vstack([span, kernel]).T
    reduced = np.array(stacked.row_reduce(), dtype=np.uint8)
    pivots = [int(np.flatnonzero(row)[0]) for row in reduced if row.any()]
    chosen = [p - span.shape[0] for p in pivots if p >= span.shape[0]]
    if not chosen:
        return np.zeros((0, h_own.shape[1]), dtype=np.uint8)
    return np.array(kernel[chosen], dtype=np.uint8)


def dual_masks(masks_x, masks_z):
    """Rebase masks_z so that masks_x @ masks_z.T = I over GF(2)."""
    field = _gf2()
    lx = field(np.asarray(masks_x, dtype=np.uint8))
    lz = field(np.asarray(masks_z, dtype=np.uint8))
    pairing = lx @ lz.T
    if int(np.linalg.matrix_rank(pairing)) != pairing.shape[0]:
        raise ValueError("logical masks do not pair to full rank")
    lz_dual = np.linalg.inv(pairing).T @ lz
    return np.array(lx, dtype=np.uint8), np.array(lz_dual, dtype=np.uint8)


# =============================================================================
# Code container
# =============================================================================

class Code:
    """A CSS code: check matrices, optional check permutation, cached masks."""

    def __init__(self, name, hx, hz, purpose="", check_perm_x=None,
                 check_perm_z=None):
        self.name = name
        self.hx = np.ascontiguousarray(np.asarray(hx, dtype=np.uint8) & 1)
        self.hz = np.ascontiguousarray(np.asarray(hz, dtype=np.uint8) & 1)
        if self.hx.shape[1] != self.hz.shape[1]:
            raise ValueError("hx and hz differ in qubit count")
        self.purpose = purpose
        self.check_perm = (check_perm_x, check_perm_z)
        self._masks = None
        self._k = None

    def __repr__(self):
        return (f"Code({self.name!r}, N={self.n}, M_X={self.m(0)}, "
                f"M_Z={self.m(1)})")

    @property
    def n(self) -> int:
        return int(self.hx.shape[1])

    def h(self, ptype) -> np.ndarray:
        """Check matrix of the table of type ptype."""
        return self.hz if type_index(ptype) else self.hx

    def m(self, ptype) -> int:
        return int(self.h(ptype).shape[0])

    @property
    def k(self) -> int:
        """Logical qubits, N - rank(H_X) - rank(H_Z)."""
        if self._k is None:
            self._k = self.n - rank(self.hx) - rank(self.hz)
        return self._k

    def masks(self, ptype) -> np.ndarray:
        """K x N logical masks held by the table of type ptype."""
        if self._masks is None:
            lx = logical_masks(self.hx, self.hz)
            lz = logical_masks(self.hz, self.hx)
            if lx.shape[0] != self.k or lz.shape[0] != self.k:
                raise ValueError(f"{self.name}: mask count differs from K")
            self._masks = dual_masks(lx, lz) if self.k else (lx, lz)
        return self._masks[type_index(ptype)]

    def row_weights(self, ptype) -> np.ndarray:
        return self.h(ptype).sum(axis=1)

    def column_weights(self, ptype) -> np.ndarray:
        return self.h(ptype).sum(axis=0)


def permute_checks(code, seed=1, perm_x=None, perm_z=None) -> Code:
    """Rename the checks of a code, j -> perm[j], for both types.

    Row ``perm[j]`` of the new matrix is row ``j`` of the old one. Random
    permutations are drawn from ``seed`` where ``perm_x``/``perm_z`` are not
    given. The masks depend on the qubits only, so they carry over unchanged.
    Ancilla sigma arrays must be renamed the same way, see ``permute_sigma``.
    """
    rng = np.random.default_rng(seed)
    perms = []
    for ptype, perm in ((TYPE_X, perm_x), (TYPE_Z, perm_z)):
        if perm is None:
            perm = rng.permutation(code.m(ptype))
        perm = np.asarray(perm, dtype=np.int64)
        if sorted(perm.tolist()) != list(range(code.m(ptype))):
            raise ValueError("check permutation is not a bijection")
        perms.append(perm)
    hx = np.zeros_like(code.hx)
    hz = np.zeros_like(code.hz)
    hx[perms[0]] = code.hx
    hz[perms[1]] = code.hz
    renamed = Code(f"{code.name}-perm", hx, hz, code.purpose,
                   check_perm_x=perms[0], check_perm_z=perms[1])
    renamed._k = code._k
    renamed._masks = code._masks
    return renamed


def permute_sigma(sigma, n, perm) -> np.ndarray:
    """Rename the ancilla entries (index n + j) of a per-sample sigma array."""
    sigma = np.asarray(sigma, dtype=float)
    out = sigma.copy()
    out[n + np.asarray(perm)] = sigma[n:]
    return out


# =============================================================================
# Constructions
# =============================================================================

def cyclic_shift(size) -> np.ndarray:
    """Permutation matrix of the cyclic shift by one."""
    return np.roll(np.eye(size, dtype=np.uint8), 1, axis=1)


def bivariate_bicycle(l, m, a_terms, b_terms, name="bb", purpose=""):
    """Bivariate bicycle code from monomials x^i y^j given as (i, j) pairs."""
    x = np.kron(cyclic_shift(l), np.eye(m, dtype=np.uint8))
    y = np.kron(np.eye(l, dtype=np.uint8), cyclic_shift(m))

    def poly(terms):
        total = np.zeros((l * m, l * m), dtype=np.int64)
        for i, j in terms:
            total += (np.linalg.matrix_power(x.astype(np.int64), i)
                      @ np.linalg.matrix_power(y.astype(np.int64), j))
        return (total % 2).astype(np.uint8)

    a = poly(a_terms)
    b = poly(b_terms)
    hx = np.hstack([a, b])
    hz = np.hstack([b.T, a.T])
    return Code(name, hx, hz, purpose)


def hypergraph_product(h1, h2, name="hgp", purpose=""):
    """Hypergraph product of two classical parity-check matrices."""
    h1 = np.asarray(h1, dtype=np.uint8)
    h2 = np.asarray(h2, dtype=np.uint8)
    r1, n1 = h1.shape
    r2, n2 = h2.shape
    hx = np.hstack([np.kron(h1, np.eye(n2, dtype=np.uint8)),
                    np.kron(np.eye(r1, dtype=np.uint8), h2.T)]) % 2
    hz = np.hstack([np.kron(np.eye(n1, dtype=np.uint8), h2),
                    np.kron(h1.T, np.eye(r2, dtype=np.uint8))]) % 2
    return Code(name, hx, hz, purpose)


def repetition_cycle(length) -> np.ndarray:
    """Cyclic repetition code check matrix, rows x_i + x_(i+1)."""
    return ((np.eye(length, dtype=np.uint8)
             + cyclic_shift(length)) % 2).astype(np.uint8)


# =============================================================================
# Registered codes
# =============================================================================

def gross() -> Code:
    """[[144,12,12]] gross code, the default table."""
    return bivariate_bicycle(12, 6, [(3, 0), (0, 1), (0, 2)],
                             [(0, 3), (1, 0), (2, 0)], "gross",
                             "default table")


def bb72() -> Code:
    """[[72,12,6]] bivariate bicycle code, a faster mid-size table."""
    return bivariate_bicycle(6, 6, [(3, 0), (0, 1), (0, 2)],
                             [(0, 3), (1, 0), (2, 0)], "bb72",
                             "mid-size table")


def bb288() -> Code:
    """[[288,12,18]] bivariate bicycle code, 144 checks per type."""
    return bivariate_bicycle(12, 12, [(3, 0), (0, 2), (0, 7)],
                             [(0, 3), (1, 0), (2, 0)], "bb288",
                             "five groups at NCP = 32")


def toric(size) -> Code:
    """Toric code on a size x size torus, as a hypergraph product."""
    rep = repetition_cycle(size)
    return hypergraph_product(rep, rep, f"toric{2 * size * size}",
                              "small instance")


def relabel_qubits(code, order) -> Code:
    """Code with qubit order[i] renamed to i."""
    order = np.asarray(order)
    return Code(code.name, code.hx[:, order], code.hz[:, order], code.purpose)


def _parity_balanced_order(code):
    n = code.n
    checks = np.vstack([code.hx, code.hz]).astype(np.int64)
    for even in itertools.combinations(range(n), n // 2):
        mask = np.zeros(n, dtype=np.int64)
        mask[list(even)] = 1
        if np.all(2 * (checks @ mask) == checks.sum(axis=1)):
            odd = [q for q in range(n) if q not in even]
            return [q for pair in zip(even, odd) for q in pair]
    return None


def toric8() -> Code:
    """[[8,2,2]] toric code, the small-instance and proof code.

    The qubits are renamed so that every check holds two even and two odd
    qubits. With NBANK = 2 and NCP = 1 the column order can then be made
    conflict free, or conflicting in every slot.
    """
    code = toric(2)
    code.name = "toric8"
    return relabel_qubits(code, _parity_balanced_order(code))


def cube8() -> Code:
    """[[8,3,2]] cube code, one weight-8 X check and six face Z checks."""
    vertices = np.arange(8)
    hx = np.ones((1, 8), dtype=np.uint8)
    faces = [((vertices >> axis) & 1) == side
             for axis in range(3) for side in range(2)]
    hz = np.array(faces, dtype=np.uint8)
    return Code("cube8", hx, hz, "five slots, asymmetric check counts")


def toric_with_masks(size) -> Code:
    """Toric code of ``toric(size)`` with its logical masks written out.

    The masks are the two straight loops of each block, taken from the
    hypergraph product structure instead of from galois, whose null space
    takes tens of seconds at 1,152 qubits. They are checked here with NumPy:
    each lies in the kernel of the other type's matrix, and the X and Z
    masks pair to the identity, so neither set meets the other type's
    row space.
    """
    code = toric(size)
    half = size * size
    ones = np.ones(size, dtype=np.uint8)
    first = np.zeros(size, dtype=np.uint8)
    first[0] = 1
    masks_x = np.zeros((2, 2 * half), dtype=np.uint8)
    masks_z = np.zeros((2, 2 * half), dtype=np.uint8)
    masks_x[0, :half] = np.kron(first, ones)
    masks_x[1, half:] = np.kron(ones, first)
    masks_z[0, :half] = np.kron(ones, first)
    masks_z[1, half:] = np.kron(first, ones)
    for h_other, masks in ((code.hz, masks_x), (code.hx, masks_z)):
        if np.any((h_other.astype(np.int64) @ masks.T.astype(np.int64)) % 2):
            raise ValueError("a toric mask is not in the kernel of the other type")
    pairing = (masks_x.astype(np.int64) @ masks_z.T.astype(np.int64)) % 2
    if not np.array_equal(pairing, np.eye(2, dtype=np.int64)):
        raise ValueError("the toric masks do not pair to the identity")
    code._k = 2
    code._masks = (masks_x, masks_z)
    return code


CODES = {
    "gross": gross,
    "bb72": bb72,
    "bb288": bb288,
    "toric8": toric8,
    "cube8": cube8,
}


def get(name) -> Code:
    """Build a registered code by name."""
    return CODES[name]()
