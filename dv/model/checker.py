# =============================================================================
# checker.py : window invariants of a decoding result
# =============================================================================

from collections import Counter

from .constants import MODE_COSTS
from .flags import COST_ERASE_PASS, COST_FLAG
from .unionfind import make_window, masks_from_corrections


class InvariantError(AssertionError):
    pass


def odd_incidence(win, corrections):
    count = Counter()
    for corr in corrections:
        for v in win.edge_ends(corr.layer, corr.p, corr.slot):
            count[v] += 1
    return {v for v, n in count.items() if n & 1}


def check_corrections(desc, defects, corrections, d_max, overflow):
    """Checks that need only the window inputs and a correction list: every
    edge exists and appears once, committed bits follow the ranges, and the
    corrections reproduce the defects (a subset of them on overflow, where
    odd clusters stay unpeeled)."""
    win = make_window(desc, d_max)
    keys = [c.key() for c in corrections]
    if len(set(keys)) != len(keys):
        raise InvariantError("an edge is corrected twice")
    for corr in corrections:
        if not win.edge_exists(corr.layer, corr.p, corr.slot):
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
    win = make_window(desc, d_max)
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
    if result.steps > desc.limit and not _load_exceeds(desc, defects, d_max):
        raise InvariantError(f"steps {result.steps} above limit {desc.limit}")


def _load_exceeds(desc, defects, d_max):
    cost = MODE_COSTS[desc.graph]
    return (cost["CostStart"] + cost["CostSlab"] * desc.slab_words(d_max)
            + cost["CostLoad"] * desc.entries(defects)
            + COST_FLAG * desc.flag_words()
            + (COST_ERASE_PASS if desc.flags else 0) + cost["CostFinish"]
            > desc.limit)
