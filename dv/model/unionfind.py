# =============================================================================
# unionfind.py : sequential reference union-find of one window
# =============================================================================

from dataclasses import dataclass, field, replace
from functools import lru_cache

from . import circuit
from .constants import (DIR_TD, GRAPH_CIRCUIT, GRAPH_PHENOM, KIND_A,
                        MODE_COSTS, SLOT_DL, SLOT_DR, SLOT_TD, VISIT_FANOUT,
                        link_max)
from .flags import (COST_ERASE, COST_ERASE_PASS, COST_FLAG, NO_FLAGS,
                    erase_word, flag_stream_words, spread_word)
from .geometry import Geometry, incident_table

MASK16 = 0xFFFF
MASK32 = 0xFFFFFFFF

# growth signature
CRC_POLY = 0x04C11DB7
SIG_PASS = 0x80000000
SIG_VISIT = 0x40000000
SIG_REACH = 0x60000000
SIG_STOP = 0xC0000000


@dataclass
class Descriptor:
    """Engine window descriptor, fields of dispatch_t."""
    basis: int
    d: int
    layers: int
    lower_open: int
    upper_open: int
    space_lo: int
    space_hi: int
    time_lo: int
    time_hi: int
    cross_lo_en: int = 0
    cross_lo_layer: int = 0
    cross_hi_en: int = 0
    cross_hi_layer: int = 0
    art_lo: int = 0
    art_hi: int = 0
    limit: int = 5000
    w_space: int = 2
    w_time: int = 2
    kind: int = KIND_A
    win: int = 0
    graph: int = GRAPH_PHENOM
    # circuit mode: weight word of every plaquette index p of the slab
    slab: tuple = ()
    # FLAGS: a flag stream of every layer follows the defect stream
    flags: int = 0

    def replace(self, **changes):
        return replace(self, **changes)

    def entries(self, defects):
        """Defect-stream entries plus set artificial-mask bits."""
        return (len(defects) + bin(self.art_lo).count("1")
                + bin(self.art_hi).count("1"))

    def slab_words(self, d_max):
        """Weight words loaded at dispatch, one per plaquette index of the
        rows 0 .. d."""
        if self.graph != GRAPH_CIRCUIT:
            return 0
        return (self.d + 1) * ((d_max + 1) // 2)

    def flag_words(self):
        """Beats of the flag stream, a fixed number for the window's span."""
        return flag_stream_words(self.d, self.layers) if self.flags else 0


@dataclass(frozen=True)
class Correction:
    layer: int
    p: int
    slot: int
    committed: int

    def key(self):
        return (self.layer, self.p, self.slot)


@dataclass
class Counts:
    loads: int = 0
    slab: int = 0
    flag_words: int = 0
    erased: int = 0
    passes: int = 0
    fuse_passes: int = 0
    visits: int = 0
    fuses: int = 0
    links: int = 0
    trees: int = 0
    height: int = 0
    peeled: int = 0
    unions: int = 0
    stop: str = ""


@dataclass
class Result:
    overflow: int
    steps: int
    grow_sig: int
    fuse_check: int
    peel_sig: int
    data_mask: int
    cross_lo: int
    cross_hi: int
    corrections: list
    counts: Counts = field(default_factory=Counts)
    # final state for the invariant checker
    defects: frozenset = frozenset()
    root_of: dict = field(default_factory=dict)
    root_parity: dict = field(default_factory=dict)
    root_flag: dict = field(default_factory=dict)
    tree_edges: list = field(default_factory=list)
    overflow_pass: int = -1
    unions: list = field(default_factory=list)
    frontiers: list = field(default_factory=list)
    # links followed by every find of growth and fusion without path
    # compression, in order, and the fusion-queue entries taken per pass
    find_links: list = field(default_factory=list)
    pass_fusions: list = field(default_factory=list)
    # fusion-queue length and visits of every completed growth pass
    pass_queues: list = field(default_factory=list)
    # erased edges taken by the first pass, (owner layer, p, slot) in order,
    # and every fusion-queue entry (x, direction) of the growth passes
    erased: list = field(default_factory=list)
    queued: list = field(default_factory=list)

    @property
    def deepest_find(self):
        return max(self.find_links, default=0)

    @property
    def most_fusions(self):
        return max(self.pass_fusions, default=0)

    def summary(self):
        return {
            "overflow": self.overflow,
            "steps": self.steps,
            "grow_sig": self.grow_sig,
            "fuse_check": self.fuse_check,
            "peel_sig": self.peel_sig,
            "data_mask": self.data_mask,
            "cross_lo": self.cross_lo,
            "cross_hi": self.cross_hi,
        }


def rotl32(value, amount=1):
    return ((value << amount) | (value >> (32 - amount))) & MASK32


def crc_fold(sig, word):
    """One growth-signature step: CRC-32 of the word, MSB first, no
    reflection and no final inversion, starting from sig."""
    value = (sig ^ word) & MASK32
    for _ in range(32):
        if value & 0x80000000:
            value = ((value << 1) ^ CRC_POLY) & MASK32
        else:
            value = (value << 1) & MASK32
    return value


def visit_word(inc, reach, addr):
    return SIG_VISIT | inc << 24 | reach << 16 | addr


def stop_word(addr):
    return SIG_STOP | addr


# =============================================================================
# Window graphs
# =============================================================================

class Window:
    """Phenomenological decoding graph of one window."""

    mode = GRAPH_PHENOM
    addr_stride = 4

    def __init__(self, desc, d_max):
        self.desc = desc
        self.d_max = d_max
        self.geo = Geometry(desc.d, d_max, desc.basis)
        self.n = desc.layers
        self.vpl = self.geo.vpl
        self.costs = MODE_COSTS[self.mode]
        self.fanout = VISIT_FANOUT[self.mode]
        self._incident = {}
        self.erased = frozenset()

    def is_real(self, v):
        t, p = divmod(v, self.vpl)
        return 0 <= t < self.n and p in self.geo.p_set

    def split(self, v):
        t, p = divmod(v, self.vpl)
        i, j = self.geo.ij(p)
        return t, i, j

    def td_exists(self, t):
        if 1 <= t <= self.n - 1:
            return True
        if t == 0:
            return bool(self.desc.lower_open)
        if t == self.n:
            return bool(self.desc.upper_open)
        return False

    # direction codes
    @staticmethod
    def reverse(code):
        """Code of an edge seen from its other end."""
        return 7 - code

    @staticmethod
    def code_bit(code):
        """Bit of a code in the inc and reach masks of a visit word."""
        return code - 1

    @staticmethod
    def visit_words(inc, reach, addr):
        return (visit_word(inc, reach, addr),)

    # edges by owner and slot
    def edge_addr(self, layer, p, slot):
        return self.addr_stride * (layer * self.vpl + p) + slot

    @staticmethod
    def inter_layer(slot):
        return slot == SLOT_TD

    def incident(self, v):
        """Incident edges in direction order: (dir, edge_addr, weight,
        far vertex or None, owner_t, owner_p, slot)."""
        cached = self._incident.get(v)
        if cached is not None:
            return cached
        t, i, j = self.split(v)
        geo = self.geo
        out = []
        for (direction, kind, odi, odj, slot, fdi, fdj,
             far_real) in incident_table(geo.d, geo.basis, i, j):
            if kind == "s":
                owner_t, owner_p = t, geo.p(i + odi, j + odj)
                far = (t * self.vpl + geo.p(i + fdi, j + fdj)
                       if far_real else None)
                weight = self.desc.w_space
            else:
                owner_t = t if direction == DIR_TD else t + 1
                if not self.td_exists(owner_t):
                    continue
                owner_p = geo.p(i, j)
                far_t = t - 1 if direction == DIR_TD else t + 1
                far = (far_t * self.vpl + owner_p
                       if 0 <= far_t < self.n else None)
                weight = self.desc.w_time
            if (owner_t, owner_p, slot) in self.erased:
                weight = 0
            addr = 4 * (owner_t * self.vpl + owner_p) + slot
            out.append((direction, addr, weight, far, owner_t, owner_p, slot))
        cached = tuple(out)
        self._incident[v] = cached
        return cached

    def edge_in_direction(self, v, direction):
        for entry in self.incident(v):
            if entry[0] == direction:
                return entry
        raise KeyError((v, direction))

    def committed(self, owner_t, slot):
        desc = self.desc
        if self.inter_layer(slot):
            return int(desc.time_lo <= owner_t <= desc.time_hi)
        return int(desc.space_lo <= owner_t <= desc.space_hi)

    def support(self, layer, p, slot):
        """Data qubits (r, c) of an edge."""
        if slot == SLOT_TD:
            return ()
        i, j = self.geo.ij(p)
        return (self.geo.space_edge(i, j, slot)[0],)

    def lower_plaquette(self, layer, p, slot):
        """Plaquette index of the lower end of an edge between layers."""
        return p

    def edge_exists(self, layer, p, slot):
        geo = self.geo
        i, j = geo.ij(p)
        if not (0 <= i <= geo.d and 0 <= j <= geo.d):
            return False
        if slot == SLOT_TD:
            return geo.is_plaq(i, j) and self.td_exists(layer)
        if not (0 <= layer < self.n and i <= geo.d - 1):
            return False
        return j >= 1 if slot == SLOT_DL else j <= geo.d - 1

    def edge_ends(self, layer, p, slot):
        """Real end vertices of an edge."""
        geo = self.geo
        i, j = geo.ij(p)
        if slot == SLOT_TD:
            ends = [(layer, i, j), (layer - 1, i, j)]
        elif slot == SLOT_DL:
            ends = [(layer, i, j), (layer, i + 1, j - 1)]
        else:
            ends = [(layer, i, j), (layer, i + 1, j + 1)]
        out = []
        for t, ii, jj in ends:
            if 0 <= t < self.n and geo.is_plaq(ii, jj):
                out.append(t * self.vpl + geo.p(ii, jj))
        return out

    # erased edges
    def data_flag_edges(self, t, r, c):
        """Edges that a data flag of qubit (r, c) in window layer t
        erases, as (owner layer, p, slot), whether or not the window holds
        them: the qubit's space edge in layer t."""
        (i, j), slot = self.geo.qubit_edge(r, c)
        return [(t, self.geo.p(i, j), slot)]

    def measurement_flag_edges(self, t, p):
        """The time edge of p between layers t and t + 1."""
        return [(t + 1, p, SLOT_TD)]

    def erased_edges(self, flags):
        """Erased edges of the window in the order of the first pass: the
        flag store in layer order, in each layer the data flags in raster
        order and then the measurement flags in ascending p. An edge that
        the window's graph does not hold is dropped."""
        out = []
        for t, layer in enumerate(flags):
            keys = []
            for r, c in sorted(layer.data):
                keys += self.data_flag_edges(t, r, c)
            for p in sorted(layer.measurement):
                keys += self.measurement_flag_edges(t, p)
            out += [key for key in keys if self.edge_exists(*key)]
        return out

    def edge_from_key(self, key):
        """(x, direction, far) of an edge seen from its first real end,
        the owner when it is real."""
        x = self.edge_ends(*key)[0]
        for direction, _, _, far, owner_t, owner_p, slot in self.incident(x):
            if (owner_t, owner_p, slot) == key:
                return x, direction, far
        raise KeyError(key)

    def erase(self, keys):
        """Give the edges weight 0, as the first pass writes them
        complete."""
        self.erased = frozenset(keys)
        self._incident = {}

    # load and result
    def load(self, defects):
        """Resulting defect vertices in ascending address order."""
        desc = self.desc
        bits = set()
        for t, p in defects:
            v = t * self.vpl + p
            bits ^= {v}
        for layer, mask in ((0, desc.art_lo), (self.n - 1, desc.art_hi)):
            p = 0
            while mask:
                if mask & 1:
                    bits ^= {layer * self.vpl + p}
                mask >>= 1
                p += 1
        return sorted(bits)

    def result_masks(self, corrections):
        """data_mask, cross_lo, cross_hi and peel_sig of a correction list,
        as the result fields define them."""
        desc = self.desc
        data_mask = cross_lo = cross_hi = 0
        addr_sum = 0
        for corr in corrections:
            layer, p, slot = corr.layer, corr.p, corr.slot
            addr_sum += self.edge_addr(layer, p, slot)
            if self.inter_layer(slot):
                if desc.cross_lo_en and layer == desc.cross_lo_layer:
                    cross_lo ^= 1 << self.lower_plaquette(layer, p, slot)
                if desc.cross_hi_en and layer == desc.cross_hi_layer:
                    cross_hi ^= 1 << p
            if self.committed(layer, slot):
                for r, c in self.support(layer, p, slot):
                    data_mask ^= 1 << self.geo.dq_bit(r, c)
        peel_sig = ((len(corrections) & MASK16) << 16) | (addr_sum & MASK16)
        return data_mask, cross_lo, cross_hi, peel_sig


@lru_cache(maxsize=64)
def _circuit_shape(d, d_max, basis, layers, lower_open, upper_open):
    """Edges of a circuit-level window by (owner layer, p, slot), and the
    incident codes of every real vertex: {v: ((code, key, far v), ...)}."""
    g = circuit.graph(d, d_max, basis)
    vpl = g.vpl
    edges = {}
    for edge in g.edges(layers, lower_open, upper_open):
        t, i, j = edge.owner
        edges[(t, g.geo.p(i, j), edge.slot)] = edge
    incident = {}
    for t in range(layers):
        for i, j in g.geo.plaquettes:
            out = []
            for code, edge in g.incident(t, i, j, layers, lower_open,
                                         upper_open):
                far = g.far_end(t, i, j, code, edge)
                owner_t, oi, oj = edge.owner
                out.append((code, (owner_t, g.geo.p(oi, oj), edge.slot),
                            None if far is None else g.vertex(*far)))
            incident[t * vpl + g.geo.p(i, j)] = tuple(out)
    return edges, incident


class CircuitWindow(Window):
    """Circuit-level decoding graph of one window with its slab weights."""

    mode = GRAPH_CIRCUIT
    addr_stride = circuit.SLOTS_PER_VERTEX

    def __init__(self, desc, d_max):
        super().__init__(desc, d_max)
        self.graph = circuit.graph(desc.d, d_max, desc.basis)
        self.edges, self._codes = _circuit_shape(
            desc.d, d_max, desc.basis, desc.layers, int(bool(desc.lower_open)),
            int(bool(desc.upper_open)))
        self.words = {p: word for p, word in enumerate(desc.slab)}
        missing = [p for p in self.geo.plaq_p if p not in self.words]
        assert not missing, f"no slab word for plaquettes {missing}"

    @staticmethod
    def reverse(code):
        return code ^ circuit.SENSE

    @staticmethod
    def code_bit(code):
        return CODE_INDEX[code]

    @staticmethod
    def visit_words(inc, reach, addr):
        return (SIG_VISIT | inc << 16 | addr, SIG_REACH | reach << 16 | addr)

    @staticmethod
    def inter_layer(slot):
        return slot not in (circuit.SLOT_A, circuit.SLOT_B)

    def weight(self, key):
        if key in self.erased:
            return 0
        value = self.graph.weight(self.edges[key], self.words)
        assert value >= 1, f"weight 0 on the edge {key}, reserved"
        return value

    def data_flag_edges(self, t, r, c):
        """The qubit's space edge in layer t, then the edge of its fault
        after the second CNOT layer of round t: the space-time diagonal
        owned by layer t + 1 when both positions across the qubit are
        plaquettes, the qubit's space edge in layer t + 1 when only the
        first-acting one is, and nothing more when only the other one is,
        because that fault is the first edge. Hook edges are never erased
        by a data flag."""
        (i, j), slot = self.geo.qubit_edge(r, c)
        code = circuit.CODE_DR if slot == SLOT_DR else circuit.CODE_DL
        space = (self.geo.p(i, j), circuit.slot_of(code))
        out = [(t,) + space]
        first, later = self.graph.acting_order(r, c)
        if self.geo.is_plaq(*first) and self.geo.is_plaq(*later):
            fi, fj, code = self.graph.diagonal_of(r, c)
            assert (fi, fj) == first
            out.append((t + 1, self.geo.p(fi, fj), circuit.slot_of(code)))
        elif self.geo.is_plaq(*first):
            out.append((t + 1,) + space)
        return out

    def measurement_flag_edges(self, t, p):
        return [(t + 1, p, circuit.SLOT_T)]

    def incident(self, v):
        cached = self._incident.get(v)
        if cached is not None:
            return cached
        out = []
        for code, key, far in self._codes[v]:
            owner_t, owner_p, slot = key
            out.append((code, self.edge_addr(owner_t, owner_p, slot),
                        self.weight(key), far, owner_t, owner_p, slot))
        cached = tuple(out)
        self._incident[v] = cached
        return cached

    def support(self, layer, p, slot):
        return self.edges[(layer, p, slot)].support

    def lower_plaquette(self, layer, p, slot):
        _, fi, fj = self.edges[(layer, p, slot)].far
        return self.geo.p(fi, fj)

    def edge_exists(self, layer, p, slot):
        return (layer, p, slot) in self.edges

    def edge_ends(self, layer, p, slot):
        edge = self.edges[(layer, p, slot)]
        return [self.graph.vertex(*end)
                for end, real in ((edge.owner, edge.owner_real),
                                  (edge.far, edge.far_real)) if real]


# bit of every code in the twelve-bit masks of a circuit-level visit word
CODE_INDEX = {code: n for n, code in enumerate(circuit.ALL_CODES)}


def make_window(desc, d_max):
    """Decoding graph of a window in the mode of its descriptor."""
    if desc.graph == GRAPH_CIRCUIT:
        return CircuitWindow(desc, d_max)
    return Window(desc, d_max)


# =============================================================================
# Reference algorithm
# =============================================================================

def decode(desc, defects, d_max, flags=None):
    """Run the reference algorithm on one window.

    defects: the defect stream as (layer, p) in ascending order.
    flags: with FLAGS set, the LayerFlags of every window layer (None or
    missing layers for no flag set)."""
    win = make_window(desc, d_max)
    cost = win.costs
    counts = Counts()

    parent = {}
    size = {}
    parity = {}
    flag = {}
    height = {}
    visited = set()
    find_links = []

    # The reference keeps no path compression, and a find is charged the
    # height of its root, so the RTL may compress in any cycle.
    def find(v):
        links = 0
        while parent.get(v, v) != v:
            v = parent[v]
            links += 1
        find_links.append(links)
        return v

    # worst cases and peel charge of the limit checks
    visit_max = cost["CostVisit"] + cost["CostLink"] * link_max(d_max)
    fuse_max = cost["CostFuse"] + 2 * cost["CostLink"] * link_max(d_max)
    erase_max = COST_ERASE + 2 * cost["CostLink"] * link_max(d_max)
    cost_stop = cost["CostStop"]
    cost_finish = cost["CostFinish"]

    def peel(trees, tallest):
        return trees * (cost["CostTree"] + cost["CostLink"] * tallest)

    # load, the slab ahead of the defect stream and the flag stream after it
    used = cost["CostStart"]
    counts.slab = desc.slab_words(d_max)
    used += cost["CostSlab"] * counts.slab
    counts.loads = desc.entries(defects)
    used += cost["CostLoad"] * counts.loads
    counts.flag_words = desc.flag_words()
    used += COST_FLAG * counts.flag_words
    loaded = win.load(defects)
    for v in loaded:
        assert win.is_real(v), f"defect at a non-plaquette vertex {v}"
        parity[v] = 1
        visited.add(v)
    defect_set = frozenset(loaded)
    frontier = list(loaded)
    odd = len(loaded)

    support = {}
    tree = []
    grow_sig = 0
    fuse_check = 0
    overflow = 0
    overflow_pass = -1
    tallest = 0
    unions = []
    touched = set()

    def unite(x, direction, far):
        """One edge passed to a union by the rules of the fusion pass;
        returns the links charged."""
        nonlocal odd, tallest, fuse_check
        a = find(x)
        b = None if far is None else find(far)
        links = height.get(a, 0) + (0 if b is None else height.get(b, 0))
        if b is None:
            if not flag.get(a, 0):
                tree.append((x, direction))
                flag[a] = 1
                if parity.get(a, 0):
                    odd -= 1
            return links
        if a == b:
            return links
        fa, fb = flag.get(a, 0), flag.get(b, 0)
        if not (fa and fb):
            tree.append((x, direction))
        sa, sb = size.get(a, 1), size.get(b, 1)
        if sa > sb or (sa == sb and a < b):
            winner, loser = a, b
        else:
            winner, loser = b, a
        pa, pb = parity.get(a, 0), parity.get(b, 0)
        odd -= (pa and not fa) + (pb and not fb)
        parent[loser] = winner
        size[winner] = sa + sb
        parity[winner] = pa ^ pb
        flag[winner] = fa | fb
        height[winner] = max(height.get(winner, 0),
                             height.get(loser, 0) + 1)
        tallest = max(tallest, height[winner])
        odd += parity[winner] and not flag[winner]
        fuse_check = rotl32(fuse_check) ^ (
            ((winner & MASK16) << 16) | (loser & MASK16))
        counts.unions += 1
        unions.append((winner, loser))
        return links

    # first pass: every erased edge written complete and united directly,
    # without the fusion queue, visiting nothing. Its start is charged with
    # the load, flags or not.
    erased = []
    if desc.flags:
        used += COST_ERASE_PASS
        layers = list(flags or ())
        layers += [NO_FLAGS] * (win.n - len(layers))
        for key in win.erased_edges(layers[:win.n]):
            x, direction, far = win.edge_from_key(key)
            need = (used + erase_max + peel(len(tree) + 1, tallest + 1)
                    + cost_stop + cost_finish)
            if need > desc.limit:
                overflow = 1
                used += cost_stop
                overflow_pass = 0
                counts.stop = "flags"
                break
            links = unite(x, direction, far)
            used += COST_ERASE + cost["CostLink"] * links
            counts.erased += 1
            counts.links += links
            grow_sig = crc_fold(grow_sig, erase_word(direction, x))
            erased.append(key)
            touched.add(x)
            if far is not None:
                touched.add(far)
        win.erase(erased)

    frontiers = []
    pass_fusions = []
    pass_queues = []
    entries = []
    while odd > 0 and frontier and not overflow:
        frontiers.append(list(frontier))
        queue = []
        next_frontier = []

        # growth pass
        for m, x in enumerate(frontier):
            need = (used + (cost["CostGrowPass"] if m == 0 else 0)
                    + visit_max + peel(len(tree), tallest) + cost_stop
                    + cost_finish)
            if need > desc.limit:
                overflow = 1
                used += cost_stop
                grow_sig = crc_fold(grow_sig, stop_word(x))
                overflow_pass = counts.passes
                counts.stop = "growth"
                break
            if m == 0:
                used += cost["CostGrowPass"]
                grow_sig = crc_fold(grow_sig, SIG_PASS)
                counts.passes += 1
            queued, appended = len(queue), len(next_frontier)
            root = find(x)
            used += cost["CostVisit"] + cost["CostLink"] * height.get(root, 0)
            counts.visits += 1
            counts.links += height.get(root, 0)
            active = parity.get(root, 0) == 1 and not flag.get(root, 0)
            below = False
            inc = reach = spread = 0
            for direction, addr, weight, far, _, _, _ in win.incident(x):
                level = support.get(addr, 0)
                if active and level < weight:
                    level += 1
                    support[addr] = level
                    inc |= 1 << win.code_bit(direction)
                    if level == weight:
                        reach |= 1 << win.code_bit(direction)
                        queue.append((x, direction))
                        if far is not None and far not in visited:
                            visited.add(far)
                            next_frontier.append(far)
                elif active and far is not None and far not in visited:
                    # a complete edge to an unvisited far end, which only an
                    # erased edge can be: spread without a fusion entry
                    visited.add(far)
                    next_frontier.append(far)
                    spread |= 1 << win.code_bit(direction)
                if level < weight:
                    below = True
            for word in win.visit_words(inc, reach, x):
                grow_sig = crc_fold(grow_sig, word)
            if spread:
                grow_sig = crc_fold(grow_sig, spread_word(spread, x))
            if below:
                next_frontier.append(x)
            assert len(queue) - queued <= win.fanout
            assert len(next_frontier) - appended <= win.fanout

        # a stopped growth pass drops its fusion queue
        if overflow:
            break
        pass_queues.append((len(queue), len(frontier)))
        entries += queue

        # fusion pass
        taken = 0
        for k, (x, direction) in enumerate(queue):
            need = (used + (cost["CostFusePass"] if k == 0 else 0) + fuse_max
                    + peel(len(tree) + 1, tallest + 1) + cost_stop
                    + cost_finish)
            if need > desc.limit:
                overflow = 1
                used += cost_stop
                overflow_pass = counts.passes
                counts.stop = "fusion"
                break
            if k == 0:
                used += cost["CostFusePass"]
                counts.fuse_passes += 1
            taken += 1
            far = win.edge_in_direction(x, direction)[3]
            links = unite(x, direction, far)
            used += cost["CostFuse"] + cost["CostLink"] * links
            counts.fuses += 1
            counts.links += links
        if queue:
            pass_fusions.append(taken)
        if overflow:
            break
        frontier = next_frontier

    # peeling, whose finds below are no algorithm steps
    searched = list(find_links)
    used += peel(len(tree), tallest)
    counts.trees = len(tree)
    counts.height = tallest

    def peelable(root):
        return parity.get(root, 0) == 0 or flag.get(root, 0) == 1

    degree = {}
    dxor = {}
    for x, direction in tree:
        if not peelable(find(x)):
            continue
        far = win.edge_in_direction(x, direction)[3]
        degree[x] = degree.get(x, 0) + 1
        dxor[x] = dxor.get(x, 0) ^ direction
        if far is not None:
            degree[far] = degree.get(far, 0) + 1
            dxor[far] = dxor.get(far, 0) ^ win.reverse(direction)

    defect = set(defect_set)
    corrections = []
    stack = sorted(v for v, deg in degree.items() if deg == 1)
    while stack:
        u = stack.pop()
        if degree[u] != 1:
            continue
        direction = dxor[u]
        _, addr, _, far, owner_t, owner_p, slot = win.edge_in_direction(
            u, direction)
        if u in defect:
            corrections.append(Correction(owner_t, owner_p, slot,
                                          win.committed(owner_t, slot)))
            defect.discard(u)
            if far is not None:
                defect ^= {far}
        degree[u] = 0
        dxor[u] = 0
        counts.peeled += 1
        if far is not None:
            degree[far] -= 1
            dxor[far] ^= win.reverse(direction)
            if degree[far] == 1:
                stack.append(far)

    used += cost_finish

    # result masks
    data_mask, cross_lo, cross_hi, peel_sig = win.result_masks(corrections)

    roots = {}
    for v in visited | touched:
        roots[v] = find(v)
    result = Result(
        overflow=overflow,
        steps=used & MASK16,
        grow_sig=grow_sig,
        fuse_check=fuse_check,
        peel_sig=peel_sig,
        data_mask=data_mask,
        cross_lo=cross_lo,
        cross_hi=cross_hi,
        corrections=corrections,
        counts=counts,
        defects=defect_set,
        root_of=roots,
        root_parity={r: parity.get(r, 0) for r in set(roots.values())},
        root_flag={r: flag.get(r, 0) for r in set(roots.values())},
        tree_edges=list(tree),
        overflow_pass=overflow_pass,
        unions=unions,
        frontiers=frontiers,
        find_links=searched,
        pass_fusions=pass_fusions,
        pass_queues=pass_queues,
        erased=erased,
        queued=entries,
    )
    return result


def masks_from_corrections(desc, corrections, d_max):
    """data_mask, cross_lo, cross_hi and peel_sig implied by a correction
    list, as the result fields define them."""
    return make_window(desc, d_max).result_masks(corrections)
