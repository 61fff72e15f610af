# =============================================================================
# test_edge_geo.py : edge geometry by four-bit code against the graph model
# =============================================================================

import os
import sys
from pathlib import Path

import cocotb
import pytest
from cocotb.triggers import Timer

import sbq_runner

sys.path.insert(0, str(Path(__file__).resolve().parents[1]))

from model.circuit import graph  # noqa: E402
from model.constants import BASIS_X, BASIS_Z  # noqa: E402

D_MAX = int(os.environ.get("SBQ_DMAX", "5"))

# codes that the phenomenological graph shares with the circuit-level one
PHEN_CODES = (1, 2, 4, 9, 10, 12)


def window_shapes():
    """(d, layers, lower_open, upper_open) of the windows to sweep."""
    if D_MAX <= 5:
        return [(d, layers, lower, upper)
                for d in (3, 5) if d <= D_MAX
                for layers in (1, 2, 3)
                for lower in (0, 1) for upper in (0, 1)]
    return [(D_MAX, 2, 1, 1), (D_MAX, 3, 0, 0), (3, 2, 0, 1)]


class Bench:
    def __init__(self, dut):
        self.dut = dut
        self.checked = 0

    # vertex fields as the package sizes them
    ROW_W = D_MAX.bit_length()
    COL_W = max(1, ((D_MAX + 1) // 2 - 1).bit_length())

    def pack(self, t, i, jh):
        return (t << (self.ROW_W + self.COL_W)) | (i << self.COL_W) | jh

    def unpack(self, value):
        return (value >> (self.ROW_W + self.COL_W),
                (value >> self.COL_W) & ((1 << self.ROW_W) - 1),
                value & ((1 << self.COL_W) - 1))

    async def probe(self, circuit, vertex, code):
        dut = self.dut
        t, i, jh = vertex
        dut.circuit_i.value = circuit
        dut.vtx_i.value = self.pack(t, i, jh)
        dut.code_i.value = code
        dut.dir_i.value = code if code in PHEN_CODES else 0
        await Timer(1, "ns")
        out = {
            "exists": int(dut.exists_o.value),
            "far": self.unpack(int(dut.far_o.value)),
            "far_boundary": int(dut.far_boundary_o.value),
            "owner": self.unpack(int(dut.owner_o.value)),
            "slot": int(dut.slot_o.value),
            "inter": int(dut.inter_o.value),
        }
        valid = int(dut.data_valid_o.value)
        rows = int(dut.data_r_o.value)
        cols = int(dut.data_c_o.value)
        out["data"] = sorted(((rows >> (5 * k)) & 31, (cols >> (5 * k)) & 31)
                             for k in range(2) if (valid >> k) & 1)
        out["nbr"] = (int(dut.nbr_exists_o.value),
                      self.unpack(int(dut.nbr_far_o.value)),
                      int(dut.nbr_far_boundary_o.value),
                      self.unpack(int(dut.nbr_owner_o.value)))
        return out


def expected_edges(g, t, i, j, layers, lower, upper):
    return {code: edge for code, edge in
            g.incident(t, i, j, layers, lower, upper)}


@cocotb.test()
async def test_codes_against_model(dut):
    """Every code of every real vertex of the swept windows, both bases and
    both modes: existence, far end, owner, slot, class and data qubits."""
    bench = Bench(dut)
    failures = []
    for d, layers, lower, upper in window_shapes():
        for basis in (BASIS_X, BASIS_Z):
            g = graph(d, D_MAX, basis)
            dut.d_i.value = d
            dut.basis_i.value = basis
            dut.layers_i.value = layers
            dut.lower_open_i.value = lower
            dut.upper_open_i.value = upper
            for t in range(layers):
                for i, j in g.geo.plaquettes:
                    incident = expected_edges(g, t, i, j, layers, lower,
                                              upper)
                    for circuit in (0, 1):
                        for code in range(16):
                            seen = await bench.probe(circuit, (t, i, j >> 1),
                                                     code)
                            bench.checked += 1
                            edge = incident.get(code)
                            if not circuit and code not in PHEN_CODES:
                                edge = None
                            problems = compare(g, (t, i, j), code, edge,
                                               seen, circuit)
                            if problems:
                                failures.append(
                                    f"d={d} basis={basis} layers={layers} "
                                    f"open={lower}{upper} vertex={(t, i, j)} "
                                    f"code={code} circuit={circuit}: "
                                    + "; ".join(problems))
    dut._log.info(f"{bench.checked} probes, {len(failures)} failing")
    assert not failures, "\n".join(failures[:20])


def compare(g, vertex, code, edge, seen, circuit):
    problems = []
    if seen["exists"] != int(edge is not None):
        return [f"exists {seen['exists']}, model {int(edge is not None)}"]
    if edge is None:
        if not circuit and code in PHEN_CODES and seen["nbr"][0]:
            problems.append("absent, but the neighbour unit has the edge")
        return problems
    t, i, j = vertex
    far = g.far_end(t, i, j, code, edge)
    if seen["far_boundary"] != int(far is None):
        problems.append(f"far boundary {seen['far_boundary']}, "
                        f"model {int(far is None)}")
    if far is not None and seen["far"] != (far[0], far[1], far[2] >> 1):
        problems.append(f"far {seen['far']}, model {far}")
    ot, oi, oj = edge.owner
    if seen["owner"] != (ot, oi, oj >> 1):
        problems.append(f"owner {seen['owner']}, model {edge.owner}")
    if seen["slot"] != edge.slot:
        problems.append(f"slot {seen['slot']}, model {edge.slot}")
    if seen["inter"] != int(not edge.within_layer):
        problems.append(f"inter {seen['inter']}, model "
                        f"{int(not edge.within_layer)}")
    if seen["data"] != sorted(edge.support):
        problems.append(f"data {seen['data']}, model {sorted(edge.support)}")
    if not circuit:
        nbr_exists, nbr_far, nbr_boundary, nbr_owner = seen["nbr"]
        if (nbr_exists, nbr_boundary) != (1, seen["far_boundary"]) or \
                (far is not None and nbr_far != seen["far"]) or \
                nbr_owner != seen["owner"]:
            problems.append(f"neighbour unit {seen['nbr']}")
    return problems


# =============================================================================
# pytest entry points, one per build
# =============================================================================

SOURCES = [
    str(sbq_runner.RTL / "sbq_pkg.sv"),
    str(sbq_runner.RTL / "sbq_nbr.sv"),
    str(sbq_runner.RTL / "sbq_edge_geo.sv"),
    str(sbq_runner.TB / "sbq_edge_geo_tb.sv"),
]


@pytest.mark.parametrize("d_max", [5, 11])
def test_edge_geo(d_max):
    sbq_runner.run(
        toplevel="sbq_edge_geo_tb",
        sources=SOURCES,
        test_module="test_edge_geo",
        build_name=f"edge_geo_d{d_max}",
        parameters={"DMax": d_max, "NumEngines": 4},
        extra_env={"SBQ_DMAX": str(d_max)},
    )
