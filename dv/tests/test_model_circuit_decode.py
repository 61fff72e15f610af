# =============================================================================
# test_model_circuit_decode.py : union-find of the model in circuit mode
# =============================================================================

import random
import sys
from pathlib import Path

import numpy as np
import pytest

sys.path.insert(0, str(Path(__file__).resolve().parents[1]))

from model.checker import check_result  # noqa: E402
from model.circuit import (  # noqa: E402
    ALL_CODES, CODE_AD, CODE_BD, CODE_DL, CODE_DR, CODE_HD, CODE_TD,
    FIELD_OF_CODE, graph, slab_word, slot_of, uniform_slab)
from model.circuit_noise import CircuitNoise  # noqa: E402
from model.constants import (  # noqa: E402
    BASIS_X, BASIS_Z, GRAPH_CIRCUIT, MODE_COSTS, STEP_COSTS, VISIT_FANOUT,
    link_max)
from model.experiment import (  # noqa: E402
    CIRCUIT_CLASSES, CircuitExperiments, dispatch_threshold)
from model.unionfind import (  # noqa: E402
    Correction, Descriptor, crc_fold, decode, make_window)
from model.windows import descriptor_a, descriptor_f  # noqa: E402

DOC = Path(__file__).resolve().parents[2] / "doc" / "decoder.rst"
D_MAX = 11
HALF = (D_MAX + 1) // 2
BASES = (BASIS_X, BASIS_Z)
UNIFORM = uniform_slab(D_MAX, 2)


def circuit_desc(basis=BASIS_X, d=3, layers=3, lower=0, upper=0,
                 slab=UNIFORM, **extra):
    fields = dict(space_lo=0, space_hi=layers - 1, time_lo=0,
                  time_hi=layers, limit=5000)
    fields.update(extra)
    return Descriptor(basis=basis, d=d, layers=layers, lower_open=lower,
                      upper_open=upper, graph=GRAPH_CIRCUIT,
                      slab=tuple(slab), **fields)


def p_of(i, j):
    return i * HALF + (j >> 1)


def bit(r, c):
    return 1 << (r * D_MAX + c)


def ends(g, edge):
    return sorted((end[0], g.geo.p(*end[1:]))
                  for end, real in ((edge.owner, edge.owner_real),
                                    (edge.far, edge.far_real)) if real)


def corrected(result):
    return [(c.layer, c.p, c.slot) for c in result.corrections]


# =============================================================================
# Single errors of the worked example's graph
# =============================================================================

# d = 3, basis X, layers 0 .. 2 closed at both ends: one edge of each class
# between two plaquettes, each owned in layer 1. Uniform weight 2, so the two
# ends complete their shared edge in the first pass and nothing else.
SINGLE_X = [
    ("space", (1, 0, 2), CODE_DL, [(0, 1)]),
    ("time", (1, 1, 1), CODE_TD, []),
    ("diagonal", (1, 1, 1), CODE_BD, [(0, 1)]),
    ("diagonal", (1, 2, 2), CODE_AD, [(1, 1)]),
    ("hook", (1, 3, 1), CODE_HD, [(1, 1), (2, 1)]),
]


@pytest.mark.parametrize("name,owner,code,qubits", SINGLE_X)
def test_single_error_x(name, owner, code, qubits):
    g = graph(3, D_MAX, BASIS_X)
    edge = g._owned_edge(*owner, code, 3, 0, 0)
    assert edge.kind == name and list(edge.support) == qubits
    defects = ends(g, edge)
    desc = circuit_desc()
    result = decode(desc, defects, D_MAX)
    t, i, j = owner
    assert result.corrections == [Correction(t, p_of(i, j), slot_of(code), 1)]
    mask = 0
    for r, c in qubits:
        mask |= bit(r, c)
    assert result.data_mask == mask
    assert result.overflow == 0
    check_result(desc, defects, result, D_MAX)


@pytest.mark.parametrize("basis", BASES)
@pytest.mark.parametrize("kind", ["space", "time", "diagonal", "hook"])
def test_single_error_every_class(basis, kind):
    """Every edge of a class between two plaquettes of layer 1 or between
    layers 0 and 1, alone in a closed d = 5 window: the correction is that
    edge and the data mask its support."""
    g = graph(5, D_MAX, basis)
    desc = circuit_desc(basis=basis, d=5)
    count = 0
    for edge in g.edges(3, 0, 0):
        if edge.kind != kind or edge.boundary or edge.owner[0] != 1:
            continue
        result = decode(desc, ends(g, edge), D_MAX)
        t, i, j = edge.owner
        assert corrected(result) == [(t, g.geo.p(i, j), edge.slot)], edge
        mask = 0
        for r, c in edge.support:
            mask |= bit(r, c)
        assert result.data_mask == mask
        count += 1
    assert count >= 8


def test_space_boundary_edge():
    # (1, 0, 2) has one space boundary edge, DR toward (1, 3). TU, BU and HU
    # reach their far ends first, and DR flags the cluster, so peeling
    # corrects DR alone.
    desc = circuit_desc()
    result = decode(desc, [(1, p_of(0, 2))], D_MAX)
    assert corrected(result) == [(1, p_of(0, 2), slot_of(CODE_DR))]
    assert result.data_mask == bit(0, 2)
    assert result.tree_edges[3] == (1 * 72 + p_of(0, 2), CODE_DR)


@pytest.mark.parametrize("basis", BASES)
def test_hook_at_space_boundary(basis):
    # A hook edge with an end on a weight-2 plaquette beside the space
    # boundary: the hook completes in the first pass, before either end's
    # boundary edge.
    d = 3 if basis == BASIS_X else 5
    g = graph(d, D_MAX, basis)
    desc = circuit_desc(basis=basis, d=d)
    hooks = []
    for edge in g.edges(3, 0, 0):
        if edge.kind != "hook" or edge.owner[0] != 1:
            continue
        _, i, j = edge.far
        if len(g.geo.support(i, j)) == 2:
            hooks.append(edge)
    assert hooks
    for edge in hooks:
        result = decode(desc, ends(g, edge), D_MAX)
        t, i, j = edge.owner
        assert corrected(result) == [(t, g.geo.p(i, j), edge.slot)]
        mask = 0
        for r, c in edge.support:
            mask |= bit(r, c)
        assert result.data_mask == mask
    if basis == BASIS_X:
        # the hook of the worked example, (1, 2, 2) to (0, 0, 2)
        assert any(edge.owner == (1, 2, 2) and edge.far == (0, 0, 2)
                   for edge in hooks)


# =============================================================================
# Commit boundaries, round 0 and the closing layer
# =============================================================================

def a_window(basis=BASIS_X, k=1):
    return descriptor_a(3, basis, k, 3, 3, BASIS_X, graph=GRAPH_CIRCUIT,
                        slab=UNIFORM)


def test_diagonal_crosses_lower_commit_boundary():
    # A_1 at C = U = 3 has layers 0 .. 8 and commits edges between layers
    # owned by 3 .. 6. BD of (3, 1, 1) ends at (2, 0, 2), below the commit
    # boundary, so the crossing bit is that of (0, 2), not of its owner.
    desc = a_window()
    assert (desc.cross_lo_layer, desc.cross_hi_layer) == (3, 6)
    defects = [(2, p_of(0, 2)), (3, p_of(1, 1))]
    result = decode(desc, defects, D_MAX)
    assert result.corrections == [Correction(3, p_of(1, 1), 6, 1)]
    assert result.cross_lo == 1 << p_of(0, 2)
    assert result.cross_hi == 0
    assert result.data_mask == bit(0, 1)
    check_result(desc, defects, result, D_MAX)


def test_diagonal_crosses_upper_commit_boundary():
    # AD of (6, 2, 2) ends at (5, 1, 1). The far end of the crossing, the
    # B window's side, is the owner.
    desc = a_window()
    defects = [(5, p_of(1, 1)), (6, p_of(2, 2))]
    result = decode(desc, defects, D_MAX)
    assert result.corrections == [Correction(6, p_of(2, 2), 5, 1)]
    assert result.cross_hi == 1 << p_of(2, 2)
    assert result.cross_lo == 0
    assert result.data_mask == bit(1, 1)


def test_diagonal_below_commit_not_committed():
    # BD of (2, 1, 1) lies in the lower buffer: corrected, not committed,
    # and no crossing bit, because B_0 commits it
    desc = a_window()
    defects = [(1, p_of(0, 2)), (2, p_of(1, 1))]
    result = decode(desc, defects, D_MAX)
    assert result.corrections == [Correction(2, p_of(1, 1), 6, 0)]
    assert (result.data_mask, result.cross_lo, result.cross_hi) == (0, 0, 0)


def test_two_crossings_with_one_far_end_cancel():
    # BD of (3, 1, 1) and TD of (3, 0, 2) both end at (2, 0, 2)
    win = make_window(a_window(), D_MAX)
    both = [Correction(3, p_of(1, 1), slot_of(CODE_BD), 1),
            Correction(3, p_of(0, 2), slot_of(CODE_TD), 1)]
    data_mask, cross_lo, cross_hi, _ = win.result_masks(both)
    assert (cross_lo, cross_hi) == (0, 0)
    assert data_mask == bit(0, 1)
    one = win.result_masks(both[:1])
    assert one[1] == 1 << p_of(0, 2)


def test_round_zero():
    # A_0 of the initialized basis is closed below: layer 0 owns its space
    # edges only, and a diagonal owned by layer 1 ends in layer 0.
    desc = descriptor_a(3, BASIS_X, 0, 3, 3, BASIS_X, graph=GRAPH_CIRCUIT,
                        slab=UNIFORM)
    assert desc.lower_open == 0
    win = make_window(desc, D_MAX)
    for p in win.geo.plaq_p:
        assert all(code < CODE_TD for code, *_ in win.incident(p))
    cases = [([(0, p_of(1, 1)), (0, p_of(2, 2))], (0, p_of(1, 1), 1),
              bit(1, 1)),
             ([(0, p_of(1, 1)), (1, p_of(2, 2))], (1, p_of(2, 2), 5),
              bit(1, 1)),
             ([(0, p_of(0, 2)), (1, p_of(1, 1))], (1, p_of(1, 1), 6),
              bit(0, 1))]
    for defects, edge, mask in cases:
        result = decode(desc, defects, D_MAX)
        assert corrected(result) == [edge]
        assert result.data_mask == mask
        assert result.corrections[0].committed == 1


def test_closing_layer():
    # F of the readout basis, layers 0 .. 3 with the closing layer 3, closed
    # above: HD of (3, 3, 1) joins it to the last measured round
    desc = descriptor_f(3, BASIS_X, 4, False, False, BASIS_X,
                        graph=GRAPH_CIRCUIT, slab=UNIFORM)
    assert (desc.upper_open, desc.time_lo, desc.time_hi) == (0, 1, 3)
    win = make_window(desc, D_MAX)
    for p in win.geo.plaq_p:
        assert not [code for code, *_ in win.incident(3 * 72 + p)
                    if code in (4, 5, 6, 7)]
    defects = [(2, p_of(1, 1)), (3, p_of(3, 1))]
    result = decode(desc, defects, D_MAX)
    assert result.corrections == [Correction(3, p_of(3, 1), 7, 1)]
    assert result.data_mask == bit(1, 1) | bit(2, 1)


# =============================================================================
# Windowed experiments
# =============================================================================

@pytest.mark.parametrize("d,basis", [(3, BASIS_X), (3, BASIS_Z),
                                     (5, BASIS_X)])
def test_every_single_fault_of_an_experiment(d, basis):
    """Every edge of a two-period experiment faulted alone, decoded in A, B
    and F windows: no plaquette stays odd and the logical is kept."""
    experiments = CircuitExperiments(d, D_MAX, basis, 4 * d, 0.0, UNIFORM)
    edges = experiments.noise.edges
    for row in range(len(edges)):
        fired = np.zeros(len(edges), dtype=bool)
        fired[row] = True
        layers, flips = experiments.noise.apply(fired)
        trial = experiments.decode(layers, flips)
        assert (trial.logical, trial.odd, trial.overflow) == (0, [], 0), \
            edges[row]


def test_experiment_windows_match_single_decode():
    """The windows of a circuit experiment decode as the same descriptors
    do alone, with the artificial defects of their A neighbors."""
    experiments = CircuitExperiments(5, D_MAX, BASIS_Z, 20, 0.01, UNIFORM,
                                     seed=4)
    trial = experiments.trial()
    for win in trial.windows:
        again = decode(win.desc, win.defects, D_MAX)
        assert again.summary() == win.result.summary()
        check_result(win.desc, win.defects, win.result, D_MAX)


# =============================================================================
# Random circuit-level errors
# =============================================================================

def random_slab(rng):
    words = []
    for _ in range(((D_MAX + 1) ** 2 + 1) // 2):
        words.append(slab_word({field: rng.randint(1, 15)
                                for field in set(FIELD_OF_CODE.values())}))
    return tuple(words)


@pytest.mark.parametrize("seed", range(6))
def test_random_errors_reproduce_defects(seed):
    """Low-weight circuit-level errors in random windows and slabs: the
    corrections' syndrome equals the defects."""
    rng = random.Random(seed)
    for _ in range(10):
        d = rng.choice((3, 5, 7))
        basis = rng.choice(BASES)
        layers = rng.randint(1, 3 * d)
        lower, upper = rng.randint(0, 1), rng.randint(0, 1)
        noise = CircuitNoise(d, D_MAX, basis, layers,
                             {name: 0.004 for name in CIRCUIT_CLASSES},
                             lower, upper, seed=rng.randrange(1 << 30))
        events, _, _ = noise.sample()
        defects = [(t, p) for t, layer in enumerate(events) for p in layer]
        desc = circuit_desc(
            basis=basis, d=d, layers=layers, lower=lower, upper=upper,
            slab=random_slab(rng), limit=65535,
            space_lo=rng.randrange(layers), space_hi=rng.randrange(layers),
            time_lo=rng.randrange(layers + 1),
            time_hi=rng.randrange(layers + 1),
            cross_lo_en=1, cross_lo_layer=rng.randrange(layers + 1),
            cross_hi_en=1, cross_hi_layer=rng.randrange(layers + 1))
        result = decode(desc, defects, D_MAX)
        assert result.overflow == 0
        check_result(desc, defects, result, D_MAX)


# =============================================================================
# Step rule and growth signature
# =============================================================================

def doc_table(title):
    """Body rows of a titled table of the decoding engine reference."""
    import docutils.core
    from docutils import nodes

    tree = docutils.core.publish_doctree(
        DOC.read_text(), settings_overrides={"halt_level": 2,
                                             "report_level": 5})
    for table in tree.findall(nodes.table):
        titles = list(table.findall(nodes.title))
        if titles and titles[0].astext() == title:
            rows = [[entry.astext() for entry in row.findall(nodes.entry)]
                    for row in table.findall(nodes.row)]
            return rows[1:]
    raise KeyError(title)


def test_mode_constants_in_specification():
    rows = {row[0]: (int(row[1]), int(row[2]))
            for row in doc_table("Constants per graph mode")}
    assert rows["CostSlab"] == tuple(MODE_COSTS[mode]["CostSlab"]
                                     for mode in (0, GRAPH_CIRCUIT))
    assert rows["VisitFanout"] == tuple(VISIT_FANOUT[mode]
                                        for mode in (0, GRAPH_CIRCUIT))


def test_visit_words_in_specification():
    rows = doc_table("Growth signature words of a visit in circuit mode")
    win = make_window(circuit_desc(), D_MAX)
    rng = random.Random(3)
    for _ in range(20):
        inc = rng.randrange(1 << 12)
        reach = inc & rng.randrange(1 << 12)
        addr = rng.randrange(34 * 72)
        values = {"inc": inc, "reach": reach, "addr": addr}
        written = tuple(eval(value.replace("addr(x)", "addr"), {}, values)
                        for _, value in rows)
        assert written == win.visit_words(inc, reach, addr)


def test_circuit_costs():
    costs = MODE_COSTS[GRAPH_CIRCUIT]
    assert {name: costs[name] for name in STEP_COSTS} == STEP_COSTS
    assert costs["CostSlab"] == 1
    assert VISIT_FANOUT[GRAPH_CIRCUIT] == 12
    assert circuit_desc().slab_words(D_MAX) == 24
    assert circuit_desc(d=11).slab_words(D_MAX) == 72
    assert dispatch_threshold(3, 72) == dispatch_threshold(3) + 72


# The DL edge of (1, 0, 2) in the closed three-layer window of d = 3:
# start 32, slab 4 * 6 words, two loads, one pass of two visits at height
# 0, one fusion pass with one entry at no link, one tree edge at H = 1 and
# the finish.
SINGLE_STEPS = 32 + 24 + 2 * 2 + (24 + 2 + 2) + (16 + 2) + (4 + 2) + 48


def single_signature():
    words = [0x80000000]
    # visit of (1, 0, 2), v = 73: TU, BU, HU, DR, DL and TD incremented
    inc = sum(1 << ALL_CODES.index(code) for code in (4, 6, 7, 9, 10, 12))
    words += [0x40000000 | inc << 16 | 73, 0x60000000 | 73]
    # visit of (1, 1, 1), v = 78: UL, UR, TU, AU, HU, DR, DL, TD and BD,
    # of which UR reaches its weight
    inc = sum(1 << ALL_CODES.index(code)
              for code in (1, 2, 4, 5, 7, 9, 10, 12, 14))
    words += [0x40000000 | inc << 16 | 78,
              0x60000000 | 1 << ALL_CODES.index(2) << 16 | 78]
    sig = 0
    for word in words:
        sig = crc_fold(sig, word)
    return sig


def test_worked_example_decode():
    # the BD error of the worked example, two layers closed below and open
    # above
    desc = circuit_desc(layers=2, upper=1, time_hi=2)
    defects = [(0, p_of(0, 2)), (1, p_of(1, 1))]
    result = decode(desc, defects, D_MAX)
    assert result.unions == [(1, 78)]
    assert result.corrections == [Correction(1, p_of(1, 1), 6, 1)]
    assert result.peel_sig == 1 << 16 | 630
    assert result.data_mask == bit(0, 1)
    assert result.steps == 160


def test_single_edge_steps_and_signature():
    defects = [(1, p_of(0, 2)), (1, p_of(1, 1))]
    result = decode(circuit_desc(), defects, D_MAX)
    assert SINGLE_STEPS == 160
    assert result.steps == SINGLE_STEPS
    assert result.counts.slab == 24
    assert result.grow_sig == single_signature()
    assert result.unions == [(73, 78)]


# First visit checked at 60 + 24 + VisitMax 22 + 12 + 48 = 166, the second
# at 86 + 22 + 12 + 48 = 168, the fusion entry at 88 + 16 + 42 + (4 + 2) +
# 12 + 48 = 212.
@pytest.mark.parametrize("limit,steps,overflow", [
    (165, 60 + 12 + 48, 1),
    (166, 86 + 12 + 48, 1),
    (167, 86 + 12 + 48, 1),
    (168, 88 + 12 + 48, 1),
    (211, 88 + 12 + 48, 1),
    (212, 160, 0)])
def test_single_edge_limit_checks(limit, steps, overflow):
    assert link_max(D_MAX) == 10
    defects = [(1, p_of(0, 2)), (1, p_of(1, 1))]
    desc = circuit_desc(limit=limit)
    result = decode(desc, defects, D_MAX)
    assert (result.steps, result.overflow) == (steps, overflow)
    assert result.steps <= limit
    check_result(desc, defects, result, D_MAX)


def test_visit_fanout():
    # a lone defect in the bulk with every weight 1 completes its twelve
    # edges in one visit, and the phenomenological graph its six
    g = graph(7, D_MAX, BASIS_X)
    desc = circuit_desc(d=7, layers=3, slab=uniform_slab(D_MAX, 1))
    result = decode(desc, [(1, g.geo.p(4, 4))], D_MAX)
    assert result.pass_queues[0] == (12, 1)
    phenom = Descriptor(basis=BASIS_X, d=7, layers=3, lower_open=0,
                        upper_open=0, space_lo=0, space_hi=2, time_lo=0,
                        time_hi=3, w_space=1, w_time=1)
    assert decode(phenom, [(1, g.geo.p(4, 4))], D_MAX).pass_queues[0] == (
        6, 1)


@pytest.mark.parametrize("seed", range(3))
def test_fusion_queue_bound(seed):
    """The fusion queue of a pass holds at most VisitFanout entries per
    visit, and every edge enters it at most once per window."""
    rng = random.Random(seed)
    fanout = VISIT_FANOUT[GRAPH_CIRCUIT]
    for _ in range(6):
        d = rng.choice((3, 5))
        layers = rng.randint(1, 3 * d)
        desc = circuit_desc(basis=rng.choice(BASES), d=d, layers=layers,
                            lower=1, upper=1,
                            slab=uniform_slab(D_MAX, rng.randint(1, 2)),
                            limit=65535)
        win = make_window(desc, D_MAX)
        vertices = [t * 72 + p for t in range(layers)
                    for p in win.geo.plaq_p]
        defects = sorted(divmod(v, 72) for v in vertices
                         if rng.random() < 0.2)
        result = decode(desc, defects, D_MAX)
        for entries, visits in result.pass_queues:
            assert entries <= fanout * visits
        assert sum(e for e, _ in result.pass_queues) <= len(win.edges)


# =============================================================================
# Threshold probe
# =============================================================================

def test_threshold_probe():
    """At the sanity rate of circuit mode, 4,000 commit periods per distance
    of windowed decoding fail less often at d = 7 than at d = 5."""
    from circuit_sanity import run

    low = run(5, 0.004, 1000, 4, 5000, 1)
    high = run(7, 0.004, 1000, 4, 5000, 1)
    assert (low["odd_trials"], high["odd_trials"]) == (0, 0)
    assert high["failures"] < low["failures"], (low, high)
