# =============================================================================
# circuit.py : circuit-level decoding graph of one basis
# =============================================================================

from dataclasses import dataclass
from functools import lru_cache

from .constants import BASIS_X, BASIS_Z
from .geometry import Geometry, is_plaquette, is_position

# Direction codes
CODE_UL, CODE_UR, CODE_TU, CODE_AU, CODE_BU, CODE_HU = 1, 2, 4, 5, 6, 7
CODE_DR, CODE_DL, CODE_TD, CODE_AD, CODE_BD, CODE_HD = 9, 10, 12, 13, 14, 15
OWNED_CODES = (CODE_DR, CODE_DL, CODE_TD, CODE_AD, CODE_BD, CODE_HD)
REVERSE_CODES = (CODE_UL, CODE_UR, CODE_TU, CODE_AU, CODE_BU, CODE_HU)
ALL_CODES = tuple(sorted(OWNED_CODES + REVERSE_CODES))
SENSE = 8
CODE_NAMES = {CODE_UL: "UL", CODE_UR: "UR", CODE_TU: "TU", CODE_AU: "AU",
              CODE_BU: "BU", CODE_HU: "HU", CODE_DR: "DR", CODE_DL: "DL",
              CODE_TD: "TD", CODE_AD: "AD", CODE_BD: "BD", CODE_HD: "HD"}

# Edge slots, the low three bits of the owned code
SLOT_A, SLOT_B, SLOT_T, SLOT_AT, SLOT_BT, SLOT_ABT = 1, 2, 4, 5, 6, 7
SLOTS_PER_VERTEX = 8

# Edge classes
CLASS_SPACE, CLASS_TIME, CLASS_DIAGONAL, CLASS_HOOK = (
    "space", "time", "diagonal", "hook")
SLOT_CLASS = {SLOT_A: CLASS_SPACE, SLOT_B: CLASS_SPACE, SLOT_T: CLASS_TIME,
              SLOT_AT: CLASS_DIAGONAL, SLOT_BT: CLASS_DIAGONAL,
              SLOT_ABT: CLASS_HOOK}

# Weight word of a plaquette: field of each owned code, then the two space
# edges that a boundary position owns toward the plaquette
WORD_FIELDS = 9
FIELD_W = 4
FIELD_OF_CODE = {CODE_DR: 0, CODE_DL: 1, CODE_TD: 3, CODE_AD: 4, CODE_BD: 5,
                 CODE_HD: 6, CODE_UL: 7, CODE_UR: 8}

# space edge owned by a boundary position, seen from its plaquette
BOUNDARY_OWNED = {CODE_DR: CODE_UL, CODE_DL: CODE_UR}

# CNOT layer (1 to 4) of each corner of a weight-4 plaquette
CORNERS = ("NW", "NE", "SW", "SE")
CORNER_OFFSET = {"NW": (-1, -1), "NE": (-1, 0), "SW": (0, -1), "SE": (0, 0)}
CNOT_LAYER = {
    BASIS_X: {"NW": 1, "NE": 2, "SW": 3, "SE": 4},
    BASIS_Z: {"NW": 1, "SW": 2, "NE": 3, "SE": 4},
}

# (dt, di, dj) from owner to far end of every owned code
STEP = {
    BASIS_X: {CODE_DR: (0, 1, 1), CODE_DL: (0, 1, -1), CODE_TD: (-1, 0, 0),
              CODE_AD: (-1, -1, -1), CODE_BD: (-1, -1, 1),
              CODE_HD: (-1, -2, 0)},
    BASIS_Z: {CODE_DR: (0, 1, 1), CODE_DL: (0, 1, -1), CODE_TD: (-1, 0, 0),
              CODE_AD: (-1, -1, -1), CODE_BD: (-1, 1, -1),
              CODE_HD: (-1, 0, -2)},
}

# data qubits (di, dj) from the owner (i, j) of every owned code
SUPPORT = {
    BASIS_X: {CODE_DR: ((0, 0),), CODE_DL: ((0, -1),), CODE_TD: (),
              CODE_AD: ((-1, -1),), CODE_BD: ((-1, 0),),
              CODE_HD: ((-2, 0), (-1, 0))},
    BASIS_Z: {CODE_DR: ((0, 0),), CODE_DL: ((0, -1),), CODE_TD: (),
              CODE_AD: ((-1, -1),), CODE_BD: ((0, -1),),
              CODE_HD: ((0, -2), (0, -1))},
}


def opposite(code):
    return code ^ SENSE


def slot_of(code):
    return code & (SLOTS_PER_VERTEX - 1)


def step_of(basis, code):
    """(dt, di, dj) toward the far end of any direction code."""
    if code & SENSE:
        return STEP[basis][code]
    dt, di, dj = STEP[basis][opposite(code)]
    return -dt, -di, -dj


def pattern_of(basis, code):
    """Nonzero coordinates of a direction as a set of 'a', 'b', 't'."""
    dt, di, dj = step_of(basis, code)
    da, db = (di + dj) // 2, (di - dj) // 2
    return frozenset(name for name, value in (("a", da), ("b", db),
                                              ("t", dt)) if value)


@dataclass(frozen=True)
class Edge:
    """One edge of a window's graph. An end is (t, i, j); a far end outside
    the window's layers or at a boundary position is the boundary."""
    owner: tuple
    code: int
    far: tuple
    support: tuple
    owner_real: bool
    far_real: bool

    @property
    def slot(self):
        return slot_of(self.code)

    @property
    def kind(self):
        return SLOT_CLASS[self.slot]

    @property
    def within_layer(self):
        return self.slot in (SLOT_A, SLOT_B)

    @property
    def boundary(self):
        return not (self.owner_real and self.far_real)

    @property
    def edge_class(self):
        return self.kind + ("_boundary" if self.boundary else "")

    def key(self):
        return (self.owner, self.slot)


class CircuitGraph:
    """Circuit-level graph of one basis at run-time d on a D_MAX build."""

    def __init__(self, d, d_max, basis):
        self.geo = Geometry(d, d_max, basis)
        self.d = d
        self.d_max = d_max
        self.basis = basis
        self.vpl = self.geo.vpl

    # positions
    def is_plaq(self, i, j):
        return is_plaquette(self.d, self.basis, i, j)

    def is_position(self, i, j):
        return is_position(self.d, self.basis, i, j)

    def positions(self):
        return [(i, j) for i in range(self.d + 1) for j in range(self.d + 1)
                if self.is_position(i, j)]

    def vertex(self, t, i, j):
        return t * self.vpl + self.geo.p(i, j)

    def edge_addr(self, edge):
        t, i, j = edge.owner
        return SLOTS_PER_VERTEX * self.vertex(t, i, j) + edge.slot

    # owned edges
    def owned(self, t, i, j, layers, lower_open, upper_open):
        """Edge of (t, i, j) in each owned code, or None, in code order."""
        out = []
        for code in OWNED_CODES:
            out.append(self._owned_edge(t, i, j, code, layers, lower_open,
                                        upper_open))
        return out

    def _owned_edge(self, t, i, j, code, layers, lower_open, upper_open):
        if not self.is_position(i, j):
            return None
        dt, di, dj = STEP[self.basis][code]
        fi, fj = i + di, j + dj
        if not self.is_position(fi, fj):
            return None
        if dt == 0:
            if not 0 <= t < layers:
                return None
            if not (self.is_plaq(i, j) or self.is_plaq(fi, fj)):
                return None
        else:
            if not (self.is_plaq(i, j) and self.is_plaq(fi, fj)):
                return None
            if not self._inter_layer_owner(t, layers, lower_open,
                                           upper_open):
                return None
        ft = t + dt
        support = tuple(sorted((i + si, j + sj)
                               for si, sj in SUPPORT[self.basis][code]))
        owner_real = 0 <= t < layers and self.is_plaq(i, j)
        far_real = 0 <= ft < layers and self.is_plaq(fi, fj)
        return Edge((t, i, j), code, (ft, fi, fj), support, owner_real,
                    far_real)

    @staticmethod
    def _inter_layer_owner(t, layers, lower_open, upper_open):
        if 1 <= t <= layers - 1:
            return True
        if t == 0:
            return bool(lower_open)
        if t == layers:
            return bool(upper_open)
        return False

    def edges(self, layers, lower_open, upper_open):
        """Every edge of a window, by owner in ascending address order."""
        out = []
        for t in range(layers + 1):
            for i, j in sorted(self.positions(),
                               key=lambda pos: self.geo.p(*pos)):
                for edge in self.owned(t, i, j, layers, lower_open,
                                       upper_open):
                    if edge is not None:
                        out.append(edge)
        return out

    def incident(self, t, i, j, layers, lower_open, upper_open):
        """Incident edges of a real vertex in code order: (code, edge)."""
        out = []
        for code in ALL_CODES:
            if code & SENSE:
                edge = self._owned_edge(t, i, j, code, layers, lower_open,
                                        upper_open)
            else:
                dt, di, dj = step_of(self.basis, code)
                edge = self._owned_edge(t + dt, i + di, j + dj,
                                        opposite(code), layers, lower_open,
                                        upper_open)
            if edge is not None:
                out.append((code, edge))
        return out

    def far_end(self, t, i, j, code, edge):
        """The end of an edge other than (t, i, j), or None for the
        boundary."""
        if code & SENSE:
            end, real = edge.far, edge.far_real
        else:
            end, real = edge.owner, edge.owner_real
        return end if real else None

    def acting_order(self, r, c):
        """The two positions of the basis across data qubit (r, c), the one
        whose CNOT on it comes first, then the other: the lower one in the
        X basis and the right one in the Z basis."""
        positions = [(i, j) for i in (r, r + 1) for j in (c, c + 1)
                     if self.is_position(i, j)]
        if self.basis == BASIS_X:
            positions.sort(key=lambda pos: -pos[0])
        else:
            positions.sort(key=lambda pos: -pos[1])
        return positions[0], positions[1]

    def diagonal_of(self, r, c):
        """(i, j, code) of the space-time diagonal whose only data qubit is
        (r, c), or None for a qubit with one plaquette of the basis."""
        if not hasattr(self, "_diagonals"):
            self._diagonals = {}
            for i, j in self.geo.plaquettes:
                for code in (CODE_AD, CODE_BD):
                    edge = self._owned_edge(1, i, j, code, 2, True, True)
                    if edge is not None:
                        self._diagonals[edge.support[0]] = (i, j, code)
        return self._diagonals.get((r, c))

    # weights
    def weight_field(self, edge):
        """(plaquette (i, j), field) that holds the weight of an edge."""
        _, i, j = edge.owner
        if self.is_plaq(i, j):
            return (i, j), FIELD_OF_CODE[edge.code]
        _, fi, fj = edge.far
        return (fi, fj), FIELD_OF_CODE[BOUNDARY_OWNED[edge.code]]

    def weight(self, edge, words):
        """Weight of an edge from the slab words, {p: word}."""
        (i, j), field = self.weight_field(edge)
        word = words[self.geo.p(i, j)]
        return (word >> (FIELD_W * field)) & ((1 << FIELD_W) - 1)

    def slab_fields(self):
        """Used fields of every plaquette word: {(i, j): sorted fields}."""
        fields = {pos: set() for pos in self.geo.plaquettes}
        for edge in self.edges(2, True, True):
            if edge.owner[0] != 1:
                continue
            pos, field = self.weight_field(edge)
            fields[pos].add(field)
        return {pos: sorted(used) for pos, used in fields.items()}

    # commit and crossing
    @staticmethod
    def committed(edge, space_lo, space_hi, time_lo, time_hi):
        layer = edge.owner[0]
        if edge.within_layer:
            return space_lo <= layer <= space_hi
        return time_lo <= layer <= time_hi

    def crossing(self, corrected, cross_lo_en, cross_lo_layer, cross_hi_en,
                 cross_hi_layer):
        """Lower and upper crossing masks, bit p of the end that lies on
        the neighbor's side."""
        lower = upper = 0
        for edge in corrected:
            if edge.within_layer:
                continue
            layer = edge.owner[0]
            if cross_lo_en and layer == cross_lo_layer:
                _, fi, fj = edge.far
                lower ^= 1 << self.geo.p(fi, fj)
            if cross_hi_en and layer == cross_hi_layer:
                _, i, j = edge.owner
                upper ^= 1 << self.geo.p(i, j)
        return lower, upper

    def data_mask(self, corrected, space_lo, space_hi, time_lo, time_hi):
        mask = 0
        for edge in corrected:
            if self.committed(edge, space_lo, space_hi, time_lo, time_hi):
                for r, c in edge.support:
                    mask ^= 1 << self.geo.dq_bit(r, c)
        return mask


@lru_cache(maxsize=None)
def graph(d, d_max, basis):
    return CircuitGraph(d, d_max, basis)


def slab_word(weights):
    """Weight word from {field: weight}."""
    word = 0
    for field, value in weights.items():
        word |= value << (FIELD_W * field)
    return word


def uniform_slab(d_max, weight):
    """Slab of one weight in every field of every plaquette index."""
    word = slab_word({field: weight for field in set(FIELD_OF_CODE.values())})
    vpl = ((d_max + 1) ** 2 + 1) // 2
    return (word,) * vpl


def class_counts(d, d_max, basis):
    """Edges of one bulk slab by class, and the inter-layer edges that one
    open time boundary adds."""
    g = graph(d, d_max, basis)
    counts = {}
    for edge in g.edges(3, False, False):
        if edge.owner[0] != 1:
            continue
        name = edge.kind + ("_boundary" if edge.boundary else "")
        counts[name] = counts.get(name, 0) + 1
    counts["time_boundary_per_side"] = sum(
        1 for edge in g.edges(1, True, False)
        if edge.owner[0] == 0 and not edge.within_layer)
    return counts
