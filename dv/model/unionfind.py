# =============================================================================
# unionfind.py : sequential reference union-find of one window
# =============================================================================

from dataclasses import dataclass, field, replace

from .constants import (COST_FINISH, COST_FUSE, COST_FUSE_PASS,
                        COST_GROW_PASS, COST_LINK, COST_LOAD, COST_START,
                        COST_STOP, COST_TREE, COST_VISIT, DIR_TD, KIND_A,
                        SLOT_TD, link_max)
from .geometry import Geometry, incident_table

MASK16 = 0xFFFF
MASK32 = 0xFFFFFFFF

# growth signature
CRC_POLY = 0x04C11DB7
SIG_PASS = 0x80000000
SIG_VISIT = 0x40000000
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

    def replace(self, **changes):
        return replace(self, **changes)

    def entries(self, defects):
        """Defect-stream entries plus set artificial-mask bits."""
        return (len(defects) + bin(self.art_lo).count("1")
                + bin(self.art_hi).count("1"))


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


class Window:
    """Decoding graph of one window."""

    def __init__(self, desc, d_max):
        self.desc = desc
        self.geo = Geometry(desc.d, d_max, desc.basis)
        self.n = desc.layers
        self.vpl = self.geo.vpl
        self._incident = {}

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
        if slot == SLOT_TD:
            return int(desc.time_lo <= owner_t <= desc.time_hi)
        return int(desc.space_lo <= owner_t <= desc.space_hi)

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


def decode(desc, defects, d_max):
    """Run the reference algorithm on one window.

    defects: the defect stream as (layer, p) in ascending order."""
    win = Window(desc, d_max)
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
    visit_max = COST_VISIT + COST_LINK * link_max(d_max)
    fuse_max = COST_FUSE + 2 * COST_LINK * link_max(d_max)

    def peel(trees, tallest):
        return trees * (COST_TREE + COST_LINK * tallest)

    # load
    used = COST_START
    counts.loads = desc.entries(defects)
    used += COST_LOAD * counts.loads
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
    frontiers = []
    pass_fusions = []
    while odd > 0 and frontier:
        frontiers.append(list(frontier))
        queue = []
        next_frontier = []

        # growth pass
        for m, x in enumerate(frontier):
            need = (used + (COST_GROW_PASS if m == 0 else 0) + visit_max
                    + peel(len(tree), tallest) + COST_STOP + COST_FINISH)
            if need > desc.limit:
                overflow = 1
                used += COST_STOP
                grow_sig = crc_fold(grow_sig, stop_word(x))
                overflow_pass = counts.passes
                counts.stop = "growth"
                break
            if m == 0:
                used += COST_GROW_PASS
                grow_sig = crc_fold(grow_sig, SIG_PASS)
                counts.passes += 1
            root = find(x)
            used += COST_VISIT + COST_LINK * height.get(root, 0)
            counts.visits += 1
            counts.links += height.get(root, 0)
            active = parity.get(root, 0) == 1 and not flag.get(root, 0)
            below = False
            inc = reach = 0
            for direction, addr, weight, far, _, _, _ in win.incident(x):
                level = support.get(addr, 0)
                if active and level < weight:
                    level += 1
                    support[addr] = level
                    inc |= 1 << (direction - 1)
                    if level == weight:
                        reach |= 1 << (direction - 1)
                        queue.append((x, direction))
                        if far is not None and far not in visited:
                            visited.add(far)
                            next_frontier.append(far)
                if level < weight:
                    below = True
            grow_sig = crc_fold(grow_sig, visit_word(inc, reach, x))
            if below:
                next_frontier.append(x)

        # a stopped growth pass drops its fusion queue
        if overflow:
            break

        # fusion pass
        taken = 0
        for k, (x, direction) in enumerate(queue):
            need = (used + (COST_FUSE_PASS if k == 0 else 0) + fuse_max
                    + peel(len(tree) + 1, tallest + 1) + COST_STOP
                    + COST_FINISH)
            if need > desc.limit:
                overflow = 1
                used += COST_STOP
                overflow_pass = counts.passes
                counts.stop = "fusion"
                break
            if k == 0:
                used += COST_FUSE_PASS
                counts.fuse_passes += 1
            taken += 1
            far = win.edge_in_direction(x, direction)[3]
            a = find(x)
            b = None if far is None else find(far)
            links = height.get(a, 0) + (0 if b is None else height.get(b, 0))
            used += COST_FUSE + COST_LINK * links
            counts.fuses += 1
            counts.links += links
            if b is None:
                if not flag.get(a, 0):
                    tree.append((x, direction))
                    flag[a] = 1
                    if parity.get(a, 0):
                        odd -= 1
                continue
            if a == b:
                continue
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
            dxor[far] = dxor.get(far, 0) ^ (7 - direction)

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
            dxor[far] ^= 7 - direction
            if degree[far] == 1:
                stack.append(far)

    used += COST_FINISH

    # result masks
    geo = win.geo
    data_mask = 0
    cross_lo = 0
    cross_hi = 0
    addr_sum = 0
    for corr in corrections:
        addr_sum += 4 * (corr.layer * win.vpl + corr.p) + corr.slot
        if corr.slot == SLOT_TD:
            if desc.cross_lo_en and corr.layer == desc.cross_lo_layer:
                cross_lo |= 1 << corr.p
            if desc.cross_hi_en and corr.layer == desc.cross_hi_layer:
                cross_hi |= 1 << corr.p
        elif desc.space_lo <= corr.layer <= desc.space_hi:
            i, j = geo.ij(corr.p)
            (r, c), _ = geo.space_edge(i, j, corr.slot)
            data_mask ^= 1 << geo.dq_bit(r, c)
    peel_sig = ((len(corrections) & MASK16) << 16) | (addr_sum & MASK16)

    roots = {}
    for v in visited:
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
    )
    return result


def masks_from_corrections(desc, corrections, d_max):
    """data_mask, cross_lo, cross_hi and peel_sig implied by a correction
    list, as the result fields define them."""
    geo = Geometry(desc.d, d_max, desc.basis)
    data_mask = cross_lo = cross_hi = 0
    addr_sum = 0
    for corr in corrections:
        addr_sum += 4 * (corr.layer * geo.vpl + corr.p) + corr.slot
        if corr.slot == SLOT_TD:
            if desc.cross_lo_en and corr.layer == desc.cross_lo_layer:
                cross_lo |= 1 << corr.p
            if desc.cross_hi_en and corr.layer == desc.cross_hi_layer:
                cross_hi |= 1 << corr.p
        elif desc.space_lo <= corr.layer <= desc.space_hi:
            i, j = geo.ij(corr.p)
            (r, c), _ = geo.space_edge(i, j, corr.slot)
            data_mask ^= 1 << geo.dq_bit(r, c)
    peel_sig = ((len(corrections) & MASK16) << 16) | (addr_sum & MASK16)
    return data_mask, cross_lo, cross_hi, peel_sig

