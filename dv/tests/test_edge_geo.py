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
from model.constants import (BASIS_X, BASIS_Z, DIR_DL, DIR_DR,  # noqa: E402
                             DIR_TD, DIR_TU, DIR_UL, DIR_UR, SLOT_DL,
                             SLOT_DR, SLOT_TD)
from model.unionfind import Descriptor, Window  # noqa: E402

D_MAX = int(os.environ.get("SBQ_DMAX", "5"))

# phenomenological directions and slots of the model by four-bit code
PHEN_DIRECTION = {1: DIR_UL, 2: DIR_UR, 4: DIR_TU, 9: DIR_DR, 10: DIR_DL,
                  12: DIR_TD}
PHEN_SLOT = {SLOT_DR: 1, SLOT_DL: 2, SLOT_TD: 4}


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
        return out


def circuit_edges(g, t, i, j, layers, lower, upper):
    """{code: edge fields} of a vertex in the circuit-level graph."""
    out = {}
    for code, edge in g.incident(t, i, j, layers, lower, upper):
        far = g.far_end(t, i, j, code, edge)
        ot, oi, oj = edge.owner
        out[code] = {
            "far": None if far is None else (far[0], far[1], far[2] >> 1),
            "owner": (ot, oi, oj >> 1),
            "slot": edge.slot,
            "inter": int(not edge.within_layer),
            "data": sorted(edge.support),
        }
    return out


def phen_edges(window, t, i, j):
    """{code: edge fields} of a vertex in the phenomenological graph of the
    model's decoder."""
    geo = window.geo
    by_direction = {entry[0]: entry
                    for entry in window.incident(geo.vertex(t, i, j))}
    out = {}
    for code, direction in PHEN_DIRECTION.items():
        entry = by_direction.get(direction)
        if entry is None:
            continue
        _, _, _, far, owner_t, owner_p, slot = entry
        far_t, far_i, far_j = (None, None, None) if far is None \
            else window.split(far)
        owner_i, owner_j = geo.ij(owner_p)
        out[code] = {
            "far": None if far is None else (far_t, far_i, far_j >> 1),
            "owner": (owner_t, owner_i, owner_j >> 1),
            "slot": PHEN_SLOT[slot],
            "inter": int(slot == SLOT_TD),
            "data": sorted(window.support(owner_t, owner_p, slot)),
        }
    return out


def phen_window(d, basis, layers, lower, upper):
    desc = Descriptor(basis=basis, d=d, layers=layers, lower_open=lower,
                      upper_open=upper, space_lo=0, space_hi=layers - 1,
                      time_lo=0, time_hi=layers)
    return Window(desc, D_MAX)


@cocotb.test()
async def test_codes_against_model(dut):
    """Every code of every real vertex of the swept windows, both bases and
    both modes: existence, far end, owner, slot, class and data qubits, the
    circuit-level mode against the model's circuit-level graph and the
    phenomenological mode against the graph of the model's decoder."""
    bench = Bench(dut)
    failures = []
    for d, layers, lower, upper in window_shapes():
        for basis in (BASIS_X, BASIS_Z):
            g = graph(d, D_MAX, basis)
            window = phen_window(d, basis, layers, lower, upper)
            dut.d_i.value = d
            dut.basis_i.value = basis
            dut.layers_i.value = layers
            dut.lower_open_i.value = lower
            dut.upper_open_i.value = upper
            for t in range(layers):
                for i, j in g.geo.plaquettes:
                    incident = (phen_edges(window, t, i, j),
                                circuit_edges(g, t, i, j, layers, lower,
                                              upper))
                    for circuit in (0, 1):
                        for code in range(16):
                            seen = await bench.probe(circuit, (t, i, j >> 1),
                                                     code)
                            bench.checked += 1
                            problems = compare(incident[circuit].get(code),
                                               seen)
                            if problems:
                                failures.append(
                                    f"d={d} basis={basis} layers={layers} "
                                    f"open={lower}{upper} vertex={(t, i, j)} "
                                    f"code={code} circuit={circuit}: "
                                    + "; ".join(problems))
    dut._log.info(f"{bench.checked} probes, {len(failures)} failing")
    assert not failures, "\n".join(failures[:20])


def compare(edge, seen):
    if seen["exists"] != int(edge is not None):
        return [f"exists {seen['exists']}, model {int(edge is not None)}"]
    if edge is None:
        return []
    problems = []
    far = edge["far"]
    if seen["far_boundary"] != int(far is None):
        problems.append(f"far boundary {seen['far_boundary']}, "
                        f"model {int(far is None)}")
    if far is not None and seen["far"] != far:
        problems.append(f"far {seen['far']}, model {far}")
    for field in ("owner", "slot", "inter", "data"):
        if seen[field] != edge[field]:
            problems.append(f"{field} {seen[field]}, model {edge[field]}")
    return problems


# =============================================================================
# pytest entry points, one per build
# =============================================================================

SOURCES = [
    str(sbq_runner.RTL / "sbq_pkg.sv"),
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
