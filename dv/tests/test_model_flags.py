# =============================================================================
# test_model_flags.py : erasure and leakage flags in the reference model
# =============================================================================

import math
import random
import sys
from pathlib import Path

import numpy as np
import pytest

sys.path.insert(0, str(Path(__file__).resolve().parents[1]))

from model.checker import check_result  # noqa: E402
from model.circuit import (  # noqa: E402
    CNOT_LAYER, CODE_BD, CODE_DL, CODE_DR, CORNER_OFFSET, graph, slot_of,
    uniform_slab)
from model.constants import (  # noqa: E402
    BASIS_X, BASIS_Z, COST_FINISH, COST_LINK, COST_LOAD, COST_START,
    COST_TREE, DIR_DL, DIR_DR, DIR_TU, GRAPH_CIRCUIT, KIND_A,
    KIND_F, PKG, SLOT_DL, SLOT_DR, SLOT_TD, STEP_COSTS, flag_words,
    link_max)
from model.experiment import (  # noqa: E402
    StreamModel, XCfg, dispatch_threshold, inject_data_error,
    inject_measurement_error, predict_record, residual_syndrome,
    scaled_rates)
from model.flag_noise import (  # noqa: E402
    CircuitFlagExperiments, CircuitFlagNoise, FlagExperiments,
    FlagNoiseGenerator, FlagRates, LeakRuns)
from model.flags import (  # noqa: E402
    COST_ERASE, COST_ERASE_PASS, COST_FLAG, FLAG_COSTS, FLAGS_DECODE,
    FLAGS_ON, NO_FLAGS,
    LayerFlags, closing_section, erase_word, flag_layers,
    flag_stream_words, layer_words, packet_beats,
    parse_section, round_section, spread_word, zeroed)
from model.geometry import Geometry, all_plaquettes  # noqa: E402
from model.noise import (  # noqa: E402
    NoiseGenerator, detection_layers, header_beat)
from model.record import data_mask_raster  # noqa: E402
from model.unionfind import (  # noqa: E402
    Correction, Descriptor, crc_fold, decode, make_window, rotl32)
from model.windows import (  # noqa: E402
    decode_all, descriptor_a, descriptor_f, plan)

DOC = Path(__file__).resolve().parents[2] / "doc"
D_MAX = 11
HALF = (D_MAX + 1) // 2
VPL = ((D_MAX + 1) ** 2 + 1) // 2
BASES = (BASIS_X, BASIS_Z)
UNIFORM = uniform_slab(D_MAX, 2)
GRAPHS = (0, GRAPH_CIRCUIT)


def p_of(i, j):
    return i * HALF + (j >> 1)


def v_of(t, i, j):
    return t * VPL + p_of(i, j)


def bit(r, c):
    return 1 << (r * D_MAX + c)


def layer(data=(), measurement=()):
    return LayerFlags(frozenset(data), frozenset(measurement))


def window(basis=BASIS_X, d=3, layers=1, lower=0, upper=0, graph_mode=0,
           limit=5000, weight=2, flags=FLAGS_ON, **extra):
    fields = dict(space_lo=0, space_hi=layers - 1, time_lo=0,
                  time_hi=layers, limit=limit, w_space=weight, w_time=weight)
    fields.update(extra)
    slab = UNIFORM if graph_mode == GRAPH_CIRCUIT else ()
    return Descriptor(basis=basis, d=d, layers=layers, lower_open=lower,
                      upper_open=upper, graph=graph_mode, slab=slab,
                      flags=flags, **fields)


def fold(unions):
    check = 0
    for winner, loser in unions:
        check = rotl32(check) ^ ((winner & 0xFFFF) << 16 | (loser & 0xFFFF))
    return check


def signature(words):
    sig = 0
    for word in words:
        sig = crc_fold(sig, word)
    return sig


def keys(result):
    return [c.key() for c in result.corrections]


def data_mask(qubits):
    mask = 0
    for r, c in qubits:
        mask ^= bit(r, c)
    return mask


def load_cost(desc, defects):
    """Start, slab, loads, flag stream and the first pass's start."""
    words = desc.slab_words(D_MAX)
    return (COST_START + words + COST_LOAD * desc.entries(defects)
            + COST_FLAG * desc.flag_words()
            + (COST_ERASE_PASS if desc.flags else 0))


def with_flags(exp, data=None, measurement=None, readout=()):
    """Append flag sections to every packet of a generated experiment.
    data and measurement: {round: flags}, measurement as (basis, i, j)."""
    data = data or {}
    measurement = measurement or {}
    d = exp.d
    for rnd in range(exp.rounds):
        exp.packets[rnd] = exp.packets[rnd] + round_section(
            d, data.get(rnd, ()), measurement.get(rnd, ()))
    exp.packets[exp.rounds] = exp.packets[exp.rounds] + closing_section(
        d, readout)
    return exp


def clean_experiment(d, rounds, basis=BASIS_X):
    return NoiseGenerator(d, 0.0, 0.0, seed=3).experiment(rounds, basis,
                                                          basis)


def decode_experiment(exp, basis, c=None, u=None, limit=5000, d_max=D_MAX,
                      flags_zeroed=False):
    """Every window of one basis of a flagged experiment, each checked
    against the window invariants, and the residual of the committed
    data masks."""
    d = exp.d
    c = d if c is None else c
    u = d if u is None else u
    layers = detection_layers(d, exp.packets, exp.init_basis,
                              exp.readout_basis, d_max)
    flagged = flag_layers(d, exp.packets, exp.readout_basis, d_max)
    if flags_zeroed:
        flagged = zeroed(flagged)
    windows = [w for w in plan(d, c, u, exp.rounds, exp.init_basis,
                               exp.readout_basis, closing=True, limit=limit,
                               flags=FLAGS_ON)
               if w.basis == basis]
    decode_all(windows, layers, d_max, flagged)
    geo = Geometry(d, d_max, basis)
    committed = 0
    for win in windows:
        check_result(win.desc, win.defects, win.result, d_max)
        committed ^= data_mask_raster(geo, win.result.data_mask)
    return windows, residual_syndrome(exp, committed)


def circuit_case(d, rounds, fired_keys, flags_by_layer, basis=BASIS_X):
    """A circuit-level experiment of one basis (C = U = d) whose faults are
    the given edges of its block, (owner layer, p, slot), with the given
    flag layers. Returns the experiments, detection layers, data flips and
    flag layers."""
    experiments = CircuitFlagExperiments(d, D_MAX, basis, rounds, 0.0,
                                         FlagRates(), UNIFORM)
    noise = experiments.noise
    fired = np.zeros(len(noise.edges), dtype=bool)
    for key in fired_keys:
        fired[noise.rows[key]] ^= True
    layers, flips = noise.apply(fired)
    flags = [flags_by_layer.get(t, NO_FLAGS) for t in range(rounds + 1)]
    return experiments, layers, flips, {basis: flags}


def doc_table(name, title):
    """Body rows of a titled table of a document in doc/."""
    import docutils.core
    from docutils import nodes

    tree = docutils.core.publish_doctree(
        (DOC / name).read_text(), settings_overrides={"halt_level": 2,
                                                      "report_level": 5})
    for table in tree.findall(nodes.table):
        titles = list(table.findall(nodes.title))
        if titles and titles[0].astext() == title:
            rows = [[entry.astext() for entry in row.findall(nodes.entry)]
                    for row in table.findall(nodes.row)]
            return rows[1:]
    raise KeyError(title)


# =============================================================================
# Packet format, storage and stream sizes
# =============================================================================

def test_packet_lengths():
    rounds = {3: 4, 5: 4, 7: 4, 9: 7, 11: 7, 13: 10, 15: 13, 17: 16}
    closing = {3: 3, 5: 3, 7: 3, 9: 5, 11: 5, 13: 7, 15: 9, 17: 11}
    for d in rounds:
        assert packet_beats(d, False, FLAGS_ON) == rounds[d]
        assert packet_beats(d, True, FLAGS_ON) == closing[d]
        assert packet_beats(d) == 1 + math.ceil((d * d - 1) / 64)
        assert packet_beats(d, True) == 1 + math.ceil(d * d / 64)
        data = {(r, c) for r in range(d) for c in range(d)}
        section = round_section(d, data, set(all_plaquettes(d)))
        assert len(section) == rounds[d] - packet_beats(d)
        assert len(closing_section(d, data)) == closing[d] - packet_beats(
            d, True)


def test_packet_lengths_in_specification():
    rows = doc_table("interface.rst",
                     "Packet length in beats with flags, header included")
    assert [int(row[0]) for row in rows] == [3, 5, 7, 9, 11, 13, 15, 17]
    for d, round_beats, closing_beats in rows:
        assert (packet_beats(int(d), False, FLAGS_ON),
                packet_beats(int(d), True, FLAGS_ON)) == (
            int(round_beats), int(closing_beats))


def test_stream_sizes_in_specification():
    rows = doc_table("interface.rst", "Flag stream of a window of 3d layers")
    assert len(rows) == 8
    for d, words, beats, charge in rows:
        d = int(d)
        desc = descriptor_a(d, BASIS_X, 1, d, d, BASIS_X, flags=FLAGS_ON)
        assert desc.layers == 3 * d
        assert (flag_words(d), desc.flag_words(),
                COST_FLAG * desc.flag_words() + COST_ERASE_PASS) == (
            int(words), int(beats), int(charge.replace(",", "")))


def test_stream_sizes():
    words = {3: 1, 5: 1, 7: 2, 9: 2, 11: 3, 13: 4, 15: 6, 17: 7}
    largest = {3: 9, 5: 15, 7: 42, 9: 54, 11: 99, 13: 156, 15: 270,
               17: 357}
    for d in words:
        assert flag_words(d) == words[d]
        assert flag_stream_words(d, 3 * d) == largest[d]
    # 181 bits of one slot and basis at D_MAX 11
    assert 11 * 11 + 60 == 181
    desc = descriptor_a(11, BASIS_X, 1, 11, 11, BASIS_X, flags=FLAGS_ON)
    assert desc.flag_words() == 99
    assert desc.replace(flags=0).flag_words() == 0


def test_section_round_trip():
    rng = random.Random(5)
    for d in (3, 5, 7, 11, 17):
        plaqs = all_plaquettes(d)
        data = {(r, c) for r in range(d) for c in range(d)
                if rng.random() < 0.3}
        meas = {plaq for plaq in plaqs if rng.random() < 0.3}
        payload = [rng.getrandbits(64) for _ in range(packet_beats(d) - 1)]
        packet = [header_beat(4, 0, 77)] + payload + round_section(
            d, data, meas)
        assert parse_section(d, packet) == (data, meas)
        # the data part fills whole beats before the measurement part
        split = 1 + len(payload) + math.ceil(d * d / 64)
        if meas:
            first = plaqs.index(min(meas, key=plaqs.index))
            assert packet[split + first // 64] >> (first % 64) & 1
        closing = [header_beat(5, 1, 78)] + [0] * math.ceil(
            d * d / 64) + closing_section(d, data)
        assert parse_section(d, closing) == (data, frozenset())


def test_unused_bits_ignored():
    d = 3
    packet = [header_beat(1, 0, 0), 0] + round_section(d, {(0, 0)}, set())
    noisy = list(packet)
    noisy[2] |= ~((1 << 9) - 1) & ((1 << 64) - 1)
    noisy[3] |= ~((1 << 8) - 1) & ((1 << 64) - 1)
    assert parse_section(d, noisy) == parse_section(d, packet)


def test_flag_layers_per_basis():
    d = 3
    exp = clean_experiment(d, 4)
    with_flags(exp, data={1: {(2, 1)}},
               measurement={2: {(BASIS_X, 1, 1), (BASIS_Z, 2, 1)}},
               readout={(0, 2)})
    flags = flag_layers(d, exp.packets, BASIS_X, D_MAX)
    assert len(flags[BASIS_X]) == 5 and len(flags[BASIS_Z]) == 4
    assert flags[BASIS_X][1] == layer({(2, 1)})
    assert flags[BASIS_Z][1] == layer({(2, 1)})
    assert flags[BASIS_X][2] == layer((), {p_of(1, 1)})
    assert flags[BASIS_Z][2] == layer((), {p_of(2, 1)})
    # the closing slot of the readout basis holds the readout flags
    assert flags[BASIS_X][4] == layer({(0, 2)})
    # detection layers do not see the flag sections
    plain = clean_experiment(d, 4)
    assert detection_layers(d, exp.packets, 0, 0, D_MAX) == \
        detection_layers(d, plain.packets, 0, 0, D_MAX)


def test_layer_words():
    d = 3
    words = layer_words(d, D_MAX, BASIS_Z, layer({(0, 0), (2, 2)},
                                                {p_of(1, 0), p_of(2, 3)}))
    # data bits 0 and 8, then the Z plaquettes (1, 0) and (2, 3), the first
    # and the fourth of the basis in raster order
    assert words == [1 << 0 | 1 << 8 | 1 << 9 | 1 << 12]


# =============================================================================
# Erased edges of a window
# =============================================================================

def test_phenomenological_erased_edges():
    win = make_window(window(layers=3), D_MAX)
    # qubit (0, 1) is DL of (0, 2), (1, 1) is DR of (1, 1), (0, 0) is DR of
    # the boundary position (0, 0)
    flags = [layer({(0, 1), (1, 1)}), layer({(0, 0)}, {p_of(1, 1)}),
             layer((), {p_of(3, 1)})]
    assert win.erased_edges(flags) == [
        (0, p_of(0, 2), SLOT_DL), (0, p_of(1, 1), SLOT_DR),
        (1, p_of(0, 0), SLOT_DR), (2, p_of(1, 1), SLOT_TD)]
    # the measurement flag of the top layer names the TD edge of the
    # virtual layer, which a window closed above does not hold
    assert win.measurement_flag_edges(2, p_of(3, 1)) == [
        (3, p_of(3, 1), SLOT_TD)]
    assert win.edge_from_key((1, p_of(0, 0), SLOT_DR)) == (
        v_of(1, 1, 1), 1, None)
    # open above, the same flag erases the edge to the boundary above
    win = make_window(window(layers=3, upper=1), D_MAX)
    assert win.erased_edges(flags)[-1] == (3, p_of(3, 1), SLOT_TD)
    assert win.edge_from_key((3, p_of(3, 1), SLOT_TD)) == (
        v_of(2, 3, 1), DIR_TU, None)


@pytest.mark.parametrize("basis", BASES)
def test_circuit_erased_edges_every_qubit(basis):
    """Each qubit of d = 5 in both bases: the space edge of layer t, then
    the diagonal owned by layer t + 1 in the bulk, the space edge of layer
    t + 1 where only the first-acting position is a plaquette, and nothing
    more where only the later one is. Never a hook."""
    d = 5
    g = graph(d, D_MAX, basis)
    win = make_window(window(basis=basis, d=d, layers=3,
                             graph_mode=GRAPH_CIRCUIT), D_MAX)
    seen = {"diagonal": 0, "space": 0, "none": 0}
    for r in range(d):
        for c in range(d):
            edges = win.data_flag_edges(1, r, c)
            space = edges[0]
            assert space[0] == 1 and space[2] in (slot_of(CODE_DR),
                                                  slot_of(CODE_DL))
            assert win.support(*space) == ((r, c),)
            first, later = g.acting_order(r, c)
            if g.is_plaq(*first) and g.is_plaq(*later):
                assert len(edges) == 2 and edges[1][0] == 2
                assert edges[1][2] in (slot_of(13), slot_of(CODE_BD))
                assert win.support(*edges[1]) == ((r, c),)
                seen["diagonal"] += 1
            elif g.is_plaq(*first):
                assert edges[1] == (2,) + space[1:]
                seen["space"] += 1
            else:
                assert edges == [space]
                seen["none"] += 1
            for key in edges:
                assert win.edge_exists(*key)
                assert win.edges[key].kind in ("space", "diagonal")
    assert seen["diagonal"] == d * d - 2 * d
    assert seen["space"] == seen["none"] == d


def fault_events(d, basis, r, c, t, moment):
    """Detection events (t, i, j) of a Pauli on (r, c) after CNOT layer
    `moment` of round t, from the CNOT order alone."""
    events = set()
    for corner, (di, dj) in CORNER_OFFSET.items():
        i, j = r - di, c - dj
        if not graph(d, D_MAX, basis).is_plaq(i, j):
            continue
        seen = t if CNOT_LAYER[basis][corner] > moment else t + 1
        events ^= {(seen, i, j)}
    return events


@pytest.mark.parametrize("basis", BASES)
@pytest.mark.parametrize("d", (3, 5))
def test_circuit_erased_edges_hold_the_faults(basis, d):
    """A Pauli before the first CNOT layer of round t lies on the first
    erased edge of a data flag of round t, and one after the second layer
    on its last erased edge."""
    win = make_window(window(basis=basis, d=d, layers=4,
                             graph_mode=GRAPH_CIRCUIT), D_MAX)
    g = win.graph
    for r in range(d):
        for c in range(d):
            edges = win.data_flag_edges(1, r, c)
            for moment, key in ((0, edges[0]), (2, edges[-1])):
                ends = {win.split(v) for v in win.edge_ends(*key)}
                assert ends == fault_events(d, basis, r, c, 1, moment), (
                    (r, c), moment, key)
            assert g.diagonal_of(r, c) is None or len(edges) == 2


def test_edge_erased_twice():
    """Circuit mode, d = 3, basis X: qubit (0, 0) has one plaquette, the
    first-acting (1, 1), so a flag of round t erases its space edges of
    layers t and t + 1. Flagged in layers 0 and 1, the space edge of layer
    1 is taken twice; the second time it finds its cluster flagged and
    changes nothing but the steps and the growth signature."""
    desc = window(layers=3, graph_mode=GRAPH_CIRCUIT)
    flags = [layer({(0, 0)}), layer({(0, 0)}), NO_FLAGS]
    space = slot_of(CODE_DR)
    win = make_window(desc, D_MAX)
    assert win.erased_edges(flags) == [(0, 0, space), (1, 0, space),
                                       (1, 0, space), (2, 0, space)]
    defects = [(2, p_of(1, 1))]
    result = decode(desc, defects, D_MAX, flags)
    once = decode(desc, defects, D_MAX, [layer({(0, 0)}), NO_FLAGS,
                                         layer({(0, 0)})])
    assert result.erased == win.erased_edges(flags)
    assert result.unions == once.unions == []
    assert result.counts.trees == 3
    x = v_of(1, 1, 1)
    assert result.grow_sig == signature(
        [erase_word(1, v_of(0, 1, 1)), erase_word(1, x), erase_word(1, x),
         erase_word(1, v_of(2, 1, 1))])
    assert keys(result) == [(2, 0, space)]
    assert result.data_mask == bit(0, 0)
    check_result(desc, defects, result, D_MAX)


def test_measurement_and_readout_edges_circuit():
    win = make_window(window(layers=2, upper=1, graph_mode=GRAPH_CIRCUIT),
                      D_MAX)
    assert win.erased_edges([layer(), layer((), {p_of(2, 2)})]) == [
        (2, p_of(2, 2), 4)]
    # the closing layer of the readout basis owns nothing above, so a
    # readout flag erases the space edge alone
    desc = descriptor_f(3, BASIS_X, 4, False, False, BASIS_X,
                        graph=GRAPH_CIRCUIT, slab=UNIFORM, flags=FLAGS_ON)
    win = make_window(desc, D_MAX)
    flags = [NO_FLAGS] * 3 + [layer({(0, 1), (1, 1)})]
    assert win.erased_edges(flags) == [(3, p_of(0, 2), 2),
                                       (3, p_of(1, 1), 1)]


# =============================================================================
# Hand-worked windows
# =============================================================================

def test_erased_chain_phenomenological():
    """d = 5, basis X, one closed layer: an error on (1, 1), (1, 2) and
    (1, 3) leaves defects at (1, 1) and (2, 4), each one edge from a side
    boundary and three apart. Flagged, the first pass unites the chain and
    no growth pass runs; zeroed, both defects match their boundaries and
    the logical flips."""
    desc = window(d=5)
    defects = [(0, p_of(1, 1)), (0, p_of(2, 4))]
    flags = [layer({(1, 1), (1, 2), (1, 3)})]
    result = decode(desc, defects, D_MAX, flags)
    assert result.erased == [(0, p_of(1, 1), SLOT_DR),
                             (0, p_of(1, 3), SLOT_DL),
                             (0, p_of(1, 3), SLOT_DR)]
    assert result.counts.passes == 0 and result.frontiers == []
    assert result.unions == [(6, 13), (6, 7), (6, 14)]
    assert result.fuse_check == fold(result.unions)
    assert result.grow_sig == signature([
        erase_word(DIR_DR, 6), erase_word(DIR_DL, 7), erase_word(DIR_DR, 7)])
    assert result.data_mask == data_mask([(1, 1), (1, 2), (1, 3)])
    # start, two loads, one flag word, the first pass's start, three edges
    # of 0, 1 and 1 links, three tree edges at height 1 and the finish
    assert result.steps == (32 + 2 * 2 + 1 + 24 + (2 + 0) + (2 + 2) + (2 + 2)
                            + 3 * (4 + 2 * 1) + 48) == 137
    check_result(desc, defects, result, D_MAX)

    plain = decode(desc, defects, D_MAX, [NO_FLAGS])
    assert plain.erased == [] and plain.counts.passes == 2
    geo = Geometry(5, D_MAX, BASIS_X)
    total = data_mask_raster(geo, plain.data_mask ^ result.data_mask)
    assert sum(total >> (r * 5) & 1 for r in range(5)) % 2 == 1
    check_result(desc, defects, plain, D_MAX)


def test_erased_diagonal_circuit():
    """The BD error of the worked example of the circuit-level graph
    (d = 3, basis X, events at (0, 0, 2) and (1, 1, 1), qubit (0, 1)) with
    a data flag of (0, 1) in round 0, which erases the qubit's DL edge of
    layer 0 and the BD edge owned by (1, 1, 1)."""
    desc = window(layers=3, graph_mode=GRAPH_CIRCUIT)
    defects = [(0, p_of(0, 2)), (1, p_of(1, 1))]
    flags = [layer({(0, 1)}), NO_FLAGS, NO_FLAGS]
    result = decode(desc, defects, D_MAX, flags)
    assert result.erased == [(0, p_of(0, 2), slot_of(CODE_DL)),
                             (1, p_of(1, 1), slot_of(CODE_BD))]
    assert result.unions == [(1, 6), (1, 78)]
    assert result.corrections == [Correction(1, p_of(1, 1), 6, 1)]
    assert result.data_mask == bit(0, 1)
    assert result.grow_sig == signature([erase_word(CODE_DL, 1),
                                         erase_word(CODE_BD, 78)])
    # start, 24 slab words, two loads, three flag words, the first pass's
    # start, two edges of 0 and 1 links, two tree edges at height 1, finish
    assert result.steps == (32 + 24 + 2 * 2 + 3 + 24 + (2 + 0) + (2 + 2)
                            + 2 * (4 + 2 * 1) + 48) == 153
    check_result(desc, defects, result, D_MAX)


@pytest.mark.parametrize("graph_mode", GRAPHS)
@pytest.mark.parametrize("d", (3, 5))
def test_measurement_erasure(graph_mode, d):
    """A flipped, flagged measurement of (1, 1) in window round 1: the time
    edge between layers 1 and 2 is taken by the first pass and corrected,
    and no data qubit is."""
    desc = window(d=d, layers=4, graph_mode=graph_mode)
    defects = [(1, p_of(1, 1)), (2, p_of(1, 1))]
    flags = [NO_FLAGS, layer((), {p_of(1, 1)}), NO_FLAGS, NO_FLAGS]
    result = decode(desc, defects, D_MAX, flags)
    slot = SLOT_TD if graph_mode == 0 else 4
    assert result.erased == [(2, p_of(1, 1), slot)]
    assert keys(result) == [(2, p_of(1, 1), slot)]
    assert result.data_mask == 0 and result.counts.passes == 0
    check_result(desc, defects, result, D_MAX)


@pytest.mark.parametrize("graph_mode", GRAPHS)
def test_erased_edge_to_space_boundary(graph_mode):
    """d = 5, basis X: a lone defect at (2, 2) with (2, 2), (3, 3) and
    (4, 4) flagged, whose DR edges chain to the boundary position (5, 5).
    The first pass flags the cluster, so the chain is corrected without a
    growth pass."""
    desc = window(d=5, graph_mode=graph_mode)
    result = decode(desc, [(0, p_of(2, 2))], D_MAX,
                    [layer({(2, 2), (3, 3), (4, 4)})])
    assert result.counts.passes == 0 and result.overflow == 0
    assert result.data_mask == data_mask([(2, 2), (3, 3), (4, 4)])
    check_result(desc, [(0, p_of(2, 2))], result, D_MAX)


def test_spread_through_flagged_region():
    """A lone defect at (1, 1) of d = 5 with (1, 1) and (2, 2) flagged: the
    erased DR edges (1, 1)-(2, 2)-(3, 3) join one odd cluster, and growth
    spreads through it one edge per pass, appending the far ends without
    fusion entries."""
    desc = window(d=5, weight=4)
    defects = [(0, p_of(1, 1))]
    result = decode(desc, defects, D_MAX, [layer({(1, 1), (2, 2)})])
    a, b, c = v_of(0, 1, 1), v_of(0, 2, 2), v_of(0, 3, 3)
    assert result.frontiers[:3] == [[a], [b, a], [c, b, a]]
    assert not {(a, DIR_DR), (b, DIR_DR)} & set(result.queued)
    assert result.overflow == 0
    check_result(desc, defects, result, D_MAX)


def test_spread_words_exact():
    """The same window stopped before the second growth pass: the growth
    signature is the two erased edges, the pass word, the visit of (1, 1),
    which increments UL, UR and DL and spreads over DR, its spread word
    and the stop word. The first pass takes its edges with 0 and 1 links,
    and the visit is charged the height 1 of its root. At a limit of 210
    the first growth pass fits and the second is one cycle short."""
    desc = window(d=5, weight=4, limit=210)
    defects = [(0, p_of(1, 1))]
    a, b = v_of(0, 1, 1), v_of(0, 2, 2)
    result = decode(desc, defects, D_MAX, [layer({(1, 1), (2, 2)})])
    win = make_window(desc, D_MAX)
    inc = (1 << win.code_bit(1)) | (1 << win.code_bit(2)) | (
        1 << win.code_bit(DIR_DL))
    assert inc == 0b010011
    assert result.grow_sig == signature([
        erase_word(DIR_DR, a), erase_word(DIR_DR, b), 0x80000000,
        win.visit_words(inc, 0, a)[0], spread_word(1 << 5, a),
        0xC0000000 | b])
    visit_max = 2 + COST_LINK * link_max(D_MAX)
    first = 32 + 2 + 1 + 24 + (2 + 0) + (2 + 2)
    assert first + 24 + visit_max + 2 * (4 + 2) + 12 + 48 == 183
    used = first + 24 + (2 + 2 * 1)
    assert used + 24 + visit_max + 2 * (4 + 2) + 12 + 48 == 211
    assert result.overflow == 1 and result.counts.stop == "growth"
    assert result.steps == used + 12 + 2 * (4 + 2) + 48
    assert result.corrections == []
    check_result(desc, defects, result, D_MAX)


# =============================================================================
# Check values, costs and the fixed charge
# =============================================================================

def test_package_flag_costs():
    """The flag step costs of the RTL package are the specification's."""
    assert {name: PKG.get(name) for name in FLAG_COSTS} == FLAG_COSTS


def test_flag_costs_in_specification():
    rows = doc_table("decoder.rst", "Step costs of flags")
    assert {row[0]: int(row[1]) for row in rows} == FLAG_COSTS


def test_signature_words_in_specification():
    rows = doc_table("decoder.rst", "Growth signature words of flags")
    rng = random.Random(7)
    for _ in range(20):
        values = {"code": rng.randrange(1, 16),
                  "spread": rng.randrange(1, 1 << 12),
                  "addr": rng.randrange(34 * VPL)}
        written = [eval(word.replace("addr(x)", "addr"), {}, values)
                   for _, word in rows]
        assert written == [erase_word(values["code"], values["addr"]),
                           spread_word(values["spread"], values["addr"])]


def doc_edge(text, t, r, c):
    """(layer, (i, j)) of 'DR of (t, r, c+1)' or '(r+1, c)' from the table
    of erased edges."""
    inner = text[text.index("(") + 1:text.rindex(")")]
    values = [eval(part, {}, {"t": t, "r": r, "c": c})
              for part in inner.split(",")]
    return values[0] if len(values) == 3 else None, tuple(values[-2:])


@pytest.mark.parametrize("basis", BASES)
def test_erased_edges_in_specification(basis):
    """The table of edges erased by a data flag, for every qubit of d = 5
    whose two positions are plaquettes, against the model's graph."""
    rows = doc_table("decoder.rst",
                     "Edges erased by a data flag of (r, c) in layer t")
    assert len(rows) == 4
    d = 5
    win = make_window(window(basis=basis, d=d, layers=4,
                             graph_mode=GRAPH_CIRCUIT), D_MAX)
    g = win.graph
    codes = {"DR": CODE_DR, "DL": CODE_DL, "AD": 13, "BD": CODE_BD}
    checked = 0
    for r in range(d):
        for c in range(d):
            row = [row for row in rows if row[0] == "XZ"[basis]
                   and row[1] == ("even", "odd")[(r + c) & 1]]
            assert len(row) == 1
            _, _, space, first, later, mid = row[0]
            f = doc_edge(first, 1, r, c)[1]
            g_pos = doc_edge(later, 1, r, c)[1]
            assert g.acting_order(r, c) == (f, g_pos)
            if not (g.is_plaq(*f) and g.is_plaq(*g_pos)):
                continue
            expected = []
            for text in (space, mid):
                layer_t, (i, j) = doc_edge(text, 1, r, c)
                expected.append((layer_t, p_of(i, j),
                                 slot_of(codes[text.split()[0]])))
            assert win.data_flag_edges(1, r, c) == expected, (r, c)
            checked += 1
    assert checked == d * d - 2 * d


def test_worked_example_with_flags():
    """The worked example with flags of the decoding engine reference."""
    desc = window()
    flags = [layer({(1, 1), (2, 1)})]
    assert layer_words(3, D_MAX, BASIS_X, flags[0]) == [0x90]
    result = decode(desc, [(0, 6), (0, 18)], D_MAX, flags)
    assert result.unions == [(6, 13), (6, 18)]
    assert result.data_mask == data_mask([(1, 1), (2, 1)])
    assert (result.steps, result.grow_sig, result.fuse_check,
            result.peel_sig) == (127, 0x2727F1E9, 0x000A0008, 0x0002004D)
    assert signature([0xE0060006, 0xE005000D]) == 0x2727F1E9
    # the lone defect, stopped before its second growth pass (which would
    # need 201 cycles) so that the signature ends with the stop word
    lone = decode(desc.replace(limit=200), [(0, 6)], D_MAX,
                  [layer({(1, 1)})])
    assert lone.frontiers == [[6], [13, 6]] and lone.counts.stop == "growth"
    win = make_window(desc, D_MAX)
    assert win.visit_words(0b010011, 0, 6)[0] == 0x53000006
    assert spread_word(1 << win.code_bit(DIR_DR), 6) == 0xA0200006
    assert lone.grow_sig == signature([0xE0060006, 0x80000000, 0x53000006,
                                       0xA0200006, 0xC000000D])
    assert lone.steps == 32 + 2 + 1 + 24 + 2 + (24 + 2 + 2) + 12 + 6 + 48


def test_flag_costs_named():
    assert FLAG_COSTS == {"CostFlag": 1, "CostErasePass": 24,
                          "CostErase": 2}
    assert not set(FLAG_COSTS) & set(STEP_COSTS)
    assert dispatch_threshold(5, 0, 99, FLAGS_ON) == (
        dispatch_threshold(5) + 99 + 24)


@pytest.mark.parametrize("graph_mode", GRAPHS)
def test_no_flag_set_costs_only_the_charge(graph_mode):
    """Random windows with FLAGS set and no flag decode as with FLAGS
    clear: the same result, check values and visits, with the steps of the
    flag stream and of the first pass's start added."""
    rng = random.Random(11)
    compared = 0
    for _ in range(40):
        d = rng.choice((3, 5, 7))
        n = rng.randint(1, 3 * d)
        desc = window(basis=rng.choice(BASES), d=d, layers=n,
                      lower=rng.randint(0, 1), upper=rng.randint(0, 1),
                      graph_mode=graph_mode, limit=65535)
        geo = Geometry(d, D_MAX, desc.basis)
        defects = sorted({(t, p) for t in range(n) for p in geo.plaq_p
                          if rng.random() < 0.05})
        off = decode(desc.replace(flags=0), defects, D_MAX)
        on = decode(desc, defects, D_MAX, [NO_FLAGS] * n)
        on_none = decode(desc, defects, D_MAX)
        charge = n * flag_words(d) + COST_ERASE_PASS
        for result in (on, on_none):
            assert result.steps == off.steps + charge
            assert keys(result) == keys(off)
            assert (result.grow_sig, result.fuse_check, result.peel_sig) == (
                off.grow_sig, off.fuse_check, off.peel_sig)
            assert result.frontiers == off.frontiers
        compared += 1
    assert compared == 40


def test_flags_ignored_with_flags_clear():
    desc = window(d=5, flags=0)
    defects = [(0, p_of(1, 1)), (0, p_of(2, 4))]
    flagged = decode(desc, defects, D_MAX, [layer({(1, 1), (1, 2)})])
    assert flagged.summary() == decode(desc, defects, D_MAX).summary()
    assert flagged.erased == []


def test_check_values_see_the_first_pass():
    """A flag that changes no correction still changes the growth
    signature, and first-pass unions fold into the fusion checksum ahead
    of growth's."""
    desc = window(d=5, layers=2)
    defects = [(0, p_of(1, 1)), (1, p_of(1, 1))]
    one = decode(desc, defects, D_MAX, [layer((), {p_of(1, 1)}), NO_FLAGS])
    other = decode(desc, defects, D_MAX,
                   [layer({(3, 0)}, {p_of(1, 1)}), NO_FLAGS])
    assert keys(one) == keys(other) == [(1, p_of(1, 1), SLOT_TD)]
    assert one.grow_sig != other.grow_sig
    assert one.unions == [(v_of(0, 1, 1), v_of(1, 1, 1))]
    assert one.fuse_check == fold(one.unions)
    assert one.counts.passes == 0
    plain = decode(desc, defects, D_MAX, [NO_FLAGS, NO_FLAGS])
    assert keys(plain) == keys(one) and plain.counts.passes > 0
    assert plain.grow_sig != one.grow_sig


def test_first_pass_admission():
    """The k-th erased edge is taken only while used + EraseMax + Peel(T +
    1, H + 1) + CostStop + CostFinish fits: a limit one below that of the
    last edge stops the first pass before it and overflows."""
    desc = window(d=5)
    defects = [(0, p_of(1, 1)), (0, p_of(2, 4))]
    flags = [layer({(1, 1), (1, 2), (1, 3)})]
    erase_max = COST_ERASE + 2 * COST_LINK * link_max(D_MAX)
    used = load_cost(desc, defects) + (2 + 0) + (2 + 2)
    need = (used + erase_max + 3 * (COST_TREE + COST_LINK * 2) + 12
            + COST_FINISH)
    fits = decode(desc.replace(limit=need), defects, D_MAX, flags)
    assert fits.overflow == 0 and len(fits.erased) == 3
    short = decode(desc.replace(limit=need - 1), defects, D_MAX, flags)
    assert short.overflow == 1 and short.counts.stop == "flags"
    assert len(short.erased) == 2 and short.counts.passes == 0
    # the stopped edge is not written complete, and the clusters left are
    # the united pair and the lone defect, both odd, so nothing is peeled
    assert short.corrections == []
    assert short.steps == used + 12 + 2 * (COST_TREE + COST_LINK) + \
        COST_FINISH
    assert short.steps <= need - 1
    check_result(desc.replace(limit=need - 1), defects, short, D_MAX)


# =============================================================================
# Windows of an experiment
# =============================================================================

def test_review_e2_measurement_flag_top_of_closed_window():
    """d = 3, C = U = 3: a data error on (0, 0) in round 5 and a flagged
    measurement of (1, 1) in round 5. B_0 spans rounds 3 to 5 and is
    closed above, so it drops the flag, matches the defect to the space
    boundary through (0, 0) and commits that qubit. A_0 and A_1 hold the
    time edge above round 5 and erase it. Every window's corrections
    reproduce its defects and the experiment ends clean."""
    d = 3
    exp = clean_experiment(d, 12)
    inject_data_error(exp, 5, BASIS_X, 0, 0)
    with_flags(exp, measurement={5: {(BASIS_X, 1, 1)}})
    windows, (odd, logical) = decode_experiment(exp, BASIS_X, 3, 3)
    by_name = {w.name: w for w in windows}
    b0 = by_name["B_0X"]
    assert (b0.lo, b0.hi, b0.desc.upper_open) == (3, 5, 0)
    assert b0.flags[2] == layer((), {p_of(1, 1)})
    assert b0.result.erased == []
    assert keys(b0.result) == [(2, p_of(0, 0), SLOT_DR)]
    assert b0.result.data_mask == bit(0, 0)
    assert by_name["A_0X"].result.erased == [(6, p_of(1, 1), SLOT_TD)]
    assert by_name["A_1X"].result.erased == [(3, p_of(1, 1), SLOT_TD)]
    assert (odd, logical) == ([], 0)


def test_review_e2_circuit():
    """The E2 case in circuit mode: the space edge of (0, 0) in layer 5
    faulted and a measurement of (1, 1) flagged in round 5. B_0 drops the
    flag and commits (0, 0)."""
    experiments, layers, flips, flags = circuit_case(
        3, 12, [(5, p_of(0, 0), 1)], {5: layer((), {p_of(1, 1)})})
    trial = experiments.decode(layers, flips, flags)
    by_name = {w.name: w for w in trial.windows}
    b0 = by_name["B_0X"]
    assert (b0.lo, b0.hi, b0.desc.upper_open) == (3, 5, 0)
    assert b0.result.erased == []
    assert keys(b0.result) == [(2, p_of(0, 0), 1)]
    assert by_name["A_0X"].result.erased == [(6, p_of(1, 1), 4)]
    for win in trial.windows:
        check_result(win.desc, win.defects, win.result, D_MAX)
    assert (trial.logical, trial.odd, trial.overflow) == (0, [], 0)


def test_review_e7_mid_round_edge_below_b_window():
    """Design review E7, circuit mode, d = 3, C = U = 3: qubit (0, 0) of
    the X basis flagged in round 2 with an error after CNOT layer 2, which
    lies on its space edge of layer 3. A_0 erases that edge without
    committing it. B_0 commits it, but the flag of round 2 is below its
    stream, so it keeps its weight 2 there, and B_0 still matches the lone
    defect through it."""
    edge = (3, p_of(0, 0), slot_of(CODE_DR))
    experiments, layers, flips, flags = circuit_case(
        3, 12, [edge], {2: layer({(0, 0)})})
    trial = experiments.decode(layers, flips, flags)
    by_name = {w.name: w for w in trial.windows}
    a0, b0 = by_name["A_0X"], by_name["B_0X"]
    assert edge in a0.result.erased
    assert a0.desc.space_hi == 2
    b0_edge = (0,) + edge[1:]
    assert b0.lo == 3 and b0.result.erased == []
    win = make_window(b0.desc, D_MAX)
    weights = [w for _, _, w, _, t, p, slot in win.incident(v_of(0, 1, 1))
               if (t, p, slot) == b0_edge]
    assert weights == [2]
    assert keys(b0.result) == [b0_edge]
    assert b0.result.data_mask == bit(0, 0)
    assert (trial.logical, trial.odd, trial.overflow) == (0, [], 0)


@pytest.mark.parametrize("graph_mode", GRAPHS)
def test_erased_chain_across_a_b_boundary(graph_mode):
    """d = 3, C = U = 3. Phenomenological: flipped, flagged measurements of
    (1, 1) in rounds 2 and 3, whose time edges cross the top commit
    boundary of A_0. Circuit-level: mid-round errors of qubit (0, 1),
    flagged, in rounds 2 and 3, whose BD diagonals cross it. A_0 commits
    the crossing edge and hands its far end to B_0, which closes the chain
    with its own erased edge."""
    d = 3
    p = p_of(1, 1)
    if graph_mode == 0:
        exp = clean_experiment(d, 12)
        for rnd in (2, 3):
            inject_measurement_error(exp, rnd, BASIS_X, 1, 1)
        with_flags(exp, measurement={2: {(BASIS_X, 1, 1)},
                                     3: {(BASIS_X, 1, 1)}})
        windows, (odd, logical) = decode_experiment(exp, BASIS_X, 3, 3)
        by_name = {w.name: w for w in windows}
        a0, b0 = by_name["A_0X"], by_name["B_0X"]
        assert a0.result.cross_hi == 1 << p
        assert b0.desc.art_lo == 1 << p
        assert sorted((c.key(), c.committed)
                      for c in a0.result.corrections) == [
            ((3, p, SLOT_TD), 1), ((4, p, SLOT_TD), 0)]
        assert b0.result.erased == [(1, p, SLOT_TD)]
        assert keys(b0.result) == [(1, p, SLOT_TD)]
        assert (odd, logical) == ([], 0)
        return
    diagonals = [(t, p, slot_of(CODE_BD)) for t in (3, 4)]
    flagged = {2: layer({(0, 1)}), 3: layer({(0, 1)})}
    experiments, layers, flips, flags = circuit_case(d, 12, diagonals,
                                                     flagged)
    g = experiments.noise.graph
    trial = experiments.decode(layers, flips, flags)
    by_name = {w.name: w for w in trial.windows}
    a0, b0 = by_name["A_0X"], by_name["B_0X"]
    assert a0.result.cross_hi == 1 << p
    assert sorted(keys(a0.result)) == [(3, p, 6), (4, p, 6)]
    assert b0.desc.art_lo == 1 << p
    assert keys(b0.result) == [(1, p, 6)]
    assert a0.result.data_mask == b0.result.data_mask == bit(0, 1)
    for win in trial.windows:
        check_result(win.desc, win.defects, win.result, D_MAX)
    assert (trial.logical, trial.odd, trial.overflow) == (0, [], 0)
    assert g.diagonal_of(0, 1) == (1, 1, CODE_BD)


CHAIN = [(1, 1), (1, 2), (1, 3)]


def test_round_zero():
    """Data flags in round 0 of the initialized basis, whose A_0 is closed
    below: the chain of the hand-worked case at layer 0 is decoded exactly,
    and zeroed flags flip the logical."""
    d = 5
    exp = clean_experiment(d, 20)
    for r, c in CHAIN:
        inject_data_error(exp, 0, BASIS_X, r, c)
    with_flags(exp, data={0: set(CHAIN)})
    windows, (odd, logical) = decode_experiment(exp, BASIS_X)
    a0 = [w for w in windows if w.kind == KIND_A and w.k == 0][0]
    assert a0.desc.lower_open == 0
    assert a0.result.erased == [(0, p_of(1, 1), SLOT_DR),
                                (0, p_of(1, 3), SLOT_DL),
                                (0, p_of(1, 3), SLOT_DR)]
    assert a0.result.data_mask == data_mask(CHAIN)
    assert (odd, logical) == ([], 0)
    _, (odd, logical) = decode_experiment(exp, BASIS_X, flags_zeroed=True)
    assert (odd, logical) == ([], 1)


def test_round_zero_circuit():
    """The same chain in circuit mode: the space edges of layer 0 faulted
    and flagged in round 0."""
    chain_keys = [(0, p_of(1, 1), 1), (0, p_of(1, 3), 2), (0, p_of(1, 3), 1)]
    experiments, layers, flips, flags = circuit_case(
        5, 20, chain_keys, {0: layer(set(CHAIN))})
    trial = experiments.decode(layers, flips, flags)
    a0 = [w for w in trial.windows if w.kind == KIND_A and w.k == 0][0]
    assert a0.desc.lower_open == 0
    assert [key for key in a0.result.erased if key[0] == 0] == chain_keys
    assert len(a0.result.erased) == 6
    assert (trial.logical, trial.odd, trial.overflow) == (0, [], 0)
    zero = experiments.decode(layers, flips, zeroed(flags))
    assert (zero.logical, zero.odd) == (1, [])


def test_closing_readout():
    """Readout flags in the closing packet erase the space edges of the
    readout basis's closing layer, the top layer of its F window."""
    d = 5
    exp = clean_experiment(d, 20)
    for r, c in CHAIN:
        inject_data_error(exp, 20, BASIS_X, r, c)
    with_flags(exp, readout=set(CHAIN))
    windows, (odd, logical) = decode_experiment(exp, BASIS_X)
    f = [w for w in windows if w.kind == KIND_F][0]
    top = f.desc.layers - 1
    assert (f.desc.upper_open, f.hi, top) == (0, 20, 5)
    assert f.flags[top] == layer(set(CHAIN))
    assert f.result.erased == [(top, p_of(1, 1), SLOT_DR),
                               (top, p_of(1, 3), SLOT_DL),
                               (top, p_of(1, 3), SLOT_DR)]
    assert (odd, logical) == ([], 0)
    _, (odd, logical) = decode_experiment(exp, BASIS_X, flags_zeroed=True)
    assert (odd, logical) == ([], 1)


def test_closing_readout_circuit():
    """Readout flags in circuit mode: the space edges of the closing layer
    faulted and flagged, and nothing erased above it."""
    chain_keys = [(20, p_of(1, 1), 1), (20, p_of(1, 3), 2),
                  (20, p_of(1, 3), 1)]
    experiments, layers, flips, flags = circuit_case(
        5, 20, chain_keys, {20: layer(set(CHAIN))})
    trial = experiments.decode(layers, flips, flags)
    f = [w for w in trial.windows if w.kind == KIND_F][0]
    top = f.desc.layers - 1
    assert (f.desc.upper_open, f.hi) == (0, 20)
    assert f.result.erased == [(top,) + key[1:] for key in chain_keys]
    assert (trial.logical, trial.odd, trial.overflow) == (0, [], 0)
    zero = experiments.decode(layers, flips, zeroed(flags))
    assert (zero.logical, zero.odd) == (1, [])


@pytest.mark.parametrize("graph_mode", GRAPHS)
@pytest.mark.parametrize("d_max", (11, 17))
def test_fully_flagged_window(graph_mode, d_max):
    """Every flag of an A window at d = D_MAX (review row E1): the first
    pass runs until an edge fails its check, the window overflows on time
    without a growth pass, and its even and flagged clusters are peeled."""
    d = d_max
    slab = uniform_slab(d_max, 2) if graph_mode else ()
    desc = descriptor_a(d, BASIS_Z, 1, d, d, BASIS_X, graph=graph_mode,
                        slab=slab, flags=FLAGS_ON, limit=5000)
    geo = Geometry(d, d_max, BASIS_Z)
    every = layer({(r, c) for r in range(d) for c in range(d)},
                  set(geo.plaq_p))
    flags = [every] * desc.layers
    rng = random.Random(d_max + graph_mode)
    defects = sorted({(t, p) for t in range(desc.layers) for p in geo.plaq_p
                      if rng.random() < 0.01})
    result = decode(desc, defects, d_max, flags)
    win = make_window(desc, d_max)
    assert result.overflow == 1 and result.counts.stop == "flags"
    assert 0 < len(result.erased) < len(win.erased_edges(flags))
    assert result.counts.passes == 0
    assert result.steps <= desc.limit
    assert desc.flag_words() == (99 if d_max == 11 else 357)
    check_result(desc, defects, result, d_max)


def test_review_e4_long_flag_beside_a_lone_defect():
    """d = 5 at the scaled BUDGET of 920: qubit (3, 1) flagged in all 15
    rounds of an A window beside a lone defect at (1, 3) in layer 7, which
    needs four passes to reach the boundary. The flagged region enters
    growth as 15 even clusters that no pass visits, so the frontiers,
    visits and fusion entries are those of the zeroed flags. The region
    still costs its first pass and the peel of its 15 tree edges, and the
    pair of layer 7, which the defect's cluster takes in its last fusion
    pass, raises the largest height from 1 to 2 and adds the links of the
    finds through it."""
    d = 5
    _, _, budget = scaled_rates(d)
    assert budget == 920
    desc = descriptor_a(d, BASIS_X, 1, d, d, BASIS_X, flags=FLAGS_ON,
                        limit=budget)
    assert desc.layers == 15
    defects = [(7, p_of(1, 3))]
    flags = [layer({(3, 1)})] * 15
    result = decode(desc, defects, D_MAX, flags)
    plain = decode(desc, defects, D_MAX, [NO_FLAGS] * 15)
    assert len(result.erased) == 15 and result.overflow == 0
    assert plain.counts.passes == result.counts.passes == 4
    assert result.frontiers == plain.frontiers
    assert (result.counts.visits, result.counts.fuses) == (
        plain.counts.visits, plain.counts.fuses)
    assert keys(result) == keys(plain)
    visited = {v for front in result.frontiers for v in front}
    region = {v_of(t, i, j) for t in range(15) for i, j in ((3, 1), (4, 2))}
    assert not visited & region

    def peel(counts):
        return counts.trees * (COST_TREE + COST_LINK * counts.height)

    assert result.counts.trees == plain.counts.trees + 15
    assert (plain.counts.height, result.counts.height) == (1, 2)
    assert result.steps - plain.steps == (
        15 * COST_ERASE + COST_LINK * (result.counts.links
                                       - plain.counts.links)
        + peel(result.counts) - peel(plain.counts)) == 210
    assert result.steps < budget
    check_result(desc, defects, result, D_MAX)


# =============================================================================
# Noise generators
# =============================================================================

def test_generator_fixed_seed():
    rates = FlagRates(erase=0.05, measure=0.05, leak=0.02)
    one = FlagNoiseGenerator(5, 0.01, rates=rates, seed=9).experiment(12)
    two = FlagNoiseGenerator(5, 0.01, rates=rates, seed=9).experiment(12)
    assert one.packets == two.packets
    other = FlagNoiseGenerator(5, 0.01, rates=rates, seed=10).experiment(12)
    assert other.packets != one.packets
    for packet in one.packets[:-1]:
        assert len(packet) == packet_beats(5, False, FLAGS_ON)
    assert len(one.packets[-1]) == packet_beats(5, True, FLAGS_ON)
    flags = flag_layers(5, one.packets, BASIS_X, D_MAX)
    for rnd in range(12):
        assert flags[BASIS_X][rnd].data == one.data_flags[rnd]
    assert flags[BASIS_X][12].data == one.readout_flags


def test_generator_erasures():
    """Data erasures flag qubits at their rate, and without Pauli noise
    every detection event of a round lies on a plaquette of a qubit flagged
    in that round. About half the flagged qubits change the syndrome."""
    d = 7
    rounds = 300
    exp = FlagNoiseGenerator(d, 0.0, 0.0, rates=FlagRates(erase=0.05),
                             seed=2).experiment(rounds, BASIS_Z, BASIS_Z)
    erased = sum(len(f) for f in exp.data_flags) / (rounds * d * d)
    assert abs(erased - 0.05) < 0.006
    assert not any(exp.measurement_flags)
    layers = detection_layers(d, exp.packets, BASIS_Z, BASIS_Z, D_MAX)
    geo = Geometry(d, D_MAX, BASIS_Z)
    events = 0
    for rnd in range(rounds):
        near = set()
        for r, c in exp.data_flags[rnd]:
            near |= {geo.p(i, j) for i, j in geo.plaquettes
                     if (r, c) in geo.support(i, j)}
        assert set(layers[BASIS_Z][rnd]) <= near, rnd
        events += len(layers[BASIS_Z][rnd])
    assert events > 0


def test_generator_measurement_outcomes():
    """Erased measurements are flagged at their rate and read a fair random
    outcome, and no other measurement is wrong."""
    d = 7
    rounds = 300
    exp = FlagNoiseGenerator(d, 0.0, 0.0, rates=FlagRates(measure=0.08),
                             seed=5).experiment(rounds, BASIS_X, BASIS_X)
    plaqs = all_plaquettes(d)
    lost = sum(len(f) for f in exp.measurement_flags)
    assert abs(lost / (rounds * len(plaqs)) - 0.08) < 0.008
    ones = 0
    for rnd in range(rounds):
        for (i, j), value in exp.syndromes[rnd][BASIS_X].items():
            if (BASIS_X, i, j) in exp.measurement_flags[rnd]:
                ones += value
            else:
                assert value == 0
    flagged_x = sum(1 for f in exp.measurement_flags for plaq in f
                    if plaq[0] == BASIS_X)
    assert abs(ones / flagged_x - 0.5) < 0.06


def test_leakage_runs():
    """A leakage run goes on into each later round with probability 3/4,
    so its mean length is four rounds, and a run in the last round can
    reach the readout."""
    runs = []
    leaks = LeakRuns(1, FlagRates(leak=0.05), np.random.default_rng(4))
    length = 0
    for _ in range(60_000):
        if leaks.step()[0, 0]:
            length += 1
        elif length:
            runs.append(length)
            length = 0
    assert abs(np.mean(runs) - 4.0) < 0.15
    leaks = LeakRuns(3, FlagRates(leak=1.0), np.random.default_rng(1))
    assert leaks.step().all()
    held = leaks.step(closing=True)
    assert 0 < held.sum() < 9
    leaks = LeakRuns(3, FlagRates(leak=1.0), np.random.default_rng(1))
    assert not leaks.step(closing=True).any()


def test_generator_erasure_only_decodes():
    """Erasures and leakage without Pauli noise: decoded with the flags no
    trial fails, and zeroed some do."""
    experiments = FlagExperiments(5, D_MAX, BASIS_X, 20, 0.0,
                                  FlagRates(erase=0.04, measure=0.04,
                                            leak=0.004), seed=6)
    experiments.noise.q = 0.0
    failed = failed_zeroed = 0
    for _ in range(60):
        trial = experiments.trial()
        assert trial.odd == [] and trial.overflow == 0
        failed += trial.logical
        failed_zeroed += trial.logical_zeroed
    assert failed == 0 and failed_zeroed > 0


def test_circuit_generator_faults_on_erased_edges():
    """Circuit-level erasures without Pauli noise fault only erased edges,
    and at most one location of each flagged qubit."""
    noise = CircuitFlagNoise(5, D_MAX, BASIS_Z, 16, {
        name: 0.0 for name in ("space", "space_boundary", "time",
                               "time_boundary", "diagonal",
                               "diagonal_boundary", "hook",
                               "hook_boundary")},
        FlagRates(erase=0.05, measure=0.05, leak=0.01), UNIFORM, seed=3)
    fired_total = 0
    for _ in range(20):
        layers, flips, fired, flags = noise.sample()
        rows = {noise.rows[key] for key in noise.block.erased_edges(flags)}
        assert set(fired.tolist()) <= rows
        fired_total += len(fired)
        assert not flags[-1].measurement
    assert fired_total > 0


# =============================================================================
# Ingest prediction and records
# =============================================================================

def stream(model, packets, xcfg, markers=True, start=0):
    events = []
    cycle = start
    for packet in packets:
        for n, beat in enumerate(packet):
            marker = (n == 0) if markers else None
            events += model.beat(beat, n == len(packet) - 1, cycle,
                                 lambda: xcfg, marker=marker)
            cycle += 1
    return events


def test_stream_with_flag_sections():
    d = 5
    gen = FlagNoiseGenerator(d, 0.01, rates=FlagRates(0.02, 0.02, 0.002),
                             seed=4)
    exp = gen.experiment(40)
    xcfg = XCfg(d=d, c=d, u=d, flags=FLAGS_ON)
    model = StreamModel(D_MAX, flags_decode=True)
    events = stream(model, exp.packets, xcfg)
    kinds = [e.kind for e in events]
    assert kinds[0] == "start" and "abort" not in kinds
    closes = [e.close for e in events if e.kind == "epoch"]
    assert closes[-1].final and not closes[-1].abort
    flagged = 0
    for close in closes:
        prediction = predict_record(close, D_MAX)
        for case in prediction.windows:
            assert case.desc.flags == FLAGS_ON
            assert case.threshold == dispatch_threshold(
                case.desc.entries(case.defects), 0, case.desc.flag_words(),
                FLAGS_ON)
            check_result(case.desc, case.defects, case.result, D_MAX)
            flagged += len(case.result.erased)
    assert flagged > 0


def test_flags_rejected_without_flags_decode():
    d = 3
    exp = with_flags(clean_experiment(d, 6))
    xcfg = XCfg(d=d, c=d, u=d, flags=FLAGS_ON)
    assert not xcfg.valid(D_MAX, flags_decode=False)
    # the package's FlagsDecode is clear until the units decode flags
    assert xcfg.valid(D_MAX) == FLAGS_DECODE
    assert xcfg.valid(D_MAX, flags_decode=True)
    events = stream(StreamModel(D_MAX, flags_decode=False), exp.packets,
                    xcfg)
    assert events[0].kind == "reject"
    assert "start" not in [e.kind for e in events]


def test_header_marker():
    """An unmarked beat where a header is expected is dropped, a run of
    them counting once; a marked beat inside a packet is a length error."""
    d = 11
    exp = with_flags(clean_experiment(d, 4))
    xcfg = XCfg(d=d, c=d, u=d, flags=FLAGS_ON)
    assert len(exp.packets[0]) == 7
    model = StreamModel(D_MAX, flags_decode=True)
    events = stream(model, exp.packets[:2], xcfg)
    assert [e.kind for e in events] == ["start"]
    # a core reset after beat 3 of the next packet: the tail comes
    # unmarked and is one drop, and cannot start an experiment
    model.reset()
    cycle = 100
    tail = exp.packets[2][4:]
    kinds = []
    for n, beat in enumerate(tail):
        kinds += [e.kind for e in model.beat(beat, n == len(tail) - 1,
                                             cycle + n, lambda: xcfg,
                                             marker=False)]
    assert kinds == ["drop"]
    # a marked beat in the payload of a running experiment aborts it, and
    # the beats up to its tlast are dropped
    model = StreamModel(D_MAX, flags_decode=True)
    stream(model, exp.packets[:2], xcfg)
    packet = exp.packets[2]
    events = []
    for n, beat in enumerate(packet):
        events += model.beat(beat, n == len(packet) - 1, 200 + n,
                             lambda: xcfg, marker=n in (0, 3))
    assert [e.kind for e in events] == ["abort", "epoch"]
    assert "marked" in events[0].detail and events[0].cycle == 203
    assert events[1].close.abort and events[1].close.rounds == 2
    # the next header is parsed again, here a gap
    events = stream(model, exp.packets[3:4], xcfg, start=300)
    assert [e.kind for e in events] == ["drop"]


def test_zero_flags_records_match_flags_clear():
    """The same packets with flag sections of zeros and FLAGS set give the
    records of the packets without them, far from the limit."""
    d = 5
    gen = NoiseGenerator(d, 0.01, seed=8)
    exp = gen.experiment(30)
    flagged = [list(p) for p in exp.packets]
    for n in range(len(flagged) - 1):
        flagged[n] += round_section(d)
    flagged[-1] += closing_section(d)
    records = []
    for packets, flags in ((exp.packets, 0), (flagged, FLAGS_ON)):
        xcfg = XCfg(d=d, c=d, u=d, flags=flags, budget=5000)
        model = StreamModel(D_MAX, flags_decode=True)
        events = stream(model, packets, xcfg)
        out = []
        for e in events:
            if e.kind == "epoch":
                pred = predict_record(e.close, D_MAX)
                out.append(([s.data_mask for s in pred.record.sections],
                            [c.result.steps for c in pred.windows],
                            [c.desc.layers for c in pred.windows]))
        records.append(out)
    assert len(records[0]) == len(records[1])
    for (masks0, steps0, n0), (masks1, steps1, _) in zip(*records):
        assert masks0 == masks1
        assert steps1 == [s + n * flag_words(d) + COST_ERASE_PASS
                          for s, n in zip(steps0, n0)]


# =============================================================================
# Decoding sanity with flags
# =============================================================================

def mcnemar_p(only_zeroed, only_flags):
    """One-sided exact p-value that flags fail no less often than zeroed
    flags, from the discordant trials."""
    n = only_zeroed + only_flags
    return sum(math.comb(n, k) for k in range(only_zeroed, n + 1)) / 2 ** n


@pytest.mark.parametrize("graph_mode,trials", [(0, 600),
                                               (GRAPH_CIRCUIT, 1000)])
def test_sanity_flags_below_zeroed(graph_mode, trials):
    """d = 5 at the scaled BUDGET with the flag rates of the decoding sanity
    run with flags (0.5 % erasures of each kind, 0.05 % leakage), beside
    1 % Pauli noise in the phenomenological graph or 0.2 % per edge in the
    circuit-level graph, on fixed seeds, trials of four commit periods in
    X and Z in turn: decoding with the flags fails less often than the
    same syndromes with the flag sections zeroed, at a one-sided McNemar p
    below 0.001."""
    d = 5
    _, _, budget = scaled_rates(d)
    rates = FlagRates(erase=0.005, measure=0.005, leak=0.0005)
    if graph_mode == 0:
        experiments = [FlagExperiments(d, D_MAX, basis, 8 * d, 0.01, rates,
                                       budget=budget, seed=21 + basis)
                       for basis in BASES]
    else:
        experiments = [CircuitFlagExperiments(d, D_MAX, basis, 8 * d, 0.002,
                                              rates, UNIFORM, budget=budget,
                                              seed=31 + basis)
                       for basis in BASES]
    failed = failed_zeroed = only_flags = only_zeroed = 0
    for n in range(trials):
        trial = experiments[n % 2].trial()
        failed += trial.logical
        failed_zeroed += trial.logical_zeroed
        only_flags += trial.logical and not trial.logical_zeroed
        only_zeroed += trial.logical_zeroed and not trial.logical
    assert failed < failed_zeroed
    assert mcnemar_p(only_zeroed, only_flags) < 0.001, (
        failed, failed_zeroed, only_flags, only_zeroed)
