# =============================================================================
# test_model.py : unit tests of the reference model
# =============================================================================

import random
import re
import sys
import zlib
from pathlib import Path

import numpy as np
import pytest

sys.path.insert(0, str(Path(__file__).resolve().parents[1]))

from model import constants as k  # noqa: E402
from model.checker import check_result  # noqa: E402
from model.constants import (  # noqa: E402
    BASIS_X, BASIS_Z, SLOT_DL, SLOT_DR, SLOT_TD, Cfg)
from model.geometry import Geometry  # noqa: E402
from model.noise import (NoiseGenerator, detection_layers,  # noqa: E402
                         next_round_index)
from model.record import (  # noqa: E402
    Record, data_mask_raster, record_beats, section_from_window)
from model.structs import Types  # noqa: E402
from model.unionfind import (  # noqa: E402
    Correction, Descriptor, crc_fold, decode, rotl32)
from model.windows import decode_all, epochs, plan  # noqa: E402

D_MAX = 11


def one_layer(basis=BASIS_X, d=3, weight=2, limit=5000, **extra):
    return Descriptor(basis=basis, d=d, layers=1, lower_open=0, upper_open=0,
                      space_lo=0, space_hi=0, time_lo=0, time_hi=0,
                      w_space=weight, w_time=weight, limit=limit, **extra)


def fold(unions):
    check = 0
    for winner, loser in unions:
        check = rotl32(check) ^ ((winner & 0xFFFF) << 16 | (loser & 0xFFFF))
    return check


# =============================================================================
# Growth signature references
# =============================================================================

# CRC-32 generator with its x^32 term
GENERATOR = 0x104C11DB7
PASS = 0x80000000


def visit(inc, reach, addr):
    return 0x40000000 | inc << 24 | reach << 16 | addr


def stop(addr):
    return 0xC0000000 | addr


def signature(words):
    """Growth signature of a word list as the remainder of
    ((sig XOR word) * x^32) divided by the generator, word by word."""
    sig = 0
    for word in words:
        rest = (sig ^ word) << 32
        for bit in range(63, 31, -1):
            if (rest >> bit) & 1:
                rest ^= GENERATOR << (bit - 32)
        sig = rest
    return sig


def crc32_bytes(data, init=0):
    """Bitwise CRC-32, most significant bit first, no reflection and no
    final inversion."""
    crc = init
    for byte in data:
        crc ^= byte << 24
        for _ in range(8):
            crc = (crc << 1) ^ (0x04C11DB7 if crc & 0x80000000 else 0)
            crc &= 0xFFFFFFFF
    return crc


def bit_reverse(value, width):
    return int(f"{value:0{width}b}"[::-1], 2)


def crc32_through_zlib(data, init=0):
    """The same CRC from the reflected CRC-32 of zlib, by reversing the
    bits of every byte and of the remainder."""
    mirrored = bytes(bit_reverse(b, 8) for b in data)
    start = bit_reverse(init, 32) ^ 0xFFFFFFFF
    return bit_reverse(zlib.crc32(mirrored, start) ^ 0xFFFFFFFF, 32)


# =============================================================================
# Constants and layouts
# =============================================================================

def test_costs_match_specification():
    assert (k.COST_START, k.COST_LOAD, k.COST_GROW_PASS, k.COST_FUSE_PASS,
            k.COST_STOP, k.COST_VISIT, k.COST_FUSE, k.COST_LINK, k.COST_TREE,
            k.COST_FINISH) == (32, 2, 24, 16, 12, 2, 2, 2, 4, 48)
    assert [Cfg(d).LINK_MAX for d in (3, 5, 7, 11, 17)] == [5, 7, 8, 10, 12]
    assert (k.TAIL, k.SPACING_LEAD, k.DISPATCH_SLACK, k.SCRUB_DIVISOR,
            k.ABORT_CYCLES, k.RESET_FENCE) == (240, 2, 64, 31, 16, 4)


def test_cfg_matches_package_function():
    cfg = Cfg(11, 4)
    assert (cfg.S_MAX, cfg.HALF, cfg.VPL, cfg.LAYERS_MAX, cfg.RING_SLOTS,
            cfg.R_MAX) == (60, 6, 72, 33, 77, 18)
    # every derived field of the package function is mirrored
    text = k.PKG_PATH.read_text()
    derived = set(re.findall(r"cfg\.(\w+)\s*=", text))
    for name in derived:
        assert hasattr(cfg, name), name


@pytest.mark.parametrize("d_max", [3, 5, 7, 11, 17])
def test_struct_layouts(d_max):
    types = Types(Cfg(d_max, 4))
    cfg = Cfg(d_max, 4)
    result = types["result_t"]
    assert result.fields[0][0] == "win"
    assert dict((n, w) for n, w, _ in result.fields)["data_mask"] == \
        cfg.DQ_BITS
    corr = types["correction_t"]
    value = {"layer": cfg.LAYERS_MAX, "plaq": {"i": d_max, "jh": cfg.HALF - 1},
             "slot": SLOT_TD, "committed": 1}
    assert corr.unpack(corr.pack(value)) == value
    assert corr.pack({"committed": 1}) == 1


# =============================================================================
# Geometry
# =============================================================================

@pytest.mark.parametrize("d", [3, 5, 7, 11, 17])
@pytest.mark.parametrize("basis", [BASIS_X, BASIS_Z])
def test_geometry(d, basis):
    geo = Geometry(d, 17, basis)
    assert len(set(geo.plaq_p)) == geo.S == (d * d - 1) // 2
    assert geo.plaq_p == sorted(geo.plaq_p)
    # every data qubit is one space edge, owned by a position of the basis
    owners = set()
    for r in range(d):
        for c in range(d):
            (i, j), slot = geo.qubit_edge(r, c)
            assert ((i + j) & 1) == basis
            assert geo.space_edge(i, j, slot)[0] == (r, c)
            owners.add((i, j, slot))
            ends = [(i, j), geo.space_edge(i, j, slot)[1]]
            assert sum(geo.is_plaq(*e) for e in ends) >= 1
    assert len(owners) == d * d
    # each plaquette covers two or four qubits, two only on the boundary
    for i, j in geo.plaquettes:
        weight = len(geo.support(i, j))
        assert weight in (2, 4)


def test_incident_edges_are_symmetric():
    desc = Descriptor(basis=BASIS_Z, d=5, layers=3, lower_open=1,
                      upper_open=1, space_lo=0, space_hi=2, time_lo=0,
                      time_hi=3)
    from model.unionfind import Window
    win = Window(desc, 7)
    reals = [t * win.vpl + p for t in range(3) for p in win.geo.plaq_p]
    edges = {}
    for v in reals:
        for direction, addr, _, far, *_ in win.incident(v):
            if far is not None:
                back = win.edge_in_direction(far, 7 - direction)
                assert back[1] == addr and back[3] == v
            edges.setdefault(addr, []).append(v)
    # every edge of the window seen, and at most from two ends
    assert all(1 <= len(vs) <= 2 for vs in edges.values())
    space = 3 * 25
    time = 4 * win.geo.S
    assert len(edges) == space + time


# =============================================================================
# Worked example and tie-breaks
# =============================================================================

def test_worked_example():
    result = decode(one_layer(), [(0, 6)], D_MAX)
    assert result.corrections == [Correction(0, 0, SLOT_DR, 1)]
    assert result.data_mask == 1 << 0
    assert result.steps == 180
    assert result.overflow == 0
    # entries UL, UR, DL and DR are charged 0, 0, 1 and 1 links, and the
    # three tree edges are peeled at H = 1
    assert result.counts.links == 2
    assert (result.counts.trees, result.counts.height) == (3, 1)
    # pass 1 grows UL, UR, DL and DR, pass 2 brings all four to weight
    words = [PASS, visit(0x33, 0x00, 6), PASS, visit(0x33, 0x33, 6)]
    assert result.grow_sig == signature(words)
    assert result.unions == [(1, 6), (1, 13)]
    assert result.fuse_check == 0x00030001
    assert result.peel_sig == (1 << 16) | 1
    assert result.frontiers == [[6], [6]]
    check_result(one_layer(), [(0, 6)], result, D_MAX)


def test_second_visit_reads_first_increment():
    # (0,2) and (1,1) share one edge; the second visit brings it to weight
    desc = one_layer()
    result = decode(desc, [(0, 1), (0, 6)], D_MAX)
    assert result.unions == [(1, 6)]
    assert result.tree_edges == [(6, 2)]
    assert result.corrections == [Correction(0, 1, SLOT_DL, 1)]
    words = [PASS, visit(0x30, 0x00, 1), visit(0x33, 0x02, 6)]
    assert result.grow_sig == signature(words)
    assert result.steps == 32 + 4 + (24 + 2 + 2) + (16 + 2) + (4 + 2) + 48
    assert result.data_mask == 1 << 1
    assert result.peel_sig == (1 << 16) | 4


def test_both_flagged_union_is_no_tree_edge():
    desc = one_layer(weight=1)
    result = decode(desc, [(0, 6), (0, 18)], D_MAX)
    assert result.tree_edges == [(6, 1), (6, 2), (6, 6), (18, 1)]
    assert result.unions == [(1, 6), (1, 13), (1, 18)]
    assert result.fuse_check == fold(result.unions) == 0x00070010
    assert sorted(c.key() for c in result.corrections) == [
        (0, 0, SLOT_DR), (0, 12, SLOT_DR)]
    assert result.data_mask == (1 << 0) | (1 << 22)
    assert result.peel_sig == (2 << 16) | 50
    # UR of (3, 1) reaches (2, 2), which the visit of (1, 1) marked already
    words = [PASS, visit(0x33, 0x33, 6), visit(0x03, 0x03, 18)]
    assert result.grow_sig == signature(words)
    # entries of (1, 1) are charged 0, 0, 1, 1 links and those of (3, 1)
    # 0 and 1, and four tree edges are peeled at H = 1
    assert result.steps == (32 + 4 + (24 + 2 + 2) + 16 + (2 + 2 + 4 + 4)
                            + (2 + 4) + 4 * (4 + 2) + 48) == 170
    check_result(desc, [(0, 6), (0, 18)], result, D_MAX)


def test_union_by_size_beats_address():
    desc = Descriptor(basis=BASIS_X, d=3, layers=4, lower_open=0,
                      upper_open=0, space_lo=0, space_hi=3, time_lo=1,
                      time_hi=3, w_space=15, w_time=2)
    defects = [(1, 6), (2, 6), (3, 6)]
    result = decode(desc, defects, D_MAX)
    assert result.unions[:3] == [(78, 150), (78, 222), (78, 6)]
    assert result.fuse_check == fold(result.unions)
    assert result.frontiers[1] == [78, 150, 222]
    assert result.frontiers[2] == [6, 78, 150, 222]
    check_result(desc, defects, result, D_MAX)


def test_even_cluster_stays_in_frontier():
    # {13, 18} turns even in pass 1; its vertices stay in the frontier while
    # inactive because edges remain below weight
    desc = one_layer()
    defects = [(0, 1), (0, 13), (0, 18)]
    result = decode(desc, defects, D_MAX)
    assert result.unions == [(13, 18), (1, 6)]
    assert result.frontiers == [[1, 13, 18], [1, 13, 18]]
    check_result(desc, defects, result, D_MAX)


# D_MAX 11: VisitMax = 2 + 2 * 10 = 22 and FuseMax = 2 + 4 * 10 = 42. The
# worked example checks its first pass at 34 + 24 + 22 + 12 + 48 = 140, its
# second at 166, and its fusion entries at 210, 218, 232 and 236.
SECOND_PASS = [PASS, visit(0x33, 0, 6), PASS, visit(0x33, 0x33, 6)]


@pytest.mark.parametrize("limit,steps,overflow,fixed,words", [
    (139, 94, 1, 0, [stop(6)]),
    (140, 120, 1, 0, [PASS, visit(0x33, 0, 6), stop(6)]),
    (165, 120, 1, 0, [PASS, visit(0x33, 0, 6), stop(6)]),
    (166, 146, 1, 0, SECOND_PASS),
    (209, 146, 1, 0, SECOND_PASS),
    (210, 168, 1, 1, SECOND_PASS),
    (217, 168, 1, 1, SECOND_PASS),
    (218, 178, 1, 1, SECOND_PASS),
    (232, 182, 1, 1, SECOND_PASS),
    (235, 182, 1, 1, SECOND_PASS),
    (236, 180, 0, 1, SECOND_PASS)])
def test_overflow_point_worked_example(limit, steps, overflow, fixed, words):
    result = decode(one_layer(limit=limit), [(0, 6)], D_MAX)
    assert (result.steps, result.overflow) == (steps, overflow)
    assert len(result.corrections) == fixed
    # a pass stopped before its first vertex folds no pass word, and a stop
    # in the fusion pass folds none
    assert result.grow_sig == signature(words)
    assert result.steps <= limit
    check_result(one_layer(limit=limit), [(0, 6)], result, D_MAX)


def test_fusion_stop_peels_flagged_cluster():
    # From 210 the flag of (1, 1) through UL is taken and the next entry is
    # refused: the odd cluster is flagged, so its one tree edge is peeled.
    result = decode(one_layer(limit=210), [(0, 6)], D_MAX)
    assert result.overflow == 1
    assert result.tree_edges == [(6, 1)]
    assert result.unions == []
    assert result.corrections == [Correction(0, 0, SLOT_DR, 1)]
    # steps: 34 + 26 + 26, the fusion pass and one entry, the stop, one
    # tree edge at H = 0 and the finish
    assert result.steps == 34 + 26 + 26 + (16 + 2) + 12 + 4 + 48


def test_overflow_mid_pass_peels_even_and_flagged():
    # Weight 1, defects (1, 1) and (3, 1). The fifth entry, UL of (3, 1),
    # is checked at 94 + 42 + 4 * (4 + 2 * 2) + 12 + 48 = 228 and refused at
    # 214: the flagged cluster of (1, 1) is peeled, the odd (3, 1) is not.
    desc = one_layer(weight=1, limit=214)
    defects = [(0, 6), (0, 18)]
    result = decode(desc, defects, D_MAX)
    assert result.overflow == 1
    assert result.unions == [(1, 6), (1, 13)]
    assert result.tree_edges == [(6, 1), (6, 2), (6, 6)]
    assert result.corrections == [Correction(0, 0, SLOT_DR, 1)]
    assert result.steps == 92 + 12 + 3 * (4 + 2) + 48 == 170
    # the growth signature holds the whole first pass and no stop word
    words = [PASS, visit(0x33, 0x33, 6), visit(0x03, 0x03, 18)]
    assert result.grow_sig == signature(words)
    check_result(desc, defects, result, D_MAX)
    # one step later (3, 1) gets its flag and is peeled too; the stop makes
    # this window dearer than the full one
    later = decode(desc.replace(limit=226), defects, D_MAX)
    assert later.overflow == 1 and later.steps == 178
    assert sorted(c.key() for c in later.corrections) == [
        (0, 0, SLOT_DR), (0, 12, SLOT_DR)]
    assert decode(desc.replace(limit=236), defects, D_MAX).overflow == 0


def test_growth_stop_drops_fusion_queue():
    # The visit of (3, 1) is checked at 62 + 22 + 12 + 48 = 144 and refused
    # at 143, after (1, 1) had queued four entries, which are dropped.
    desc = one_layer(weight=1, limit=143)
    defects = [(0, 6), (0, 18)]
    result = decode(desc, defects, D_MAX)
    assert result.overflow == 1
    assert result.unions == [] and result.tree_edges == []
    assert result.corrections == []
    assert result.steps == 36 + 24 + 2 + 12 + 48
    words = [PASS, visit(0x33, 0x33, 6), stop(18)]
    assert result.grow_sig == signature(words)
    # one more step admits the visit, and the first entry is refused
    later = decode(desc.replace(limit=144), defects, D_MAX)
    assert later.overflow == 1 and later.unions == []
    assert later.steps == 36 + 24 + 2 + 2 + 12 + 48
    words = [PASS, visit(0x33, 0x33, 6), visit(0x03, 0x03, 18)]
    assert later.grow_sig == signature(words)
    check_result(desc, defects, result, D_MAX)


# d = 3, two layers, weights 2. In the one pass, (3, 1) joins (2, 2) of
# layer 0 and (2, 2) of layer 1 joins (1, 1) of layer 1, each a tree of
# height 1, and then TD of (2, 2) in layer 1 unites the two trees.
TWO_TREES = Descriptor(basis=BASIS_X, d=3, layers=2, lower_open=0,
                       upper_open=0, space_lo=0, space_hi=1, time_lo=1,
                       time_hi=1, w_space=2, w_time=2)
TWO_TREES_DEFECTS = [(0, 13), (0, 18), (1, 6), (1, 13)]


def test_links_charged_by_root_height():
    result = decode(TWO_TREES, TWO_TREES_DEFECTS, D_MAX)
    assert result.unions == [(13, 18), (78, 85), (13, 78)]
    assert result.counts.height == 2
    # the third entry follows one link from 85 and none from the root 13,
    # and is charged the height of both roots, 1 + 1
    assert result.find_links[-2:] == [1, 0]
    assert result.counts.links == 2
    assert result.steps == (32 + 4 * 2 + (24 + 4 * 2) + (16 + 2 + 2 + 6)
                            + 3 * (4 + 2 * 2) + 48) == 170
    check_result(TWO_TREES, TWO_TREES_DEFECTS, result, D_MAX)


def test_links_limit_check_between_entries():
    # The third entry is checked at 92 + 42 + 3 * (4 + 2 * 2) + 12 + 48 =
    # 218. At 217 it is refused: both even clusters are peeled at H = 1.
    result = decode(TWO_TREES.replace(limit=217), TWO_TREES_DEFECTS, D_MAX)
    assert result.overflow == 1
    assert result.unions == [(13, 18), (78, 85)]
    assert result.steps == 92 + 12 + 2 * (4 + 2) + 48 == 164
    assert sorted(c.key() for c in result.corrections) == [
        (0, 13, SLOT_DL), (1, 6, SLOT_DR)]
    full = decode(TWO_TREES.replace(limit=218), TWO_TREES_DEFECTS, D_MAX)
    assert full.overflow == 0 and full.steps == 170


def test_steps_within_limit():
    # whenever the start, the load, the stop and the finish fit, the checks
    # keep the step count within the limit
    rng = np.random.default_rng(17)
    tight = 0
    for _ in range(300):
        d_max = int(rng.choice([3, 5, 7, 11, 17]))
        desc, defects = random_window(rng, d_max)
        floor = (k.COST_START + k.COST_LOAD * desc.entries(defects)
                 + k.COST_STOP + k.COST_FINISH)
        if floor > desc.limit:
            continue
        result = decode(desc, defects, d_max)
        assert result.steps <= desc.limit
        tight += result.overflow
    assert tight > 10


def test_artificial_masks_and_load_cost():
    desc = one_layer(art_lo=1 << 6 | 1 << 13)
    result = decode(desc, [(0, 6)], D_MAX)
    # the stream entry and the mask bit cancel, yet both are charged
    assert result.defects == frozenset({13})
    assert result.counts.loads == 3
    two = desc.replace(layers=2, time_lo=1, time_hi=1, space_hi=1,
                       art_lo=1 << 6, art_hi=1 << 6)
    assert decode(two, [], D_MAX).defects == frozenset({6, 72 + 6})


def test_empty_window():
    result = decode(one_layer(), [], D_MAX)
    assert result.steps == 80 and result.corrections == []
    assert result.overflow == 0


def test_open_boundaries_and_crossings():
    desc = Descriptor(basis=BASIS_Z, d=3, layers=3, lower_open=1,
                      upper_open=1, space_lo=1, space_hi=1, time_lo=1,
                      time_hi=2, cross_lo_en=1, cross_lo_layer=1,
                      cross_hi_en=1, cross_hi_layer=2, w_space=4, w_time=1)
    geo = Geometry(3, D_MAX, BASIS_Z)
    p = geo.plaq_p[0]
    for layer, owner in ((0, 0), (2, 3)):
        result = decode(desc, [(layer, p)], D_MAX)
        assert result.corrections == [Correction(owner, p, SLOT_TD, 0)]
        assert result.cross_lo == 0 and result.cross_hi == 0
    # a chain across a commit boundary sets the crossing bit
    result = decode(desc, [(0, p), (1, p)], D_MAX)
    assert result.corrections == [Correction(1, p, SLOT_TD, 1)]
    assert result.cross_lo == 1 << p


# =============================================================================
# Growth signature
# =============================================================================

def test_crc_references_match_catalogue():
    # check values of CRC-32/POSIX (final inversion) and CRC-32/MPEG-2
    # (initial value all ones) over the ASCII digits 1 to 9
    assert crc32_bytes(b"123456789") ^ 0xFFFFFFFF == 0x765E7680
    assert crc32_bytes(b"123456789", 0xFFFFFFFF) == 0x0376E6E7
    assert crc32_through_zlib(b"123456789") == crc32_bytes(b"123456789")


def test_fold_is_crc32_of_word_bytes():
    # one word folded into 0 is the CRC of its four bytes, high byte first
    assert crc_fold(0, 0x31323334) == crc32_bytes(b"1234")
    assert crc_fold(0, 0) == 0
    assert crc_fold(0, 1) == 0x04C11DB7
    rng = random.Random(3)
    for _ in range(200):
        sig, word = rng.getrandbits(32), rng.getrandbits(32)
        data = word.to_bytes(4, "big")
        assert crc_fold(sig, word) == crc32_bytes(data, sig)
        assert crc_fold(sig, word) == crc32_through_zlib(data, sig)
    # a chain of words is the CRC of their concatenated bytes
    words = [rng.getrandbits(32) for _ in range(9)]
    sig = 0
    for word in words:
        sig = crc_fold(sig, word)
    data = b"".join(w.to_bytes(4, "big") for w in words)
    assert sig == crc32_bytes(data) == signature(words)


def test_grow_sig_folds_inactive_visits():
    # {13, 18} turns even in pass 1, so in pass 2 its vertices are visited
    # without increments and fold visit words with empty masks
    desc = one_layer()
    defects = [(0, 1), (0, 13), (0, 18)]
    result = decode(desc, defects, D_MAX)
    words = [PASS, visit(0x30, 0x00, 1), visit(0x33, 0x00, 13),
             visit(0x03, 0x02, 18),
             PASS, visit(0x30, 0x30, 1), visit(0x00, 0x00, 13),
             visit(0x00, 0x00, 18)]
    assert result.grow_sig == signature(words)
    # dropping an inactive visit changes the signature
    assert signature(words[:-1]) != result.grow_sig


# =============================================================================
# Random windows
# =============================================================================

def random_window(rng, d_max):
    d = int(rng.choice([x for x in (3, 5, 7, 9, 11, 13, 15, 17)
                        if x <= d_max]))
    basis = int(rng.integers(2))
    n = int(rng.integers(1, 3 * d_max + 1))
    geo = Geometry(d, d_max, basis)
    rate = float(rng.choice([0.001, 0.005, 0.01, 0.03, 0.1]))
    defects = [(t, p) for t in range(n) for p in geo.plaq_p
               if rng.random() < rate]
    lower, upper = int(rng.integers(2)), int(rng.integers(2))
    desc = Descriptor(
        basis=basis, d=d, layers=n, lower_open=lower, upper_open=upper,
        space_lo=int(rng.integers(n)), space_hi=int(rng.integers(n)),
        time_lo=int(rng.integers(n + 1)), time_hi=int(rng.integers(n + 1)),
        cross_lo_en=int(rng.integers(2)),
        cross_lo_layer=int(rng.integers(n + 1)),
        cross_hi_en=int(rng.integers(2)),
        cross_hi_layer=int(rng.integers(n + 1)),
        art_lo=sum(1 << p for p in geo.plaq_p if rng.random() < rate),
        art_hi=sum(1 << p for p in geo.plaq_p if rng.random() < rate),
        w_space=int(rng.integers(1, 16)), w_time=int(rng.integers(1, 16)),
        limit=int(rng.choice([5000, 65535, int(rng.integers(64, 3000))])))
    return desc, defects


def test_random_windows_invariants():
    rng = np.random.default_rng(7)
    overflow = 0
    for _ in range(300):
        d_max = int(rng.choice([3, 5, 7, 11, 17]))
        desc, defects = random_window(rng, d_max)
        result = decode(desc, defects, d_max)
        check_result(desc, defects, result, d_max)
        overflow += result.overflow
    assert overflow > 10


def test_peel_result_is_subtree_parity():
    # an edge is corrected when the part of its tree away from the boundary
    # holds an odd number of defects; recomputed here by brute force
    rng = np.random.default_rng(11)
    from model.unionfind import Window
    for _ in range(60):
        desc, defects = random_window(rng, 7)
        result = decode(desc, defects, 7)
        win = Window(desc, 7)
        peel = [(x, dr) for x, dr in result.tree_edges
                if result.root_parity[result.root_of[x]] == 0
                or result.root_flag[result.root_of[x]]]
        adj = {}
        for x, dr in peel:
            far = win.edge_in_direction(x, dr)[3]
            far = -1 if far is None else far
            adj.setdefault(x, []).append(far)
            adj.setdefault(far, []).append(x)
        expected = set()
        for x, dr in peel:
            entry = win.edge_in_direction(x, dr)
            far = -1 if entry[3] is None else entry[3]
            # side of x without the edge
            seen, todo = {x}, [x]
            while todo:
                u = todo.pop()
                for w in adj.get(u, []):
                    if (u, w) in ((x, far), (far, x)) or w in seen:
                        continue
                    seen.add(w)
                    todo.append(w)
            side = seen if -1 not in seen else set(adj) - seen
            if sum(v in result.defects for v in side) & 1:
                expected.add((entry[4], entry[5], entry[6]))
        assert {c.key() for c in result.corrections} == expected


def test_limit_sweep_is_monotonic():
    rng = np.random.default_rng(5)
    desc, defects = random_window(rng, 5)
    while len(defects) < 6:
        desc, defects = random_window(rng, 5)
    full = decode(desc.replace(limit=65535), defects, 5)
    first = None
    for limit in range(80, full.steps + 400, 7):
        result = decode(desc.replace(limit=limit), defects, 5)
        # below the load floor a pass stops before its first vertex
        assert result.steps <= max(limit, 80 + 2 * desc.entries(defects)
                                   + k.COST_STOP)
        if not result.overflow and first is None:
            first = limit
            assert result.summary() == full.summary()
        if first is not None:
            assert not result.overflow


# =============================================================================
# Noise, ingest and window scheme
# =============================================================================

def test_round_index_wrap():
    assert next_round_index(0) == 1
    assert next_round_index(32767) == 1
    assert next_round_index(5) == 6


def test_packets_layout():
    gen = NoiseGenerator(5, 0.0, seed=1)
    exp = gen.experiment(3, init_basis=BASIS_Z, first_stamp=77)
    assert len(exp.packets) == 4
    assert all(len(p) == 2 for p in exp.packets)
    header = exp.packets[3][0]
    assert header & 0x7FFF == 3 and (header >> 15) & 1 == 1
    assert exp.packets[0][0] >> 16 == 77
    layers = detection_layers(5, exp.packets, BASIS_Z, BASIS_Z, 11)
    assert all(not layer for b in (0, 1) for layer in layers[b])
    assert len(layers[BASIS_Z]) == 4 and len(layers[BASIS_X]) == 3


@pytest.mark.parametrize("d", [3, 5, 7])
@pytest.mark.parametrize("bases", [(BASIS_X, BASIS_X), (BASIS_Z, BASIS_X),
                                   (BASIS_Z, BASIS_Z)])
def test_readout_basis_corrected_exactly(d, bases):
    # decoding every window and XORing the committed data corrections into
    # the error frame must leave no syndrome in the readout basis; errors
    # before round 0 of a basis that is not initialized join its reference,
    # and a measurement error in its round 0 cannot be told from a data
    # error, so that case runs without measurement errors
    init, readout = bases
    for seed in range(8):
        gen = NoiseGenerator(d, 0.01, 0.01 if readout == init else 0.0,
                             seed=seed)
        rounds = int(gen.rng.integers(1, 6 * d))
        exp = gen.experiment(rounds, init_basis=init, readout_basis=readout)
        layers = detection_layers(d, exp.packets, init, readout, D_MAX)
        windows = decode_all(plan(d, d, d, rounds, init, readout,
                                  limit=65535), layers, D_MAX)
        geo = Geometry(d, D_MAX, readout)
        total = exp.frame[readout].copy()
        if readout != init:
            total ^= exp.frame0[readout]
        for win in windows:
            check_result(win.desc, win.defects, win.result, D_MAX)
            if win.basis != readout:
                continue
            mask = win.result.data_mask
            for r in range(d):
                for c in range(d):
                    total[r, c] ^= (mask >> geo.dq_bit(r, c)) & 1
        for i, j in geo.plaquettes:
            assert sum(int(total[r, c]) for r, c in geo.support(i, j)) % 2 == 0


def test_window_scheme_commits_each_layer_once():
    for rounds in (3, 10, 21, 22, 23, 44, 60):
        for readout in (BASIS_X, BASIS_Z):
            windows = plan(11, 11, 11, rounds, BASIS_X, readout)
            for basis in (BASIS_X, BASIS_Z):
                last = rounds if basis == readout else rounds - 1
                covered = []
                for win in windows:
                    if win.basis == basis:
                        covered.extend(range(win.commit_first,
                                             win.commit_last + 1))
                assert sorted(covered) == list(range(last + 1))
            assert all(1 <= w.desc.layers <= 33 for w in windows)


def test_record_beats():
    gen = NoiseGenerator(11, 0.005, seed=2)
    exp = gen.experiment(44)
    layers = detection_layers(11, exp.packets, BASIS_X, BASIS_X, 11)
    windows = decode_all(plan(11, 11, 11, 44), layers, 11)
    per_epoch = epochs(windows)
    assert [len(v) for v in per_epoch.values()] == [2, 4, 2]
    rec = Record(round=43, final=0, d=11, abort=0, epoch=1, stamp=123,
                 sections=[section_from_window(w, 11) for w in per_epoch[1]])
    beats = record_beats(rec)
    assert len(beats) == 18 == Cfg(11).R_MAX
    assert (beats[0] >> 16) & 0xF == 4
    geo = Geometry(11, 11, BASIS_X)
    assert data_mask_raster(geo, 1 << geo.dq_bit(2, 3)) == 1 << (2 * 11 + 3)
