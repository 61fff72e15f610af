# =============================================================================
# test_top_circuit.py : circuit-level experiments at the top ports
# =============================================================================

import os
import sys
from dataclasses import dataclass, replace
from pathlib import Path

import cocotb
import numpy as np

sys.path.insert(0, str(Path(__file__).resolve().parent))
sys.path.insert(0, str(Path(__file__).resolve().parents[1]))

import sbq_env  # noqa: E402
from sbq_env import (  # noqa: E402
    FENCE_DROP, RESET_GRACE, STATUS_BIT, Packet, RegShadow, Tag,
    clear_sticky, scaled_cfg)
from sbq_top_build import TopBuilds  # noqa: E402
from test_top_weights import (  # noqa: E402
    TableBench, access, expect, halves, load_bank, set_addr, state,
    taken, write_word)
from model.circuit import (  # noqa: E402
    CODE_AD, CODE_BD, CODE_DL, CODE_DR, CODE_HD, CODE_TD, CODE_UL, CODE_UR,
    FIELD_OF_CODE, SLOT_ABT, SLOT_AT, SLOT_BT, SLOT_T, slab_word)
from model.circuit_noise import CircuitNoise  # noqa: E402
from model.constants import (  # noqa: E402
    BASIS_X, BASIS_Z, KIND_A, KIND_F, Cfg)
from model.experiment import (  # noqa: E402
    CIRCUIT_CLASSES, GRAPH_CIRCUIT, GRAPH_PHENOMENOLOGICAL, StreamModel,
    XCfg, predict_record, scaled_rates)
from model.geometry import (  # noqa: E402
    Geometry, all_plaquettes, plaquette_support)
from model.noise import (  # noqa: E402
    Experiment, header_beat, next_round_index, pack_bits)
from model.weight_table import (  # noqa: E402
    BASES, ROUND0_LATCHED, ROUND0_REJECT, WT_DATA, Access,
    WeightTable)

D_MAX = int(os.environ.get("SBQ_DMAX", "5"))
VPL = Cfg(D_MAX).VPL
HALF = Cfg(D_MAX).HALF

# ---------------------------------------------------------------- noise rates

# per-edge rate of the decoding sanity run in circuit mode
SANITY_RATE = 0.004

# per-edge rate at which scaled-budget A windows overflow
DENSE_RATE = 0.03

# per-edge rate of the duplicated-share run
SHARE_RATE = 0.001

# core and APB pin low time in the reset tests, in cycles
RESET_LENGTH = 12


# =============================================================================
# Configuration latched with its slab
# =============================================================================

@dataclass(frozen=True)
class CircuitCfg(XCfg):
    """Latched configuration with the weight table model's verdict on the
    round 0 that latched it, which stands for the bank's loaded state."""
    table_ok: bool = True

    def valid(self, d_max, flags_decode=None):
        return XCfg.valid(replace(self, bank_loaded=self.table_ok), d_max,
                          flags_decode)


class CircuitShadow(RegShadow):
    """Configuration registers whose latched view carries the table verdict
    and the slab words of the latched bank."""

    def __init__(self, d_max, engines):
        super().__init__(d_max, engines)
        self.verdict = True
        self.slabs = ()

    def xcfg(self, k=None):
        plain = super().xcfg(k)
        if k is None:
            return plain
        fields = dict(plain.__dict__, slabs=self.slabs)
        return CircuitCfg(**fields, table_ok=self.verdict)


# =============================================================================
# Bench
# =============================================================================

class CircuitBench(TableBench):
    """Table bench whose round 0 of GRAPH.circuit latches the bank when it
    is loaded for both bases, and whose records are predicted on the
    circuit-level graph with the latched slab."""

    def __init__(self, dut, seed, name):
        super().__init__(dut, seed, name)
        self.regs = CircuitShadow(self.d_max, self.engines)
        self.table = WeightTable(self.d_max, circuit_taken=True)
        self.read_waits = []

    def _check(self, op):
        """TableBench's check, with a WT_DATA read allowed up to VPL + 1
        wait states, because a dispatch read of its basis goes first."""
        table = self.table
        access_ = Access(op.addr, op.write, op.data, op.strb,
                         op.setup_cycle,
                         closed=self.core_closed_at(op.setup_cycle))
        plain_read = op.addr == WT_DATA and not op.write and \
            not table.refusal(access_)
        waits = op.done_cycle - op.setup_cycle - 1
        normal_waits = 0
        if plain_read:
            normal_waits = waits if 1 <= waits <= VPL + 1 else 1
        fence = self.fence_of(op.setup_cycle + 1 + normal_waits)
        if fence is None:
            fence = self.fence_of(op.setup_cycle + 1)
        if fence is not None:
            access_.held = True
            access_.closed = self.core_closed_at(fence[1] + FENCE_DROP - 1)
            done = fence[1] + FENCE_DROP
        else:
            done = op.setup_cycle + 1 + normal_waits
            if plain_read:
                self.read_waits.append(normal_waits)
        address = table.addr
        want = table.access(access_, done)
        op.model = want
        self.table_log.append((op, want))
        seen = (op.rdata, op.err, op.done_cycle)
        expected = (want.rdata, want.err, done)
        if seen != expected:
            kind = f"write 0x{op.data:08x} pstrb {op.strb:x}" if op.write \
                else "read"
            why = f", refused: {want.refusal}" if want.refusal else ""
            self.fail(
                f"table register 0x{op.addr:03x} {kind} at WT_ADDR "
                f"0x{address:03x} set up in cycle {op.setup_cycle}: (data, "
                f"pslverr, done) seen (0x{seen[0]:x}, {seen[1]}, {seen[2]}),"
                f" expected (0x{expected[0]:x}, {expected[1]}, "
                f"{expected[2]}){why}")


async def new_bench(dut, name, salt):
    bench = await sbq_env.new_bench(dut, name, salt, kind=CircuitBench)
    bench.apb.max_gap = 1
    return bench


# =============================================================================
# Slabs and table loading
# =============================================================================

CLASS_FIELDS = {
    "space": (FIELD_OF_CODE[CODE_DR], FIELD_OF_CODE[CODE_DL],
              FIELD_OF_CODE[CODE_UL], FIELD_OF_CODE[CODE_UR]),
    "time": (FIELD_OF_CODE[CODE_TD],),
    "diagonal": (FIELD_OF_CODE[CODE_AD], FIELD_OF_CODE[CODE_BD]),
    "hook": (FIELD_OF_CODE[CODE_HD],),
}


def class_slab(space=2, time=2, diagonal=2, hook=2, unused=0):
    """VPL equal words with one weight per edge class."""
    weights = {"space": space, "time": time, "diagonal": diagonal,
               "hook": hook}
    fields = {field: weights[name] for name, group in CLASS_FIELDS.items()
              for field in group}
    fields[2] = unused
    return (slab_word(fields),) * VPL


def random_slab(rng, low=2, high=3):
    """A word per slot with every field drawn from low to high, field 2
    free."""
    words = []
    for _ in range(VPL):
        fields = {field: rng.randint(low, high) for field in range(9)}
        fields[2] = rng.randint(0, 15)
        words.append(slab_word(fields))
    return tuple(words)


async def load_slabs(bench, bank, slabs):
    """Both bases of one bank, X then Z."""
    for basis in range(BASES):
        await load_bank(bench, basis, bank, list(slabs[basis]))
    loaded = (await state(bench)) & 0xF
    for basis in range(BASES):
        if not (loaded >> (2 * basis + bank)) & 1:
            bench.fail(f"{'XZ'[basis]} bank {bank} not loaded after its "
                       f"{VPL} words (WT_STATE loaded 0x{loaded:x})")


async def program(bench, xcfg):
    """Configuration registers, GRAPH and WEIGHT_BANK."""
    await access(bench, "GRAPH", True, xcfg.graph)
    await access(bench, "WEIGHT_BANK", True, xcfg.weight_bank)
    await bench.configure(replace(xcfg, slabs=()))


def circuit_cfg(d, bank=0, **changes):
    return scaled_cfg(d, graph=GRAPH_CIRCUIT, weight_bank=bank, **changes)


# =============================================================================
# Circuit-level experiments as syndrome packets
# =============================================================================

@dataclass
class CircuitExp:
    """A generated experiment with the edges that fired per basis."""
    exp: Experiment
    fired: dict
    noise: dict


def circuit_experiment(d, rounds, rate, seed, basis=BASIS_X, forced=None,
                       stamp0=None):
    """Rounds of both bases from the model's circuit-level generator, every
    edge faulted at `rate`, closed by the data-qubit readout of `basis`,
    which is also the initialized basis. forced(basis, edge) names edges
    that fire whatever the draw. The readout basis's graph holds the
    closing layer, closed above, and the other basis's graph is open above;
    the other basis's round 0 only sets its reference, so the events of its
    layer 0 are never seen."""
    rng = np.random.default_rng(seed)
    probabilities = {name: rate for name in CIRCUIT_CLASSES}
    exp = Experiment(d, rounds, basis, basis)
    events, fired_edges, noises, flips = {}, {}, {}, None
    for b in (BASIS_X, BASIS_Z):
        readout = b == basis
        noise = CircuitNoise(d, D_MAX, b, rounds + int(readout),
                             probabilities, 0, int(not readout),
                             seed=int(rng.integers(1 << 31)))
        fired = noise.rng.random(len(noise.edges)) < noise.prob
        if forced is not None:
            for n, edge in enumerate(noise.edges):
                if forced(b, edge):
                    fired[n] = True
        layers, qubits = noise.apply(fired)
        events[b] = layers
        fired_edges[b] = [noise.edges[n] for n in np.flatnonzero(fired)]
        noises[b] = noise
        if readout:
            flips = qubits

    geos = {b: Geometry(d, D_MAX, b) for b in (BASIS_X, BASIS_Z)}
    plaqs = all_plaquettes(d)
    syndrome = {}
    for b in (BASIS_X, BASIS_Z):
        syndrome[b] = {(i, j): 0 if b == basis else int(rng.integers(2))
                       for i, j in geos[b].plaquettes}
    stamp = int(rng.integers(0, 1 << 47)) if stamp0 is None else stamp0
    step = int(rng.integers(1, 5000))
    index = 0
    for t in range(rounds):
        for b in (BASIS_X, BASIS_Z):
            if t == 0 and b != basis:
                continue
            for p in events[b][t]:
                syndrome[b][geos[b].ij(p)] ^= 1
        bits = [syndrome[b][(i, j)] for b, i, j in plaqs]
        exp.packets.append([header_beat(index, 0, stamp + t * step)]
                           + pack_bits(bits))
        exp.indices.append(index)
        exp.stamps.append(stamp + t * step)
        exp.syndromes.append({b: dict(syndrome[b]) for b in syndrome})
        index = next_round_index(index)

    # the readout reproduces the closing layer's events
    readout = [int(flips[r, c]) for r in range(d) for c in range(d)]
    for i, j in geos[basis].plaquettes:
        value = 0
        for r, c in plaquette_support(d, i, j):
            value ^= readout[r * d + c]
        closing = int(geos[basis].p(i, j) in events[basis][rounds])
        assert value == syndrome[basis][(i, j)] ^ closing, \
            f"readout of ({i}, {j}) disagrees with the closing layer"
    exp.packets.append([header_beat(index, 1, stamp + rounds * step)]
                       + pack_bits(readout))
    exp.indices.append(index)
    exp.stamps.append(stamp + rounds * step)
    exp.readout = readout
    exp.frame = {basis: flips.copy(), 1 - basis: np.zeros((d, d), np.uint8)}
    exp.frame0 = {b: np.zeros((d, d), np.uint8) for b in (BASIS_X, BASIS_Z)}
    exp.tag = Tag(exp, seed, rate, rate)
    return CircuitExp(exp, fired_edges, noises)


def packets(cexp, period, label, start=0, gap=0.0):
    exp = cexp.exp
    out = []
    for n, beats in enumerate(exp.packets):
        kind = "closing" if n == exp.rounds else f"round {exp.indices[n]}"
        out.append(Packet(list(beats), at=start + n * period, gap=gap,
                          tag=exp.tag, label=f"{label} {kind}"))
    return out


def offline(cexp, xcfg, slabs):
    """The model's window cases of an experiment at full BUDGET, before it
    is sent, in epoch order."""
    stream = StreamModel(D_MAX)
    latched = CircuitCfg(**dict(xcfg.__dict__, slabs=tuple(slabs)))
    cases = []
    cycle = 0
    for beats in cexp.exp.packets:
        for n, beat in enumerate(beats):
            cycle += 1
            for event in stream.beat(beat, int(n == len(beats) - 1), cycle,
                                     lambda: latched):
                if event.kind == "epoch":
                    cases += predict_record(event.close, D_MAX).windows
    return cases


def corrected(cases, slots, where=None):
    """(window, correction) pairs of the given slots, filtered by
    where(case, correction)."""
    out = []
    for case in cases:
        if case.not_decoded:
            continue
        for corr in case.result.corrections:
            if corr.slot in slots and (where is None or where(case, corr)):
                out.append((case.name, corr))
    return out


async def run_circuit(bench, xcfg, cexp, label, gap=0.0, start=None):
    """Programs the registers, sends one experiment and waits for its
    records."""
    await program(bench, xcfg)
    period = scaled_rates(xcfg.d)[0]
    sent = packets(cexp, period, label, gap=gap)
    bench.send(sent, start)
    await bench.drain()
    return sent


def experiments_decoded(bench, count):
    expect(bench, "experiments with every record checked",
           bench.sb.tally["experiments"], count)


# =============================================================================
# Random circuit-level experiments
# =============================================================================

async def random_experiments(dut, name, salt):
    """Circuit-level experiments at the build's D_MAX, at the 0.4 % per-edge
    rate of the decoding sanity run: one with the uniform slab of that run
    in bank 0 and the X basis, one with random weights of 2 and 3 in bank 1
    and the Z basis. Every record and strobe leaves at exactly L and equals
    the model, and where no section of the readout basis overflowed, its
    committed corrections leave no plaquette odd. WT_DATA reads run back
    to back through the first experiment, each with one to VPL + 1 wait
    states, and some wait behind a dispatch read of the slab."""
    bench = await new_bench(dut, name, salt)
    d = D_MAX
    slabs = {0: (class_slab(),) * 2,
             1: (random_slab(bench.rng), random_slab(bench.rng))}
    for bank in (0, 1):
        await load_slabs(bench, bank, slabs[bank])
    await clear_sticky(bench)
    for n, (bank, basis) in enumerate(((0, BASIS_X), (1, BASIS_Z))):
        xcfg = circuit_cfg(d, bank, init_basis=basis,
                           readout_basis=basis)
        cexp = circuit_experiment(d, 3 * xcfg.period + 2, SANITY_RATE,
                                  bench.seed + n, basis)
        await program(bench, xcfg)
        sent = packets(cexp, scaled_rates(d)[0], f"d{d} bank{bank}",
                       gap=0.1)
        bench.send(sent)

        # table reads back to back through the first experiment
        while n == 0 and not sent[-1].accepted:
            await access(bench, "WT_DATA")
        await bench.drain()
    experiments_decoded(bench, 2)
    bench.log.info("readout bases checked for odd plaquettes: %d",
                   bench.sb.residual_checked)
    waits = bench.read_waits
    bench.log.info("%d table reads in traffic, wait states %d to %d",
                   len(waits), min(waits), max(waits))
    expect(bench, "a table read waited behind a dispatch read",
           max(waits) > 1, True)
    await bench.check_counters(exact_drop=0)
    bench.sync()


@cocotb.test()
async def test_circuit_random(dut):
    """Random circuit-level experiments at d = D_MAX of 3, 5 and 7."""
    await random_experiments(dut, "test_circuit_random", 1)


@cocotb.test()
async def test_circuit_d11(dut):
    """Random circuit-level experiments at d = 11 and the scaled rates."""
    await random_experiments(dut, "test_circuit_d11", 1)


# =============================================================================
# 1. Both bases' A windows in one cycle, with overflow
# =============================================================================

@cocotb.test()
async def test_both_bases_overflow(dut):
    """Dense circuit-level noise in both bases, so that A_k X and A_k Z
    close with the same beat and are dispatched together, each with its
    slab read from its own basis's table port, and A windows of both bases
    overflow. A light experiment follows at once. Every record, overflow
    sections included, equals the model at exactly L, and no engine reaches
    its cycle backstop."""
    bench = await new_bench(dut, "test_both_bases_overflow", 2)
    d = min(5, D_MAX)
    slabs = (random_slab(bench.rng, 1, 3), random_slab(bench.rng, 1, 3))
    await load_slabs(bench, 0, slabs)
    await clear_sticky(bench)
    xcfg = circuit_cfg(d, 0)
    rounds = 3 * xcfg.period + 1
    chosen = None
    for attempt in range(8):
        cexp = circuit_experiment(d, rounds, DENSE_RATE,
                                  bench.seed + 100 * attempt)
        cases = offline(cexp, xcfg, slabs)
        heavy = {}
        for case in cases:
            if case.kind == KIND_A and case.result is not None and \
                    case.result.overflow:
                heavy.setdefault(case.name[:-1], set()).add(case.basis)
        both = [name for name, bases in heavy.items() if len(bases) == 2]
        if both:
            bench.log.info("A windows overflowing in both bases: %s", both)
            chosen = cexp
            break
    if chosen is None:
        bench.fail("stimulus: no seed gave an A_k overflowing in both bases")
    light = circuit_experiment(d, 2 * xcfg.period + 1, SANITY_RATE,
                               bench.seed + 1)
    await program(bench, xcfg)
    period = scaled_rates(d)[0]
    dense = packets(chosen, period, f"dense d{d}")
    bench.send(dense)
    bench.send(packets(light, period, f"light d{d}"),
               start=dense[-1].at + period)
    await bench.drain()
    experiments_decoded(bench, 2)
    expect(bench, "overflow sections seen", bench.sb.tally["overflow"] > 0,
           True)
    status = await bench.read("STATUS")
    expect(bench, "STATUS.backstop", (status >> STATUS_BIT["backstop"]) & 1,
           0)
    await bench.check_counters(exact_drop=0)
    bench.sync()


# =============================================================================
# 2. A chain across an A/B boundary on a space-time diagonal
# =============================================================================

def boundary_diagonals(xcfg, column):
    """Diagonal edges (AD and BD) that join the layers across an A/B
    boundary of epoch 1 (commit boundaries C and P), owned by the upper
    layer, at one column of the lattice."""
    period = xcfg.period
    owners = {xcfg.c, period, period + xcfg.c}

    def forced(basis, edge):
        t, i, j = edge.owner
        return edge.slot in (SLOT_AT, SLOT_BT) and t in owners and \
            not edge.boundary and j == column + (basis == BASIS_Z)
    return forced


@cocotb.test()
async def test_chain_across_ab(dut):
    """Chains of space-time diagonal edges across the A/B boundaries of
    A_0, B_0 and A_1 in both bases, on a slab where diagonals weigh 1 and
    other edges 3, with no other noise. The model corrects diagonals at the
    crossing layers, which hand artificial defects to B_0, and every record
    equals the model at exactly L."""
    bench = await new_bench(dut, "test_chain_across_ab", 3)
    d = min(7, D_MAX)
    slabs = (class_slab(space=3, time=3, diagonal=1, hook=3),) * 2
    await load_slabs(bench, 1, slabs)
    await clear_sticky(bench)
    xcfg = circuit_cfg(d, 1)
    cexp = circuit_experiment(d, 2 * xcfg.period + 3, 0.0, bench.seed,
                              forced=boundary_diagonals(xcfg, 2))
    cases = offline(cexp, xcfg, slabs)
    crossing = corrected(
        cases, (SLOT_AT, SLOT_BT),
        lambda case, corr: case.kind == KIND_A and corr.layer in (
            case.desc.cross_lo_layer if case.desc.cross_lo_en else -1,
            case.desc.cross_hi_layer if case.desc.cross_hi_en else -1))
    bench.log.info("diagonal corrections at crossing layers: %s", crossing)
    if not crossing:
        bench.fail("stimulus: the model corrects no diagonal at a crossing "
                   "layer")
    await run_circuit(bench, xcfg, cexp, f"diagonal d{d}")
    experiments_decoded(bench, 1)
    await bench.check_counters(exact_drop=0)
    bench.sync()


# =============================================================================
# 3. Hook edges at the space boundaries
# =============================================================================

@cocotb.test()
async def test_hooks_at_boundaries(dut):
    """Hook edges whose ends include a weight-2 plaquette of the first or
    last row or column, a few per commit period in both bases, on a slab
    where hooks weigh 1, with a little noise of every class. The model
    corrects hook edges, and every record equals the model at exactly L."""
    bench = await new_bench(dut, "test_hooks_at_boundaries", 4)
    d = min(7, D_MAX)
    slabs = (class_slab(space=3, time=3, diagonal=3, hook=1),) * 2
    await load_slabs(bench, 0, slabs)
    await clear_sticky(bench)
    xcfg = circuit_cfg(d, 0)
    rng = bench.rng
    chosen = set()

    def edge_of_boundary(i, j):
        return i in (0, d) or j in (0, d)

    def forced(basis, edge):
        if edge.slot != SLOT_ABT:
            return False
        _, i, j = edge.owner
        _, fi, fj = edge.far
        if not (edge_of_boundary(i, j) or edge_of_boundary(fi, fj)):
            return False
        key = (basis, edge.owner)
        if key not in chosen and rng.random() < 0.05:
            chosen.add(key)
        return key in chosen
    cexp = circuit_experiment(d, 2 * xcfg.period + 2, 0.001, bench.seed,
                              forced=forced)
    cases = offline(cexp, xcfg, slabs)
    hooks = corrected(cases, (SLOT_ABT,))
    bench.log.info("%d hook edges fired, %d corrected by the model",
                   len(chosen), len(hooks))
    if not hooks:
        bench.fail("stimulus: the model corrects no hook edge")
    await run_circuit(bench, xcfg, cexp, f"hooks d{d}")
    experiments_decoded(bench, 1)
    await bench.check_counters(exact_drop=0)
    bench.sync()


# =============================================================================
# 4. Round 0 and the closing layer
# =============================================================================

@cocotb.test()
async def test_round0_and_closing(dut):
    """Round 0 and the closing layer at d = 3, on a slab where space edges
    weigh 3 and the others 1. In the initialized basis, closed below and
    read out, inter-layer edges (TD, AD, BD and HD) owned by layer 1, by the
    last measured layer and by the closing layer fire, with space edges of
    layer 0. In the other basis, open below and above, one lone time edge
    owned by layer 1 fires, whose lower end round 0 never shows, so the
    model corrects edges owned by layer 0 to the boundary below, and in
    the longer run edges owned by the virtual layer above fire too. The
    closing packet comes once right after the close of A_1 and once
    before any A window closes (F alone), and every record equals the
    model at exactly L."""
    bench = await new_bench(dut, "test_round0_and_closing", 5)
    d = min(3, D_MAX)
    slabs = (class_slab(space=3, time=1, diagonal=1, hook=1),) * 2
    await load_slabs(bench, 0, slabs)
    await clear_sticky(bench)
    rng = bench.rng
    low, top, runs = [], [], []
    for n, (basis, rounds) in enumerate(((BASIS_X, None), (BASIS_Z, 5))):
        xcfg = circuit_cfg(d, 0, init_basis=basis, readout_basis=basis)
        rounds = rounds or 2 * xcfg.period
        tops = {rounds, rounds - 1}

        plaquettes = sorted(Geometry(d, D_MAX, 1 - basis).plaquettes)
        lone = (1, *plaquettes[len(plaquettes) // 2])

        def forced(b, edge):
            t = edge.owner[0]
            inter = edge.slot in (SLOT_T, SLOT_AT, SLOT_BT, SLOT_ABT)
            if b != basis:
                # one lone defect in layer 1 of the basis open below, and
                # in the longer run edges to the boundary above
                if inter and t == rounds and rounds > lone[0] + 8:
                    return rng.random() < 0.3
                return edge.slot == SLOT_T and edge.owner == lone
            if inter and t in tops:
                return rng.random() < 0.3
            if inter and t == 1:
                return rng.random() < 0.3
            return not inter and t == 0 and rng.random() < 0.15
        cexp = circuit_experiment(d, rounds, 0.0, bench.seed + n, basis,
                                  forced=forced)
        cases = offline(cexp, xcfg, slabs)
        low += corrected(cases, (SLOT_T, SLOT_AT, SLOT_BT, SLOT_ABT),
                         lambda case, corr: corr.layer == 0)
        top += corrected(cases, (SLOT_T, SLOT_AT, SLOT_BT, SLOT_ABT),
                         lambda case, corr: case.kind == KIND_F
                         and corr.layer >= case.desc.layers - 1)
        runs.append((xcfg, cexp))
    bench.log.info("inter-layer corrections owned by layer 0 %s, by the top "
                   "layer of F %s", low, top)
    if not (low and top):
        bench.fail("stimulus: the model corrects no inter-layer edge owned "
                   "by layer 0 or by the top of F")
    for n, (xcfg, cexp) in enumerate(runs):
        await run_circuit(bench, xcfg, cexp, f"ends {n}")
    experiments_decoded(bench, 2)
    await bench.check_counters(exact_drop=0)
    bench.sync()


# =============================================================================
# 5. Back-to-back experiments that change mode, bank and distance
# =============================================================================

@cocotb.test()
async def test_mode_changes(dut):
    """Experiments back to back, each round 0 one round period after the
    previous closing packet: circuit d = 5 on bank 0 with dense noise and
    twice the scaled L, closed right after the close of A_1, so that its
    A_1 and F windows still run when the phenomenological d = 3 experiment
    that follows, with C = U = 1, dispatches its first windows; then
    circuit d = 3 on bank 1, circuit d = 5 on bank 0 in the Z basis and
    phenomenological d = 5.
    The two banks hold different slabs, and every record of every
    experiment equals the model of its own mode and slab at exactly L."""
    bench = await new_bench(dut, "test_mode_changes", 6)
    high = min(5, D_MAX)
    slabs = {0: (random_slab(bench.rng), random_slab(bench.rng)),
             1: (class_slab(diagonal=1, hook=1),) * 2}
    for bank in (0, 1):
        await load_slabs(bench, bank, slabs[bank])
    await clear_sticky(bench)
    circuit, phenomenological = GRAPH_CIRCUIT, GRAPH_PHENOMENOLOGICAL
    plan = [
        # distance, C = U, graph, bank, basis, rate, closing after an A
        # close, L in scaled L
        (high, high, circuit, 0, BASIS_X, DENSE_RATE, True, 2),
        (3, 1, phenomenological, 0, BASIS_X, 0.01, False, 1),
        (3, 3, circuit, 1, BASIS_X, SANITY_RATE, False, 1),
        (high, high, circuit, 0, BASIS_Z, SANITY_RATE, False, 1),
        (high, high, phenomenological, 1, BASIS_Z, 0.01, False, 1),
    ]
    start = bench.cycle + 8
    previous = None
    for n, entry in enumerate(plan):
        d, window, graph, bank, basis, rate, after_a, scale = entry
        xcfg = scaled_cfg(d, c=window, u=window, graph=graph,
                          weight_bank=bank, init_basis=basis,
                          readout_basis=basis)
        xcfg = replace(xcfg, latency=scale * xcfg.latency)
        if previous is not None:
            while len(previous[0].accepted) < len(previous[0].beats):
                await bench.run_cycles(16)
        await program(bench, xcfg)
        period = scaled_rates(d)[0]
        rounds = 2 * xcfg.period + (0 if after_a else 1 + n)
        if graph == GRAPH_CIRCUIT:
            exp = circuit_experiment(d, rounds, rate, bench.seed + n,
                                     basis).exp
        else:
            exp = sbq_env.generate(d, rounds, rate, seed=bench.seed + n,
                                   init_basis=basis, readout_basis=basis)
        start = max(start, bench.cycle + 4)
        previous = [Packet(list(beats), at=k * period, gap=0.1, tag=exp.tag,
                           label=f"exp{n} packet {k}")
                    for k, beats in enumerate(exp.packets)]
        bench.send(previous, start)
        start = previous[-1].at + period
    await bench.drain()
    experiments_decoded(bench, len(plan))
    modes = [run.xcfg.graph for run in bench.stream.runs]
    expect(bench, "graph latched per experiment", modes,
           [entry[2] for entry in plan])
    await bench.check_counters(exact_drop=0)
    bench.sync()


# =============================================================================
# 6. Two experiments of different L on one bank
# =============================================================================

@cocotb.test()
async def test_bank_two_latencies(dut):
    """Two circuit-level experiments on bank 1, the first with a long L and
    the second, started right after it, with the scaled L, so the second's
    last record leaves first. WT_STATE counts 2 while both are live and 1
    between the two final releases, and a write to bank 1 is refused until
    both are released, while bank 0 stays writable. After the first
    experiment's final release the write is taken."""
    bench = await new_bench(dut, "test_bank_two_latencies", 7)
    d = min(3, D_MAX)
    slabs = (class_slab(),) * 2
    await load_slabs(bench, 1, slabs)
    await load_slabs(bench, 0, slabs)
    await clear_sticky(bench)
    period = scaled_rates(d)[0]
    long_cfg = circuit_cfg(d, 1)
    long_cfg = replace(long_cfg, latency=4 * long_cfg.latency)
    short_cfg = circuit_cfg(d, 1)
    first = circuit_experiment(d, long_cfg.period + 2, SANITY_RATE,
                               bench.seed)
    second = circuit_experiment(d, short_cfg.period + 1, SANITY_RATE,
                                bench.seed + 1)
    await program(bench, long_cfg)
    sent = packets(first, period, "long L")
    bench.send(sent)
    while not sent[0].accepted or len(sent[0].accepted) < len(sent[0].beats):
        await bench.run_cycles(8)
    await program(bench, short_cfg)
    bench.send(packets(second, period, "short L"),
               start=sent[-1].at + period)

    # refused while either experiment is live
    finals = []
    attempts = []
    while len(finals) < 2:
        await set_addr(bench, BASIS_Z, 1, bench.rng.randrange(VPL))
        op = await access(bench, "WT_DATA", True, halves(slabs[1][0])[0])
        table_state = await state(bench)
        attempts.append((op.setup_cycle, op.err, table_state >> 8))
        await set_addr(bench, BASIS_X, 0, 0)
        await write_word(bench, slabs[0][0])
        finals = [ec.release for ec, _, _ in bench.sb.checked if ec.final]
        await bench.run_cycles(256)
    await bench.drain()
    releases = sorted(ec.release for ec, _, _ in bench.sb.checked
                      if ec.final)
    runs = bench.stream.runs
    order = [ec.run.number for ec, _, _ in sorted(
        (c for c in bench.sb.checked if c[0].final),
        key=lambda c: c[0].release)]
    expect(bench, "experiment whose final record leaves first", order[0],
           runs[1].number)
    between = [a for a in attempts if releases[0] < a[0] <= releases[1]]
    live = [a for a in attempts if a[0] <= releases[1]]
    bench.log.info("bank 1 writes (setup, pslverr, counts): %s", attempts)
    if not between:
        bench.fail("stimulus: no write between the two final releases")
    if any(not err for _, err, _ in live):
        bench.fail("a write to bank 1 was taken while an experiment on it "
                   "was live")
    await set_addr(bench, BASIS_Z, 1, 0)
    op, top = await write_word(bench, slabs[1][0])
    taken(bench, op, "half 0 to bank 1 after both releases")
    taken(bench, top, "half 1 to bank 1 after both releases")
    await load_bank(bench, BASIS_Z, 1, list(slabs[1]))
    expect(bench, "WT_STATE at the end", await state(bench), 0xF)
    experiments_decoded(bench, 2)
    await bench.check_counters(exact_drop=0)
    bench.sync()


# =============================================================================
# 7. Partial load, then round 0
# =============================================================================

@cocotb.test()
async def test_partial_load(dut):
    """A circuit-level round 0 is rejected (STATUS.reject, no record, the
    rest of the experiment dropped) when its bank misses the last word of
    one basis, when only the rows of d = 3 were written since the other
    words were cleared by a half 0 each, and when two words of the other
    basis are half written. Once both bases are loaded whole the same
    configuration starts an experiment that equals the model at exactly
    L."""
    bench = await new_bench(dut, "test_partial_load", 8)
    d = min(5, D_MAX)
    xcfg = circuit_cfg(d, 1)
    slabs = (random_slab(bench.rng), random_slab(bench.rng))
    period = scaled_rates(d)[0]
    await clear_sticky(bench)
    short = circuit_experiment(d, 3, 0.0, bench.seed)

    async def attempt(label):
        await program(bench, xcfg)
        bench.send(packets(short, period, label))
        await bench.drain()
        return bench.round0s[-1][3]

    # one basis missing its last word
    await load_bank(bench, BASIS_X, 1, list(slabs[0]))
    await load_bank(bench, BASIS_Z, 1, list(slabs[1]), skip_last=True)
    expect(bench, "round 0 with Z bank 1 short of a word",
           await attempt("short word"), ROUND0_REJECT)

    # only the rows of d = 3 written since the rest were cleared
    rows = (3 + 1) * HALF
    await load_bank(bench, BASIS_Z, 1, list(slabs[1]))
    expect(bench, "WT_STATE loaded", (await state(bench)) & 0xF, 0b1010)
    if rows < VPL:
        await set_addr(bench, BASIS_Z, 1, rows)
        for slot in range(rows, VPL):
            await set_addr(bench, BASIS_Z, 1, slot)
            await access(bench, "WT_DATA", True, halves(slabs[1][slot])[0])
        expect(bench, "round 0 with Z bank 1 holding the d = 3 rows only",
               await attempt("d3 rows"), ROUND0_REJECT)
        await load_bank(bench, BASIS_Z, 1, list(slabs[1]))

    # two words of the other basis half written
    for slot in (0, VPL - 1):
        await set_addr(bench, BASIS_X, 1, slot)
        await access(bench, "WT_DATA", True, halves(slabs[0][slot])[0])
    expect(bench, "round 0 with two X words half written",
           await attempt("x half"), ROUND0_REJECT)
    status = await bench.read("STATUS")
    expect(bench, "STATUS.reject", (status >> STATUS_BIT["reject"]) & 1, 1)
    experiments_decoded(bench, 0)

    # whole, then the same configuration is decoded
    await load_bank(bench, BASIS_X, 1, list(slabs[0]))
    expect(bench, "WT_STATE loaded", (await state(bench)) & 0xF, 0b1010)
    full = circuit_experiment(d, 2 * xcfg.period + 1, SANITY_RATE,
                              bench.seed + 1)
    await run_circuit(bench, xcfg, full, "whole")
    expect(bench, "round 0 of the whole bank", bench.round0s[-1][3],
           ROUND0_LATCHED)
    experiments_decoded(bench, 1)
    bench.sync()


@cocotb.test()
async def test_round0_length(dut):
    """A circuit-level round-0 packet on a loaded bank whose tlast is
    missing is accepted in cycle t, latches the bank in cycle t + 1 and is
    dropped for its length in that same cycle, so the count never moves: a
    write to the bank set up in cycle t + 1 is refused because the round 0
    latches the bank in that cycle, and one set up in t + 3 is taken.
    WT_STATE then counts 0, and an experiment on the rewritten bank equals
    the model at exactly L."""
    bench = await new_bench(dut, "test_round0_length", 13)
    d = min(5, D_MAX)
    xcfg = circuit_cfg(d, 0)
    slabs = (random_slab(bench.rng), random_slab(bench.rng))
    await load_slabs(bench, 0, slabs)
    await clear_sticky(bench)
    await program(bench, xcfg)
    cexp = circuit_experiment(d, 2 * xcfg.period + 1, SANITY_RATE,
                              bench.seed)
    beats = list(cexp.exp.packets[0]) + [bench.rng.getrandbits(64)]
    start = bench.cycle + 40
    bench.send([Packet(beats, label="round 0, tlast missing")], start=start)
    await set_addr(bench, BASIS_Z, 0, 1)
    bench.apb.max_gap = 0
    early = bench.apb_submit(WT_DATA, True, halves(slabs[1][1])[0],
                             at=start + 1)
    late = bench.apb_submit(WT_DATA, True, halves(slabs[1][1])[0])
    pair = bench.apb_submit(WT_DATA, True, halves(slabs[1][1])[1])
    await pair.event.wait()
    bench.apb.max_gap = 1
    bench.sync()
    header = bench.round0s[-1][0]
    expect(bench, "round 0 verdict", bench.round0s[-1][3], ROUND0_LATCHED)
    expect(bench, "setup cycles of the writes from the header",
           (early.setup_cycle - header, late.setup_cycle - header),
           (1, 3))
    expect(bench, "pslverr of the writes (t + 1, t + 3, half 1)",
           (early.err, late.err, pair.err), (1, 0, 0))
    expect(bench, "WT_STATE after the drop", await state(bench), 0b0101)
    kinds = [e.kind for e in bench.events]
    expect(bench, "stream events", kinds, ["length"])

    await run_circuit(bench, xcfg, cexp, "after the drop")
    experiments_decoded(bench, 1)
    await bench.check_counters()
    bench.sync()


# =============================================================================
# 8. Table writes around the round-0 cycle
# =============================================================================

# setup cycle of the write, from the cycle of the round-0 header
ROUND0_OFFSETS = (-3, -2, -1, 0, 1, 2, 3)


@cocotb.test()
@cocotb.parametrize(bank=[0, 1])
async def test_write_round0_offsets(dut, bank):
    """A table write to the bank of a circuit-level round 0 with its setup
    phase at each offset from -3 to +3 cycles around the cycle t in which
    the round-0 header is accepted, once as a lone half 0 and once as the
    half 1 of a pair, with the outcome of the interface specification's
    table of requests that meet on the table. The bank is checked, latched
    and counted in cycle t + 1 against the writes completed up to t. A
    half 0 set up in t - 1 or earlier leaves its word unwritten at the
    check and rejects the round 0, and one set up in t completes in the
    latch cycle and is refused. A pair whose half 1 is set up in t - 1 or earlier is latched
    whole, and one whose half 1 is set up in t or t + 1 is taken and
    rejects the round 0 through its half 0. Any other write that completes
    in t + 1 or later is refused. Each experiment that starts is decoded at
    exactly L with the slab that its round 0 latched. The case runs on each
    bank."""
    bench = await new_bench(dut, "test_write_round0_offsets", 9 + bank)
    d = min(3, D_MAX)
    xcfg = circuit_cfg(d, bank)
    slabs = (random_slab(bench.rng), random_slab(bench.rng))
    words = {basis: list(slabs[basis]) for basis in range(BASES)}
    await load_slabs(bench, bank, slabs)
    await clear_sticky(bench)
    await program(bench, xcfg)
    period = scaled_rates(d)[0]
    outcomes = []
    started = 0
    for pair in (False, True):
        for offset in ROUND0_OFFSETS:
            basis = bench.rng.getrandbits(1)
            slot = bench.rng.randrange(VPL)
            word = words[basis][slot] ^ 0x1
            if not word & 0xF:
                word |= 0x1
            await set_addr(bench, basis, bank, slot)
            cexp = circuit_experiment(d, 2, SANITY_RATE,
                                      bench.seed + 10 * offset + pair)
            start = bench.cycle + 40
            bench.send(packets(cexp, period, f"offset {offset:+d}"),
                       start=start)
            bench.apb.max_gap = 0
            if pair:
                low = bench.apb_submit(WT_DATA, True, halves(word)[0],
                                       at=start + offset - 2)
                target = bench.apb_submit(WT_DATA, True, halves(word)[1])
            else:
                low = None
                target = bench.apb_submit(WT_DATA, True, halves(word)[0],
                                          at=start + offset)
            await target.event.wait()
            bench.apb.max_gap = 1
            await bench.drain()
            bench.sync()
            header, _, _, verdict = bench.round0s[-1]
            seen_offset = target.setup_cycle - header
            if seen_offset != offset:
                bench.fail(f"stimulus: write set up {seen_offset:+d} cycles "
                           f"from the round-0 header, wanted {offset:+d}")
            kind = "half 1" if pair else "half 0"
            outcomes.append((kind, offset, target.err, verdict,
                             target.model.refusal))
            started += int(verdict == ROUND0_LATCHED)
            if low is not None:
                outcomes.append(("its half 0", offset - 2, low.err, verdict,
                                 low.model.refusal))
            # the table whole again for the next offset
            if not target.err and pair:
                words[basis][slot] = word
            await set_addr(bench, basis, bank, slot)
            await write_word(bench, words[basis][slot])
    for line in outcomes:
        bench.log.info("%s set up %+d: pslverr %d, round 0 %s, %s", *line)
    # (pslverr, round 0) per write and offset; a half 1 is set up two
    # cycles after its half 0
    wanted = {("half 0", -3): (0, ROUND0_REJECT),
              ("half 0", -2): (0, ROUND0_REJECT),
              ("half 0", -1): (0, ROUND0_REJECT),
              ("half 0", 0): (1, ROUND0_LATCHED),
              ("half 0", 1): (1, ROUND0_LATCHED),
              ("half 0", 2): (1, ROUND0_LATCHED),
              ("half 0", 3): (1, ROUND0_LATCHED),
              ("half 1", -3): (0, ROUND0_LATCHED),
              ("half 1", -2): (0, ROUND0_LATCHED),
              ("half 1", -1): (0, ROUND0_LATCHED),
              ("half 1", 0): (0, ROUND0_REJECT),
              ("half 1", 1): (0, ROUND0_REJECT),
              ("half 1", 2): (1, ROUND0_LATCHED),
              ("half 1", 3): (1, ROUND0_LATCHED)}
    seen = {(kind, offset): (err, verdict)
            for kind, offset, err, verdict, _ in outcomes
            if kind != "its half 0"}
    for key, want in wanted.items():
        expect(bench, f"{key[0]} set up {key[1]:+d} cycles from round 0 "
               "(pslverr, round 0)", seen.get(key), want)
    experiments_decoded(bench, started)
    await bench.check_counters()
    bench.sync()


# =============================================================================
# 9. Resets in mid-load and in mid-experiment
# =============================================================================

# reset pin, then what it meets: a table load or a running experiment
RESET_CASES = ("core_load", "core_run", "apb_load", "apb_run")


@cocotb.test()
@cocotb.parametrize(case=list(RESET_CASES))
async def test_circuit_reset(dut, case):
    """One reset alone, the core's or the APB's, pulsed while the table is
    being loaded or while a circuit-level experiment runs, with a table
    access set up in the first cycle after the reset ends (the cycle the
    fence drops). Every table transfer follows the weight table model:
    refused while the core is closed, held by the APB fence, the written
    bits cleared by an APB reset, the counts cleared by a core reset. A
    core reset cuts the experiment's records, and an APB reset leaves it
    running on its latched slab, exact at L. Afterwards a circuit-level
    experiment on the reloaded table equals the model at exactly L."""
    which, during = case.split("_")
    bench = await new_bench(dut, f"test_circuit_reset/{case}", 10)
    d = min(5, D_MAX)
    xcfg = circuit_cfg(d, 0)
    slabs = (random_slab(bench.rng), random_slab(bench.rng))
    period = scaled_rates(d)[0]
    await clear_sticky(bench)

    # the reset falls between words of a load, or in mid-experiment; no
    # transfer is in flight when the fence drops
    if during == "load":
        await load_bank(bench, BASIS_X, 0, list(slabs[0]))
        await set_addr(bench, BASIS_Z, 0, 0)
        fall = bench.cycle + 40
        bench.pulse_reset(which, fall, RESET_LENGTH)
        stop = fall + 4 if which == "core" else fall - 6
        slot = 0
        while bench.cycle < stop and slot < VPL:
            await write_word(bench, slabs[1][slot])
            slot += 1
        await access(bench, "WT_DATA", True, halves(slabs[1][slot % VPL])[0])
    else:
        await load_slabs(bench, 0, slabs)
        cexp = circuit_experiment(d, 3 * xcfg.period + 1, SANITY_RATE,
                                  bench.seed)
        await program(bench, xcfg)
        bench.send(packets(cexp, period, "cut"))
        while len(bench.sb.checked) < 1:
            await bench.run_cycles(64)
        fall = bench.cycle + bench.rng.randrange(8, period)
        bench.pulse_reset(which, fall, RESET_LENGTH)
    rise = fall + RESET_LENGTH
    first_open = rise + FENCE_DROP
    await bench.wait_cycle(fall + 1)
    first = bench.apb_submit(WT_DATA, bench.rng.getrandbits(1) == 0,
                             halves(slabs[0][0])[0], at=first_open)
    await first.event.wait()
    bench.sync()
    if first.setup_cycle != first_open:
        bench.fail(f"stimulus: first table access set up in "
                   f"{first.setup_cycle}, the fence dropped in {first_open}")
    bench.log.info("first table access after the %s reset: %s, pslverr %d, "
                   "done %d (%s)", which, "write" if first.write else "read",
                   first.err, first.done_cycle, first.model.refusal)
    if which == "core":
        await bench.wait_cycle(rise + RESET_GRACE)
        await bench.wait_core_ready()
        expect(bench, "WT_STATE counts after the core reset",
               (await state(bench)) >> 8, 0)
    await bench.drain()

    # the table whole again, then a fresh experiment
    await clear_sticky(bench)
    await load_slabs(bench, 0, slabs)
    again = circuit_experiment(d, 2 * xcfg.period + 1, SANITY_RATE,
                               bench.seed + 1)
    await run_circuit(bench, xcfg, again, "after")
    experiments_decoded(bench, 2 if case == "apb_run" else 1)
    await bench.check_counters(exact_drop=0)
    bench.sync()


# =============================================================================
# 10. Stuck node in one engine
# =============================================================================

@cocotb.test()
async def test_circuit_stuck(dut):
    """d = 11 at the real rate and 0.1 % circuit-level noise per edge: from
    the close of epoch 1 the growth node of the stuck-node runs is held in
    engine 1. The checker retires engine 1 and no other within 20 windows,
    every record leaves at exactly L, and masks equal the model except in
    the sections that the stuck-node runs tolerate before the
    retirement."""
    from test_top import StuckTolerance, watch_retirement
    from test_top_stuck import STUCK_NODES, StuckRamBit, ram_handle
    bench = await new_bench(dut, "test_circuit_stuck", 11)
    engine = 1
    path, bit, value = STUCK_NODES["grow"]
    bench.sb.allow_mismatch = True
    tolerance = StuckTolerance(bench)
    bench.mismatch = tolerance
    slabs = (class_slab(),) * 2
    await load_slabs(bench, 0, slabs)
    xcfg = replace(XCfg(), graph=GRAPH_CIRCUIT)
    await program(bench, xcfg)
    await clear_sticky(bench, irq_en=1 << STATUS_BIT["retired"])
    seen = {}
    watcher = watch_retirement(bench, tolerance, seen, counts=("windows",))
    cexp = circuit_experiment(11, 12 * xcfg.period, SHARE_RATE, bench.seed)
    bench.send(packets(cexp, 480, "stuck", gap=0.2))
    while sum(e.kind == "epoch" for e in bench.events) < 2:
        await bench.run_cycles(64)
    stuck = StuckRamBit(ram_handle(dut, engine, path), bit, value)
    await stuck.apply()
    before = await bench.read("CNT_WINDOWS")
    await bench.drain()
    await stuck.remove()
    watcher.cancel()
    retired = await bench.read("ENG_RETIRED")
    if "cycle" not in seen:
        bench.fail(f"no retirement after the fault (ENG_RETIRED "
                   f"0x{retired:x})")
    after = seen["windows"] - before
    bench.log.info("engine %d retired in cycle %d, %d windows after the "
                   "fault", engine, seen["cycle"], after)
    expect(bench, "ENG_RETIRED", (seen["retired"], retired),
           (1 << engine, 1 << engine))
    if after > 20:
        bench.fail(f"engine retired {after} windows after the fault, "
                   "expected at most 20")


# =============================================================================
# 11. Duplicated share at d = 11
# =============================================================================

@cocotb.test()
async def test_circuit_share(dut):
    """d = 11 at the real rate and 0.1 % circuit-level noise per edge over
    eleven epochs: at least half of the windows run on two or more copies,
    and every record equals the model at exactly L."""
    bench = await new_bench(dut, "test_circuit_share", 12)
    bench.sb.full_limit = True
    slabs = (class_slab(),) * 2
    await load_slabs(bench, 0, slabs)
    xcfg = replace(XCfg(), graph=GRAPH_CIRCUIT)
    await program(bench, xcfg)
    await clear_sticky(bench)
    cexp = circuit_experiment(11, 11 * xcfg.period + 3, SHARE_RATE,
                              bench.seed)
    bench.send(packets(cexp, 480, "share", gap=0.2))
    await bench.drain()
    got = await bench.check_counters(exact_drop=0)
    windows, duplicated = got["CNT_WINDOWS"], got["CNT_DUPLICATED"]
    bench.log.info("windows %d, duplicated %d (%.1f %%), voted %d", windows,
                   duplicated, 100.0 * duplicated / max(windows, 1),
                   got["CNT_VOTED"])
    if windows < 40:
        bench.fail(f"only {windows} windows, expected at least 40")
    if 2 * duplicated < windows:
        bench.fail(f"{duplicated} of {windows} windows ran duplicated, "
                   "expected at least half")
    bench.sync()


# =============================================================================
# Harness checks without a simulator
# =============================================================================

def test_generator_consistent():
    """The generated packets give back, through the model's ingest, the
    events that the fired edges leave, in both bases (the other basis's
    layer 0 excepted), and the window plan commits every fired edge's data
    qubits to the readout basis exactly once when nothing overflows."""
    from model.noise import detection_layers
    for d, basis in ((3, BASIS_X), (5, BASIS_Z)):
        cexp = circuit_experiment(d, 2 * (2 * d) + 1, 0.01, 7 + d, basis)
        exp = cexp.exp
        layers = detection_layers(d, exp.packets, basis, basis, D_MAX)
        for b in (BASIS_X, BASIS_Z):
            noise = cexp.noise[b]
            fired = np.zeros(len(noise.edges), dtype=bool)
            index = {edge: n for n, edge in enumerate(noise.edges)}
            for edge in cexp.fired[b]:
                fired[index[edge]] = True
            events, _ = noise.apply(fired)
            if b != basis:
                events[0] = []
            assert layers[b] == events, f"basis {b} events differ"
        xcfg = circuit_cfg(d, 0, init_basis=basis, readout_basis=basis)
        cases = offline(cexp, xcfg, (class_slab(),) * 2)
        assert cases and all(c.result is not None for c in cases)


def test_offline_circuit_mode():
    """The model predicts circuit-level windows with the latched slab: the
    slab words count towards the dispatch threshold, and a window decoded
    with another slab differs somewhere over a few seeds."""
    d = 3
    xcfg = circuit_cfg(d, 0)
    light = (class_slab(),) * 2
    heavy = (class_slab(space=9, time=1, diagonal=9, hook=9),) * 2
    differ = 0
    for seed in range(4):
        cexp = circuit_experiment(d, 2 * xcfg.period + 1, 0.02, seed)
        a = offline(cexp, xcfg, light)
        b = offline(cexp, xcfg, heavy)
        assert all(case.desc.graph == GRAPH_CIRCUIT for case in a)
        assert a[0].threshold > 32 + 48 + 64
        differ += sum(x.result.data_mask != y.result.data_mask
                      for x, y in zip(a, b))
    assert differ


# =============================================================================
# Builds
# =============================================================================

RESET_TESTS = [f"test_circuit_reset/case={case}" for case in RESET_CASES]
OFFSET_TESTS = [f"test_write_round0_offsets/bank={bank}" for bank in (0, 1)]

# Tests that fail on the current RTL, with their known issues
KNOWN_ISSUES = {}

BUILDS = TopBuilds("test_top_circuit", {
    "dmax3_e2": (3, 2, ["test_circuit_random", "test_chain_across_ab",
                        "test_round0_and_closing"] + OFFSET_TESTS),
    "dmax5": (5, 4, ["test_circuit_random", "test_both_bases_overflow",
                     "test_chain_across_ab", "test_hooks_at_boundaries",
                     "test_round0_and_closing", "test_mode_changes",
                     "test_bank_two_latencies", "test_partial_load",
                     "test_round0_length"] + OFFSET_TESTS
              + RESET_TESTS),
    "dmax7": (7, 4, ["test_circuit_random", "test_chain_across_ab",
                     "test_hooks_at_boundaries"]),
    "default": (11, 4, ["test_circuit_d11", "test_circuit_share",
                        "test_circuit_stuck"], None,
                {"test_circuit_stuck": 1}),
}, known=KNOWN_ISSUES, long=["test_circuit_d11", "test_circuit_share",
                             "test_circuit_stuck"])

globals().update(BUILDS.pytest_functions())
