# =============================================================================
# test_wrappers.py : RAM, FIFO and reset controller tests
# =============================================================================

import os
import random
from collections import deque

import cocotb
import pytest
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, Timer

import sbq_runner

CLK_NS = 2
RAM_DEPTH = 48
RAM_WIDTH = 12
FIFO_DEPTH = 5
BIG_FIFO_DEPTH = 70
BIG_FIFO_WIDTH = 64
FENCE = 4
STAGES = 2
MIN_PULSE = 8

# tests that must stop the simulation on an assertion run alone
EDGE = os.environ.get("SBQ_EDGE_CASE", "")
# set on the builds with the PDK macro branch of the RAM wrappers
MACROS = os.environ.get("SBQ_MACROS", "") == "1"


def idle(dut):
    for name in ("sp_req_i", "sp_we_i", "sp_addr_i", "sp_wdata_i", "dp_re_i", "dp_raddr_i",
                 "dp_we_i", "dp_waddr_i", "dp_wdata_i", "ff_flush_i", "ff_push_valid_i",
                 "ff_push_data_i", "ff_pop_ready_i", "rf_flush_i", "rf_push_valid_i",
                 "rf_push_data_i", "rf_pop_ready_i"):
        getattr(dut, name).value = 0


def sizes(dut):
    return (int(dut.RamDepth.value), int(dut.RamWidth.value), int(dut.FifoDepth.value),
            int(dut.BigFifoDepth.value), int(dut.BigFifoWidth.value))


async def start(dut, pin=1):
    """Core reset and reset pin low from time 0, inputs idle."""
    dut.rst_ni.value = 0
    dut.pin_ni.value = pin
    dut.clk_i.value = 0
    idle(dut)
    await Timer(1, unit="ns")
    cocotb.start_soon(Clock(dut.clk_i, CLK_NS, unit="ns").start())
    for _ in range(3):
        await FallingEdge(dut.clk_i)
    dut.rst_ni.value = 1


# =============================================================================
# Reset controller
# =============================================================================

def expected_fence_and_reset(pin, cycles):
    """fence_o and rst_no after each edge, from the pin sampled at each edge.

    The request is seen Stages edges after the pin. The fence rises at the
    first edge that sees it and the reset falls Fence edges later. After the
    request ends the reset rises at once and the fence falls Fence edges later.
    """
    fence, reset = [], []
    f, r = 0, 1
    count = 0
    for k in range(cycles):
        request = k >= STAGES and pin[k - STAGES] == 0
        if request:
            if not f:
                f, count = 1, 0
            elif r:
                if count == FENCE - 1:
                    r = 0
                else:
                    count += 1
        else:
            if not r:
                r, count = 1, 0
            elif f:
                if count == FENCE - 1:
                    f = 0
                else:
                    count += 1
        fence.append(f)
        reset.append(r)
    return fence, reset


async def record_pin(dut, pin):
    """Drive pin[k] before edge k, return fence_o and rst_no after each edge."""
    fence, reset = [], []
    for k, value in enumerate(pin):
        dut.pin_ni.value = value
        await FallingEdge(dut.clk_i)
        fence.append(int(dut.fence_o.value))
        reset.append(int(dut.rst_no.value))
        assert int(dut.run_o.value) == reset[-1], \
            f"edge {k}: run_o differs from rst_no"
    return fence, reset


def edges(trace, value):
    return [k for k in range(1, len(trace)) if trace[k] == value and trace[k - 1] != value]


@cocotb.test(skip=bool(EDGE))
async def rst_sync_power_up(dut):
    """From random state, a minimum pulse from time 0 gives a clean reset."""
    dut.clk_i.value = 0
    dut.pin_ni.value = 0
    dut.rst_ni.value = 0
    idle(dut)
    await Timer(1, unit="ns")
    cocotb.start_soon(Clock(dut.clk_i, CLK_NS, unit="ns").start())
    pin = [0] * MIN_PULSE + [1] * 20
    fence, reset = await record_pin(dut, pin)
    dut._log.info("fence %s", "".join(map(str, fence)))
    dut._log.info("reset %s", "".join(map(str, reset)))
    low = [k for k in range(len(reset)) if reset[k] == 0]
    assert low, "no internal reset from a minimum pulse at power-up"
    for k in low:
        assert fence[k] == 1, f"internal reset without fence after edge {k}"
    release = MIN_PULSE + STAGES
    assert reset[release - 1] == 0 and all(reset[release:]), "reset release edge"
    assert fence[release + FENCE - 1] == 1 and not any(fence[release + FENCE:]), "fence end"
    dut.rst_ni.value = 1


@cocotb.test(skip=bool(EDGE))
async def rst_sync_sequence(dut):
    """Exact fence and reset edges for several pulse lengths."""
    await start(dut)
    pin = [1] * 12
    for width in (MIN_PULSE, 12, FENCE + 1, 30, MIN_PULSE):
        pin += [0] * width + [1] * (FENCE + STAGES + 6)
    pin += [1] * 10
    fence, reset = await record_pin(dut, pin)
    want_fence, want_reset = expected_fence_and_reset(pin, len(pin))
    assert fence == want_fence, f"fence\n got {fence}\nwant {want_fence}"
    assert reset == want_reset, f"reset\n got {reset}\nwant {want_reset}"
    # fence leads the reset by Fence edges and trails it by Fence edges
    for fall in edges(reset, 0):
        assert fence[fall - FENCE] == 1 and fence[fall - FENCE - 1] == 0
    for rise in edges(reset, 1):
        assert fence[rise + FENCE - 1] == 1 and fence[rise + FENCE] == 0
    assert len(edges(reset, 0)) == 5, "every pulse of at least Fence + 1 cycles resets"


@cocotb.test(skip=bool(EDGE))
async def rst_sync_random_pulses(dut):
    """Random pulse widths from the minimum up, against the sequence model."""
    await start(dut)
    rng = random.Random(11)
    pin = [1] * 10
    for _ in range(30):
        pin += [0] * rng.randint(MIN_PULSE, 20) + [1] * rng.randint(2 * FENCE + STAGES, 16)
    fence, reset = await record_pin(dut, pin)
    want_fence, want_reset = expected_fence_and_reset(pin, len(pin))
    assert fence == want_fence
    assert reset == want_reset
    assert len(edges(reset, 0)) == 30


# =============================================================================
# RAMs
# =============================================================================

@cocotb.test(skip=bool(EDGE))
async def ram_1rw_random(dut):
    """Read data the cycle after a read, held through writes and idle cycles."""
    await start(dut)
    depth, width = sizes(dut)[:2]
    rng = random.Random(21)
    mem = {}
    written = []
    rdata = None
    for cycle in range(int(os.environ.get("SBQ_RAM_CYCLES", "3000"))):
        if rdata is not None:
            assert int(dut.sp_rdata_o.value) == rdata, f"cycle {cycle}"
        req = rng.random() < 0.7
        we = rng.random() < 0.5 or len(mem) < 8
        addr = rng.choice([0, depth - 1, rng.randrange(depth)])
        if not we and written and rng.random() < 0.5:
            addr = rng.choice(written)
        data = rng.randrange(1 << width)
        dut.sp_req_i.value = int(req)
        dut.sp_we_i.value = int(we)
        dut.sp_addr_i.value = addr
        dut.sp_wdata_i.value = data
        await FallingEdge(dut.clk_i)
        if req and we:
            if addr not in mem:
                written.append(addr)
            mem[addr] = data
        elif req and addr in mem:
            rdata = mem[addr]
        elif req:
            rdata = None
    idle(dut)


@cocotb.test(skip=bool(EDGE))
async def ram_1r1w_random(dut):
    """Reads and writes each cycle; a read of the word written returns the old word."""
    await start(dut)
    depth, width = sizes(dut)[:2]
    rng = random.Random(22)
    mem = {}
    written = []
    rdata = None
    same = 0
    for cycle in range(int(os.environ.get("SBQ_RAM_CYCLES", "3000"))):
        if rdata is not None:
            assert int(dut.dp_rdata_o.value) == rdata, f"cycle {cycle}"
        re = rng.random() < 0.7
        we = rng.random() < 0.6
        # rewrites of written words keep same-word collisions frequent in deep RAMs
        waddr = rng.choice(written) if written and rng.random() < 0.3 else rng.randrange(depth)
        raddr = waddr if rng.random() < 0.3 else rng.choice([0, depth - 1, waddr ^ 1])
        raddr = min(raddr, depth - 1)
        if written and rng.random() < 0.3:
            raddr = rng.choice(written)
        data = rng.randrange(1 << width)
        dut.dp_re_i.value = int(re)
        dut.dp_raddr_i.value = raddr
        dut.dp_we_i.value = int(we)
        dut.dp_waddr_i.value = waddr
        dut.dp_wdata_i.value = data
        await FallingEdge(dut.clk_i)
        if re:
            rdata = mem.get(raddr)
            same += int(we and raddr == waddr and rdata is not None)
        if we:
            if waddr not in mem:
                written.append(waddr)
            mem[waddr] = data
    assert same > 100
    idle(dut)


async def ram_1r1w_sequence(dut, ops, mem, events):
    """Drive (re, raddr, we, waddr, data) per cycle against the reference memory.

    A read returns its word as last written before its cycle and the read
    data hold until the next read. The write buffer's cases are counted from
    the wrapper's own signals, sampled before each edge.
    """
    buffer = dut.u_ram_1r1w.g_buffer
    rdata = None
    for cycle, (re, raddr, we, waddr, data) in enumerate(ops):
        dut.dp_re_i.value = int(re)
        dut.dp_raddr_i.value = raddr
        dut.dp_we_i.value = int(we)
        dut.dp_waddr_i.value = waddr
        dut.dp_wdata_i.value = data
        await Timer(CLK_NS / 4, unit="ns")
        park = int(buffer.park.value)
        events["park"] += park
        events["lane"] += int(park and raddr != waddr)
        events["merge"] += int(buffer.merge.value)
        events["overlay"] += int(dut.u_ram_1r1w.buffer_hit.value)
        events["drain"] += int(buffer.drain.value)
        await FallingEdge(dut.clk_i)
        if re:
            rdata = mem.get(raddr)
        if we:
            mem[waddr] = data
        if rdata is not None:
            got = int(dut.dp_rdata_o.value)
            assert got == rdata, f"cycle {cycle}: read data {got:#x}, reference {rdata:#x}"
    idle(dut)
    await FallingEdge(dut.clk_i)


@cocotb.test(skip=bool(EDGE))
async def ram_1r1w_collisions(dut):
    """Same-word and same-macro-word writes under reads, back to back."""
    await start(dut)
    depth, width = sizes(dut)[:2]
    rng = random.Random(23)
    mem = {}
    events = dict.fromkeys(("park", "lane", "merge", "overlay", "drain"), 0)

    def data():
        return rng.randrange(1 << width)

    # Blocks of 64 words cover a macro word at every fold, at both ends of
    # the depth.
    blocks = [0, max(0, (depth - 64) & ~63)]
    for base in blocks:
        top = min(base + 64, depth)
        span = list(range(base, top))
        # one word read and written every cycle
        for addr in (span[0], span[-1], span[len(span) // 2]):
            ops = [(1, addr, 1, addr, data()) for _ in range(12)]
            await ram_1r1w_sequence(dut, ops, mem, events)
        # a write walk with the read one word behind, one ahead and on it
        for lag in (1, -1, 0, 2):
            ops = []
            for addr in span:
                raddr = min(max(addr - lag, base), top - 1)
                ops.append((1, raddr, 1, addr, data()))
            await ram_1r1w_sequence(dut, ops, mem, events)
        # every word read back while its neighbours are rewritten
        ops = [(1, addr, 1, span[(k + 1) % len(span)], data()) for k, addr in enumerate(span)]
        ops += [(1, addr, 0, 0, 0) for addr in span]
        await ram_1r1w_sequence(dut, ops, mem, events)
        # random traffic in two small windows, with idle cycles and lone reads
        ops = []
        for _ in range(1500):
            window = rng.choice([span[:8], span[8:16]])
            re = rng.random() < 0.8
            we = rng.random() < 0.7
            ops.append((re, rng.choice(window), we, rng.choice(window), data()))
        await ram_1r1w_sequence(dut, ops, mem, events)
    dut._log.info("write buffer: %s", events)
    assert events["park"] > 100 and events["merge"] > 100 and events["overlay"] > 100
    assert events["drain"] > 100
    # lane collisions on folded shapes, where a macro word holds several words
    lanes = len(dut.u_ram_1r1w.g_buffer.buffer_lanes_q)
    dut._log.info("%d lanes", lanes)
    assert lanes == 1 or events["lane"] > 100, f"{lanes} lanes"


@cocotb.test(skip=EDGE != "ram_1rw")
async def ram_1rw_edge_address(dut):
    """A request one past the last word must fire the range assertion."""
    await start(dut)
    # the wrapper checks start 16 edges after time zero
    for _ in range(20):
        await FallingEdge(dut.clk_i)
    dut.sp_req_i.value = 1
    dut.sp_we_i.value = 0
    dut.sp_addr_i.value = RAM_DEPTH - 1
    await FallingEdge(dut.clk_i)
    dut.sp_addr_i.value = RAM_DEPTH
    for _ in range(3):
        await FallingEdge(dut.clk_i)


@cocotb.test(skip=EDGE != "ram_1r1w_read")
async def ram_1r1w_edge_read(dut):
    """A read one past the last word must fire the range assertion."""
    await start(dut)
    # the wrapper checks start 16 edges after time zero
    for _ in range(20):
        await FallingEdge(dut.clk_i)
    dut.dp_re_i.value = 1
    dut.dp_raddr_i.value = RAM_DEPTH
    for _ in range(3):
        await FallingEdge(dut.clk_i)


@cocotb.test(skip=EDGE != "ram_1r1w_write")
async def ram_1r1w_edge_write(dut):
    """A write one past the last word must fire the range assertion."""
    await start(dut)
    # the wrapper checks start 16 edges after time zero
    for _ in range(20):
        await FallingEdge(dut.clk_i)
    dut.dp_we_i.value = 1
    dut.dp_waddr_i.value = RAM_DEPTH
    for _ in range(3):
        await FallingEdge(dut.clk_i)


@cocotb.test(skip=not MACROS)
async def ram_macro_branch(dut):
    """The macro builds run the wrappers on the macro models, not the array."""
    for path in (("u_ram_1rw",), ("u_ram_1r1w",), ("u_fifo_ram", "g_ram", "u_ram")):
        scope = dut
        for name in path:
            scope = getattr(scope, name)
        assert hasattr(scope, "g_macro"), f"{'.'.join(path)} kept the flop array"
        assert not hasattr(scope, "g_flops"), f"{'.'.join(path)} has both branches"


# =============================================================================
# FIFOs
# =============================================================================

async def fifo_random(dut, prefix, depth, width, exact_valid, seed, cycles=4000):
    rng = random.Random(seed)
    model = deque()
    sig = {name: getattr(dut, f"{prefix}_{name}") for name in (
        "flush_i", "push_valid_i", "push_ready_o", "push_data_i", "pop_valid_o",
        "pop_ready_i", "pop_data_o", "count_o")}
    waiting = 0
    pushes = pops = flushes = 0
    full_seen = 0
    for phase in range(cycles // 500):
        push_p, pop_p = rng.choice([(0.9, 0.3), (0.3, 0.9), (0.6, 0.6), (1.0, 1.0)])
        for _ in range(500):
            await FallingEdge(dut.clk_i)
            count = int(sig["count_o"].value)
            ready = int(sig["push_ready_o"].value)
            valid = int(sig["pop_valid_o"].value)
            assert count == len(model), f"{prefix}: count {count} model {len(model)}"
            assert ready == int(len(model) < depth)
            full_seen += int(not ready)
            if exact_valid:
                assert valid == int(len(model) > 0)
            else:
                assert not valid or model, f"{prefix}: valid while empty"
                waiting = waiting + 1 if (model and not valid) else 0
                assert waiting <= 3, f"{prefix}: head not presented"
            if valid:
                assert int(sig["pop_data_o"].value) == model[0], f"{prefix}: data"
            push = rng.random() < push_p
            pop = rng.random() < pop_p
            flush = rng.random() < 0.01
            data = rng.randrange(1 << width)
            sig["push_valid_i"].value = int(push)
            sig["push_data_i"].value = data
            sig["pop_ready_i"].value = int(pop)
            sig["flush_i"].value = int(flush)
            if valid and pop:
                model.popleft()
                pops += 1
            if flush:
                model.clear()
                flushes += 1
            if push and ready:
                model.append(data)
                pushes += 1
    for name in ("push_valid_i", "pop_ready_i", "flush_i"):
        sig[name].value = 0
    dut._log.info("%s: %d pushes, %d pops, %d flushes, %d full cycles", prefix, pushes, pops,
                  flushes, full_seen)
    assert full_seen and flushes


@cocotb.test(skip=bool(EDGE))
async def fifo_flops_random(dut):
    """Flop FIFO against a queue model, with flush, full and empty."""
    await start(dut)
    await fifo_random(dut, "ff", sizes(dut)[2], 16, True, 31)


@cocotb.test(skip=bool(EDGE))
async def fifo_ram_random(dut):
    """RAM FIFO against a queue model, with flush, full and empty."""
    await start(dut)
    await fifo_random(dut, "rf", sizes(dut)[3], sizes(dut)[4], False, 32, cycles=6000)


@cocotb.test(skip=bool(EDGE))
async def fifo_reset_mid_traffic(dut):
    """A reset with both FIFOs half full empties them."""
    await start(dut)
    dut.ff_push_valid_i.value = 1
    dut.rf_push_valid_i.value = 1
    for k in range(4):
        dut.ff_push_data_i.value = k
        dut.rf_push_data_i.value = k
        await FallingEdge(dut.clk_i)
    dut.rst_ni.value = 0
    await FallingEdge(dut.clk_i)
    for prefix in ("ff", "rf"):
        assert int(getattr(dut, f"{prefix}_count_o").value) == 0
        assert int(getattr(dut, f"{prefix}_pop_valid_o").value) == 0
        assert int(getattr(dut, f"{prefix}_push_ready_o").value) == 1
    dut.ff_push_valid_i.value = 0
    dut.rf_push_valid_i.value = 0
    dut.rst_ni.value = 1
    await FallingEdge(dut.clk_i)
    for prefix in ("ff", "rf"):
        assert int(getattr(dut, f"{prefix}_count_o").value) == 0


# =============================================================================
# Builds
# =============================================================================

SOURCES = [str(sbq_runner.RTL / f) for f in (
    "sbq_pkg.sv", "sbq_ram_1rw.sv", "sbq_ram_1r1w.sv", "sbq_fifo.sv", "sbq_rst_sync.sv")] + [
    str(sbq_runner.TB / "sbq_wrappers_tb.sv")]

PARAMETERS = {"RamDepth": RAM_DEPTH, "RamWidth": RAM_WIDTH, "FifoDepth": FIFO_DEPTH,
              "BigFifoDepth": BIG_FIFO_DEPTH, "BigFifoWidth": BIG_FIFO_WIDTH}


# The macro branch is built at four RAM sizes, so that the wrappers pick one
# tile, several rows and columns, and folded words over several rows. The
# last is the link table of the fusion unit at D_MAX 11, whose folded words
# have lanes split across two tile columns.
MODELS = sorted(str(path) for path in (sbq_runner.TB / "asap7").glob("*.sv"))
MACRO_SIZES = [(RAM_DEPTH, RAM_WIDTH), (300, 70), (3000, 5), (2448, 18)]
MACRO_CASES = ["ram_macro_branch", "ram_1rw_random", "ram_1r1w_random", "ram_1r1w_collisions",
               "fifo_ram_random"]


def run(**kwargs):
    sbq_runner.run(toplevel="sbq_wrappers_tb", sources=SOURCES, test_module="test_wrappers",
                   build_name="wrappers", parameters=PARAMETERS, **kwargs)


def test_wrappers():
    run()


@pytest.mark.parametrize("depth,width", MACRO_SIZES)
def test_wrappers_macros(depth, width):
    """RAM and RAM FIFO tests on the macro branch with the macro models."""
    parameters = dict(PARAMETERS, RamDepth=depth, RamWidth=width)
    sbq_runner.run(toplevel="sbq_wrappers_tb", sources=MODELS + SOURCES,
                   test_module="test_wrappers", build_name=f"wrappers_macros_{depth}x{width}",
                   parameters=parameters, defines={"SBQ_ASAP7_MACROS": 1},
                   testcase=MACRO_CASES, extra_env={"SBQ_MACROS": "1"})


@pytest.mark.parametrize("case,name,label", [
    ("ram_1rw", "ram_1rw_edge_address", "u_ram_1rw.addr_in_range"),
    ("ram_1r1w_read", "ram_1r1w_edge_read", "u_ram_1r1w.raddr_in_range"),
    ("ram_1r1w_write", "ram_1r1w_edge_write", "u_ram_1r1w.waddr_in_range"),
])
def test_address_range_assertion(case, name, label, capfd):
    """The address-range assertion stops the run on an edge address."""
    with pytest.raises((SystemExit, RuntimeError)):
        run(testcase=name, extra_env={"SBQ_EDGE_CASE": case})
    out, err = capfd.readouterr()
    text = out + err
    assert f"Assertion failed in sbq_wrappers_tb.{label}" in text
    assert f"address {RAM_DEPTH} outside depth {RAM_DEPTH}" in text
