# =============================================================================
# checker.py : window invariants of a decoding result
# =============================================================================

from collections import Counter

from .constants import COST_FINISH, COST_LOAD, COST_START, SLOT_DL, SLOT_TD
from .unionfind import Window, masks_from_corrections


class InvariantError(AssertionError):
    pass


def edge_ends(win, layer, p, slot):
    """Real end vertices of the edge owned by (layer, p) in a slot."""
    geo = win.geo
    i, j = geo.ij(p)
    if slot == SLOT_TD:
        ends = [(layer, i, j), (layer - 1, i, j)]
    elif slot == SLOT_DL:
        ends = [(layer, i, j), (layer, i + 1, j - 1)]
    else:
        ends = [(layer, i, j), (layer, i + 1, j + 1)]
    out = []
    for t, ii, jj in ends:
        if 0 <= t < win.n and geo.is_plaq(ii, jj):
            out.append(t * win.vpl + geo.p(ii, jj))
    return out


def edge_exists(win, layer, p, slot):
    geo = win.geo
    i, j = geo.ij(p)
    if not (0 <= i <= geo.d and 0 <= j <= geo.d):
        return False
    if slot == SLOT_TD:
        return geo.is_plaq(i, j) and win.td_exists(layer)
    if not (0 <= layer < win.n and i <= geo.d - 1):
        return False
    return j >= 1 if slot == SLOT_DL else j <= geo.d - 1


def odd_incidence(win, corrections):
    count = Counter()
    for corr in corrections:
        for v in edge_ends(win, corr.layer, corr.p, corr.slot):
            count[v] += 1
    return {v for v, n in count.items() if n & 1}


def check_corrections(desc, defects, corrections, d_max, overflow):
    """Checks that need only the window inputs and a correction list: every
    edge exists and appears once, committed bits follow the ranges, and the
    corrections reproduce the defects (a subset of them on overflow, where
    odd clusters stay unpeeled)."""
    win = Window(desc, d_max)
    keys = [c.key() for c in corrections]
    if len(set(keys)) != len(keys):
        raise InvariantError("an edge is corrected twice")
    for corr in corrections:
        if not edge_exists(win, corr.layer, corr.p, corr.slot):
            raise InvariantError(f"correction on a missing edge {corr}")
        if corr.committed != win.committed(corr.layer, corr.slot):
            raise InvariantError(f"committed bit wrong on {corr}")
    loaded = set(win.load(defects))
    endpoints = odd_incidence(win, corrections)
    if overflow:
        if not endpoints <= loaded:
            stray = sorted(endpoints - loaded)
            raise InvariantError(f"corrections end off the defects: {stray}")
    elif endpoints != loaded:
        missing = sorted(loaded - endpoints)
        extra = sorted(endpoints - loaded)
        raise InvariantError("corrections do not reproduce the defects: "
                             f"missing {missing}, extra {extra}")


def check_result(desc, defects, result, d_max):
    """Every invariant of a model result."""
    win = Window(desc, d_max)
    check_corrections(desc, defects, result.corrections, d_max,
                      result.overflow)

    # root parity is the XOR of the cluster's defects
    members = {}
    for v, root in result.root_of.items():
        members.setdefault(root, []).append(v)
    for root, verts in members.items():
        parity = sum(1 for v in verts if v in result.defects) & 1
        if parity != result.root_parity[root]:
            raise InvariantError(
                f"root {root} parity {result.root_parity[root]} but the "
                f"cluster's defects XOR to {parity}")

    # peeled clusters are reproduced, the others untouched
    endpoints = odd_incidence(win, result.corrections)
    for root, verts in members.items():
        peelable = result.root_parity[root] == 0 or result.root_flag[root]
        for v in verts:
            expected = (v in result.defects) if peelable else False
            if (v in endpoints) != expected:
                raise InvariantError(
                    f"vertex {v} of cluster {root} (peelable {peelable}) is "
                    "not reproduced by the corrections")
    if not result.overflow:
        for root, verts in members.items():
            if result.root_parity[root] and not result.root_flag[root]:
                raise InvariantError(f"odd unflagged cluster {root} left")

    # corrected edges are tree edges
    tree_keys = set()
    for x, direction in result.tree_edges:
        entry = win.edge_in_direction(x, direction)
        tree_keys.add((entry[4], entry[5], entry[6]))
    for corr in result.corrections:
        if corr.key() not in tree_keys:
            raise InvariantError(f"correction off the tree: {corr}")

    # masks agree with the corrections
    data_mask, cross_lo, cross_hi, peel_sig = masks_from_corrections(
        desc, result.corrections, d_max)
    if (data_mask, cross_lo, cross_hi, peel_sig) != (
            result.data_mask, result.cross_lo, result.cross_hi,
            result.peel_sig):
        raise InvariantError("result masks disagree with the corrections")
    if result.steps > desc.limit and not _load_exceeds(desc, defects):
        raise InvariantError(f"steps {result.steps} above limit {desc.limit}")


def _load_exceeds(desc, defects):
    return (COST_START + COST_LOAD * desc.entries(defects) + COST_FINISH
            > desc.limit)
