# =============================================================================
# test_top_resets.py : transfers at resets and the table latch cycle
# =============================================================================

import os
import sys
from pathlib import Path

import cocotb
from cocotb.triggers import FallingEdge, ReadOnly
from cocotb.utils import get_sim_time

sys.path.insert(0, str(Path(__file__).resolve().parent))
sys.path.insert(0, str(Path(__file__).resolve().parents[1]))

from sbq_env import (  # noqa: E402
    CLOCK_PS, FENCE_DROP, FENCE_RISE, REG, base_seed, clear_sticky, generate,
    packets_of, scaled_cfg)
from sbq_top_build import TopBuilds  # noqa: E402
from model.experiment import scaled_rates  # noqa: E402
from model.weight_table import (  # noqa: E402
    BASES, ROUND0_LATCHED, WT_ADDR, WT_DATA, addr_fields, halves)
from test_top_weights import (  # noqa: E402
    VPL, TableBench, access, bank_words, expect, load_bank, random_word,
    set_addr, state)

D_MAX = int(os.environ.get("SBQ_DMAX", "3"))
ENGINES = int(os.environ.get("SBQ_ENGINES", "2"))

# reset pin low time, in cycles
RESET_LENGTH = 10

# first unmapped address
UNMAPPED = 0x064

# First cycle watched after power-up. The reset controllers are set at time
# zero, and the pins stay low to cycle 12, so every reset flop is defined
# well before it.
POWER_UP = 8


# =============================================================================
# Bench with abandoned setup phases and a pslverr monitor
# =============================================================================

def abandon(bench, op, setup):
    """The master drops psel_i after the setup phase in `setup`, as it does
    when presetn_i falls, so the transfer never completes."""
    op.abandon = setup + 1
    bench.abandoned.append(setup)


class PslverrWatch:
    """pslverr_o is high only in the completing cycle of an access phase,
    or in the cycle after a setup phase that the master abandoned."""

    def __init__(self, bench):
        self.bench = bench
        self.stray = []
        self.task = cocotb.start_soon(self._run())

    async def _run(self):
        dut = self.bench.dut
        falling = FallingEdge(dut.clk_i)
        read_only = ReadOnly()
        while True:
            await falling
            if self.bench.t_start is None:
                continue
            k = (int(get_sim_time(unit="ps")) - self.bench.t_start) \
                // CLOCK_PS
            await read_only
            if k < POWER_UP:
                continue
            done = int(dut.psel_i.value) and int(dut.penable_i.value) and \
                int(dut.pready_o.value)
            if int(dut.pslverr_o.value) and not done and \
                    k - 1 not in self.bench.abandoned:
                self.stray.append(k)

    def check(self):
        if self.stray:
            self.bench.fail(f"pslverr_o high outside a completing access "
                            f"phase in cycles {self.stray[:12]}")


async def new_bench(dut, name, salt):
    """A table bench whose pslverr monitor runs from the first clock edge,
    so that the power-up reset is watched too."""
    seed = base_seed(1) * 1000 + salt
    bench = TableBench(dut, seed, name)
    bench.abandoned = []
    bench.pslverr = PslverrWatch(bench)
    await bench._start(10)
    bench.apb.max_gap = 1
    bench.log.info("%s: seed %d, D_MAX %d, %d engines", name, seed,
                   bench.d_max, bench.engines)
    return bench


def finish(bench):
    bench.sync()
    bench.pslverr.check()


# =============================================================================
# Read abandoned as presetn_i falls
# =============================================================================

@cocotb.test()
@cocotb.parametrize(lead=[0, 1])
async def test_abandoned_table_read(dut, lead):
    """A WT_DATA read of a written word, not refused, with its setup phase
    in cycle s and no dispatch read. presetn_i is low from cycle s + lead
    for RESET_LENGTH cycles and psel_i low from s + 1, so the master
    abandons the read. The read is dropped, no assertion fires, and the
    first transfers after the fence read WT_ADDR 0 and WT_DATA 0."""
    bench = await new_bench(dut, f"test_abandoned_table_read/lead={lead}",
                            1 + lead)
    words = bank_words(bench)
    slot = 1
    await load_bank(bench, 0, 0, words)
    await set_addr(bench, 0, 0, slot)
    if (await state(bench)) & 1 != 1:
        bench.fail("stimulus: X bank 0 not loaded")

    setup = bench.cycle + 16
    fall = setup + lead
    rise = fall + RESET_LENGTH
    bench.pulse_reset("apb", fall, RESET_LENGTH)
    read = bench.apb_submit(WT_DATA, at=setup)
    abandon(bench, read, setup)
    await read.event.wait()
    if read.setup_cycle != setup or read.done_cycle is not None:
        bench.fail(f"stimulus: read set up in {read.setup_cycle}, done in "
                   f"{read.done_cycle}, wanted a setup in {setup} and no "
                   "completion")

    bench.apb.max_gap = 0
    address = bench.apb_submit(WT_ADDR, at=rise + FENCE_DROP)
    data = bench.apb_submit(WT_DATA)
    await data.event.wait()
    bench.apb.max_gap = 1
    bench.sync()
    seen = [(op.setup_cycle, op.rdata, op.err) for op in (address, data)]
    want = [(rise + FENCE_DROP, 0, 0), (address.done_cycle + 1, 0, 0)]
    expect(bench, f"(setup, data, pslverr) of WT_ADDR and WT_DATA read "
           f"after a read set up in {setup} and abandoned with presetn_i "
           f"low from {fall} to {rise - 1}", seen, want)

    # the table still serves a full load
    await load_bank(bench, 0, 0, words)
    await set_addr(bench, 0, 0, slot)
    low = await access(bench, "WT_DATA")
    top = await access(bench, "WT_DATA")
    expect(bench, f"X bank 0 slot {slot} reloaded after the reset",
           low.rdata | (top.rdata << 32), words[slot])
    finish(bench)


# =============================================================================
# Access in the first cycle after a reset in mid-traffic
# =============================================================================

# Unmapped reads on the port as the APB pin falls, by their setup cycle
# from the fall: one abandoned in its setup phase, one completing with
# pslverr in the last cycle before the fence, and one caught by the fence.
HELD_ERRORS = {"abandoned": 0, "error_last": 1, "caught_error": 2}

# Transfers set up in or right after the first cycle out of a reset
KINDS = ["table_read", "table_write", "reg_read", "reg_write", "unmapped",
         "retire"]


class Traffic:
    """An experiment and a table load from X bank 1 on, running while a
    reset pin falls."""

    def __init__(self, bench, xcfg):
        self.bench = bench
        self.xcfg = xcfg
        self.words = bank_words(bench)

    async def experiment(self, rounds, closing):
        bench = self.bench
        await bench.configure(self.xcfg)
        exp = generate(self.xcfg.d, rounds, 0.02,
                       seed=bench.seed + len(bench.stream.runs))
        period = scaled_rates(self.xcfg.d)[0]
        bench.send(packets_of(exp, period, closing=closing, label="traffic"))

    def running(self):
        run = self.bench.stream.run
        return run is not None and run.state == "active"

    def next_half(self):
        """The half that WT_ADDR names, from the table model."""
        _, _, slot, half = addr_fields(self.bench.table.addr)
        return halves(self.words[slot % VPL])[half]

    async def load_until(self, stop, caught=False):
        """WT_DATA writes back to back from where WT_ADDR points, until the
        first word boundary from cycle `stop` on, or, with caught, until
        one waits through the APB fence."""
        bench = self.bench
        bench.apb.max_gap = 0
        while True:
            op = await access(bench, "WT_DATA", True, self.next_half())
            if caught and op.done_cycle - op.setup_cycle > 1:
                return op
            if not caught and bench.cycle >= stop and \
                    not bench.table.addr & 1:
                return None
            if op.err:
                # a refused half 1 ends the pair, so the word starts again
                await access(bench, "WT_ADDR", True, bench.table.addr & ~1)
            if bench.cycle > stop + 200:
                bench.fail("stimulus: the table load did not reach its "
                           "stop")

    def target(self, kind, at):
        bench = self.bench
        if kind == "table_read":
            return bench.apb_submit(WT_DATA, at=at)
        if kind == "table_write":
            return bench.apb_submit(WT_DATA, True, self.next_half(), at=at)
        if kind == "reg_read":
            return bench.apb_submit(REG["LATENCY"], at=at)
        if kind == "reg_write":
            return bench.apb_submit(REG["LATENCY"], True,
                                    self.xcfg.latency + 40, at=at)
        if kind == "unmapped":
            return bench.apb_submit(UNMAPPED + 4 * bench.rng.randrange(3),
                                    at=at)
        return bench.apb_submit(REG["ENG_RETIRE"], True, 0, at=at)


def expected_completion(kind, op, which, fall, rise):
    """(done cycle, pslverr) of a transfer to a register outside the table.
    An access phase in the APB fence waits for its end. pslverr is set for
    an unmapped address, and for an ENG_RETIRE write set up while the core
    fence is up."""
    first = rise + FENCE_DROP
    done = op.setup_cycle + 1
    if which == "apb" and fall + FENCE_RISE <= done < first:
        done = first
    if kind == "unmapped":
        return done, 1
    closed = which == "core" and fall + FENCE_RISE <= done - 1 < first
    return done, int(kind == "retire" and closed)


async def reset_then_access(bench, traffic, which, kind, offset, held):
    """One reset pulse of `which` in mid-traffic, then a transfer of `kind`
    set up `offset` cycles from the first cycle out of the reset. held
    names what the APB port carries as the pin falls: nothing, a table
    write caught by the fence, or an unmapped read that the master
    abandons."""
    bench.apb.max_gap = 0
    fall = bench.cycle + 40
    rise = fall + RESET_LENGTH
    first = rise + FENCE_DROP
    bench.pulse_reset(which, fall, RESET_LENGTH)

    if held == "caught":
        await traffic.load_until(fall, caught=True)
        bench.apb.max_gap = 0
        op = traffic.target(kind, None)
    else:
        await traffic.load_until(fall - 8)
        if held in HELD_ERRORS:
            setup = fall + HELD_ERRORS[held]
            error = bench.apb_submit(UNMAPPED, at=setup)
            if held == "abandoned":
                abandon(bench, error, setup)
            await error.event.wait()
            if held == "abandoned":
                done, err = None, None
            else:
                done, err = expected_completion("unmapped", error, which,
                                                fall, rise)
            if (error.setup_cycle, error.done_cycle, error.err) != \
                    (setup, done, err):
                bench.fail(f"unmapped read ({held}) set up in "
                           f"{error.setup_cycle}, done in "
                           f"{error.done_cycle} with pslverr {error.err}, "
                           f"expected {setup}, {done} and {err}")
        bench.apb.max_gap = 0
        op = traffic.target(kind, None if held == "caught_error"
                            else first + offset)
    await op.event.wait()
    bench.apb.max_gap = 1
    bench.sync()
    if held not in ("caught", "caught_error") and \
            op.setup_cycle != first + offset:
        bench.fail(f"stimulus: {kind} set up in {op.setup_cycle}, wanted "
                   f"{first + offset}")
    outcome = (op.setup_cycle - first, op.done_cycle - first, op.err)
    if op.addr != WT_DATA:
        done, err = expected_completion(kind, op, which, fall, rise)
        if (op.done_cycle, op.err) != (done, err):
            bench.fail(f"{kind} set up {op.setup_cycle - first:+d} cycles "
                       f"from the first cycle out of a {which} reset (pin "
                       f"low {fall} to {rise - 1}): done "
                       f"{op.done_cycle - first:+d}, pslverr {op.err}, "
                       f"expected {done - first:+d} and {err}")
        if kind == "reg_read" and op.rdata != bench.regs.values["LATENCY"]:
            bench.fail(f"LATENCY read 0x{op.rdata:x} after a {which} reset, "
                       f"expected 0x{bench.regs.values['LATENCY']:x}")
    await bench.run_cycles(8)
    bench.pslverr.check()
    return outcome


@cocotb.test()
async def test_first_access_core_reset(dut):
    """A core reset alone while an experiment runs and X bank 1 is being
    loaded, then one transfer of each kind (WT_DATA read and write, a
    register read and write, an unmapped read, an ENG_RETIRE write) set up
    in the last closed cycle, in the first open cycle and in the one after.
    Each completes at once with the pslverr that the specification gives,
    the table ones as the weight table model has them, and pslverr_o is
    low in every other cycle. A last experiment is then decoded exactly."""
    bench = await new_bench(dut, "test_first_access_core_reset", 3)
    xcfg = scaled_cfg(3, c=1, u=1)
    traffic = Traffic(bench, xcfg)
    await clear_sticky(bench, irq_en=0)
    await set_addr(bench, 0, 1, 0)
    outcomes = []
    for kind in KINDS:
        for offset in (-1, 0, 1):
            await traffic.experiment(8, closing=False)
            while bench.stream.run is None or \
                    len(bench.stream.run.packets) < 3:
                await bench.run_cycles(16)
            outcome = await reset_then_access(bench, traffic, "core", kind,
                                              offset, "none")
            outcomes.append((kind,) + outcome)
            await bench.wait_core_ready()
    bench.log.info("(kind, setup, done, pslverr) from the first open "
                   "cycle: %s", outcomes)
    await traffic.experiment(2 * xcfg.period + 1, closing=True)
    await bench.drain()
    if bench.sb.tally["experiments"] != 1:
        bench.fail("the last experiment left no final record")
    finish(bench)


@cocotb.test()
async def test_first_access_apb_reset(dut):
    """An APB reset alone while an experiment runs and X bank 1 is being
    loaded, then one transfer of each kind set up in the last fenced cycle
    or the first cycle out of the fence with the port idle at the fall,
    back to back after a table write caught by the fence, and in the first
    cycle out after an unmapped read that the master abandons as the pin
    falls. Each has the pslverr that the specification gives, pslverr_o is
    low in every other cycle, and the experiment's records stay exact."""
    bench = await new_bench(dut, "test_first_access_apb_reset", 4)
    xcfg = scaled_cfg(3, c=1, u=1)
    traffic = Traffic(bench, xcfg)
    await clear_sticky(bench, irq_en=0)
    outcomes = []
    await set_addr(bench, 0, 1, 0)
    variants = [(-1, "none"), (0, "none"), (1, "caught"), (1, "caught_error"),
                (0, "error_last"), (0, "abandoned")]
    for kind in KINDS:
        if not traffic.running():
            await traffic.experiment(24, closing=True)
            while not traffic.running():
                await bench.run_cycles(16)
        for offset, held in variants:
            outcome = await reset_then_access(bench, traffic, "apb", kind,
                                              offset, held)
            outcomes.append((kind, held) + outcome)
    bench.log.info("(kind, held, setup, done, pslverr) from the first "
                   "cycle out of the fence: %s", outcomes)
    await bench.drain()
    if not bench.sb.tally["experiments"]:
        bench.fail("no experiment ended across the APB resets")
    finish(bench)


# =============================================================================
# Table write in the latch cycle of a round 0
# =============================================================================

def expected_pair(first, second):
    """(half 0 refused, half 1 refused, latched) of a pair of writes to a
    loaded bank, set up `first` and `second` cycles from the header of a
    circuit-level round 0 naming it, from the table of requests that meet
    on the table. The check in the cycle after the header finds the bank
    loaded when half 0 comes after the header or half 1 has completed by
    then. A latched bank refuses every write that completes in the latch
    cycle or later, and a half 1 whose half 0 was refused is refused too."""
    latched = first >= 0 or second <= -1
    # A half 0 set up in the header cycle is refused as it completes in the
    # latch cycle, not at its setup phase (interface specification, section
    # Refusals).
    refused_first = latched and first >= 0
    refused_second = refused_first or latched and second >= 1
    return (int(refused_first), int(refused_second), int(latched))


@cocotb.test()
async def test_latch_cycle_writes(dut):
    """A pair of WT_DATA writes to a slot of the bank of a circuit-level
    round 0, half 0 set up from 3 cycles before to 3 after the round-0
    header and half 1 right after it, on both banks and alternating bases.
    When the round 0 latches the bank, a half 0 set up in the header cycle
    or later is refused with its half 1, and the bank stays loaded while the
    experiment runs. Every transfer and WT_STATE read follows the weight
    table model, and the experiment's records equal the model with the slab
    it latched."""
    bench = await new_bench(dut, "test_latch_cycle_writes", 5)
    rng = bench.rng
    d = 3
    xcfg = scaled_cfg(d, c=1, u=1)
    period = scaled_rates(d)[0]
    await bench.configure(xcfg)
    await access(bench, "GRAPH", True, 1)
    await clear_sticky(bench)
    outcomes = []
    for bank in (0, 1):
        for offset in range(-3, 4):
            await access(bench, "WEIGHT_BANK", True, bank)
            for basis in range(BASES):
                if not (await state(bench)) >> (2 * basis + bank) & 1:
                    await load_bank(bench, basis, bank, bank_words(bench))
            basis = (offset + 3) & 1
            await set_addr(bench, basis, bank, rng.randrange(VPL))
            low, top = halves(random_word(rng))
            exp = generate(d, 2 * xcfg.period + 1, 0.02,
                           seed=bench.seed + 10 * bank + offset)
            headers = len(bench.round0s)
            start = bench.cycle + 32
            bench.send(packets_of(exp, period, label=f"bank {bank} "
                                  f"{offset:+d}"), start=start)
            bench.apb.max_gap = 0
            first = bench.apb_submit(WT_DATA, True, low, at=start + offset)
            second = bench.apb_submit(WT_DATA, True, top)
            await second.event.wait()
            bench.apb.max_gap = 1
            while len(bench.round0s) == headers:
                await bench.run_cycles(1)
            bench.sync()
            header, _, _, verdict = bench.round0s[-1]
            if first.setup_cycle - header != offset:
                bench.fail(f"stimulus: half 0 set up in {first.setup_cycle},"
                           f" round 0 header accepted in {header}")
            latched = verdict == ROUND0_LATCHED
            await bench.run_cycles(4)
            running = await state(bench)
            await bench.drain()
            after = await state(bench)
            outcome = (first.err, second.err, int(latched))
            outcomes.append((bank, offset) + outcome)
            want = expected_pair(offset, second.setup_cycle - header)
            expect(bench, f"half 0 set up {offset:+d} cycles from the round "
                   f"0 header on bank {bank}, half 1 "
                   f"{second.setup_cycle - header:+d}: (refused, refused, "
                   "latched)", outcome, want)
            if offset >= 0:
                expect(bench, f"loaded bits of bank {bank} for both bases "
                       "while its experiment runs", (running >> bank) & 0b101,
                       0b101)
            bench.log.info("bank %d offset %+d: refused %d %d, latched %d, "
                           "WT_STATE 0x%x running, 0x%x after", bank, offset,
                           *outcome, running, after)
    bench.log.info("(bank, offset, half 0 refused, half 1 refused, "
                   "latched): %s", outcomes)
    expect(bench, "experiments", bench.sb.tally["experiments"],
           sum(o[4] for o in outcomes))
    finish(bench)


# =============================================================================
# Builds
# =============================================================================

ABANDONED = [f"test_abandoned_table_read/lead={lead}" for lead in (0, 1)]

# Tests that fail on the current RTL, with their known issues
KNOWN_ISSUES = {}

BUILDS = TopBuilds("test_top_resets", {
    "dmax3_e2": (3, 2, ABANDONED + ["test_first_access_core_reset",
                                    "test_first_access_apb_reset",
                                    "test_latch_cycle_writes"]),
    "default": (11, 4, ABANDONED),
}, known=KNOWN_ISSUES)

globals().update(BUILDS.pytest_functions())
