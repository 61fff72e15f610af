# =============================================================================
# test_model_circuit.py : circuit-level graph and noise of the model
# =============================================================================

import random
import re
import sys
from collections import deque
from pathlib import Path

import numpy as np
import pytest

sys.path.insert(0, str(Path(__file__).resolve().parents[1]))

from model.circuit import (  # noqa: E402
    ALL_CODES, CODE_NAMES, CORNER_OFFSET, CORNERS, CNOT_LAYER, OWNED_CODES,
    SENSE, WORD_FIELDS, class_counts, graph, opposite, pattern_of,
    slot_of, step_of)
from model.circuit_noise import CircuitNoise  # noqa: E402
from model.constants import BASIS_X, BASIS_Z  # noqa: E402
from model.geometry import is_plaquette  # noqa: E402

D_MAX = 11
BASES = (BASIS_X, BASIS_Z)
SHAPES = [(layers, lower, upper) for layers in (1, 2, 3)
          for lower in (0, 1) for upper in (0, 1)]
EDGE_CLASSES = ("space", "space_boundary", "time", "time_boundary",
                "diagonal", "diagonal_boundary", "hook", "hook_boundary")
DOC = Path(__file__).resolve().parents[2] / "doc" / "decoder.rst"


def real_vertices(g, layers):
    return [(t, i, j) for t in range(layers) for i, j in g.geo.plaquettes]


def qubit_mask(d, qubits):
    mask = 0
    for r, c in qubits:
        mask ^= 1 << (r * d + c)
    return mask


# =============================================================================
# Independent fault propagation through the CNOT circuit
# =============================================================================

def plaquette_corners(d, i, j):
    """Corner and data qubit of every CNOT of the plaquette at (i, j)."""
    out = []
    for corner in CORNERS:
        di, dj = CORNER_OFFSET[corner]
        r, c = i + di, j + dj
        if 0 <= r < d and 0 <= c < d:
            out.append((corner, (r, c)))
    return out


def reading_layer(d, basis):
    """{qubit: [(plaquette, CNOT layer)]} for the plaquettes of a basis."""
    table = {}
    for i in range(d + 1):
        for j in range(d + 1):
            if not is_plaquette(d, basis, i, j):
                continue
            for corner, qubit in plaquette_corners(d, i, j):
                table.setdefault(qubit, []).append(
                    ((i, j), CNOT_LAYER[basis][corner]))
    return table


def circuit_faults(d, basis, layers, lower_open, upper_open):
    """Every single fault of the circuit seen by one basis in a window:
    (real detection events, data-qubit set). A readout round closes an
    upper-closed window and sees every error present."""
    reads = reading_layer(d, basis)
    other = 1 - basis
    first = -1 if lower_open else 0
    last_full = layers - 1 if upper_open else layers - 2

    def events_of(hits, round_index, readout):
        events = set()
        for qubit, moment in hits:
            for plaq, layer in reads.get(qubit, []):
                seen = round_index if (readout or layer > moment) else (
                    round_index + 1)
                events ^= {(seen, plaq)}
        return frozenset((t, i, j) for t, (i, j) in events
                         if 0 <= t < layers)

    faults = []
    for rnd in range(first, layers):
        readout = rnd > last_full
        qubits = [(r, c) for r in range(d) for c in range(d)]
        moments = (0,) if readout else range(5)
        for qubit in qubits:
            for moment in moments:
                faults.append((events_of([(qubit, moment)], rnd, readout),
                               frozenset([qubit])))
        if readout:
            continue
        for i in range(d + 1):
            for j in range(d + 1):
                if is_plaquette(d, basis, i, j):
                    flips = frozenset((t, i, j) for t in (rnd, rnd + 1)
                                      if 0 <= t < layers)
                    faults.append((flips, frozenset()))
                if is_plaquette(d, other, i, j):
                    cnots = plaquette_corners(d, i, j)
                    for after in (1, 2, 3):
                        hits = [(qubit, CNOT_LAYER[other][corner])
                                for corner, qubit in cnots
                                if CNOT_LAYER[other][corner] > after]
                        faults.append((events_of(hits, rnd, False),
                                       frozenset(q for q, _ in hits)))
    return faults


def stabilizer_basis(d, basis):
    """Row-reduced supports of the plaquettes of the other basis, whose
    errors are the ones the basis sees."""
    rows = []
    for i in range(d + 1):
        for j in range(d + 1):
            if is_plaquette(d, 1 - basis, i, j):
                rows.append(qubit_mask(d, [q for _, q in
                                           plaquette_corners(d, i, j)]))
    return reduce_rows(rows)


def reduce_rows(rows):
    reduced = []
    for row in rows:
        for pivot in reduced:
            row = min(row, row ^ pivot)
        if row:
            reduced.append(row)
            reduced.sort(reverse=True)
    return reduced


def in_span(value, reduced):
    for pivot in reduced:
        value = min(value, value ^ pivot)
    return value == 0


def model_edges_by_ends(g, layers, lower_open, upper_open):
    table = {}
    for edge in g.edges(layers, lower_open, upper_open):
        ends = frozenset(end for end, real in ((edge.owner, edge.owner_real),
                                               (edge.far, edge.far_real))
                         if real)
        table.setdefault(ends, []).append(edge)
    return table


@pytest.mark.parametrize("basis", BASES)
@pytest.mark.parametrize("d", (3, 5))
@pytest.mark.parametrize("shape", [(2, 0, 0), (2, 1, 1), (3, 0, 1),
                                   (1, 1, 0)])
def test_circuit_faults_give_model_edges(basis, d, shape):
    layers, lower_open, upper_open = shape
    g = graph(d, D_MAX, basis)
    by_ends = model_edges_by_ends(g, layers, lower_open, upper_open)
    reduced = stabilizer_basis(d, basis)
    produced = set()
    for events, qubits in circuit_faults(d, basis, layers, lower_open,
                                         upper_open):
        fault_mask = qubit_mask(d, qubits)
        if not events:
            # unseen inside the window: trivial or beyond an open boundary
            continue
        assert len(events) <= 2, (events, qubits)
        candidates = by_ends.get(events, [])
        exact = [edge for edge in candidates
                 if qubit_mask(d, edge.support) == fault_mask]
        assert len(exact) <= 1
        if exact:
            produced.add(exact[0].key())
            continue
        # parallel boundary edges can differ by a weight-2 stabilizer
        match = [edge for edge in candidates
                 if in_span(fault_mask ^ qubit_mask(d, edge.support),
                            reduced)]
        assert match, (sorted(events), sorted(qubits), candidates)
    every = {edge.key() for edges in by_ends.values() for edge in edges}
    assert produced == every, sorted(every - produced)


@pytest.mark.parametrize("d", (3, 5, 7))
def test_circuit_trivial_faults(d):
    """Faults that no plaquette sees leave a stabilizer on the data."""
    for basis in BASES:
        reduced = stabilizer_basis(d, basis)
        for events, qubits in circuit_faults(d, basis, 3, 0, 0):
            if not events:
                assert in_span(qubit_mask(d, qubits), reduced)


def test_cnot_schedule():
    """One CNOT per qubit and layer, and every X and Z pair that shares two
    qubits acts on them in the same order."""
    for d in (3, 5, 7):
        layer_of = {BASIS_X: {}, BASIS_Z: {}}
        for basis in BASES:
            for i in range(d + 1):
                for j in range(d + 1):
                    if not is_plaquette(d, basis, i, j):
                        continue
                    for corner, qubit in plaquette_corners(d, i, j):
                        layer_of[basis][((i, j), qubit)] = (
                            CNOT_LAYER[basis][corner])
        used = set()
        for basis in BASES:
            for (plaq, qubit), layer in layer_of[basis].items():
                assert (qubit, layer) not in used
                used.add((qubit, layer))
        for (xp, qubit), xl in layer_of[BASIS_X].items():
            for (zp, zq), zl in layer_of[BASIS_Z].items():
                if zq != qubit:
                    continue
                shared = [q for (p, q) in layer_of[BASIS_X] if p == xp
                          and (zp, q) in layer_of[BASIS_Z]]
                orders = {layer_of[BASIS_X][(xp, q)]
                          < layer_of[BASIS_Z][(zp, q)] for q in shared}
                assert len(orders) == 1, (xp, zp)
                z_first = zp[0] > xp[0] or zp[1] > xp[1]
                assert orders == {not z_first}, (xp, zp)


# =============================================================================
# Worked example against the specification
# =============================================================================

def doc_tables():
    """Tables of the circuit-level section by title: lists of row texts."""
    import docutils.core
    from docutils import nodes

    text = DOC.read_text()
    tree = docutils.core.publish_doctree(
        text, settings_overrides={"halt_level": 2, "report_level": 5})
    tables = {}
    for table in tree.findall(nodes.table):
        titles = list(table.findall(nodes.title))
        if not titles:
            continue
        rows = []
        for row in table.findall(nodes.row):
            rows.append([entry.astext() for entry in row.findall(nodes.entry)])
        tables[titles[0].astext()] = rows[1:]
    return tables


def numbers(text):
    return [int(value) for value in re.findall(r"-?\d+", text)]


def qubit_list(text):
    values = numbers(text)
    return tuple(sorted(zip(values[0::2], values[1::2])))


def test_worked_example_slab():
    rows = doc_tables()["Slab of d = 3, basis X"]
    g = graph(3, D_MAX, BASIS_X)
    model = []
    for edge in g.edges(2, 0, 1):
        if edge.owner[0] != 1:
            continue
        _, i, j = edge.owner
        ft, fi, fj = edge.far
        place, field = g.weight_field(edge)
        model.append(((i, j), not g.is_plaq(i, j), edge.code,
                      ("t" if ft == 1 else "t-1", fi, fj),
                      not g.is_plaq(fi, fj), edge.kind, edge.support,
                      (field, place)))
    written = []
    for owner, code, far, kind, support, field in rows:
        far_numbers = numbers(far.replace("t-1", "t"))
        field_numbers = numbers(field)
        written.append((tuple(numbers(owner)), "boundary" in owner,
                        numbers(code)[0],
                        ("t-1" if "t-1" in far else "t", *far_numbers),
                        "boundary" in far, kind, qubit_list(support),
                        (field_numbers[0], tuple(field_numbers[1:]))))
    for name_row, entry in zip(rows, written):
        assert name_row[1].split()[0] == CODE_NAMES[entry[2]]
    assert written == model


@pytest.mark.parametrize("title,vertex", [
    ("Incident edges of (1, 2, 2)", (1, 2, 2)),
    ("Incident edges of (1, 0, 2)", (1, 0, 2)),
])
def test_worked_example_incident(title, vertex):
    rows = doc_tables()[title]
    g = graph(3, D_MAX, BASIS_X)
    model = []
    for code, edge in g.incident(*vertex, 2, 0, 1):
        far = g.far_end(*vertex, code, edge)
        owned = CODE_NAMES[code if code & SENSE else opposite(code)]
        model.append((CODE_NAMES[code], code, owned, edge.owner,
                      far, edge.support, g.edge_addr(edge)))
    written = []
    for code, owner, far, support, addr in rows:
        written.append((code.split()[0], numbers(code)[0], owner.split()[0],
                        tuple(numbers(owner)),
                        None if far == "boundary" else tuple(numbers(far)),
                        qubit_list(support), int(addr)))
    assert written == model
    assert g.vertex(*vertex) == {(1, 2, 2): 85, (1, 0, 2): 73}[vertex]


def test_worked_example_counts():
    rows = doc_tables()["Edges owned by one layer, per basis"]
    written = {row[0]: [int(value) for value in row[2:]] for row in rows}
    keys = {"space, both ends plaquettes": ["space"],
            "space, boundary": ["space_boundary"],
            "time": ["time"], "diagonal (AD and BD)": ["diagonal"],
            "hook": ["hook"],
            "all, one slab": ["space", "space_boundary", "time", "diagonal",
                              "hook"],
            "added by one open time boundary": ["time_boundary_per_side"]}
    for basis in BASES:
        for column, d in enumerate((3, 5, 11)):
            counts = class_counts(d, D_MAX, basis)
            for name, parts in keys.items():
                assert written[name][column] == sum(counts.get(part, 0)
                                                    for part in parts), name
    g = graph(3, D_MAX, BASIS_X)
    assert len(g.edges(2, 0, 1)) == 36


@pytest.mark.parametrize("d", (3, 5, 7, 11, 17))
def test_count_formulas(d):
    for basis in BASES:
        counts = class_counts(d, max(d, D_MAX), basis)
        assert counts["space"] == d * d - 2 * d
        assert counts["space_boundary"] == 2 * d
        assert counts["time"] == (d * d - 1) // 2
        assert counts["diagonal"] == d * d - 2 * d
        assert counts["hook"] == (d - 1) ** 2 // 2
        assert "diagonal_boundary" not in counts
        assert "hook_boundary" not in counts


# =============================================================================
# Ownership, codes and degree
# =============================================================================

@pytest.mark.parametrize("d", (3, 5, 7))
@pytest.mark.parametrize("basis", BASES)
def test_every_edge_owned_once(d, basis):
    g = graph(d, D_MAX, basis)
    for layers, lower_open, upper_open in SHAPES:
        edges = g.edges(layers, lower_open, upper_open)
        keys = [edge.key() for edge in edges]
        assert len(keys) == len(set(keys))
        addresses = [g.edge_addr(edge) for edge in edges]
        assert len(addresses) == len(set(addresses))
        seen = {}
        for vertex in real_vertices(g, layers):
            for code, edge in g.incident(*vertex, layers, lower_open,
                                         upper_open):
                seen.setdefault(edge.key(), []).append(vertex)
        assert set(seen) == set(keys)
        for edge in edges:
            ends = [end for end, real in ((edge.owner, edge.owner_real),
                                          (edge.far, edge.far_real)) if real]
            assert ends, edge
            assert sorted(seen[edge.key()]) == sorted(ends)


def test_code_assignment():
    """Low bits name the pattern, bit 3 the owned sense, one owned code per
    pattern, and the opposite code is the reverse step."""
    for basis in BASES:
        patterns = set()
        for code in OWNED_CODES:
            pattern = pattern_of(basis, code)
            bits = (("a" in pattern) | ("b" in pattern) << 1
                    | ("t" in pattern) << 2)
            assert bits == slot_of(code)
            patterns.add(pattern)
            back = step_of(basis, opposite(code))
            assert back == tuple(-value for value in step_of(basis, code))
        assert len(patterns) == len(OWNED_CODES)
    assert sorted(ALL_CODES) == sorted(set(ALL_CODES))
    assert all(0 < code < 16 and code != SENSE for code in ALL_CODES)


@pytest.mark.parametrize("d", (3, 5, 7))
def test_direction_codes_exhaustive(d):
    for basis in BASES:
        g = graph(d, D_MAX, basis)
        for layers, lower_open, upper_open in SHAPES:
            for vertex in real_vertices(g, layers):
                incident = g.incident(*vertex, layers, lower_open,
                                      upper_open)
                codes = [code for code, _ in incident]
                assert all(0 < code < 16 for code in codes)
                assert len(codes) == len(set(codes))
                assert codes == sorted(codes)
                assert len(codes) <= 12
                for code, edge in incident:
                    far = g.far_end(*vertex, code, edge)
                    step = step_of(basis, code)
                    expect = tuple(a + b for a, b in zip(vertex, step))
                    other = edge.far if code & SENSE else edge.owner
                    assert other == expect
                    if far is None:
                        continue
                    back = dict(g.incident(*far, layers, lower_open,
                                           upper_open))
                    assert back[code ^ SENSE] == edge


@pytest.mark.parametrize("seed", range(4))
def test_leaf_code_names_last_edge(seed):
    """Peel random spanning forests by degree and code XOR: every leaf's
    XOR is the code of its one remaining edge."""
    rng = random.Random(seed)
    d = 5
    layers = 3
    g = graph(d, D_MAX, rng.choice(BASES))
    lower_open, upper_open = rng.randint(0, 1), rng.randint(0, 1)
    vertices = real_vertices(g, layers)
    parent = {v: v for v in vertices}

    def find(v):
        while parent[v] != v:
            v = parent[v]
        return v

    edges = [edge for edge in g.edges(layers, lower_open, upper_open)
             if edge.owner_real and edge.far_real]
    rng.shuffle(edges)
    tree = []
    for edge in edges:
        a, b = find(edge.owner), find(edge.far)
        if a != b:
            parent[a] = b
            tree.append(edge)
    degree = {v: 0 for v in vertices}
    dxor = {v: 0 for v in vertices}
    for edge in tree:
        degree[edge.owner] += 1
        dxor[edge.owner] ^= edge.code
        degree[edge.far] += 1
        dxor[edge.far] ^= edge.code ^ SENSE
    remaining = set(edge.key() for edge in tree)
    leaves = [v for v in vertices if degree[v] == 1]
    while leaves:
        u = leaves.pop(rng.randrange(len(leaves)))
        if degree[u] != 1:
            continue
        code = dxor[u]
        edge = dict(g.incident(*u, layers, lower_open, upper_open))[code]
        assert edge.key() in remaining
        remaining.discard(edge.key())
        far = g.far_end(*u, code, edge)
        degree[u] = 0
        dxor[u] = 0
        degree[far] -= 1
        dxor[far] ^= code ^ SENSE
        if degree[far] == 1:
            leaves.append(far)
    assert not remaining


@pytest.mark.parametrize("basis", BASES)
def test_bulk_degree(basis):
    g = graph(7, D_MAX, basis)
    degrees = {}
    for vertex in real_vertices(g, 3):
        incident = g.incident(*vertex, 3, 0, 0)
        degrees[vertex] = len(incident)
        neighbors = [g.far_end(*vertex, code, edge)
                     for code, edge in incident]
        if len(incident) == 12:
            assert None not in neighbors
        if vertex[0] == 1 and all(
                g.is_plaq(vertex[1] + di, vertex[2] + dj)
                for _, di, dj in (step_of(basis, code)
                                  for code in ALL_CODES)):
            assert len(incident) == 12, vertex
    assert max(degrees.values()) == 12
    assert degrees[(1, 3, 4) if basis == BASIS_Z else (1, 4, 4)] == 12


# =============================================================================
# Supports, hooks, weights and the commit rule
# =============================================================================

@pytest.mark.parametrize("d", (3, 5, 7, 11))
def test_hook_on_one_side(d):
    for basis in BASES:
        g = graph(d, D_MAX, basis)
        hooks = [edge for edge in g.edges(3, 1, 1)
                 if edge.kind == "hook"]
        assert hooks
        for edge in hooks:
            first, second = edge.support
            ancillas = [(i, j) for i in range(d + 1) for j in range(d + 1)
                        if is_plaquette(d, 1 - basis, i, j)
                        and {first, second} <= {
                            q for _, q in plaquette_corners(d, i, j)}]
            assert len(ancillas) == 1
            i, j = ancillas[0]
            corners = {q: c for c, q in plaquette_corners(d, i, j)}
            assert len(corners) == 4
            pair = {corners[first], corners[second]}
            if basis == BASIS_X:
                assert pair == {"NE", "SE"}
            else:
                assert pair == {"SW", "SE"}
        # distance is kept when every support lies in one line
        for edge in g.edges(3, 1, 1):
            lines = {q[1] if basis == BASIS_X else q[0]
                     for q in edge.support}
            assert len(lines) <= 1


@pytest.mark.parametrize("d", (3, 5, 7, 11, 17))
def test_slab_word(d):
    d_max = max(d, D_MAX)
    for basis in BASES:
        g = graph(d, d_max, basis)
        used = {}
        for edge in g.edges(3, 1, 1):
            if edge.owner[0] != 1:
                continue
            place, field = g.weight_field(edge)
            assert g.is_plaq(*place)
            assert 0 <= field < WORD_FIELDS and field != 2
            assert (place, field) not in used
            used[(place, field)] = edge
        per_plaquette = {}
        for place, _ in used:
            per_plaquette[place] = per_plaquette.get(place, 0) + 1
        assert max(per_plaquette.values()) <= (6 if basis == BASIS_X else 7)
        # every layer reads the same word fields
        for edge in g.edges(3, 1, 1):
            if edge.within_layer or edge.owner[0] in (0, 3):
                place, field = g.weight_field(edge)
                assert (place, field) in used


def test_slab_weights_read_back():
    rng = random.Random(5)
    for basis in BASES:
        g = graph(7, D_MAX, basis)
        words = {}
        expect = {}
        for edge in g.edges(3, 1, 1):
            if edge.owner[0] != 1:
                continue
            (i, j), field = g.weight_field(edge)
            value = rng.randint(1, 15)
            p = g.geo.p(i, j)
            words[p] = words.get(p, 0) | value << (4 * field)
            expect[(edge.owner[1:], edge.slot)] = value
        for edge in g.edges(3, 1, 1):
            assert g.weight(edge, words) == expect[(edge.owner[1:],
                                                    edge.slot)]
            assert words[g.weight_field(edge)[0][0] * g.geo.half
                         + (g.weight_field(edge)[0][1] >> 1)] < 1 << 36


def test_commit_rule_once():
    """A_k, B_(k-1) and B_k at C = U = 3 commit every edge of the layers
    they share exactly once, and A_k's crossing far ends are the B
    windows' artificial defects."""
    d, period, commit, buffer = 5, 6, 3, 3
    g = graph(d, D_MAX, BASIS_X)
    k = 2
    windows = []
    start = k * period - buffer
    windows.append(("A", start, commit + 2 * buffer,
                    buffer, buffer + commit - 1, buffer, buffer + commit))
    for lo in (k * period - buffer, k * period + commit):
        windows.append(("B", lo, buffer, 0, buffer - 1, 1, buffer - 1))
    committed = {}
    for name, lo, layers, space_lo, space_hi, time_lo, time_hi in windows:
        for edge in g.edges(layers, 1, 1):
            if g.committed(edge, space_lo, space_hi, time_lo, time_hi):
                t, i, j = edge.owner
                key = ((t + lo, i, j), edge.slot)
                committed.setdefault(key, []).append(name)
    everything = g.edges(commit + 2 * buffer, 1, 1)
    for edge in everything:
        t, i, j = edge.owner
        key = ((t + start, i, j), edge.slot)
        assert committed.get(key, []) in ([], ["A"], ["B"]), key
        if buffer < t < buffer + commit or (
                edge.within_layer and buffer <= t < buffer + commit):
            assert committed[key] == ["A"]
        if 0 < t < buffer and not edge.within_layer:
            assert committed[key] == ["B"]
    assert all(len(names) == 1 for names in committed.values())

    # crossing far ends
    upper = [edge for edge in g.edges(9, 1, 1)
             if edge.owner[0] == 6 and not edge.within_layer]
    lower = [edge for edge in g.edges(9, 1, 1)
             if edge.owner[0] == 3 and not edge.within_layer]
    for edge in upper:
        _, hi = g.crossing([edge], 0, 0, 1, 6)
        assert hi == 1 << g.geo.p(*edge.owner[1:])
    for edge in lower:
        lo, _ = g.crossing([edge], 1, 3, 0, 0)
        assert lo == 1 << g.geo.p(*edge.far[1:])
    shared = {}
    for edge in lower:
        shared.setdefault(edge.far[1:], []).append(edge)
    pairs = [edges[:2] for edges in shared.values() if len(edges) >= 2]
    assert pairs
    for pair in pairs:
        assert g.crossing(pair, 1, 3, 0, 0) == (0, 0)


def test_data_mask_commit():
    g = graph(3, D_MAX, BASIS_X)
    edges = {(edge.owner, edge.code): edge for edge in g.edges(2, 0, 1)}
    bd = edges[((1, 1, 1), 14)]
    td = edges[((1, 1, 1), 12)]
    assert g.data_mask([bd, td], 0, 1, 1, 1) == 1 << g.geo.dq_bit(0, 1)
    assert g.data_mask([bd], 0, 1, 0, 0) == 0
    hook = edges[((2, 2, 2), 15)]
    assert g.data_mask([hook], 0, 1, 1, 2) == (
        1 << g.geo.dq_bit(0, 2) | 1 << g.geo.dq_bit(1, 2))


# =============================================================================
# Noise generator and the logical observable
# =============================================================================

def all_classes(value):
    return {name: value for name in EDGE_CLASSES}


@pytest.mark.parametrize("d", (3, 5))
@pytest.mark.parametrize("basis", BASES)
def test_single_faults(d, basis):
    noise = CircuitNoise(d, D_MAX, basis, 3, all_classes(0.0), 1, 1)
    g = noise.graph
    for row, edge in enumerate(noise.edges):
        fired = np.zeros(len(noise.edges), dtype=bool)
        fired[row] = True
        layers, flips = noise.apply(fired)
        events = {(t, p) for t, layer in enumerate(layers) for p in layer}
        expect = {(end[0], g.geo.p(*end[1:]))
                  for end, real in ((edge.owner, edge.owner_real),
                                    (edge.far, edge.far_real)) if real}
        assert events == expect
        assert len(events) == (1 if edge.boundary else 2)
        assert {(r, c) for r, c in zip(*np.nonzero(flips))} == set(
            edge.support)


def test_noise_rates_and_seed():
    probabilities = {"space": 0.02, "space_boundary": 0.03, "time": 0.05,
                     "time_boundary": 0.07, "diagonal": 0.11,
                     "diagonal_boundary": 0.13, "hook": 0.17,
                     "hook_boundary": 0.19}
    first = CircuitNoise(5, D_MAX, BASIS_Z, 6, probabilities, 1, 1, seed=7)
    second = CircuitNoise(5, D_MAX, BASIS_Z, 6, probabilities, 1, 1, seed=7)
    a, b = first.sample(), second.sample()
    assert a[0] == b[0] and np.array_equal(a[1], b[1])
    fired = {name: [0, 0] for name in probabilities}
    for _ in range(400):
        _, _, rows = first.sample()
        hit = set(rows.tolist())
        for row, edge in enumerate(first.edges):
            fired[edge.edge_class][0] += row in hit
            fired[edge.edge_class][1] += 1
    for name, (count, total) in fired.items():
        rate = probabilities[name]
        sigma = (rate * (1 - rate) / total) ** 0.5
        assert abs(count / total - rate) < 5 * sigma, name


def adjacency(g, layers):
    table = {}
    for edge in g.edges(layers, 0, 0):
        if edge.owner_real and edge.far_real:
            table.setdefault(edge.owner, []).append((edge.far, edge))
            table.setdefault(edge.far, []).append((edge.owner, edge))
    return table


def side_edges(g, layers, side):
    """Space boundary edges to the boundary positions of one side."""
    out = []
    last = g.d
    for edge in g.edges(layers, 0, 0):
        if not edge.within_layer or not edge.boundary:
            continue
        outer = edge.far if edge.owner_real else edge.owner
        inner = edge.owner if edge.owner_real else edge.far
        coordinate = outer[2] if g.basis == BASIS_X else outer[1]
        if coordinate == (0 if side == 0 else last):
            out.append((inner, edge))
    return out


def path_support(rng, table, start, goals):
    """Support XOR of a random-order breadth-first path to any goal."""
    previous = {start: None}
    queue = deque([start])
    while queue:
        vertex = queue.popleft()
        if vertex in goals:
            break
        neighbors = list(table.get(vertex, []))
        rng.shuffle(neighbors)
        for far, edge in neighbors:
            if far not in previous:
                previous[far] = (vertex, edge)
                queue.append(far)
    support = set()
    while previous[vertex] is not None:
        vertex, edge = previous[vertex]
        support ^= set(edge.support)
    return support


def syndrome(g, support):
    out = set()
    for r, c in support:
        for i, j in g.geo.plaquettes:
            if (r, c) in g.geo.support(i, j):
                out ^= {(i, j)}
    return out


def logical_parity(g, support):
    return len(set(support) & set(g.geo.logical)) & 1


@pytest.mark.parametrize("basis", BASES)
@pytest.mark.parametrize("seed", range(3))
def test_logical_chains(basis, seed):
    rng = random.Random(seed)
    d, layers = 5, 4
    g = graph(d, D_MAX, basis)
    table = adjacency(g, layers)
    left, right = side_edges(g, layers, 0), side_edges(g, layers, 1)
    for _ in range(20):
        start, first = rng.choice(left)
        end, last = rng.choice(right)
        across = path_support(rng, table, start, {end})
        across ^= set(first.support) ^ set(last.support)
        assert not syndrome(g, across)
        assert logical_parity(g, across) == 1
        end, last = rng.choice(left)
        back = path_support(rng, table, start, {end})
        back ^= set(first.support) ^ set(last.support)
        assert not syndrome(g, back)
        assert logical_parity(g, back) == 0


@pytest.mark.parametrize("basis", BASES)
@pytest.mark.parametrize("seed", range(3))
def test_closed_loops(basis, seed):
    rng = random.Random(seed)
    d, layers = 5, 4
    g = graph(d, D_MAX, basis)
    table = adjacency(g, layers)
    vertices = sorted(table)
    for _ in range(40):
        start = rng.choice(vertices)
        vertex = start
        support = set()
        for _ in range(rng.randint(1, 12)):
            vertex, edge = rng.choice(table[vertex])
            support ^= set(edge.support)
        support ^= path_support(rng, table, vertex, {start})
        assert not syndrome(g, support)
        assert logical_parity(g, support) == 0
    # every triangle of the bulk
    for vertex in vertices:
        for far, edge in table[vertex]:
            for third, second in table[far]:
                for back, closing in table[third]:
                    if back == vertex:
                        loop = (set(edge.support) ^ set(second.support)
                                ^ set(closing.support))
                        assert not syndrome(g, loop)
                        assert logical_parity(g, loop) == 0
