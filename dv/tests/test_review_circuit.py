# =============================================================================
# test_review_circuit.py : review checks of the circuit-level feature
# =============================================================================

import re
import sys
from pathlib import Path

import cocotb
import pytest
from cocotb.triggers import ReadOnly, RisingEdge

sys.path.insert(0, str(Path(__file__).resolve().parents[1]))

from model.constants import PKG, Cfg  # noqa: E402
from sbq_top_build import TopBuilds  # noqa: E402
from test_top_circuit import (  # noqa: E402
    DENSE_RATE, circuit_cfg, circuit_experiment, clear_sticky, expect,
    experiments_decoded, load_slabs, new_bench, packets, program,
    random_slab, scaled_rates)

RTL = Path(__file__).resolve().parents[2] / "rtl"

D_MAX_BUILDS = (3, 5, 7, 11, 17)
FIELDS = 9
WEIGHT_BITS = 4
BANKS = 2
STORE_BANKS = 4


def clog2(value):
    return max(1, (value - 1).bit_length())


# ----------------------------------------------------------------------------
# Table and store sizes
# ----------------------------------------------------------------------------

# Figures of the specification: table bits per basis (two banks) and weight
# store bits per engine, in bits.
TABLE_BITS = {11: 5_200, 17: 11_700}
STORE_BITS = {11: 2_592, 17: 6_480}


@pytest.mark.parametrize("d_max", sorted(TABLE_BITS))
def test_table_bits(d_max):
    cfg = Cfg(d_max)
    bits = BANKS * cfg.VPL * FIELDS * WEIGHT_BITS
    assert abs(bits - TABLE_BITS[d_max]) <= 50, bits


@pytest.mark.parametrize("d_max", sorted(STORE_BITS))
def test_store_bits(d_max):
    cfg = Cfg(d_max)
    quarter = (cfg.HALF + 1) // 2
    bits = STORE_BANKS * cfg.HALF * quarter * FIELDS * WEIGHT_BITS
    assert bits == STORE_BITS[d_max]


# ----------------------------------------------------------------------------
# Widths
# ----------------------------------------------------------------------------

@pytest.mark.parametrize("d_max", D_MAX_BUILDS)
def test_slab_fits_one_bank(d_max):
    cfg = Cfg(d_max)
    assert (d_max + 1) * cfg.HALF == cfg.VPL


@pytest.mark.parametrize("d_max", D_MAX_BUILDS)
def test_slot_field_width(d_max):
    assert Cfg(d_max).VPL - 1 < 2 ** PKG["WtSlotW"]


def test_count_width():
    # at most REL_ENTRIES ended experiments and one running one
    assert Cfg(11).REL_ENTRIES + 1 < 2 ** PKG["WtCountW"]


def test_word_width():
    assert PKG["WtWordW"] == FIELDS * WEIGHT_BITS


@pytest.mark.parametrize("d_max", D_MAX_BUILDS)
def test_engine_slab_count_width(d_max):
    cfg = Cfg(d_max)
    slab_max = (d_max + 1) * cfg.HALF
    assert slab_max < 2 ** clog2(slab_max + 1)


# ----------------------------------------------------------------------------
# Read wait bound
# ----------------------------------------------------------------------------

# A read set up in the first cycle of a dispatch burst is issued after the
# burst and completes two cycles later, one wait state per burst cycle plus
# one. The next burst of the basis starts at least three cycles after the
# last read of the one before, so a read never meets two bursts.
READ_WAITS = {11: 73, 17: 163}


@pytest.mark.parametrize("d_max", sorted(READ_WAITS))
def test_read_wait_bound(d_max):
    setup = 0
    issue = setup + Cfg(d_max).VPL
    complete = issue + 2
    waits = complete - (setup + 1)
    assert waits == READ_WAITS[d_max]


def test_slab_stream_gap():
    text = (RTL / "sbq_slab_feed.sv").read_text()
    assert re.search(r"if \(out_valid_q && out_last_q\) busy_q <= 1'b0;", text)
    assert re.search(r"assign ready_o\s*=\s*!busy_q;", text)


# ----------------------------------------------------------------------------
# Known-issue lists against the build
# ----------------------------------------------------------------------------

def circuit_decode():
    text = (RTL / "sbq_pkg.sv").read_text()
    return re.search(r"localparam\s+bit\s+CircuitDecode\s*=\s*1'b1", text) \
        is not None


def test_circuit_known_issues_match_build():
    import test_top_circuit
    stale = [name for name, why in test_top_circuit.KNOWN_ISSUES.items()
             if "rejects a circuit-level round 0" in why]
    assert not (circuit_decode() and stale), stale


# ----------------------------------------------------------------------------
# Issue stage against the slab streams, top level
# ----------------------------------------------------------------------------

ISSUE_FIRE = 2


async def count_held_behind(dut, tally):
    """Cycles in which the issue stage waits for the port of its basis while
    that port's slab stream runs, and a ready window of the other basis,
    whose own port is free, waits behind it."""
    issue = dut.u_scheduler.u_issue
    sched = dut.u_scheduler
    while True:
        await RisingEdge(dut.clk_i)
        await ReadOnly()
        try:
            if int(issue.issue_state_q.value) != ISSUE_FIRE or \
                    not int(issue.issue_ok.value):
                continue
            basis = int(issue.issue_basis.value)
            free = int(issue.rd_free.value)
            slab = int(dut.slab_ready.value)
        except ValueError:
            continue
        if (free >> basis) & 1 or (slab >> basis) & 1:
            continue
        tally["stalled"] += 1
        other = 1 - basis
        ready = int(sched.ready_mask.value)
        basis_z = int(sched.pick_basis_z.value)
        waiting = ready & (basis_z if other else ~basis_z)
        if waiting and (free >> other) & 1:
            tally["held"] += 1


@cocotb.test()
async def test_issue_holds_other_basis(dut):
    """Dense circuit-level traffic at d = 5 on four engines. A window whose
    own round-buffer port and slab stream are free should not wait while
    the issue stage holds a window of the other basis for a port that a
    slab stream occupies."""
    bench = await new_bench(dut, "test_issue_holds_other_basis", 7)
    d = 5
    slabs = (random_slab(bench.rng, 1, 3), random_slab(bench.rng, 1, 3))
    await load_slabs(bench, 0, slabs)
    await clear_sticky(bench)
    xcfg = circuit_cfg(d, 0)
    tally = {"stalled": 0, "held": 0}
    cocotb.start_soon(count_held_behind(dut, tally))
    await program(bench, xcfg)
    period = scaled_rates(d)[0]
    start = None
    for n in range(3):
        cexp = circuit_experiment(d, 3 * xcfg.period + 1, DENSE_RATE,
                                  bench.seed + 10 * n)
        sent = packets(cexp, period, f"dense {n}")
        bench.send(sent, start)
        start = sent[-1].at + period
    await bench.drain()
    experiments_decoded(bench, 3)
    bench.log.info("issue stalled on a slab stream %d cycles, a ready "
                   "window of the other basis held behind it %d cycles",
                   tally["stalled"], tally["held"])
    expect(bench, "cycles a ready window waits behind the other basis's "
           "slab stream", tally["held"], 0)
    bench.sync()


BUILDS = TopBuilds("test_review_circuit", {
    "dmax5": (5, 4, ["test_issue_holds_other_basis"]),
}, known={})

globals().update(BUILDS.pytest_functions())
