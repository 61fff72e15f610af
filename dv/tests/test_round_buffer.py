# =============================================================================
# test_round_buffer.py : round buffer tests against a ring model
# =============================================================================

import os
import random

import cocotb
import pytest
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, RisingEdge, Timer

import sbq_runner

CLK_NS = 2


# =============================================================================
# Geometry and model
# =============================================================================

def plaquettes(d, basis):
    """(i, jh) of every plaquette of a basis, ascending."""
    out = []
    for i in range(d + 1):
        for j in range(d + 1):
            if basis == 0:
                if (i + j) % 2:
                    continue
                if i == 0:
                    ok = j % 2 == 0 and 2 <= j <= d - 1
                elif i == d:
                    ok = j % 2 == 1 and 1 <= j <= d - 2
                else:
                    ok = 1 <= j <= d - 1
            else:
                ok = (i + j) % 2 == 1 and 1 <= i <= d - 1
            if ok:
                out.append((i, j >> 1))
    return sorted(out)


class RingModel:
    """Round slots per basis, written from the round buffer description."""

    def __init__(self, slots):
        self.slots = slots
        self.reset()

    def reset(self):
        self.head = 0
        self.tail = 0
        self.used = 0
        self.entries = [[[] for _ in range(self.slots)] for _ in range(2)]
        self.covers = [[0] * self.slots for _ in range(2)]
        self.open = [[], []]

    def append(self, basis, plaq):
        assert self.used < self.slots
        self.open[basis].append(plaq)

    def close(self, covers):
        assert self.used < self.slots
        s = self.head
        for b in range(2):
            self.entries[b][s] = self.open[b]
            self.covers[b][s] = covers[b]
        self.open = [[], []]
        self.head = (self.head + 1) % self.slots
        self.used += 1
        self.settle()
        return s

    def in_use(self, s):
        return (s - self.tail) % self.slots < self.used

    def release(self, basis, first, count):
        for n in range(count):
            s = (first + n) % self.slots
            assert self.in_use(s), "test released a slot not in use"
            assert self.covers[basis][s] > 0, "test underflowed a cover count"
            self.covers[basis][s] -= 1
        self.settle()

    def settle(self):
        while self.used and not (self.covers[0][self.tail] or self.covers[1][self.tail]):
            self.tail = (self.tail + 1) % self.slots
            self.used -= 1

    def stream(self, basis, first, count):
        beats = []
        for layer in range(count):
            s = (first + layer) % self.slots
            assert self.in_use(s), "test read a slot not in use"
            beats += [(0, layer, p) for p in self.entries[basis][s]]
        beats.append((1, 0, (0, 0)))
        return beats


# =============================================================================
# Bench
# =============================================================================

class Bench:
    """Cycle loop: inputs change at the falling edge, outputs are registered."""

    def __init__(self, dut, seed):
        self.dut = dut
        self.rng = random.Random(seed)
        self.dmax = int(dut.DMax.value)
        self.slots = 7 * self.dmax
        self.s_max = (self.dmax * self.dmax - 1) // 2
        self.plaq = [plaquettes(self.dmax, b) for b in range(2)]
        self.model = RingModel(self.slots)
        self.cycle = 0
        self.ports = [dict(prefix=prefix, queue=[], held=None, cur=None, ready_p=1.0,
                           finished=None) for prefix in ("rdx", "rdz")]
        self.wr_queue = []
        self.rel_queue = []
        self.streams_checked = 0
        self.round_open = False
        self.on_close = None

    # ---- signal helpers -------------------------------------------------------

    def sig(self, name):
        return getattr(self.dut, name)

    def get(self, name):
        return int(self.sig(name).value)

    def put(self, name, value):
        self.sig(name).value = value

    def idle_inputs(self):
        for name in ("wr_valid_i", "wr_close_i", "wr_basis_i", "wr_row_i", "wr_col_i",
                     "wr_covers_x_i", "wr_covers_z_i", "rel_valid_i", "rel_basis_i",
                     "rel_first_i", "rel_count_i"):
            self.put(name, 0)
        for p in ("rdx", "rdz"):
            for name in ("req_valid_i", "req_first_i", "req_count_i"):
                self.put(f"{p}_{name}", 0)
            self.put(f"{p}_ready_i", 1)

    async def reset(self, cycles=3):
        self.put("rst_ni", 0)
        self.idle_inputs()
        for _ in range(cycles):
            await FallingEdge(self.dut.clk_i)
            self.check_reset_outputs()
        self.put("rst_ni", 1)
        self.model.reset()
        self.wr_queue.clear()
        self.rel_queue.clear()
        self.round_open = False
        for port in self.ports:
            port.update(queue=[], held=None, cur=None)

    def check_reset_outputs(self):
        assert self.get("used_o") == 0
        assert self.get("free_o") == 1
        assert self.get("wr_slot_o") == 0
        for p in ("rdx", "rdz"):
            assert self.get(f"{p}_req_ready_o") == 1
            assert self.get(f"{p}_valid_o") == 0

    # ---- stimulus queues ------------------------------------------------------

    def round_entries(self, covers, density):
        """Sorted random defects of one round, none for a basis without layer."""
        lists = []
        for b in range(2):
            if covers[b] == 0:
                lists.append([])
                continue
            lists.append([p for p in self.plaq[b] if self.rng.random() < density])
        return lists

    def queue_round(self, covers, lists, idle_p=0.0):
        """Entries of both bases interleaved at random, then the close."""
        pending = [list(lists[0]), list(lists[1])]
        ops = []
        while pending[0] or pending[1]:
            b = self.rng.choice([x for x in range(2) if pending[x]])
            ops.append(("entry", b, pending[b].pop(0)))
            while self.rng.random() < idle_p:
                ops.append(("idle",))
        ops.append(("close", covers))
        self.wr_queue.append(ops)

    def queue_read(self, basis, first, count, owner=None):
        if owner is not None:
            owner["outstanding"] = owner.get("outstanding", 0) + 1
        self.ports[basis]["queue"].append((first, count, owner))

    # ---- one cycle ------------------------------------------------------------

    async def tick(self):
        await FallingEdge(self.dut.clk_i)
        self.cycle += 1
        self.observe()
        self.drive()

    def observe(self):
        """Outputs seen now transfer at the next rising edge with the inputs driven now."""
        self.out = {}
        for b, port in enumerate(self.ports):
            p = port["prefix"]
            self.out[b] = dict(req_ready=self.get(f"{p}_req_ready_o"),
                               valid=self.get(f"{p}_valid_o"))
            if self.out[b]["valid"]:
                self.out[b]["beat"] = (self.get(f"{p}_last_o"), self.get(f"{p}_layer_o"),
                                       (self.get(f"{p}_row_o"), self.get(f"{p}_col_o")))
        self.free = self.get("free_o")
        self.used = self.get("used_o")
        self.wr_slot = self.get("wr_slot_o")

    def drive(self):
        self.drive_write()
        self.drive_release()
        for b in range(2):
            self.drive_port(b)

    def drive_write(self):
        self.put("wr_valid_i", 0)
        if not self.wr_queue:
            return
        ops = self.wr_queue[0]
        if not self.round_open:
            # a round starts only with a free slot, like ingest at a header
            if not self.free:
                return
            assert self.wr_slot == self.model.head, "write slot differs from the model"
            self.round_open = True
        op = ops.pop(0)
        if op[0] == "idle":
            return
        self.put("wr_valid_i", 1)
        if op[0] == "entry":
            _, b, (i, jh) = op
            self.put("wr_close_i", 0)
            self.put("wr_basis_i", b)
            self.put("wr_row_i", i)
            self.put("wr_col_i", jh)
            self.model.append(b, (i, jh))
        else:
            covers = op[1]
            self.put("wr_close_i", 1)
            self.put("wr_covers_x_i", covers[0])
            self.put("wr_covers_z_i", covers[1])
            self.model.close(covers)
            self.round_open = False
            self.wr_queue.pop(0)
            if self.on_close:
                self.on_close()

    def drive_release(self):
        self.put("rel_valid_i", 0)
        if not self.rel_queue:
            return
        basis, first, count = self.rel_queue.pop(0)
        self.put("rel_valid_i", 1)
        self.put("rel_basis_i", basis)
        self.put("rel_first_i", first)
        self.put("rel_count_i", count)
        self.model.release(basis, first, count)

    def drive_port(self, b):
        port = self.ports[b]
        p = port["prefix"]
        out = self.out[b]

        # a beat transfers at the next edge when ready is driven high now
        ready = 1 if self.rng.random() < port["ready_p"] else 0
        self.put(f"{p}_ready_i", ready)
        cur = port["cur"]
        if out["valid"] and ready:
            assert cur is not None, f"basis {b}: beat with no request"
            if cur["first_beat"] is None:
                cur["first_beat"] = self.cycle
            cur["got"].append(out["beat"])
            if out["beat"][0]:
                assert cur["got"] == cur["want"], (
                    f"basis {b} stream {cur['req']}: got {cur['got']} want {cur['want']}")
                self.streams_checked += 1
                port["finished"] = (cur["req"], cur["accept"], cur["first_beat"], self.cycle,
                                    len(cur["want"]))
                if cur["owner"] is not None:
                    cur["owner"]["outstanding"] -= 1
                port["cur"] = None

        # a request is held, unchanged, until the port is idle
        if port["held"] is None and port["queue"]:
            port["held"] = port["queue"].pop(0)
        held = port["held"]
        self.put(f"{p}_req_valid_i", int(held is not None))
        if held is None:
            return
        first, count, owner = held
        self.put(f"{p}_req_first_i", first)
        self.put(f"{p}_req_count_i", count)
        if out["req_ready"]:
            assert port["cur"] is None, f"basis {b}: request taken before the end beat"
            port["cur"] = dict(req=(first, count), want=self.model.stream(b, first, count),
                               got=[], accept=self.cycle, first_beat=None, owner=owner)
            port["held"] = None

    # ---- waits and checks -----------------------------------------------------

    def busy(self):
        return bool(self.wr_queue or self.rel_queue or
                    any(p["queue"] or p["held"] or p["cur"] for p in self.ports))

    async def run_until_idle(self, limit=200000):
        start = self.cycle
        while self.busy():
            await self.tick()
            assert self.cycle - start < limit, "bench did not drain"

    async def settle_and_check(self):
        """After traffic stops, the tail has passed every free slot."""
        await self.run_until_idle()
        for _ in range(self.slots + 6):
            await self.tick()
        assert self.used == self.model.used, f"used {self.used} model {self.model.used}"
        assert self.free == int(self.model.used < self.slots)
        assert self.wr_slot == self.model.head


async def start(dut, seed):
    # Reset from time 0: flops and RAM words start random, and only the reset
    # may give them meaning.
    dut.rst_ni.value = 0
    dut.clk_i.value = 0
    await Timer(1, unit="ns")
    cocotb.start_soon(Clock(dut.clk_i, CLK_NS, unit="ns").start())
    bench = Bench(dut, seed)
    await RisingEdge(dut.clk_i)
    await bench.reset()
    return bench


# =============================================================================
# Directed tests
# =============================================================================

@cocotb.test()
async def wrap_and_read(dut):
    """Rounds wrap the ring several times, each window read then released."""
    bench = await start(dut, 1)
    slots = bench.slots
    window = 3
    rounds = 3 * slots + 5
    for r in range(rounds):
        lists = bench.round_entries((1, 1), 0.15)
        bench.queue_round((1, 1), lists)
        if r % window == window - 1:
            first = (r - window + 1) % slots
            await bench.run_until_idle()
            for b in range(2):
                bench.queue_read(b, first, window)
            await bench.run_until_idle()
            for b in range(2):
                bench.rel_queue.append((b, first, window))
    await bench.settle_and_check()
    assert bench.streams_checked >= 2 * (rounds // window)


@cocotb.test()
async def full_and_backpressure(dut):
    """The ring fills, free_o drops and the writer waits until a release."""
    bench = await start(dut, 2)
    slots = bench.slots
    for _ in range(slots + 4):
        bench.queue_round((1, 1), bench.round_entries((1, 1), 0.1))
    for _ in range(100 * slots):
        await bench.tick()
        if len(bench.wr_queue) == 4 and not bench.round_open:
            break
    for _ in range(4):
        await bench.tick()
    assert bench.free == 0 and bench.used == slots
    assert len(bench.wr_queue) == 4
    for _ in range(20):
        await bench.tick()
        assert len(bench.wr_queue) == 4 and bench.free == 0
    # X alone does not free the oldest rounds, because Z still covers them
    bench.rel_queue.append((0, 0, 4))
    for _ in range(10):
        await bench.tick()
    assert bench.free == 0 and len(bench.wr_queue) == 4
    bench.rel_queue.append((1, 0, 4))
    await bench.run_until_idle()
    assert bench.model.used == slots
    for _ in range(4):
        await bench.tick()
    assert bench.free == 0 and bench.used == slots
    # free everything in windows that span the wrap
    chunk = 3 * bench.dmax
    first = bench.model.tail
    for start_at in range(0, slots, chunk):
        count = min(chunk, slots - start_at)
        for b in range(2):
            bench.queue_read(b, (first + start_at) % slots, count)
        await bench.run_until_idle()
        for b in range(2):
            bench.rel_queue.append((b, (first + start_at) % slots, count))
    await bench.settle_and_check()
    assert bench.used == 0


@cocotb.test()
async def out_of_order_free(dut):
    """Later windows released first; the tail waits for the oldest."""
    bench = await start(dut, 3)
    for _ in range(12):
        bench.queue_round((1, 2), bench.round_entries((1, 2), 0.1))
    await bench.settle_and_check()
    assert bench.used == 12
    # X windows 0..3, 4..7, 8..11; Z windows 0..5 and 6..11 twice each
    bench.rel_queue += [(0, 8, 4), (0, 4, 4), (1, 6, 6), (1, 6, 6)]
    await bench.settle_and_check()
    assert bench.used == 12
    bench.rel_queue += [(1, 0, 6)]
    await bench.settle_and_check()
    assert bench.used == 12
    bench.rel_queue += [(1, 0, 6)]
    await bench.settle_and_check()
    assert bench.used == 12
    bench.rel_queue += [(0, 0, 4)]
    await bench.settle_and_check()
    assert bench.used == 0


@cocotb.test()
async def zero_covers(dut):
    """A basis with no layer has cover 0; both zero frees the slot at once."""
    bench = await start(dut, 4)
    bench.queue_round((1, 0), bench.round_entries((1, 0), 0.3))
    bench.queue_round((0, 1), bench.round_entries((0, 1), 0.3))
    bench.queue_round((0, 0), [[], []])
    bench.queue_round((2, 0), bench.round_entries((2, 0), 0.3))
    await bench.settle_and_check()
    assert bench.used == 4
    bench.queue_read(0, 0, 4)
    bench.queue_read(1, 0, 4)
    await bench.run_until_idle()
    bench.rel_queue += [(0, 0, 1), (1, 1, 1)]
    await bench.settle_and_check()
    assert bench.used == 1
    bench.rel_queue += [(0, 3, 1)]
    await bench.settle_and_check()
    assert bench.used == 1
    bench.rel_queue += [(0, 3, 1)]
    await bench.settle_and_check()
    assert bench.used == 0
    # a round with both covers 0 alone is passed at once
    bench.queue_round((0, 0), [[], []])
    await bench.settle_and_check()
    assert bench.used == 0


@cocotb.test()
async def sparse_stream_rate(dut):
    """Empty layers cost no cycles: one beat per cycle from the first beat."""
    bench = await start(dut, 5)
    slots = bench.slots
    # park the head near the end so the window spans the wrap
    for _ in range(slots - 5):
        bench.queue_round((0, 0), [[], []])
    await bench.settle_and_check()
    assert bench.model.head == slots - 5
    n = min(3 * bench.dmax, slots)
    first = bench.model.head
    for r in range(n):
        lists = [[], []]
        if r in (0, 2, n - 1):
            lists = [bench.plaq[0][-2:], bench.plaq[1][:1]]
        bench.queue_round((1, 1), lists)
    # an empty window too
    bench.queue_round((1, 1), [[], []])
    await bench.settle_and_check()
    for b in range(2):
        bench.queue_read(b, first, n)
    await bench.run_until_idle()
    for b in range(2):
        req, accept, first_beat, last_beat, beats = bench.ports[b]["finished"]
        assert last_beat - first_beat == beats - 1, "stream has bubbles"
        assert first_beat - accept <= 8, f"first beat after {first_beat - accept} cycles"
        dut._log.info("basis %d: %d beats over %d layers, first beat %d cycles after request",
                      b, beats, n, first_beat - accept)
    empty = (first + n) % slots
    for b in range(2):
        bench.queue_read(b, empty, 1)
    await bench.run_until_idle()
    for b in range(2):
        assert bench.ports[b]["finished"][4] == 1
    for b in range(2):
        bench.rel_queue += [(b, first, n), (b, empty, 1)]
    await bench.settle_and_check()
    assert bench.used == 0


@cocotb.test()
async def reader_backpressure(dut):
    """Random ready on both readers, dense windows."""
    bench = await start(dut, 6)
    for port in bench.ports:
        port["ready_p"] = 0.4
    for _ in range(6):
        bench.queue_round((1, 1), bench.round_entries((1, 1), 0.7))
    await bench.settle_and_check()
    for rep in range(3):
        for b in range(2):
            bench.queue_read(b, rep, 6 - rep)
    await bench.run_until_idle()
    for b in range(2):
        bench.rel_queue.append((b, 0, 6))
    await bench.settle_and_check()
    assert bench.used == 0


# =============================================================================
# Random traffic
# =============================================================================

class Scheduler:
    """Random windows per basis with cover counts up to 3, out-of-order release."""

    def __init__(self, bench, rounds, max_len):
        self.bench = bench
        rng = bench.rng
        self.windows = []
        covers = [[0] * rounds for _ in range(2)]
        for b in range(2):
            start_at = 0
            while start_at < rounds:
                length = min(rng.randint(1, max_len), rounds - start_at)
                span = range(start_at, start_at + length)
                if all(covers[b][r] < 3 for r in span):
                    for r in span:
                        covers[b][r] += 1
                    self.windows.append(dict(basis=b, first_round=start_at, count=length,
                                             reads=rng.choice([0, 1, 1, 2])))
                    start_at += rng.randint(1, length + 2)
                else:
                    start_at += 1
        self.covers = covers
        self.rounds = rounds
        self.closed = 0
        self.slot_of = {}
        self.ready = []
        self.released = 0

    def on_close(self):
        r = self.closed
        self.slot_of[r] = (self.bench.model.head - 1) % self.bench.slots
        self.closed += 1
        for w in self.windows:
            if w["first_round"] + w["count"] == self.closed:
                w["first"] = self.slot_of[w["first_round"]]
                self.ready.append(w)

    def step(self):
        rng = self.bench.rng
        for w in self.ready:
            port = self.bench.ports[w["basis"]]
            if w["reads"] and not port["queue"] and rng.random() < 0.3:
                self.bench.queue_read(w["basis"], w["first"], w["count"], owner=w)
                w["reads"] -= 1
        if self.bench.rel_queue or not self.ready or rng.random() < 0.5:
            return
        w = rng.choice(self.ready)
        if w["reads"] or w.get("outstanding", 0):
            return
        self.ready.remove(w)
        self.bench.rel_queue.append((w["basis"], w["first"], w["count"]))
        self.released += 1


async def random_traffic(bench, rounds, reset_at=None):
    max_len = 2 * bench.dmax
    sched = Scheduler(bench, rounds, max_len)
    bench.on_close = sched.on_close
    for port in bench.ports:
        port["ready_p"] = bench.rng.choice([1.0, 0.8, 0.5])
    for r in range(rounds):
        covers = (sched.covers[0][r], sched.covers[1][r])
        bench.queue_round(covers, bench.round_entries(covers, bench.rng.choice([0.0, 0.05, 0.3])),
                          idle_p=0.2)
    cycles = 0
    while sched.released < len(sched.windows):
        await bench.tick()
        sched.step()
        cycles += 1
        if reset_at is not None and cycles == reset_at:
            return sched, True
        if cycles % 1500 == 0:
            bench.dut._log.info("cycle %d: %d rounds closed, %d of %d windows released, used %d",
                                cycles, sched.closed, sched.released, len(sched.windows),
                                bench.used)
        assert cycles < 400000, "random traffic did not finish"
    bench.on_close = None
    await bench.settle_and_check()
    assert bench.used == 0
    return sched, False


@cocotb.test()
async def random_rounds(dut):
    """Random windows, reads, releases and back-pressure over several wraps."""
    bench = await start(dut, 7)
    rounds = int(os.environ.get("SBQ_RB_ROUNDS", "0")) or 3 * bench.slots
    sched, _ = await random_traffic(bench, rounds)
    dut._log.info("%d windows, %d streams checked", len(sched.windows), bench.streams_checked)


@cocotb.test()
async def reset_mid_traffic(dut):
    """A core reset during writes, streams and releases clears every state."""
    bench = await start(dut, 8)
    for attempt, at in enumerate((157, 411)):
        await random_traffic(bench, 2 * bench.slots, reset_at=at)
        bench.on_close = None
        dut._log.info("reset %d at cycle %d: used %d, X busy %d, Z busy %d", attempt, at,
                      bench.used, 1 - bench.out[0]["req_ready"], 1 - bench.out[1]["req_ready"])
        await bench.reset(cycles=2)
        await bench.tick()
        bench.check_reset_outputs()
    await random_traffic(bench, bench.slots)


# =============================================================================
# Builds
# =============================================================================

SOURCES = [str(sbq_runner.RTL / f) for f in (
    "sbq_pkg.sv", "sbq_ram_1r1w.sv", "sbq_fifo.sv", "sbq_round_buffer.sv")] + [
    str(sbq_runner.TB / "sbq_round_buffer_tb.sv")]


@pytest.mark.parametrize("dmax", [3, 11, 17])
def test_round_buffer(dmax):
    sbq_runner.run(
        toplevel="sbq_round_buffer_tb",
        sources=SOURCES,
        test_module="test_round_buffer",
        build_name=f"round_buffer_d{dmax}",
        parameters={"DMax": dmax, "NumEngines": 4},
    )
