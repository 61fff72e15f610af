# =============================================================================
# test_top_regs.py : register file, interrupt and resets at the top ports
# =============================================================================

import os
import sys
from pathlib import Path

import cocotb
from cocotb.triggers import FallingEdge, ReadOnly
from cocotb.utils import get_sim_time

sys.path.insert(0, str(Path(__file__).resolve().parent))
sys.path.insert(0, str(Path(__file__).resolve().parents[1]))

import sbq_env  # noqa: E402
from sbq_env import (  # noqa: E402
    CLOCK_PS, COUNT_ALL, COUNTERS, ID_VALUE, REG, RESET_GRACE, STATUS_ALL,
    STATUS_BIT, Packet, clear_sticky, clear_tally, generate, packets_of,
    scaled_cfg)
from model.constants import RESET_FENCE  # noqa: E402
from sbq_regmap import RegisterMap  # noqa: E402
from sbq_top_build import TopBuilds  # noqa: E402
from model.experiment import scaled_rates  # noqa: E402
from model.record import (  # noqa: E402
    FLAG_DUPLICATED, FLAG_MISMATCH, FLAG_NOT_DECODED, FLAG_VOTED)

D_MAX = int(os.environ.get("SBQ_DMAX", "3"))
ENGINES = int(os.environ.get("SBQ_ENGINES", "2"))

WORD = 0xFFFF_FFFF
ENGINE_MASK = (1 << ENGINES) - 1
NAMES = {offset: name for name, offset in REG.items()}

# A WT_DATA read waits for the weight table and moves WT_ADDR, and a write
# can be refused, so the map tests here leave it to the weight table bench.
TABLE = {"WT_DATA"}
MAPPED = {name: offset for name, offset in REG.items() if name not in TABLE}

# Access types and field masks of the register map
ACCESS = {
    "ID": "RO", "BUILD": "RO", "DIST": "RW", "WINDOW": "RW",
    "LATENCY": "RW", "BUDGET": "RW", "WEIGHT": "RW", "BASIS": "RW",
    "ENG_EN": "RW", "ENG_RETIRE": "WO", "ENG_RETIRED": "RO",
    "ENG_READY": "RO", "STATUS": "W1C", "IRQ_EN": "RW", "LIVE": "RO",
    "CNT_CLEAR": "WO", **{name: "RO" for name in COUNTERS},
    "LAST_ERR": "RO", "GRAPH": "RW", "WEIGHT_BANK": "RW", "WT_ADDR": "RW",
    "WT_DATA": "RW", "WT_STATE": "RO", "FLAGS": "RW",
}
FIELDS = {
    "DIST": 0x1F, "WINDOW": 0x1F1F, "LATENCY": 0xF_FFFF, "BUDGET": 0xFFFF,
    "WEIGHT": 0x0F0F, "BASIS": 0x3, "ENG_EN": ENGINE_MASK,
    "IRQ_EN": STATUS_ALL, "GRAPH": 0x1, "WEIGHT_BANK": 0x1, "WT_ADDR": 0x7FF,
    "FLAGS": 0x1,
}
TABLE_FIELDS = {"WT_DATA": WORD}
CONFIG = ["DIST", "WINDOW", "LATENCY", "BUDGET", "WEIGHT", "BASIS"]

# LIVE fields
LIVE_ACTIVE = 1 << 0
LIVE_READY = 1 << 1
LIVE_HELD = 1 << 2

# Read timing of the register map: a read that completes in cycle a returns
# a register as it was in cycle a - READ_DELAY, the core levels ENG_RETIRED,
# ENG_READY and LIVE as the core drove them in cycle a - LEVEL_DELAY, and
# LIVE bit 2 for a beat held in cycle a - HELD_DELAY.
READ_DELAY = 1
LEVEL_DELAY = 2
HELD_DELAY = 3

# Cycles around a state change of the core (experiment start or end, an
# event reaching a counter) that the specification leaves to the design.
MARGIN = 16

# Reset controller timing of section Resets: with a pin first low in cycle
# f and first high again in cycle r, the fence is up from f + FENCE_RISE
# and drops in r + FENCE_RISE + RESET_FENCE.
FENCE_RISE = 3


def fenced(k, fall, rise):
    """Cycle k is in the fence or the internal reset of a domain whose pin
    was low from cycle fall to rise - 1."""
    return fall + FENCE_RISE <= k < rise + FENCE_RISE + RESET_FENCE


def core_closed(k, fall, rise):
    """The core is closed in cycle k: its fence is up."""
    return fenced(k, fall, rise)


def byte_mask(strb):
    return sum(0xFF << (8 * n) for n in range(4) if (strb >> n) & 1)


def reset_values(bench):
    """Register map reset values, except ENG_READY and LIVE, which show
    the engines scrubbed and the core ready with no beat held."""
    cfg = bench.cfg
    dist = min(11, D_MAX)
    values = {name: 0 for name in REG}
    values.update({
        "ID": ID_VALUE,
        "BUILD": D_MAX | (ENGINES << 8) | (cfg.R_MAX << 16),
        "DIST": dist, "WINDOW": dist | (dist << 8), "LATENCY": 10_560,
        "BUDGET": 5_000, "WEIGHT": 0x0202, "ENG_EN": ENGINE_MASK,
        "ENG_READY": ENGINE_MASK, "LIVE": LIVE_READY,
    })
    return values


def unmapped(addr):
    return (addr & 3) != 0 or addr not in NAMES


# =============================================================================
# Bench and port monitor
# =============================================================================

class PortWatch:
    """Checks every cycle what the specification fixes at the pins:

    * s_axis_syn_tready, m_axis_cmt_tvalid and flip_strobe_o are low in
      every cycle in which the core is fenced or in reset, and irq_o in
      every cycle in which the register file is, from FENCE_RISE cycles
      after the pin falls until FENCE_RISE + RESET_FENCE cycles after it
      rises;
    * pready_o is low exactly while the register file is fenced or in
      reset, except in the cycle after the setup phase of a WT_DATA read,
      which waits for the table;
    * pslverr_o is high only in the completing cycle of an access to an
      unmapped address, or of an ENG_RETIRE write set up while the core
      was closed, and then high;
    * irq_o is low while IRQ_EN is 0, falls only in the cycle after a write
      to STATUS or IRQ_EN, and for every STATUS read equals the OR of the
      word read and IRQ_EN in the cycle the word was taken;
    * LIVE bit 2 read in cycle a shows whether a syndrome beat was held
      (tvalid high, tready low) in cycle a - HELD_DELAY.

    IRQ_EN is followed from the writes seen at the pins. Around an APB
    reset it is taken as 0 from the cycle the pin rises, and the checks
    that need it pause until RESET_GRACE cycles after that."""

    def __init__(self, bench):
        self.bench = bench
        self.dut = bench.dut
        self.irq = bytearray()
        self.held = bytearray()
        self.irq_en_at = []
        self.checked_at = bytearray()
        self.irq_en = 0
        self.irq_en_from = 0
        self.core_quiet_from = 0
        self.writes = []
        self.live_reads = []
        self.live_wrong = []
        self.status_reads = 0
        self.apb_fall = bench.last_fall["apb"]
        self.apb_rise = bench.last_rise["apb"]
        self.apb_level = 1
        self.core_fall = bench.last_fall["core"]
        self.core_rise = bench.last_rise["core"]
        self.core_level = 1
        self.closed_at = {}
        self.table_read = False
        self.task = cocotb.start_soon(self._run())

    def cycle_now(self):
        now = int(get_sim_time(unit="ps"))
        return (now - self.bench.t_start) // CLOCK_PS

    def check_live(self):
        """LIVE reads whose bit 2 disagreed with the pins, with the held
        flags of cycles k - 4 to k."""
        if self.live_wrong:
            self.bench.fail(
                f"LIVE bit 2 differs from a beat held (tvalid high, tready "
                f"low) in cycle a - {HELD_DELAY} in {len(self.live_wrong)} of "
                f"{len(self.live_reads)} reads, (cycle, LIVE, held in "
                f"k - 4 .. k): {self.live_wrong[:8]}")

    def irq_at(self, k):
        return self.irq[k] if k < len(self.irq) else None

    async def _run(self):
        dut = self.dut
        bench = self.bench
        falling = FallingEdge(dut.clk_i)
        read_only = ReadOnly()
        previous_irq = 0
        while True:
            await falling
            k = self.cycle_now()
            await read_only
            rst = int(dut.rst_ni.value)
            presetn = int(dut.presetn_i.value)
            irq = int(dut.irq_o.value)
            tvalid = int(dut.s_axis_syn_tvalid.value)
            tready = int(dut.s_axis_syn_tready.value)
            held = int(tvalid and not tready)
            while len(self.irq) < k:
                self.irq.append(previous_irq)
                self.held.append(0)
                self.irq_en_at.append(self.irq_en)
                self.checked_at.append(self.checked_at[-1]
                                       if self.checked_at else 0)
            self.irq.append(irq)
            self.held.append(held if rst else 0)

            # reset pins as seen by the domains behind them
            if presetn != self.apb_level:
                self.apb_level = presetn
                if presetn:
                    self.apb_rise = k
                else:
                    self.apb_fall = k
            if rst != self.core_level:
                self.core_level = rst
                if rst:
                    self.core_rise = k
                else:
                    self.core_fall = k
            apb_rise = self.apb_rise if presetn else k + 1
            core_rise = self.core_rise if rst else k + 1
            self.closed_at[k] = core_closed(k, self.core_fall, core_rise)
            self.closed_at.pop(k - 4, None)

            # the fences close the outputs
            if not rst:
                self.core_quiet_from = k + RESET_GRACE + 1
            if self.closed_at[k]:
                outputs = (int(dut.s_axis_syn_tready.value),
                           int(dut.m_axis_cmt_tvalid.value),
                           int(dut.flip_strobe_o.value))
                if any(outputs):
                    bench.fail(f"core fenced and (tready, tvalid, strobe) "
                               f"= {outputs}")
            if not presetn:
                self.irq_en_from = None
            elif self.irq_en_from is None:
                self.irq_en = 0
                self.irq_en_from = k + RESET_GRACE
            if irq and fenced(k, self.apb_fall, apb_rise):
                bench.fail("irq_o high while the register file is fenced")

            # APB completion in this cycle
            psel = int(dut.psel_i.value)
            penable = int(dut.penable_i.value)
            pready = int(dut.pready_o.value)
            pslverr = int(dut.pslverr_o.value)
            want_ready = not fenced(k, self.apb_fall, apb_rise)
            table_read = psel and int(dut.paddr_i.value) == REG["WT_DATA"] \
                and not int(dut.pwrite_i.value)
            if want_ready and not pready and (table_read or self.table_read):
                want_ready = 0
            self.table_read = bool(table_read and not penable)
            if pready != want_ready:
                bench.fail(f"pready_o {pready} in cycle {k}, APB reset pin "
                           f"low from {self.apb_fall} to {apb_rise - 1}")
            done = psel and penable and pready
            addr = int(dut.paddr_i.value) if done else None
            write = done and int(dut.pwrite_i.value)
            refused = bool(write) and addr == REG["ENG_RETIRE"] and \
                self.closed_at.get(k - 1, False)
            expect_err = int(bool(done) and (unmapped(addr) or refused))
            if pslverr != expect_err:
                where = f"address 0x{addr:03x}" if done else "no completion"
                bench.fail(f"pslverr_o {pslverr} in a cycle {k} with {where}")
            checking = self.irq_en_from is not None and \
                k >= self.irq_en_from
            self.irq_en_at.append(self.irq_en)
            self.checked_at.append(int(checking))

            # interrupt against IRQ_EN
            if checking and not self.irq_en and irq:
                bench.fail("irq_o high with IRQ_EN 0")
            if checking and previous_irq and not irq:
                last = self.writes[-1] if self.writes else None
                if last is None or last[0] != k - 1 or \
                        last[1] not in (REG["STATUS"], REG["IRQ_EN"]):
                    bench.fail("irq_o fell with no write to STATUS or "
                               "IRQ_EN in the previous cycle")
            taken = k - READ_DELAY
            if done and not write and addr == REG["STATUS"] and \
                    self.checked_at[taken]:
                value = int(dut.prdata_o.value)
                self.status_reads += 1
                if self.irq[taken] != int(bool(value & self.irq_en_at[taken])):
                    bench.fail(f"irq_o {self.irq[taken]} in cycle {taken}, "
                               f"where a STATUS read took 0x{value:03x} "
                               f"with IRQ_EN 0x{self.irq_en_at[taken]:03x}")
            if done and not write and addr == REG["LIVE"] and \
                    rst and k - HELD_DELAY >= self.core_quiet_from:
                value = int(dut.prdata_o.value)
                self.live_reads.append((k, value))
                if bool(value & LIVE_HELD) != bool(self.held[k - HELD_DELAY]):
                    self.live_wrong.append(
                        (k, value, bytes(self.held[k - 4:k + 1]).hex()))

            # writes take effect at the end of the cycle
            if write:
                data = int(dut.pwdata_i.value)
                strb = int(dut.pstrb_i.value)
                self.writes.append((k, addr, data, strb))
                if addr == REG["IRQ_EN"] and presetn:
                    mask = byte_mask(strb)
                    self.irq_en = ((self.irq_en & ~mask) | (data & mask)) \
                        & STATUS_ALL
            previous_irq = irq


async def new_bench(dut, name, salt):
    bench = await sbq_env.new_bench(dut, name, salt)
    bench.watch = PortWatch(bench)
    bench.done_items = []
    complete = bench.sb.complete

    def keep(item, obs):
        complete(item, obs)
        bench.done_items.append(item)

    bench.sb.complete = keep
    return bench


# =============================================================================
# Common steps
# =============================================================================

async def read_all(bench):
    """Every mapped register, read without an error."""
    out = {}
    for name, addr in MAPPED.items():
        op = await bench.access(addr)
        if op.err:
            bench.fail(f"read of {name} answered pslverr")
        out[name] = op.rdata
    return out


def compare(bench, what, got, expected, names=None):
    wrong = [f"{n} 0x{got[n]:x} (expected 0x{expected[n]:x})"
             for n in (names or got) if got[n] != expected[n]]
    if wrong:
        bench.fail(f"{what}: " + ", ".join(wrong))


def stray_packet(index, beats=2, label="stray"):
    """A packet that no experiment takes, dropped at its header."""
    words = [index | (0x1234 << 16)] + [0x0F0F_0000_0000_0005] * (beats - 1)
    return Packet(words, label=label)


def expected_drops(bench):
    """Packets ingest drops: headers outside an experiment that are not a
    good round 0, and round-0 packets of the wrong length."""
    return sum(1 for e in bench.events if e.kind in ("drop", "length"))


def sections_after(bench, cycle):
    return [(ec, sec) for ec, rec, _ in bench.sb.checked
            if ec.t_close > cycle for sec in rec.sections]


def check_copies(bench, pairs, allowed):
    """No section ran on more copies than `allowed` engines allow."""
    for ec, sec in pairs:
        if allowed < 2 and sec.flags & (FLAG_DUPLICATED | FLAG_VOTED):
            bench.fail(f"{ec.name}: section flags {sec.flags:06b} show "
                       f"copies with {allowed} engine in service")


# =============================================================================
# Register map
# =============================================================================

@cocotb.test()
async def test_reg_map(dut):
    """Reset value, field mask and access type of every register with every
    pstrb pattern, writes to read-only registers ignored without an error,
    then an experiment with every register read and the configuration and
    read-only registers written while it runs (the running experiment keeps
    its latched configuration), then every unmapped and unaligned address
    read and written with STATUS and the counters nonzero: pslverr_o, read
    data 0 and no register changed."""
    bench = await new_bench(dut, "test_reg_map", 1)
    rng = bench.rng
    bench.sb.full_limit = True
    reset = reset_values(bench)

    # the tables of this test are those of the specification
    spec = RegisterMap(D_MAX, ENGINES)
    tables = {
        "offsets": (REG, spec.offsets),
        "access": (ACCESS, {n: spec.access(n) for n in spec.offsets}),
        "read-write fields": ({**FIELDS, **TABLE_FIELDS},
                              {n: spec.mask(n) for n in spec.offsets
                               if spec.access(n) == "RW"}),
        "reset values": ({n: v for n, v in reset.items()
                          if n not in ("ENG_READY", "LIVE")},
                         {n: spec.reset(n) for n in spec.offsets
                          if n not in ("ENG_READY", "LIVE")}),
        "STATUS bits": (STATUS_BIT, {name: bit for bit, name
                                     in spec.status_bits().items()}),
    }
    for what, (ours, theirs) in tables.items():
        if ours != theirs:
            bench.fail(f"{what} of this test differ from the specification: "
                       f"{ours} against {theirs}")

    # reset values after power-up
    got = await read_all(bench)
    compare(bench, "reset values", got, reset)

    # field masks and byte strobes of the read-write registers, each write
    # read back by the transfer that follows it at once
    bench.apb.max_gap = 0
    for name, mask in FIELDS.items():
        value = reset[name]
        for strb in range(16):
            for pattern in (WORD, 0, rng.getrandbits(32)):
                write = bench.apb_submit(REG[name], True, pattern, strb)
                read = bench.apb_submit(REG[name])
                await read.event.wait()
                value = ((value & ~byte_mask(strb))
                         | (pattern & byte_mask(strb))) & mask
                if write.err or read.err or \
                        read.setup_cycle != write.done_cycle + 1:
                    bench.fail(f"{name}: write and read back answered "
                               f"pslverr {write.err}, {read.err}, or were "
                               f"not back to back ({write.done_cycle}, "
                               f"{read.setup_cycle})")
                if read.rdata != value:
                    bench.fail(f"{name} reads 0x{read.rdata:x} after "
                               f"writing 0x{pattern:08x} with pstrb "
                               f"{strb:x}, expected 0x{value:x}")
        await bench.write(name, reset[name])
    bench.apb.max_gap = 2

    # read-only registers ignore writes without an error
    for name, access in ACCESS.items():
        if access != "RO":
            continue
        await bench.write(name, WORD)
        await bench.write(name, rng.getrandbits(32), rng.randrange(16))
    # write-only registers read 0, and bits above the engines do nothing
    await bench.write("ENG_RETIRE", WORD & ~ENGINE_MASK)
    await bench.write("CNT_CLEAR", WORD & ~COUNT_ALL)
    await bench.write("STATUS", WORD)
    got = await read_all(bench)
    compare(bench, "after writes to read-only and write-only registers",
            got, reset)

    # traffic, with every register read and some written meanwhile
    xcfg = scaled_cfg(3)
    await bench.configure(xcfg)
    exp = generate(3, 4 * xcfg.period + 1, 0.02, seed=bench.seed)
    packets = bench.send_experiment(exp, xcfg)
    shadow = dict(reset)
    shadow.update({name: bench.regs.values[name] for name in CONFIG})
    counts = {name: 0 for name in COUNTERS}
    accesses = 0
    while not packets[-1].accepted:
        name = rng.choice(list(MAPPED))
        op = await bench.access(REG[name])
        accesses += 1
        if op.err:
            bench.fail(f"read of {name} answered pslverr")
        if name in counts:
            if op.rdata < counts[name]:
                bench.fail(f"{name} went down from {counts[name]} to "
                           f"{op.rdata} with no clear")
            counts[name] = op.rdata
        elif name != "LIVE" and op.rdata != shadow[name]:
            bench.fail(f"{name} reads 0x{op.rdata:x} in traffic, expected "
                       f"0x{shadow[name]:x}")
        roll = rng.random()
        if roll < 0.3:
            target = rng.choice(CONFIG)
            data, strb = rng.getrandbits(32), rng.randrange(16)
            await bench.write(target, data, strb)
            shadow[target] = bench.regs.values[target]
        elif roll < 0.5:
            target = rng.choice([n for n, a in ACCESS.items() if a == "RO"])
            await bench.write(target, rng.getrandbits(32))
    await bench.drain()
    bench.log.info("%d reads in traffic", accesses)
    await bench.check_counters(exact_drop=0)

    # unmapped and unaligned addresses, with STATUS and counters nonzero
    bench.send([stray_packet(5)])
    await bench.drain()
    await bench.write("IRQ_EN", 1 << STATUS_BIT["drop"])
    before = await read_all(bench)
    if not before["CNT_WINDOWS"] or not before["STATUS"]:
        bench.fail("stimulus: counters or STATUS still 0")
    addresses = [a for a in range(0x000, 0x1000, 4) if unmapped(a)]
    addresses += [REG[n] + b for n in REG for b in (1, 2, 3)]
    addresses += [rng.randrange(0x1000) | 1 for _ in range(16)]
    for addr in addresses:
        op = await bench.access(addr)
        if not op.err or op.rdata != 0:
            bench.fail(f"read of unmapped 0x{addr:03x}: pslverr {op.err}, "
                       f"data 0x{op.rdata:x}")
        op = await bench.access(addr, True, WORD, rng.randrange(1, 16))
        if not op.err:
            bench.fail(f"write of unmapped 0x{addr:03x} without pslverr")
    after = await read_all(bench)
    compare(bench, f"after {len(addresses)} unmapped addresses", after,
            before)
    bench.watch.check_live()


# =============================================================================
# Reads in traffic and back-to-back transfers
# =============================================================================

@cocotb.test()
async def test_reads_in_traffic(dut):
    """STATUS, the counters, LIVE and the engine registers read while an
    experiment runs with commit back-pressure, in back-to-back transfers
    and with idle cycles between them, and LIVE read while the closing beat
    is held by the release spacing rule. Each read is compared with what
    the records and the stream let the specification predict at its
    cycle."""
    bench = await new_bench(dut, "test_reads_in_traffic", 2)
    d = 3
    xcfg = scaled_cfg(d)
    period = scaled_rates(d)[0]
    await bench.configure(xcfg)
    await clear_sticky(bench, irq_en=1 << STATUS_BIT["late"])

    # four epochs, the closing packet straight after the last A close
    exp = generate(d, 4 * xcfg.period, 0.02, seed=bench.seed)
    packets = bench.send_experiment(exp, xcfg)
    packets[-1].at = packets[-2].at + len(packets[-2].beats)
    bench.sink.ready_prob = 0.6
    first_release = packets[xcfg.period - 1].at + xcfg.latency
    bench.sink.stalls.append((first_release + 2 * d * period - 4,
                              first_release + 3 * 2 * d * period))

    names = ["STATUS", "CNT_WINDOWS", "CNT_LATE", "CNT_DUPLICATED",
             "CNT_VOTED", "CNT_OVERFLOW", "CNT_NOT_DECODED", "CNT_MISMATCH",
             "CNT_ABORT", "CNT_DROP", "LAST_ERR", "LIVE", "ENG_READY",
             "ENG_RETIRED"]
    log = []
    burst_at = packets[-1].at - 6
    burst = False
    phase = 0
    while not (burst and bench.sb.idle() and not bench.syn.busy()):
        # LIVE back to back across the held closing beat
        if not burst and bench.cycle + 80 > burst_at:
            await bench.wait_cycle(burst_at - 2)
            bench.apb.max_gap = 0
            ops = [bench.apb_submit(REG["LIVE"], at=burst_at)
                   for _ in range(40)]
            await ops[-1].event.wait()
            log += [(op.done_cycle, "LIVE", op.rdata) for op in ops]
            burst = True
            continue

        # back to back in even phases, idle cycles between in odd ones
        bench.apb.max_gap = 0 if phase % 2 == 0 else 3
        batch = [bench.apb_submit(REG[name]) for name in names]
        await batch[-1].event.wait()
        for op, name in zip(batch, names):
            if op.err:
                bench.fail(f"read of {name} answered pslverr")
            if op.done_cycle != op.setup_cycle + 1:
                bench.fail(f"read of {name} took "
                           f"{op.done_cycle - op.setup_cycle} cycles")
            log.append((op.done_cycle, name, op.rdata))
        if phase % 2 == 0:
            for first, second in zip(batch, batch[1:]):
                if second.setup_cycle != first.done_cycle + 1:
                    bench.fail("idle cycle between back-to-back reads: "
                               f"completion in {first.done_cycle}, next "
                               f"setup in {second.setup_cycle}")
        phase += 1
        await bench.run_cycles(bench.rng.randrange(8, 64))
    await bench.drain()
    bench.sink.ready_prob = 1.0
    await bench.check_counters(exact_drop=0)
    check_reads_against_records(bench, log)
    bench.watch.check_live()
    if not any(v & LIVE_HELD for _, v in bench.watch.live_reads):
        bench.fail("stimulus: no LIVE read saw the closing beat held")
    if not bench.watch.irq_at(bench.cycle - 1):
        bench.fail("irq_o low after late records with IRQ_EN.late set")
    bench.log.info("%d reads, %d late records, %d STATUS reads checked "
                   "against irq_o, LIVE reads with a held beat in cycles %s",
                   len(log), bench.sb.tally["late"],
                   bench.watch.status_reads,
                   [k for k, v in bench.watch.live_reads if v & LIVE_HELD])


# Cycles allowed between a record's release or first transfer and the
# late event reaching CNT_LATE and STATUS.late.
LATE_MARGIN = 4


def check_reads_against_records(bench, log):
    """Reads of a clean run, judged once every record is known. A window
    has its final result after its epoch closes and before its record is
    released. A late record is counted after its release cycle and by
    LATE_MARGIN cycles after its first beat transferred."""
    items = bench.done_items
    closes = [(item.ec.t_close, item.release, item.ec.sections)
              for item in items]
    late = [(item.release, item.record.first_transfer) for item in items
            if item.record.first_transfer != item.release]
    if len(late) < 2:
        bench.fail(f"stimulus: only {len(late)} late records")
    start = [e.cycle for e in bench.events if e.kind == "start"]
    end = [e.close.t_close for e in bench.events
           if e.kind == "epoch" and e.close.final]
    counts = {}
    for cycle, name, value in sorted(log):
        if name in COUNTERS:
            if value < counts.get(name, 0):
                bench.fail(f"{name} read {value} in cycle {cycle} after "
                           f"{counts[name]}")
            counts[name] = value
        late_low = sum(1 for _, first in late
                       if first + LATE_MARGIN < cycle)
        late_high = sum(1 for release, _ in late if release < cycle)
        if name == "CNT_WINDOWS":
            low = sum(n for _, release, n in closes if release <= cycle)
            high = sum(n for t_close, _, n in closes if t_close < cycle)
            if not low <= value <= high:
                bench.fail(f"CNT_WINDOWS {value} in cycle {cycle}, expected "
                           f"{low} to {high} from the records")
        elif name == "CNT_DUPLICATED":
            high = sum(n for t_close, _, n in closes if t_close < cycle)
            if value > high:
                bench.fail(f"CNT_DUPLICATED {value} in cycle {cycle}, more "
                           f"than the {high} windows closed")
        elif name == "CNT_LATE":
            if not late_low <= value <= late_high:
                bench.fail(f"CNT_LATE {value} in cycle {cycle}, expected "
                           f"{late_low} to {late_high} from the late "
                           f"records {late}")
        elif name == "STATUS":
            bit = (value >> STATUS_BIT["late"]) & 1
            if value & ~(1 << STATUS_BIT["late"]):
                bench.fail(f"STATUS 0x{value:03x} in cycle {cycle}, only "
                           "late may be set in this run")
            if (late_low and not bit) or (not late_high and bit):
                bench.fail(f"STATUS.late {bit} in cycle {cycle}, late "
                           f"records {late}")
        elif name in ("CNT_VOTED", "CNT_OVERFLOW", "CNT_NOT_DECODED",
                      "CNT_MISMATCH", "CNT_ABORT", "CNT_DROP", "LAST_ERR",
                      "ENG_RETIRED"):
            if value != 0:
                bench.fail(f"{name} {value} in cycle {cycle} in a clean "
                           "run on two engines")
        elif name == "ENG_READY" and value != ENGINE_MASK:
            bench.fail(f"ENG_READY 0x{value:x} in cycle {cycle}")
        elif name == "LIVE":
            seen = cycle - LEVEL_DELAY
            active = any(s + MARGIN < seen < e - MARGIN
                         for s, e in zip(start, end))
            idle = seen < start[0] - MARGIN or seen > end[-1] + MARGIN
            if (active and not value & LIVE_ACTIVE) or \
                    (idle and value & LIVE_ACTIVE):
                bench.fail(f"LIVE 0x{value:x} in cycle {cycle}, experiment "
                           f"from {start} to {end}")
            if not value & LIVE_READY:
                bench.fail(f"LIVE 0x{value:x} in cycle {cycle}, core not "
                           "ready in traffic")


# =============================================================================
# STATUS, interrupt and counters
# =============================================================================

async def irq_step(bench, name, data, strb=0xF):
    """A write, then irq_o in its completion cycle and the next one."""
    op = await bench.write(name, data, strb)
    await bench.run_cycles(2)
    return bench.watch.irq_at(op.done_cycle), \
        bench.watch.irq_at(op.done_cycle + 1)


async def expect_status(bench, value, what):
    await bench.run_cycles(MARGIN)
    got = await bench.read("STATUS")
    if got != value:
        bench.fail(f"STATUS 0x{got:03x} {what}, expected 0x{value:03x}")


@cocotb.test()
async def test_status_irq(dut):
    """STATUS bits set by real events (dropped packets, a rejected round 0,
    a round 0 of the wrong length, an abort, late records), write-1-to-clear
    with every byte strobe, irq_o from the cycle after each write to
    IRQ_EN or STATUS, exact drop, abort and late counts, and CNT_CLEAR of
    single counters and by byte strobe."""
    from test_top import retag, set_index
    bench = await new_bench(dut, "test_status_irq", 3)
    d = 3
    xcfg = scaled_cfg(d)
    period = scaled_rates(d)[0]
    await bench.configure(xcfg)
    await clear_sticky(bench, irq_en=0)
    bit = {name: 1 << n for name, n in STATUS_BIT.items()}

    # dropped packets, no interrupt enabled
    bench.send([stray_packet(5), stray_packet(9, beats=3)])
    await bench.drain()
    await expect_status(bench, bit["drop"], "after two dropped packets")
    if bench.watch.irq_at(bench.cycle):
        bench.fail("irq_o high with IRQ_EN 0")

    # enable, clear other bits and other bytes, then the bit itself
    before, after = await irq_step(bench, "IRQ_EN", bit["drop"])
    if (before, after) != (0, 1):
        bench.fail(f"irq_o {before} then {after} around enabling the set "
                   "drop bit, expected 0 then 1")
    await irq_step(bench, "STATUS", STATUS_ALL & ~bit["drop"])
    await irq_step(bench, "STATUS", STATUS_ALL, strb=0xE)
    await expect_status(bench, bit["drop"], "after W1C of other bits and "
                        "bytes")
    before, after = await irq_step(bench, "STATUS", bit["drop"], strb=0x1)
    if (before, after) != (1, 0):
        bench.fail(f"irq_o {before} then {after} around clearing the drop "
                   "bit, expected 1 then 0")
    await expect_status(bench, 0, "after W1C of the drop bit")

    # rejected round 0, then the next packet dropped
    await bench.configure(scaled_cfg(d, budget=100))
    rejected = packets_of(generate(d, 3, 0.02, seed=bench.seed), period)
    bench.send(retag(rejected[:2]))
    await bench.drain()
    await expect_status(bench, bit["reject"] | bit["drop"],
                        "after a rejected round 0")

    # a round 0 of the wrong length counts as a dropped packet
    await bench.configure(xcfg)
    await bench.write("STATUS", STATUS_ALL)
    short = generate(d, 3, 0.02, seed=bench.seed + 1)
    bench.send([Packet(short.packets[0][:1], label="round 0, one beat")])
    await bench.drain()
    await expect_status(bench, bit["drop"], "after a round 0 of one beat")

    # an abort at a round gap; the packet after it is dropped
    await bench.write("STATUS", STATUS_ALL)
    exp = generate(d, 10, 0.02, seed=bench.seed + 2)
    packets = retag(packets_of(exp, period, label="gap"))
    set_index(packets[8], 10)
    bench.send(packets[:10])
    await bench.drain()
    await expect_status(bench, bit["drop"] | bit["abort"], "after an abort")

    # late records
    exp = generate(d, 2 * xcfg.period + 1, 0.02, seed=bench.seed + 3)
    packets = bench.send_experiment(exp, xcfg)
    release = packets[xcfg.period - 1].at + xcfg.latency
    bench.sink.stalls.append((release - 2, release + 3 * period))
    await bench.drain()
    await expect_status(bench, bit["drop"] | bit["abort"] | bit["late"],
                        "after late records")
    drops = expected_drops(bench)
    got = await bench.check_counters(exact_drop=drops)
    if got["CNT_ABORT"] != 1 or not got["CNT_LATE"]:
        bench.fail(f"counters {got} after one abort and late records")

    # interrupt per bit: set bits raise irq_o, clear ones do not
    status = await bench.read("STATUS")
    for n in range(len(STATUS_BIT)):
        before, after = await irq_step(bench, "IRQ_EN", 1 << n)
        want = (status >> n) & 1
        if after != want:
            bench.fail(f"irq_o {after} with IRQ_EN bit {n} alone and "
                       f"STATUS 0x{status:03x}")
        await irq_step(bench, "IRQ_EN", 0)
    await irq_step(bench, "IRQ_EN", STATUS_ALL)
    bench.apb.max_gap = 0
    clear = bench.apb_submit(REG["STATUS"], True, status & 0xFF, 0x1)
    read = bench.apb_submit(REG["STATUS"])
    await read.event.wait()
    if read.setup_cycle != clear.done_cycle + 1 or read.rdata:
        bench.fail(f"STATUS 0x{read.rdata:03x} read at once after clearing "
                   f"every set bit (write done in {clear.done_cycle}, read "
                   f"set up in {read.setup_cycle})")
    await expect_status(bench, 0, "after clearing every set bit")

    # counter clears: a bit in an unselected byte, a byte, single counters,
    # each read back by the transfers that follow at once
    counts = await bench.counters()
    bench.apb.max_gap = 0
    await bench.write("CNT_CLEAR", 1 << 8, strb=0x1)
    await bench.write("CNT_CLEAR", COUNT_ALL, strb=0x2)
    counts["CNT_DROP"] = 0
    got = await bench.counters()
    compare(bench, "after CNT_CLEAR of byte 1", got, counts)
    for n, name in enumerate(COUNTERS):
        if counts[name]:
            await bench.write("CNT_CLEAR", 1 << n)
            counts[name] = 0
            got = await bench.counters()
            compare(bench, f"after CNT_CLEAR of {name}", got, counts)
    if any(counts.values()):
        bench.fail(f"counters left after clearing each: {counts}")
    clear_tally(bench)
    bench.watch.check_live()


# =============================================================================
# Engine enable and retirement
# =============================================================================

async def run_one(bench, xcfg, rounds, salt, p=0.02):
    """One experiment at the scaled round period, whose beats must all be
    taken in the cycle they are offered, because ingest never holds the
    stream on the engines. Returns its sections."""
    mark = bench.cycle
    exp = generate(xcfg.d, rounds, p, seed=bench.seed + salt)
    packets = bench.send_experiment(exp, xcfg)
    await bench.drain()
    late = [(packet.label, packet.at, packet.accepted[0])
            for packet in packets
            if packet.accepted != list(range(packet.at, packet.at
                                             + len(packet.beats)))]
    if late:
        enabled = bench.regs.values["ENG_EN"]
        bench.fail(f"beats held with ENG_EN 0x{enabled:x} (packet, "
                   f"offered, accepted): {late[:4]}")
    return sections_after(bench, mark)


async def wait_epochs(bench, count):
    while sum(e.kind == "epoch" for e in bench.events) < count:
        await bench.run_cycles(16)
    return [e.close for e in bench.events if e.kind == "epoch"][count - 1]


@cocotb.test()
async def test_engine_regs(dut):
    """ENG_EN with one engine, each in turn, and with none, where every
    window is released not decoded with limit 0; ENG_EN changed while
    windows run; ENG_RETIRE with byte strobes and bits above the engines,
    a retirement in mid-run and the refused retirement of the last enabled
    engine; retirement kept by an APB reset and cleared by a core reset."""
    bench = await new_bench(dut, "test_engine_regs", 4)
    d = 3
    xcfg = scaled_cfg(d)
    await bench.configure(xcfg)
    await clear_sticky(bench, irq_en=0)

    # one engine at a time
    for enabled in (0b01, 0b10):
        await bench.write("ENG_EN", enabled)
        pairs = await run_one(bench, xcfg, 2 * xcfg.period + 1, enabled)
        check_copies(bench, pairs, 1)
    got = await bench.check_counters(exact_drop=0)
    if got["CNT_DUPLICATED"]:
        bench.fail(f"CNT_DUPLICATED {got['CNT_DUPLICATED']} with one "
                   "engine enabled")

    # no engine: every window not decoded
    await bench.write("ENG_EN", 0)
    bench.sb.allow_not_decoded = True
    pairs = await run_one(bench, xcfg, 2 * xcfg.period + 1, 3)
    bench.sb.allow_not_decoded = False
    for ec, sec in pairs:
        if not sec.flags & FLAG_NOT_DECODED or sec.limit != 0:
            bench.fail(f"{ec.name}: section flags {sec.flags:06b} limit "
                       f"{sec.limit} with ENG_EN 0")
    await bench.run_cycles(MARGIN)
    count = await bench.read("CNT_NOT_DECODED")
    status = await bench.read("STATUS")
    if count != len(pairs) or not (status >> STATUS_BIT["not_decoded"]) & 1:
        bench.fail(f"CNT_NOT_DECODED {count} for {len(pairs)} windows, "
                   f"STATUS 0x{status:03x}, with ENG_EN 0")
    await clear_sticky(bench, irq_en=0)

    # enables changed while windows run
    await bench.write("ENG_EN", ENGINE_MASK)
    exp = generate(d, 5 * xcfg.period + 1, 0.02, seed=bench.seed + 4)
    start = len([e for e in bench.events if e.kind == "epoch"])
    bench.send_experiment(exp, xcfg)
    close = await wait_epochs(bench, start + 2)
    await bench.wait_cycle(close.t_close + 6)
    await bench.write("ENG_EN", 0b01)
    close = await wait_epochs(bench, start + 3)
    await bench.wait_cycle(close.t_close + 3)
    await bench.write("ENG_EN", ENGINE_MASK)

    # retirement requests that must do nothing, then one that must act,
    # between the windows of an epoch
    close = await wait_epochs(bench, start + 4)
    await bench.wait_cycle(close.t_close + 700)
    for data, strb in ((0b10, 0x0), (0b10, 0xE), (WORD & ~ENGINE_MASK, 0xF),
                       (0, 0xF)):
        await bench.write("ENG_RETIRE", data, strb)
    await bench.run_cycles(MARGIN)
    retired = await bench.read("ENG_RETIRED")
    if retired:
        bench.fail(f"ENG_RETIRED 0x{retired:x} after writes that select "
                   "no engine")
    op = await bench.write("ENG_RETIRE", 0b10, strb=0x1)
    retired_at = op.done_cycle
    await bench.run_cycles(MARGIN)
    retired = await bench.read("ENG_RETIRED")
    status = await bench.read("STATUS")
    if retired != 0b10 or not (status >> STATUS_BIT["retired"]) & 1:
        bench.fail(f"ENG_RETIRED 0x{retired:x}, STATUS 0x{status:03x} "
                   "after retiring engine 1")
    await bench.write("ENG_RETIRE", 0b01)
    await bench.run_cycles(MARGIN)
    retired = await bench.read("ENG_RETIRED")
    if retired != 0b10:
        bench.fail(f"ENG_RETIRED 0x{retired:x} after a retirement request "
                   "for the last engine in service, expected it refused")
    await bench.drain()
    check_copies(bench, sections_after(bench, retired_at + MARGIN), 1)
    await bench.check_counters(exact_drop=0)

    # an APB reset keeps the retirement
    fall = bench.cycle + 4
    bench.pulse_reset("apb", fall, 12)
    await bench.wait_cycle(fall + 12 + RESET_GRACE)
    got = await read_all(bench)
    if got["ENG_RETIRED"] != 0b10 or got["ENG_EN"] != ENGINE_MASK:
        bench.fail(f"ENG_RETIRED 0x{got['ENG_RETIRED']:x}, ENG_EN "
                   f"0x{got['ENG_EN']:x} after an APB reset")
    await bench.configure(xcfg)
    pairs = await run_one(bench, xcfg, 2 * xcfg.period + 1, 5)
    check_copies(bench, pairs, 1)

    # a core reset returns the engine to service; until the pin rises the
    # register file still shows the retirement and the scrubbed engines
    fall = bench.cycle + 4
    bench.pulse_reset("core", fall, 24)
    await bench.wait_cycle(fall)
    bench.apb.max_gap = 0
    while bench.cycle < fall + 16:
        retired = await bench.read("ENG_RETIRED")
        ready = await bench.read("ENG_READY")
        if (retired, ready) != (0b10, ENGINE_MASK):
            bench.fail(f"ENG_RETIRED 0x{retired:x}, ENG_READY 0x{ready:x} "
                       "in a core reset, expected the levels held")
    bench.apb.max_gap = 2
    await bench.wait_cycle(fall + 24 + RESET_GRACE)
    await bench.wait_core_ready()
    retired = await bench.read("ENG_RETIRED")
    if retired:
        bench.fail(f"ENG_RETIRED 0x{retired:x} after a core reset")
    await run_one(bench, xcfg, 2 * xcfg.period + 1, 6)
    bench.watch.check_live()


# Retirement writes around a core reset, as cycles from the pin's fall to
# the completion of the write, with the pin low for RETIRE_RESET_LENGTH
RETIRE_RESET_LENGTH = 12
RETIRE_RESET_OFFSETS = list(range(-3, 27))


async def retire_outcome(bench):
    """ENG_RETIRED and STATUS.retired once a request has settled."""
    await bench.run_cycles(MARGIN)
    retired = await bench.read("ENG_RETIRED")
    status = await bench.read("STATUS")
    return retired, (status >> STATUS_BIT["retired"]) & 1


async def return_engines(bench):
    """A core reset, which returns every engine to service, then every
    engine enabled and STATUS cleared."""
    fall = bench.cycle + 4
    bench.pulse_reset("core", fall, RETIRE_RESET_LENGTH)
    await bench.wait_cycle(fall + RETIRE_RESET_LENGTH + RESET_GRACE)
    await bench.write("ENG_EN", ENGINE_MASK)
    await bench.wait_core_ready()
    await bench.write("STATUS", STATUS_ALL)
    await bench.run_cycles(MARGIN)
    if await bench.read("ENG_RETIRED"):
        bench.fail("stimulus: an engine still retired after a core reset")


@cocotb.test()
async def test_engine_requests(dut):
    """Engine enable and retirement requests that meet: one write that
    retires every engine, the retirement of a disabled engine and its
    enable afterwards, ENG_EN and ENG_RETIRE of one engine in back-to-back
    transfers in both orders, windows counted when no engine is in service,
    and other writes during a core reset and in the first cycle after it."""
    bench = await new_bench(dut, "test_engine_requests", 10)
    d = 3
    xcfg = scaled_cfg(d)
    await bench.configure(xcfg)
    await clear_sticky(bench, irq_en=0)
    last = 1 << (ENGINES - 1)

    # one write for every engine: the lowest-numbered engine stays, and
    # ENG_RETIRED shows it to a read done five cycles after the write
    op = await bench.write("ENG_RETIRE", ENGINE_MASK)
    seen = await bench.access(REG["ENG_RETIRED"], at=op.done_cycle + 4)
    if seen.done_cycle != op.done_cycle + 5 or \
            seen.rdata != ENGINE_MASK & ~1:
        bench.fail(f"ENG_RETIRED 0x{seen.rdata:x} read in cycle "
                   f"{seen.done_cycle} after a retirement written in "
                   f"{op.done_cycle}, expected it shown from 5 cycles later")
    got = await retire_outcome(bench)
    if got != (ENGINE_MASK & ~1, 1):
        bench.fail(f"ENG_RETIRED 0x{got[0]:x}, STATUS.retired {got[1]} "
                   f"after ENG_RETIRE 0x{ENGINE_MASK:x}, expected engine 0 "
                   "kept")
    await return_engines(bench)

    # a disabled engine is retired, and enabling it again does not return it
    await bench.write("ENG_EN", ENGINE_MASK & ~last)
    op = await bench.write("ENG_RETIRE", last)
    seen = await bench.access(REG["ENG_RETIRED"], at=op.done_cycle + 3)
    if seen.done_cycle != op.done_cycle + 4 or seen.rdata:
        bench.fail(f"ENG_RETIRED 0x{seen.rdata:x} read in cycle "
                   f"{seen.done_cycle} after a retirement written in "
                   f"{op.done_cycle}, expected it shown from 5 cycles later")
    got = await retire_outcome(bench)
    if got != (last, 1):
        bench.fail(f"ENG_RETIRED 0x{got[0]:x}, STATUS.retired {got[1]} "
                   f"after retiring disabled engine {ENGINES - 1}")
    await bench.write("ENG_EN", ENGINE_MASK)
    pairs = await run_one(bench, xcfg, 2 * xcfg.period + 1, 11)
    check_copies(bench, pairs, ENGINES - 1)
    await return_engines(bench)

    # ENG_EN leaves one engine, then at once ENG_RETIRE of it: refused
    bench.apb.max_gap = 0
    enable = bench.apb_submit(REG["ENG_EN"], True, last)
    retire = bench.apb_submit(REG["ENG_RETIRE"], True, last)
    await retire.event.wait()
    bench.regs.values["ENG_EN"] = last
    if retire.setup_cycle != enable.done_cycle + 1:
        bench.fail("stimulus: ENG_EN and ENG_RETIRE not back to back")
    got = await retire_outcome(bench)
    if got != (0, 0):
        bench.fail(f"ENG_RETIRED 0x{got[0]:x}, STATUS.retired {got[1]} "
                   f"after ENG_EN 0x{last:x} and at once ENG_RETIRE "
                   f"0x{last:x}, expected the retirement refused")
    await return_engines(bench)

    # ENG_RETIRE of one engine, then at once ENG_EN of that engine alone:
    # the retirement is taken, and no engine is left in service
    bench.apb.max_gap = 0
    retire = bench.apb_submit(REG["ENG_RETIRE"], True, last)
    enable = bench.apb_submit(REG["ENG_EN"], True, last)
    await enable.event.wait()
    bench.regs.values["ENG_EN"] = last
    bench.apb.max_gap = 2
    got = await retire_outcome(bench)
    if got != (last, 1):
        bench.fail(f"ENG_RETIRED 0x{got[0]:x}, STATUS.retired {got[1]} "
                   f"after ENG_RETIRE 0x{last:x} and at once ENG_EN "
                   f"0x{last:x}, expected the retirement taken")
    await clear_sticky(bench, irq_en=0)
    bench.sb.allow_not_decoded = True
    pairs = await run_one(bench, xcfg, 2 * xcfg.period + 1, 12)
    bench.sb.allow_not_decoded = False
    for ec, sec in pairs:
        if not sec.flags & FLAG_NOT_DECODED:
            bench.fail(f"{ec.name}: section flags {sec.flags:06b} with the "
                       "only enabled engine retired")
    await bench.run_cycles(MARGIN)
    windows = await bench.read("CNT_WINDOWS")
    count = await bench.read("CNT_NOT_DECODED")
    if (windows, count) != (len(pairs), len(pairs)):
        bench.fail(f"CNT_WINDOWS {windows}, CNT_NOT_DECODED {count} for "
                   f"{len(pairs)} windows released not decoded")
    await return_engines(bench)

    # other writes during a core reset and in the first cycle after it
    bench.send([stray_packet(5)])
    await bench.drain()
    fall = bench.cycle + 8
    length = 24
    bench.pulse_reset("core", fall, length)
    await bench.wait_cycle(fall + 4)
    await bench.write("STATUS", 1 << STATUS_BIT["drop"])
    await bench.write("CNT_CLEAR", 1 << COUNTERS.index("CNT_DROP"))
    await bench.write("LATENCY", 1_234)
    await bench.write("ENG_EN", 0b01)
    if bench.cycle >= fall + length:
        bench.fail("stimulus: writes outlasted the core reset")
    await bench.wait_cycle(fall + length - 2)
    first = bench.apb_submit(REG["BUDGET"], True, 4_321, at=fall + length)
    await first.event.wait()
    if first.setup_cycle != fall + length or first.done_cycle != \
            fall + length + 1:
        bench.fail(f"BUDGET write set up in {first.setup_cycle} and done in "
                   f"{first.done_cycle}, the pin rose in {fall + length}")
    await bench.wait_cycle(fall + length + RESET_GRACE)
    await bench.wait_core_ready()
    names = ("STATUS", "CNT_DROP", "LATENCY", "ENG_EN", "BUDGET")
    got = [await bench.read(n) for n in names]
    if got != [0, 0, 1_234, 0b01, 4_321]:
        bench.fail(f"{', '.join(names)} read {got} after a W1C, a counter "
                   "clear and writes of 1234 and 0b01 in a core reset, and "
                   "a write of 4321 in the first cycle after it")
    await bench.configure(xcfg)
    await bench.write("ENG_EN", ENGINE_MASK)
    bench.watch.check_live()


async def retire_bench(dut, name, salt):
    """A d = 3 bench with STATUS, the counters and IRQ_EN cleared, and the
    ENG_RETIRE bit of the last engine."""
    bench = await new_bench(dut, name, salt)
    xcfg = scaled_cfg(3)
    await bench.configure(xcfg)
    await clear_sticky(bench, irq_en=0)
    return bench, xcfg, 1 << (ENGINES - 1)


async def retire_around_reset(bench, which, offset, last):
    """Pulses the reset pin of `which` 40 cycles from now and submits the
    retirement of `last` to complete `offset` cycles after the pin falls.
    Returns the fall and rise cycles and the finished operation."""
    bench.apb.max_gap = 2
    fall = bench.cycle + 40
    rise = fall + RETIRE_RESET_LENGTH
    bench.pulse_reset(which, fall, RETIRE_RESET_LENGTH)
    op = bench.apb_submit(REG["ENG_RETIRE"], True, last,
                          at=fall + offset - 1)
    await op.event.wait()
    return fall, rise, op


@cocotb.test()
async def test_retire_core_reset(dut):
    """ENG_RETIRE of one engine written in each cycle from three cycles
    before a core reset pin falls to 14 cycles after it rises. A write set
    up while the core is closed (its fence up) completes with pslverr and
    retires nothing. Any other write retires the engine and sets
    STATUS.retired, and one set up before the fence rises is returned to
    service by the core reset."""
    bench, _, last = await retire_bench(dut, "test_retire_core_reset", 12)
    outcomes = []
    wrong = []
    for offset in RETIRE_RESET_OFFSETS:
        fall, rise, op = await retire_around_reset(bench, "core", offset,
                                                   last)
        if op.done_cycle != fall + offset:
            bench.fail(f"stimulus: retirement done in {op.done_cycle}, "
                       f"wanted {fall + offset}")
        await bench.wait_cycle(rise + RESET_GRACE)
        await bench.wait_core_ready()
        got = await retire_outcome(bench)
        outcomes.append((offset, op.err, *got))
        refused = core_closed(op.setup_cycle, fall, rise)
        if refused:
            want = (1, 0, 0)
        elif op.setup_cycle < fall + FENCE_RISE:
            want = (0, 0, 1)
        else:
            want = (0, last, 1)
        if (op.err, *got) != want:
            wrong.append(f"write set up {op.setup_cycle - rise:+d} cycles "
                         f"from the pin rising: pslverr {op.err}, "
                         f"ENG_RETIRED 0x{got[0]:x}, STATUS.retired {got[1]}, "
                         f"expected {want}")
        if got[0]:
            await return_engines(bench)
        else:
            await bench.write("STATUS", STATUS_ALL)
    bench.log.info("retirement around a core reset (cycle of completion "
                   "from the pin's fall, pslverr, ENG_RETIRED, "
                   "STATUS.retired): %s", outcomes)

    if wrong:
        bench.fail("ENG_RETIRE around a core reset with the pin low for "
                   f"{RETIRE_RESET_LENGTH} cycles, expected pslverr for a "
                   "write set up while the core is closed and otherwise the "
                   "engine retired with STATUS.retired set: "
                   + "; ".join(wrong))
    bench.watch.check_live()


@cocotb.test()
async def test_retire_apb_reset(dut):
    """ENG_RETIRE of one engine written in each cycle from three cycles
    before an APB reset pin falls to 14 cycles after it rises. No transfer
    completes while the register file is fenced or in reset: one caught
    there waits and completes in the first cycle after the fence.
    Retirement lives in the core, so every write retires the engine without
    an error. STATUS.retired is set by every write that completes after the
    register file's reset and cleared by that reset for the earlier ones."""
    bench, xcfg, last = await retire_bench(dut, "test_retire_apb_reset", 13)
    outcomes = []
    wrong = []
    for offset in RETIRE_RESET_OFFSETS:
        fall, rise, op = await retire_around_reset(bench, "apb", offset, last)
        await bench.wait_cycle(rise + 2 * RESET_GRACE)
        got = await retire_outcome(bench)
        outcomes.append((offset, op.done_cycle - fall, op.err, *got))
        access = op.setup_cycle + 1
        if fenced(access, fall, rise):
            done = rise + FENCE_RISE + RESET_FENCE
        else:
            done = access
        after = done >= rise
        want = (done, 0, last, int(after))
        if (op.done_cycle, op.err, *got) != want:
            wrong.append(f"write set up {op.setup_cycle - rise:+d} cycles "
                         f"from the pin rising: done "
                         f"{op.done_cycle - rise:+d}, pslverr {op.err}, "
                         f"ENG_RETIRED 0x{got[0]:x}, STATUS.retired {got[1]}, "
                         f"expected done {done - rise:+d}, no error, 0x{last:x} "
                         f"and {int(after)}")
        if got[0]:
            await return_engines(bench)
        await bench.configure(xcfg)
        await bench.write("STATUS", STATUS_ALL)
    bench.log.info("retirement around an APB reset (cycle of the setup "
                   "phase from the fall plus one, cycle of completion, "
                   "pslverr, ENG_RETIRED, STATUS.retired): %s", outcomes)
    if wrong:
        bench.fail("ENG_RETIRE around an APB reset with the pin low for "
                   f"{RETIRE_RESET_LENGTH} cycles, expected every write to "
                   "complete outside the fence and retire the engine: "
                   + "; ".join(wrong))
    bench.watch.check_live()


# =============================================================================
# Last error buffer
# =============================================================================

LAST_ERR_VALID = 1 << 3
STUCK_ENGINE = 1


@cocotb.test()
async def test_last_err(dut):
    """Bit 0 of the data mask of engine 1's result held at 1 by the
    testbench, on an experiment whose Z windows carry measurement-error
    chains and whose X windows are empty, so that B windows of basis Z run
    on both engines once the X windows are done, and disagree in their
    peel output. LAST_ERR then holds
    the error buffer with bit 2 alone, the valid bit and the two engines,
    STATUS.mismatch raises irq_o, and LAST_ERR stays through a W1C of
    STATUS, CNT_CLEAR and a core reset until an APB reset clears it. Masks
    may differ from the model only in sections flagged mismatch or run on
    one copy, and every record is checked at exactly L."""
    from test_top import StuckResultBit, StuckTolerance, time_chain
    bench = await new_bench(dut, "test_last_err", 9)
    bench.sb.allow_mismatch = True
    bench.mismatch = StuckTolerance(bench)
    d = 3
    xcfg = scaled_cfg(d)
    await bench.configure(xcfg)
    await clear_sticky(bench, irq_en=1 << STATUS_BIT["mismatch"])
    exp = generate(d, 5 * xcfg.period + 1, 0.0, seed=bench.seed)
    for epoch in range(5):
        first = epoch * xcfg.period + 1
        time_chain(exp, 1, first, first + 1)
    exp.tag.clean = False
    stuck = StuckResultBit(dut, STUCK_ENGINE, 2 * bench.cfg.VPL)
    stuck.start()
    bench.send_experiment(exp, xcfg)
    await bench.drain()
    await stuck.stop()

    own = [(ec, sec) for ec, sec in sections_after(bench, 0)
           if sec.flags & FLAG_MISMATCH
           and sec.flags & (FLAG_DUPLICATED | FLAG_VOTED)]
    flagged = [(ec, sec) for ec, sec in sections_after(bench, 0)
               if sec.flags & FLAG_MISMATCH]
    bench.log.info("engine %d results forced %d, changed %d; sections run "
                   "on two copies with a mismatch: %s", STUCK_ENGINE,
                   stuck.results, stuck.changed,
                   [f"{ec.name} {'ABF'[sec.kind]}{'XZ'[sec.basis]}"
                    for ec, sec in own])
    if not own:
        bench.fail("stimulus: no window ran on both engines with the "
                   "forced bit")
    await bench.run_cycles(MARGIN)
    value = await bench.read("LAST_ERR")
    engines = {(value >> 4) & 0xF, (value >> 8) & 0xF}
    if value & 0x7 != 0b100 or not value & LAST_ERR_VALID or \
            engines != {0, 1} or value >> 12:
        bench.fail(f"LAST_ERR 0x{value:05x}, expected error buffer 0b100, "
                   "valid, engines 0 and 1, copy 2 at 0 and two copies")
    bench.log.info("LAST_ERR 0x%05x", value)
    status = await bench.read("STATUS")
    count = await bench.read("CNT_MISMATCH")
    if status != 1 << STATUS_BIT["mismatch"] or \
            not 1 <= count <= len(flagged):
        bench.fail(f"STATUS 0x{status:03x}, CNT_MISMATCH {count} for "
                   f"{len(own)} disagreeing windows and {len(flagged)} "
                   "flagged sections")
    if not bench.watch.irq_at(bench.cycle - 1):
        bench.fail("irq_o low with STATUS.mismatch enabled")

    # kept by a W1C of STATUS, a counter clear and a core reset
    await bench.write("STATUS", STATUS_ALL)
    await bench.write("CNT_CLEAR", COUNT_ALL)
    fall = bench.cycle + 4
    bench.pulse_reset("core", fall, 12)
    await bench.wait_cycle(fall + 12 + RESET_GRACE)
    await bench.wait_core_ready()
    kept = await bench.read("LAST_ERR")
    if kept != value:
        bench.fail(f"LAST_ERR 0x{kept:05x} after a W1C of STATUS, "
                   f"CNT_CLEAR and a core reset, was 0x{value:05x}")

    # cleared by an APB reset
    fall = bench.cycle + 4
    bench.pulse_reset("apb", fall, 12)
    await bench.wait_cycle(fall + 12 + RESET_GRACE)
    cleared = await bench.read("LAST_ERR")
    if cleared:
        bench.fail(f"LAST_ERR 0x{cleared:05x} after an APB reset")
    bench.watch.check_live()


# =============================================================================
# Resets
# =============================================================================

@cocotb.test()
async def test_core_reset_regs(dut):
    """Core reset alone while a record is being sent and a packet is half
    accepted: the streams and the strobe are low in every cycle of the
    core fence,
    every register keeps its value (STATUS, IRQ_EN and irq_o, counters and
    configuration included), accesses during the reset and in the first
    cycle after it complete at once, a round 0 offered in that cycle waits
    for the scrub with LIVE showing it held, and the next experiment is
    decoded exactly."""
    from test_top import retag
    bench = await new_bench(dut, "test_core_reset_regs", 5)
    d = 3
    xcfg = scaled_cfg(d, w_space=3, w_time=1, init_basis=1, readout_basis=1)
    period = scaled_rates(d)[0]
    await bench.configure(xcfg)
    await clear_sticky(bench, irq_en=(1 << STATUS_BIT["drop"])
                       | (1 << STATUS_BIT["late"]))
    bench.send([stray_packet(7)])
    await bench.drain()

    exp = generate(d, 4 * xcfg.period, 0.02, seed=bench.seed, init_basis=1,
                   readout_basis=1)
    packets = retag(packets_of(exp, period))
    bench.send(packets[:xcfg.period])
    while not bench.sb.queue:
        await bench.run_cycles(32)
    release = bench.sb.queue[0].release
    last = xcfg.period + (release - bench.cycle) // period
    more = packets[xcfg.period:last]
    for n, packet in enumerate(more):
        packet.at = packets[xcfg.period - 1].at + (n + 1) * period
    bench.send(more, start=0)
    victim = packets[last]
    head = Packet(victim.beats[:1], lasts=[0], at=release + 4,
                  tag=victim.tag, label="head")
    bench.send([head], start=0)
    bench.sink.stalls.append((release + 3, release + 200))
    # every window of epoch 0 has its result and nothing is counted
    # from here until the reset
    await bench.wait_cycle(release - 150)
    bench.apb.max_gap = 0
    snapshot = await read_all(bench)
    if not snapshot["STATUS"] or not snapshot["CNT_WINDOWS"]:
        bench.fail("stimulus: STATUS or CNT_WINDOWS 0 before the reset")
    fall = release + 12
    length = 24
    rise = fall + length
    bench.pulse_reset("core", fall, length)
    await bench.wait_cycle(fall - 1)
    if bench.sink.record is None or not bench.sink.record.beats:
        bench.fail("stimulus: no record in progress at the reset")
    if len(head.accepted) != 1:
        bench.fail("stimulus: packet head not accepted before the reset")

    # accesses during the reset complete at once with the kept values
    during = {}
    for name in ("STATUS", "IRQ_EN", "CNT_WINDOWS", "CNT_DROP", "LATENCY",
                 "WEIGHT", "ENG_READY", "ENG_RETIRED", "LAST_ERR"):
        op = await bench.access(REG[name])
        if op.done_cycle != op.setup_cycle + 1 or op.done_cycle >= rise:
            bench.fail(f"read of {name} in the core reset from cycle "
                       f"{op.setup_cycle} to {op.done_cycle}")
        during[name] = op.rdata
    compare(bench, "during a core reset", during, snapshot, list(during))

    # first cycle after the reset: an access and a round 0
    await bench.wait_cycle(rise - 2)
    first = bench.apb_submit(REG["DIST"], at=rise)
    fresh = generate(d, 2 * xcfg.period + 1, 0.02, seed=bench.seed + 1,
                     init_basis=1, readout_basis=1)
    sent = bench.send_experiment(fresh, xcfg, start=rise)
    await first.event.wait()
    if first.setup_cycle != rise or first.done_cycle != rise + 1 or \
            first.rdata != xcfg.d:
        bench.fail(f"DIST read set up in {first.setup_cycle}, done in "
                   f"{first.done_cycle}, 0x{first.rdata:x}, the core reset "
                   f"pin rose in {rise}")
    await bench.wait_cycle(rise + RESET_GRACE)
    for _ in range(12):
        await bench.access(REG["LIVE"])
    busy = await bench.scrub_watch()
    after = await read_all(bench)
    kept = [n for n in MAPPED if n not in ("ENG_READY", "ENG_RETIRED", "LIVE")]
    compare(bench, "after a core reset", after, snapshot, kept)
    await bench.drain()
    accepted = sent[0].accepted[0]
    if busy is not None and accepted <= busy:
        bench.fail(f"round 0 accepted in cycle {accepted} while ENG_READY "
                   f"showed a scrubbing engine in cycle {busy}")
    after_reset = [(k, v) for k, v in bench.watch.live_reads
                   if rise < k < accepted]
    held = [k for k, v in after_reset if v & LIVE_HELD]
    active = [k for k, v in after_reset if v & LIVE_ACTIVE]
    if active:
        bench.fail(f"LIVE shows an experiment active in cycles {active} "
                   "after a core reset, before any round 0")
    bench.log.info("round 0 offered in cycle %d, accepted in %d, LIVE "
                   "showed it held in %d reads", rise, accepted, len(held))
    if accepted > rise + bench.scrub_max + 32:
        bench.fail(f"round 0 held {accepted - rise} cycles after the reset")
    if bench.sb.tally["experiments"] != 1:
        bench.fail("the cut experiment or the packet tail left a record")
    if not bench.watch.irq_at(bench.cycle - 1):
        bench.fail("irq_o low after a core reset with STATUS.drop enabled")
    bench.watch.check_live()


async def trace_ports(bench, first, last, names):
    """Levels of the named ports in every cycle from first to last."""
    dut = bench.dut
    trace = {name: {} for name in names}
    while True:
        await FallingEdge(dut.clk_i)
        k = bench.watch.cycle_now()
        await ReadOnly()
        if k >= first:
            for name in names:
                trace[name][k] = int(getattr(dut, name).value)
        if k >= last:
            return trace


def expect_levels(bench, what, trace, name, want):
    """want maps a cycle to the level that the port must have in it."""
    wrong = {k: trace[name][k] for k, level in want.items()
             if trace[name][k] != level}
    if wrong:
        bench.fail(f"{what}: {name} differs in cycles {sorted(wrong)}, "
                   f"seen {[trace[name][k] for k in sorted(want)]} for "
                   f"cycles {sorted(want)}, expected "
                   f"{[want[k] for k in sorted(want)]}")


@cocotb.test()
async def test_reset_pins_at_ports(dut):
    """Each reset pin reaches the ports and the kept state only through its
    controller, as section Resets gives it. The core pin falls in the
    release cycle f of a record that the sink does not take: the strobe
    pulses in f, m_axis_cmt_tvalid stays high and s_axis_syn_tready stays
    high in f to f + 2, both are low from f + 3, and the late event of
    cycle f is counted and kept. The APB pin falls with irq_o high: irq_o
    stays high in f to f + 2 and is low from f + 3. After each reset an
    access in its first open cycle completes at once with its pslverr."""
    bench = await new_bench(dut, "test_reset_pins_at_ports", 17)
    d = 3
    xcfg = scaled_cfg(d)
    await bench.configure(xcfg)
    late = 1 << STATUS_BIT["late"]
    await clear_sticky(bench, irq_en=late)
    before = await bench.counters()
    bench.send_experiment(generate(d, 2 * xcfg.period + 1, 0.02,
                                   seed=bench.seed), xcfg)
    while bench.syn.busy():
        await bench.run_cycles(16)
    due = [item.release for item in bench.sb.queue
           if item.release > bench.cycle + 24]
    if not due:
        bench.fail("stimulus: no record due after the last packet")
    fall = due[0]
    length = 16
    rise = fall + length
    bench.sink.stalls.append((fall - 2, rise + 40))
    bench.pulse_reset("core", fall, length)
    names = ("s_axis_syn_tready", "m_axis_cmt_tvalid", "flip_strobe_o")
    trace = await trace_ports(bench, fall - 1, fall + 6, names)
    expect_levels(bench, "before the core fence rises", trace,
                  "s_axis_syn_tready", {k: 1 for k in range(fall - 1,
                                                            fall + 3)})
    expect_levels(bench, "record presented in the cycle the pin fell",
                  trace, "m_axis_cmt_tvalid",
                  {k: int(k < fall + FENCE_RISE)
                   for k in range(fall, fall + 7)})
    expect_levels(bench, "strobe in the cycle the pin fell", trace,
                  "flip_strobe_o", {fall: 1})
    expect_levels(bench, "with the core fenced", trace, "s_axis_syn_tready",
                  {k: 0 for k in range(fall + FENCE_RISE, fall + 7)})

    # first open cycle after the core reset
    open_at = rise + FENCE_RISE + RESET_FENCE
    await bench.wait_cycle(open_at - 3)
    bench.apb.max_gap = 0
    retire = bench.apb_submit(REG["ENG_RETIRE"], True, 0, at=open_at)
    stray = bench.apb_submit(0x064)
    await stray.event.wait()
    bench.apb.max_gap = 2
    if (retire.setup_cycle, retire.err, stray.err) != (open_at, 0, 1):
        bench.fail(f"ENG_RETIRE write set up in {retire.setup_cycle} with "
                   f"pslverr {retire.err} and an unmapped read with "
                   f"pslverr {stray.err}, the core open from {open_at}")
    await bench.wait_core_ready()
    after = await bench.counters()
    if after["CNT_LATE"] != before["CNT_LATE"] + 1:
        bench.fail(f"CNT_LATE {after['CNT_LATE']} after a late release in "
                   f"the cycle the core pin fell, {before['CNT_LATE']} "
                   "before")
    if not (await bench.read("STATUS")) & late:
        bench.fail("STATUS.late clear after a late release in the cycle "
                   "the core pin fell")

    # APB reset with irq_o high
    await bench.run_cycles(8)
    if not bench.watch.irq_at(bench.cycle - 1):
        bench.fail("stimulus: irq_o low with STATUS.late enabled")
    fall = bench.cycle + 12
    rise = fall + length
    bench.pulse_reset("apb", fall, length)
    trace = await trace_ports(bench, fall - 1, fall + 6, ("irq_o",))
    expect_levels(bench, "around the APB pin falling", trace, "irq_o",
                  {k: int(k < fall + FENCE_RISE)
                   for k in range(fall - 1, fall + 7)})
    open_at = rise + FENCE_RISE + RESET_FENCE
    await bench.wait_cycle(open_at - 3)
    bench.apb.max_gap = 0
    stray = bench.apb_submit(0x064, at=open_at)
    status = bench.apb_submit(REG["STATUS"])
    await status.event.wait()
    bench.apb.max_gap = 2
    seen = (stray.setup_cycle, stray.done_cycle, stray.err, status.err,
            status.rdata)
    if seen != (open_at, open_at + 1, 1, 0, 0):
        bench.fail(f"(setup, done, pslverr) of an unmapped read and "
                   f"(pslverr, value) of STATUS {seen}, the register file "
                   f"open from {open_at}")
    await bench.drain()


@cocotb.test()
async def test_table_read_abandoned(dut):
    """A WT_DATA read that is not refused, set up in cycle s and abandoned
    by the master from s + 1 as presetn_i falls in s or s + 1, is dropped
    with no completion, and the first transfers after the APB fence read
    WT_ADDR 0 and WT_DATA 0 without an error."""
    bench = await new_bench(dut, "test_table_read_abandoned", 19)
    bench.apb_may_wait = lambda op, k: op.addr == REG["WT_DATA"]
    length = 10
    for lag in (0, 1):
        op = await bench.access(REG["WT_ADDR"], True, 0x40A)
        if op.err:
            bench.fail("WT_ADDR write answered pslverr")
        start = bench.cycle + 16
        read = bench.apb_submit(REG["WT_DATA"], at=start)
        read.abandon = start + 1
        bench.pulse_reset("apb", start + lag, length)
        await read.event.wait()
        if read.setup_cycle != start or read.done_cycle is not None:
            bench.fail(f"stimulus: WT_DATA read set up in "
                       f"{read.setup_cycle}, done in {read.done_cycle}, "
                       f"wanted a setup in {start} and no completion")
        open_at = start + lag + length + FENCE_RISE + RESET_FENCE
        await bench.wait_cycle(open_at - 3)
        bench.apb.max_gap = 0
        address = bench.apb_submit(REG["WT_ADDR"], at=open_at)
        data = bench.apb_submit(REG["WT_DATA"])
        await data.event.wait()
        bench.apb.max_gap = 2
        seen = (address.setup_cycle, address.rdata, address.err,
                data.rdata, data.err, data.done_cycle - data.setup_cycle)
        if seen != (open_at, 0, 0, 0, 0, 2):
            bench.fail(f"presetn_i low from s + {lag}: (setup, value, "
                       f"pslverr) of WT_ADDR and (value, pslverr, cycles) "
                       f"of WT_DATA after the fence {seen}, the register "
                       f"file open from {open_at}")
    await bench.drain()


async def caught_transfers(bench, make, fall, length):
    """Back-to-back transfers from `make(n)` from two cycles before an APB
    reset pin falls until one has waited through the internal reset.
    Returns (ops, the caught op)."""
    bench.apb.max_gap = 0
    await bench.wait_cycle(fall - 3)
    ops = []
    n = 0
    while True:
        op = make(n)
        ops.append(op)
        await op.event.wait()
        if op.done_cycle - op.setup_cycle > 1:
            return ops, op
        if op.done_cycle > fall + length + RESET_GRACE:
            bench.fail("stimulus: no transfer waited through the APB reset")
        n += 1


@cocotb.test()
async def test_apb_reset_regs(dut):
    """APB reset alone in mid-traffic. A read that waits through the
    internal reset returns the reset value, and a write that waits lands on
    the reset values. irq_o is low while the pin is low, every register
    returns to its reset value except the retirement, which the core keeps,
    the running experiment keeps its latched configuration, the counters
    restart from 0, a round header first offered in the reset waits exactly
    one cycle, and a round 0 and an access offered in the first cycle after
    the pin rises wait for the register file and see its reset values."""
    bench = await new_bench(dut, "test_apb_reset_regs", 6)
    d = 3
    xcfg = scaled_cfg(d, w_space=1, w_time=3)
    period = scaled_rates(d)[0]
    await bench.configure(xcfg)
    await bench.write("WEIGHT", 0x0701)
    await clear_sticky(bench, irq_en=1 << STATUS_BIT["drop"])
    bench.send([stray_packet(3)])
    await bench.drain()
    await bench.write("ENG_RETIRE", 0b10)
    await bench.run_cycles(MARGIN)
    if await bench.read("ENG_RETIRED") != 0b10:
        bench.fail("stimulus: engine 1 not retired")
    await bench.configure(xcfg)

    # a write caught by the reset in mid-traffic, during a release
    exp = generate(d, 4 * xcfg.period + 1, 0.02, seed=bench.seed)
    packets = bench.send_experiment(exp, xcfg)
    fall = packets[xcfg.period - 1].at + xcfg.latency + 1
    length = 12

    def write_weight(n):
        return bench.apb_submit(REG["WEIGHT"], True, 0x0F00 | (n % 15 + 1),
                                0x1)

    bench.pulse_reset("apb", fall, length)
    ops, caught = await caught_transfers(bench, write_weight, fall, length)
    bench.apb.max_gap = 2
    weight = await bench.read("WEIGHT")
    expect = 0x0200 | (caught.data & 0xF)
    if weight != expect:
        bench.fail(f"WEIGHT 0x{weight:x} after a byte-0 write of "
                   f"0x{caught.data:x} that waited through the APB reset "
                   f"(set up in {caught.setup_cycle}, done in "
                   f"{caught.done_cycle}), expected 0x{expect:x}")
    bench.log.info("write set up in %d waited to %d, pin %d to %d",
                   caught.setup_cycle, caught.done_cycle, fall, fall + length)

    # a read caught by the next reset
    await bench.write("LATENCY", 1234)
    close = await wait_epochs(bench, 3)
    fall = close.t_close + 100
    bench.pulse_reset("apb", fall, length)

    def read_latency(n):
        return bench.apb_submit(REG["LATENCY"])

    ops, caught = await caught_transfers(bench, read_latency, fall, length)
    bench.apb.max_gap = 2
    early = [op.rdata for op in ops[:-1]]
    if caught.rdata != 10_560 or any(v not in (1234, 10_560) for v in early):
        bench.fail(f"LATENCY reads {early} then {caught.rdata} across an "
                   "APB reset, the read that waited must return 10560")
    rise = fall + length
    await bench.wait_cycle(rise + 2 * RESET_GRACE)
    got = await read_all(bench)
    expect = reset_values(bench)
    expect["ENG_RETIRED"] = 0b10
    skip = {"CNT_WINDOWS", "CNT_DUPLICATED", "LIVE"}
    compare(bench, "after an APB reset in traffic", got, expect,
            [n for n in MAPPED if n not in skip])
    if not got["LIVE"] & LIVE_ACTIVE:
        bench.fail(f"LIVE 0x{got['LIVE']:x}: the experiment ended at an "
                   "APB reset")

    # a round header first offered while the register file is in reset
    # waits exactly one cycle
    header = next(p for p in packets if p.at > bench.cycle + 40)
    fall = header.at - 8
    rise = fall + 16
    bench.pulse_reset("apb", fall, 16)
    await bench.wait_cycle(header.at + 4)
    if header.accepted[:1] != [header.at + 1]:
        bench.fail(f"{header.label} offered in cycle {header.at} in an APB "
                   f"reset (pin {fall} to {rise}) accepted in "
                   f"{header.accepted[:1]}, expected one cycle later")
    await bench.drain()
    high = sum(e.sections for e in (i.ec for i in bench.done_items)
               if e.release > fall)
    low = sum(e.sections for e in (i.ec for i in bench.done_items)
              if e.t_close > rise)
    windows = await bench.read("CNT_WINDOWS")
    if not low <= windows <= high:
        bench.fail(f"CNT_WINDOWS {windows} after an APB reset in traffic, "
                   f"expected {low} to {high}")
    check_copies(bench, sections_after(bench, 0), 1)

    # an unmapped read that waits through the reset still errs
    fall = bench.cycle + 8
    bench.pulse_reset("apb", fall, length)

    def read_unmapped(n):
        return bench.apb_submit(0x064 + 4 * (n % 3))

    ops, caught = await caught_transfers(bench, read_unmapped, fall, length)
    bench.apb.max_gap = 2
    if not all(op.err and op.rdata == 0 for op in ops):
        bench.fail("unmapped reads across an APB reset: "
                   f"{[(op.err, op.rdata) for op in ops]}")
    await bench.wait_cycle(fall + length + 2 * RESET_GRACE)

    # round 0 and an access offered as the pin rises; the reset values
    # (d = 3, L = 10560) are latched, not those written before the reset
    await bench.write("LATENCY", 1_234)
    await bench.write("WEIGHT", 0x0701)
    fall = bench.cycle + 8
    bench.pulse_reset("apb", fall, length)
    rise = fall + length
    default = scaled_cfg(3, latency=10_560, budget=5_000)
    exp = generate(3, 7, 0.02, seed=bench.seed + 1)
    first = bench.apb_submit(REG["DIST"], at=rise)
    sent = bench.send_experiment(exp, default, start=rise, period=period)
    await first.event.wait()
    if first.rdata != 3:
        bench.fail(f"DIST read set up as the APB reset pin rose reads "
                   f"0x{first.rdata:x}")
    await bench.drain()
    run = bench.stream.runs[-1]
    if run.xcfg != default:
        bench.fail(f"round 0 after an APB reset latched {run.xcfg}")
    bench.log.info("round 0 offered in %d, accepted in %d, pin rose in %d",
                   rise, sent[0].accepted[0], rise)
    bench.watch.check_live()


@cocotb.test()
async def test_core_levels_apb_reset(dut):
    """ENG_RETIRED, ENG_READY and LIVE with an engine retired, every engine
    scrubbed and the core ready: a read that waits through an APB reset and
    the read that follows it at once both return the level of the core."""
    bench = await new_bench(dut, "test_core_levels_apb_reset", 11)
    last = 1 << (ENGINES - 1)
    await bench.write("ENG_RETIRE", last)
    await bench.run_cycles(MARGIN)
    levels = {"ENG_RETIRED": last, "ENG_READY": ENGINE_MASK,
              "LIVE": LIVE_READY}
    for name, level in levels.items():
        got = await bench.read(name)
        if got != level:
            bench.fail(f"stimulus: {name} 0x{got:x} before the APB reset")
    length = 12
    for name, level in levels.items():
        fall = bench.cycle + 8

        def read_level(n, name=name):
            return bench.apb_submit(REG[name])

        bench.pulse_reset("apb", fall, length)
        ops, caught = await caught_transfers(bench, read_level, fall, length)
        after = bench.apb_submit(REG[name])
        await after.event.wait()
        bench.apb.max_gap = 2
        if after.setup_cycle != caught.done_cycle + 1:
            bench.fail("stimulus: the read after the waiting one is not "
                       "back to back")
        if caught.rdata != level or after.rdata != level:
            bench.fail(f"{name} reads 0x{caught.rdata:x} after waiting "
                       f"through an APB reset and then 0x{after.rdata:x}, "
                       f"expected 0x{level:x} both times")
        await bench.wait_cycle(fall + length + 2 * RESET_GRACE)
    bench.watch.check_live()


@cocotb.test()
async def test_core_levels_core_reset(dut):
    """ENG_RETIRED, ENG_READY and LIVE read back to back across a core reset
    alone, with an engine retired, every engine scrubbed and the core ready
    before it. A read whose level falls in a cycle in which the core is
    closed returns the level held from before the reset, and the reads
    whose level falls in the first cycles after the fence drops return the
    reset values of the field table: no engine retired, none scrubbed, no
    experiment active, the core not ready and no beat held. ENG_READY then
    shows every engine once the scrub is done."""
    bench = await new_bench(dut, "test_core_levels_core_reset", 14)
    spec = RegisterMap(D_MAX, ENGINES)
    last = 1 << (ENGINES - 1)
    length = 12
    # Reads whose level falls within this many cycles of the fence dropping
    # are checked against the reset values. An engine rewrites each of its
    # (LAYERS_MAX + 1) * VPL entries after the reset, which takes longer.
    window = 8
    held = {"ENG_RETIRED": last, "ENG_READY": ENGINE_MASK,
            "LIVE": LIVE_READY}
    outcomes = []
    for name, level, lead in [(n, v, lead) for n, v in held.items()
                              for lead in (4, 3)]:
        await bench.write("ENG_RETIRE", last)
        await bench.run_cycles(MARGIN)
        got = await bench.read(name)
        if got != level:
            bench.fail(f"stimulus: {name} 0x{got:x} before the core reset")
        fall = bench.cycle + 8
        rise = fall + length
        drop = rise + FENCE_RISE + RESET_FENCE
        bench.pulse_reset("core", fall, length)
        await bench.wait_cycle(drop - 8)
        bench.apb.max_gap = 0
        ops = [bench.apb_submit(REG[name], at=drop - lead)]
        ops += [bench.apb_submit(REG[name]) for _ in range(window // 2 + 3)]
        await ops[-1].event.wait()
        bench.apb.max_gap = 2
        for op in ops:
            seen = op.done_cycle - LEVEL_DELAY
            if op.err:
                bench.fail(f"read of {name} answered pslverr")
            if seen < drop:
                want = level
            elif seen <= drop + window:
                want = spec.reset(name)
            else:
                continue
            outcomes.append((name, seen - drop, op.rdata))
            if op.rdata != want:
                bench.fail(f"{name} 0x{op.rdata:x} read in cycle "
                           f"{op.done_cycle}, level of cycle {seen}, the "
                           f"core fence dropped in {drop}: expected "
                           f"0x{want:x}")
        seen = [op.done_cycle - LEVEL_DELAY - drop for op in ops]
        if not (-2 <= max(x for x in seen if x < 0)
                and min(x for x in seen if x >= 0) <= 1):
            bench.fail(f"stimulus: levels of cycles {seen} from the fence "
                       "drop")
        await bench.wait_core_ready()
        got = await bench.read(name)
        after = {"ENG_RETIRED": 0, "ENG_READY": ENGINE_MASK,
                 "LIVE": LIVE_READY}[name]
        if got != after:
            bench.fail(f"{name} 0x{got:x} once the engines have scrubbed "
                       f"after a core reset, expected 0x{after:x}")
    bench.log.info("(register, level cycle from the fence drop, read): %s",
                   outcomes)
    bench.watch.check_live()


# =============================================================================
# Configuration write against the round 0 that latches it
# =============================================================================

async def config_latch(dut, name, salt, offsets):
    """LATENCY written with its access phase `offset` cycles from the
    acceptance of a round-0 header, for each offset. A write that completed
    two or more cycles before the header cycle is latched, one in the cycle
    before or later is not (the configuration passes one flop into the
    core), and the records leave at the L that was latched."""
    bench = await new_bench(dut, name, salt)
    d = 3
    xcfg = scaled_cfg(d)
    bench.apb.max_gap = 0
    for n, offset in enumerate(offsets):
        old = xcfg.latency + 40 * n
        new = old + 160
        await bench.configure(scaled_cfg(d, latency=old))
        await bench.run_cycles(8)
        header = bench.cycle + 20
        op = bench.apb_submit(REG["LATENCY"], True, new,
                              at=header + offset - 1)
        exp = generate(d, xcfg.period + 1, 0.02, seed=bench.seed + n)
        packets = bench.send_experiment(exp, xcfg, start=header)
        await op.event.wait()
        await bench.drain()
        accepted = packets[0].accepted[0]
        if op.done_cycle != accepted + offset:
            bench.fail(f"stimulus: write done in {op.done_cycle}, round 0 "
                       f"accepted in {accepted}, offset {offset} wanted")
        latched = bench.stream.runs[-1].xcfg.latency
        want = new if offset < -1 else old
        if latched != want:
            bench.fail(f"model latched L {latched} for offset {offset}")
        bench.log.info("write at round 0 %+d: L %d latched", offset, latched)


@cocotb.test()
async def test_config_latch(dut):
    """A LATENCY write two cycles before, in the cycle of and in the cycle
    after the acceptance of a round-0 header."""
    await config_latch(dut, "test_config_latch", 7, (-2, 0, 1))


@cocotb.test()
async def test_config_latch_previous_cycle(dut):
    """A LATENCY write whose access phase is the cycle just before the
    acceptance of a round-0 header is not latched by that round 0."""
    await config_latch(dut, "test_config_latch_previous_cycle", 8, (-1,))


# =============================================================================
# Decoding graph
# =============================================================================

@cocotb.test()
async def test_graph_circuit_rejected(dut):
    """A round 0 with GRAPH.circuit set whose bank is not loaded is
    rejected as an invalid configuration: STATUS.reject, the packets after
    it dropped, no record, and no weight bank latched (WT_STATE counts 0).
    The phenomenological experiment that follows runs and matches the
    model."""
    from test_top import retag
    bench = await new_bench(dut, "test_graph_circuit_rejected", 12)
    d = 3
    xcfg = scaled_cfg(d)
    period = scaled_rates(d)[0]
    await bench.configure(xcfg)
    await clear_sticky(bench, irq_en=0)
    bit = {name: 1 << n for name, n in STATUS_BIT.items()}

    await bench.write("WEIGHT_BANK", 1)
    await bench.write("GRAPH", 1)
    records = bench.sb.tally["records"]
    exp = generate(d, 2 * xcfg.period + 1, 0.02, seed=bench.seed)
    bench.send(retag(packets_of(exp, period, label="circuit")))
    await bench.drain()
    await expect_status(bench, bit["reject"] | bit["drop"],
                        "after a circuit-level round 0")
    state = await bench.read("WT_STATE")
    if state != 0:
        bench.fail(f"WT_STATE 0x{state:x} after a rejected circuit-level "
                   "round 0, expected 0")
    if bench.sb.tally["records"] != records:
        bench.fail("a record left for a rejected experiment")

    await bench.write("GRAPH", 0)
    await bench.write("STATUS", STATUS_ALL)
    bench.send_experiment(generate(d, 2 * xcfg.period + 1, 0.02,
                                   seed=bench.seed + 1), xcfg)
    await bench.drain()
    if bench.sb.tally["records"] == records:
        bench.fail("no record of the phenomenological experiment")
    await expect_status(bench, 0, "after a phenomenological experiment")
    await bench.check_counters()


# =============================================================================
# Build
# =============================================================================

# Tests that fail on the current RTL, with their known issues
KNOWN_ISSUES = {}

BUILDS = TopBuilds("test_top_regs", {
    "dmax3_e2": (3, 2, ["test_reg_map", "test_reads_in_traffic",
                        "test_status_irq", "test_engine_regs",
                        "test_last_err",
                        "test_core_reset_regs", "test_apb_reset_regs",
                        "test_config_latch",
                        "test_config_latch_previous_cycle",
                        "test_engine_requests",
                        "test_core_levels_apb_reset",
                        "test_retire_core_reset",
                        "test_retire_apb_reset",
                        "test_core_levels_core_reset",
                        "test_graph_circuit_rejected",
                        "test_reset_pins_at_ports",
                        "test_table_read_abandoned"]),
    "default": (11, 4, ["test_table_read_abandoned"]),
}, known=KNOWN_ISSUES)

globals().update(BUILDS.pytest_functions())
