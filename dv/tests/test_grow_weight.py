# =============================================================================
# test_grow_weight.py : slab weight store against the graph model's weights
# =============================================================================

import os
import random
import sys
from pathlib import Path

import cocotb
import pytest
from cocotb.clock import Clock
from cocotb.triggers import ClockCycles, FallingEdge, ReadOnly, RisingEdge

import sbq_runner

sys.path.insert(0, str(Path(__file__).resolve().parents[1]))

from model.circuit import ALL_CODES, FIELD_W, WORD_FIELDS, graph  # noqa: E402
from model.constants import BASIS_X, BASIS_Z  # noqa: E402

D_MAX = int(os.environ.get("SBQ_DMAX", "5"))
SEED = int(os.environ.get("SBQ_SEED", "1"))
ROW_W = D_MAX.bit_length()
COL_W = max(1, ((D_MAX + 1) // 2 - 1).bit_length())
HALF = (D_MAX + 1) // 2

# lane of each code, ascending code order
LANE = {code: lane for lane, code in enumerate(ALL_CODES)}


def plaq_bits(i, jh):
    return (i << COL_W) | jh


def slab_rows(d):
    """Plaquette indices of a slab at run-time d: every half-column of the
    rows 0 to d."""
    return [(i, jh) for i in range(d + 1) for jh in range(HALF)]


def random_word(rng):
    return sum(rng.randint(1, 15) << (FIELD_W * field)
               for field in range(WORD_FIELDS))


async def load_slab(dut, d, words):
    for i, jh in slab_rows(d):
        await FallingEdge(dut.clk_i)
        dut.slab_valid_i.value = 1
        dut.slab_plaq_i.value = plaq_bits(i, jh)
        dut.slab_word_i.value = words[i * HALF + jh]
    await FallingEdge(dut.clk_i)
    dut.slab_valid_i.value = 0


async def visit(dut, i, jh):
    """Weights of one visit, read in two cycles as growth reads them."""
    dut.read_first_i.value = 1
    dut.read_plaq_i.value = plaq_bits(i, jh)
    await FallingEdge(dut.clk_i)
    dut.read_first_i.value = 0
    dut.read_second_i.value = 1
    await FallingEdge(dut.clk_i)
    dut.read_second_i.value = 0
    await RisingEdge(dut.clk_i)
    await ReadOnly()
    assert int(dut.weight_valid_o.value) == 1, "no weights two cycles on"
    value = int(dut.weight_o.value)
    await FallingEdge(dut.clk_i)
    return [(value >> (FIELD_W * lane)) & 0xF for lane in range(12)]


@cocotb.test()
async def test_slab_weights(dut):
    """Random slabs at every distance of the build and both bases: the
    weight of every incident edge of every plaquette in the bulk layer of
    a window open at both ends equals the model's."""
    rng = random.Random(SEED)
    cocotb.start_soon(Clock(dut.clk_i, 2, "ns").start())
    for name in ("slab_valid_i", "read_first_i", "read_second_i"):
        getattr(dut, name).value = 0
    dut.rst_ni.value = 0
    await ClockCycles(dut.clk_i, 3)
    dut.rst_ni.value = 1
    checked = 0
    failures = []
    distances = [d for d in (3, 5, 7, 11, 17) if d <= D_MAX]
    for d in distances:
        for basis in (BASIS_X, BASIS_Z):
            g = graph(d, D_MAX, basis)
            words = {i * HALF + jh: random_word(rng)
                     for i, jh in slab_rows(d)}
            dut.d_i.value = d
            dut.basis_i.value = basis
            await load_slab(dut, d, words)
            for i, j in g.geo.plaquettes:
                seen = await visit(dut, i, j >> 1)
                for code, edge in g.incident(1, i, j, 3, True, True):
                    checked += 1
                    expected = g.weight(edge, words)
                    if seen[LANE[code]] != expected:
                        failures.append(
                            f"d={d} basis={basis} ({i}, {j}) code {code}: "
                            f"{seen[LANE[code]]}, model {expected}")
    dut._log.info(f"{checked} edge weights, {len(failures)} failing")
    assert checked, "no edge checked"
    assert not failures, "\n".join(failures[:20])


# =============================================================================
# pytest entry points, one per build
# =============================================================================

SOURCES = [
    str(sbq_runner.RTL / "sbq_pkg.sv"),
    str(sbq_runner.RTL / "sbq_ram_1r1w.sv"),
    str(sbq_runner.RTL / "sbq_grow_weight.sv"),
    str(sbq_runner.TB / "sbq_grow_weight_tb.sv"),
]


@pytest.mark.parametrize("d_max", [3, 11, 17])
def test_grow_weight(d_max):
    sbq_runner.run(
        toplevel="sbq_grow_weight_tb",
        sources=SOURCES,
        test_module="test_grow_weight",
        build_name=f"grow_weight_d{d_max}",
        parameters={"DMax": d_max, "NumEngines": 4},
        extra_env={"SBQ_DMAX": str(d_max)},
    )
