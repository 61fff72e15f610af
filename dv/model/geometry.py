# =============================================================================
# geometry.py : rotated surface-code plaquettes, edges and addresses
# =============================================================================

from functools import lru_cache

from .constants import (BASIS_X, BASIS_Z, DIR_DL, DIR_DR, DIR_TD, DIR_TU,
                        DIR_UL, DIR_UR, SLOT_DL, SLOT_DR, SLOT_TD)


def is_plaquette(d, basis, i, j):
    """Position (i, j) holds a plaquette of the basis."""
    if not (0 <= i <= d and 0 <= j <= d):
        return False
    if ((i + j) & 1) != basis:
        return False
    if basis == BASIS_X:
        return 1 <= j <= d - 1
    return 1 <= i <= d - 1


def is_position(d, basis, i, j):
    return 0 <= i <= d and 0 <= j <= d and ((i + j) & 1) == basis


def is_boundary(d, basis, i, j):
    return is_position(d, basis, i, j) and not is_plaquette(d, basis, i, j)


def column(basis, i, jh):
    """j of half-column jh in row i."""
    return 2 * jh + ((i & 1) if basis == BASIS_X else 1 - (i & 1))


def all_plaquettes(d):
    """Every plaquette of both bases in ancilla raster order: (basis, i, j)."""
    out = []
    for i in range(d + 1):
        for j in range(d + 1):
            for basis in (BASIS_X, BASIS_Z):
                if is_plaquette(d, basis, i, j):
                    out.append((basis, i, j))
    return out


def plaquette_support(d, i, j):
    """Data qubits (r, c) covered by plaquette (i, j)."""
    return [(r, c) for r in (i - 1, i) for c in (j - 1, j)
            if 0 <= r < d and 0 <= c < d]


class Geometry:
    """Addressing of one basis at run-time distance d on a D_MAX build."""

    def __init__(self, d, d_max, basis):
        assert d % 2 == 1 and 3 <= d <= d_max
        self.d = d
        self.d_max = d_max
        self.basis = basis
        self.half = (d_max + 1) // 2
        self.vpl = ((d_max + 1) ** 2 + 1) // 2
        self.plaquettes = [(i, j) for i in range(d + 1) for j in range(d + 1)
                           if is_plaquette(d, basis, i, j)]
        self.plaq_p = [self.p(i, j) for i, j in self.plaquettes]
        self.p_to_s = {p: s for s, p in enumerate(self.plaq_p)}
        self.p_set = frozenset(self.plaq_p)
        self.S = len(self.plaquettes)
        assert self.S == (d * d - 1) // 2
        self.logical = self._logical_support()

    # addressing
    def p(self, i, j):
        return i * self.half + (j >> 1)

    def ij(self, p):
        i, jh = divmod(p, self.half)
        return i, column(self.basis, i, jh)

    def vertex(self, t, i, j):
        return t * self.vpl + self.p(i, j)

    def edge_addr(self, t, i, j, slot):
        return 4 * self.vertex(t, i, j) + slot

    def is_plaq(self, i, j):
        return is_plaquette(self.d, self.basis, i, j)

    def dq_bit(self, r, c):
        """Data-qubit bit in engine masks."""
        return r * self.d_max + c

    # plaquette stabilizer support
    def support(self, i, j):
        return plaquette_support(self.d, i, j)

    def _logical_support(self):
        if self.basis == BASIS_X:
            return [(r, 0) for r in range(self.d)]
        return [(0, c) for c in range(self.d)]

    def space_edge(self, i, j, slot):
        """Data qubit and far position of a DL or DR edge owned by (i, j)."""
        if slot == SLOT_DL:
            return (i, j - 1), (i + 1, j - 1)
        return (i, j), (i + 1, j + 1)

    def qubit_edge(self, r, c):
        """Owner (i, j) and slot of the space edge of data qubit (r, c)."""
        if ((r + c) & 1) == self.basis:
            return (r, c), SLOT_DR
        return (r, c + 1), SLOT_DL


@lru_cache(maxsize=None)
def incident_table(d, basis, i, j):
    """Static part of the incident edges of plaquette (i, j) in direction
    order: (dir, kind, owner_di, owner_dj, slot, far_di, far_dj, far_real)
    with kind 's' for space and 't' for time."""
    out = []
    if i >= 1 and j >= 1:
        out.append((DIR_UL, "s", -1, -1, SLOT_DR, -1, -1,
                    is_plaquette(d, basis, i - 1, j - 1)))
    if i >= 1 and j <= d - 1:
        out.append((DIR_UR, "s", -1, +1, SLOT_DL, -1, +1,
                    is_plaquette(d, basis, i - 1, j + 1)))
    out.append((DIR_TD, "t", 0, 0, SLOT_TD, 0, 0, True))
    out.append((DIR_TU, "t", 0, 0, SLOT_TD, 0, 0, True))
    if i <= d - 1 and j >= 1:
        out.append((DIR_DL, "s", 0, 0, SLOT_DL, +1, -1,
                    is_plaquette(d, basis, i + 1, j - 1)))
    if i <= d - 1 and j <= d - 1:
        out.append((DIR_DR, "s", 0, 0, SLOT_DR, +1, +1,
                    is_plaquette(d, basis, i + 1, j + 1)))
    return tuple(out)


_SPACE_STEP = {DIR_UL: (-1, -1), DIR_UR: (-1, +1),
               DIR_DL: (+1, -1), DIR_DR: (+1, +1)}


def direction_step(direction):
    """(dt, di, dj) of a direction code."""
    if direction == DIR_TD:
        return -1, 0, 0
    if direction == DIR_TU:
        return +1, 0, 0
    di, dj = _SPACE_STEP[direction]
    return 0, di, dj
