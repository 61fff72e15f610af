# =============================================================================
# test_top_flags.py : erasure and leakage flags at the top ports
# =============================================================================

import os
import sys
from dataclasses import dataclass, replace
from pathlib import Path

import cocotb
import numpy as np
import pytest

sys.path.insert(0, str(Path(__file__).resolve().parent))
sys.path.insert(0, str(Path(__file__).resolve().parents[1]))

import sbq_env  # noqa: E402
from sbq_env import (  # noqa: E402
    RESET_GRACE, STATUS_BIT, Packet, add_flag_sections, clear_sticky,
    generate, generate_flagged, scaled_cfg)
from sbq_top_build import TopBuilds  # noqa: E402
from test_top_circuit import (  # noqa: E402
    SANITY_RATE, CircuitBench, CircuitCfg, circuit_experiment, class_slab,
    experiments_decoded, load_slabs, random_slab)
from test_top_weights import access, expect  # noqa: E402
from model.checker import check_result  # noqa: E402
from model.circuit import uniform_slab  # noqa: E402
from model.constants import BASIS_X, BASIS_Z, KIND_F  # noqa: E402
from model.experiment import (  # noqa: E402
    GRAPH_CIRCUIT, GRAPH_PHENOMENOLOGICAL, StreamModel, XCfg,
    inject_data_error, inject_measurement_error, predict_record,
    scaled_rates)
from model.flag_noise import FlagRates, LeakRuns  # noqa: E402
from model.flags import (  # noqa: E402
    FLAGS_DECODE, FLAGS_OFF, FLAGS_ON, flag_layers, packet_beats)
from model.geometry import Geometry, all_plaquettes  # noqa: E402
from model.noise import detection_layers  # noqa: E402
from model.unionfind import Descriptor, make_window  # noqa: E402

D_MAX = int(os.environ.get("SBQ_DMAX", "5"))
BASES = (BASIS_X, BASIS_Z)
GRAPHS = (GRAPH_PHENOMENOLOGICAL, GRAPH_CIRCUIT)
GRAPH_OF = {"phen": GRAPH_PHENOMENOLOGICAL, "circuit": GRAPH_CIRCUIT}
GRAPH_NAMES = {graph: name for name, graph in GRAPH_OF.items()}

# ---------------------------------------------------------------- noise rates

# Pauli rate beside the flags of the random runs
PAULI_RATE = 0.005

# Flag rates of the random runs, twice those of the decoding sanity run, so
# that most windows take erased edges. At twice these again a third of the
# circuit-level windows at d = 5 overflow at the scaled BUDGET.
RANDOM_RATES = FlagRates(erase=0.01, measure=0.01, leak=0.002)

# Pauli rate of the windows whose every flag is set
SPARSE_RATE = 0.002

# core pin low time of the reset tests, in cycles
RESET_LENGTH = 12

NO_DECODE = ("this build does not decode flags (FlagsDecode of sbq_pkg is "
             "0), so a round 0 with FLAGS.enable set is rejected")


# =============================================================================
# Configuration with FLAGS
# =============================================================================

def flag_cfg(d, flags=FLAGS_ON, **changes):
    """Configuration at the scaled rates of distance d."""
    return scaled_cfg(d, flags=flags, **changes)


def real_cfg(d, flags=FLAGS_ON, **changes):
    """Configuration at the real round period with the default L and
    BUDGET."""
    return XCfg(d=d, c=d, u=d, flags=flags, **changes)


# =============================================================================
# Bench
# =============================================================================

class FlagBench(CircuitBench):
    """Circuit bench with the stream events that the flag tests count."""

    def drops(self):
        """Dropped packets as STATUS.drop counts them: runs of unmarked
        beats, packets dropped at their header and round-0 length
        errors."""
        return sum(event.kind in ("drop", "length") for event in self.events)

    def kinds(self):
        return [event.kind for event in self.events if event.kind != "epoch"]


async def new_bench(dut, name, salt):
    bench = await sbq_env.new_bench(dut, name, salt, kind=FlagBench)
    bench.apb.max_gap = 1
    return bench


async def program(bench, xcfg):
    """GRAPH, WEIGHT_BANK and the configuration registers, FLAGS
    included."""
    await access(bench, "GRAPH", True, xcfg.graph)
    await access(bench, "WEIGHT_BANK", True, xcfg.weight_bank)
    await bench.write("FLAGS", xcfg.flags)
    await bench.configure(replace(xcfg, slabs=()))


async def status_bit(bench, name):
    return (await bench.read("STATUS") >> STATUS_BIT[name]) & 1


# =============================================================================
# Stimulus
# =============================================================================

@dataclass
class FlagPlan:
    """Flags of an experiment: data qubits (r, c) and plaquettes
    (basis, i, j) per round, and the readout flags."""
    data: dict
    measurement: dict
    readout: frozenset = frozenset()


def cells(mask):
    return frozenset((int(r), int(c)) for r, c in zip(*np.nonzero(mask)))


def random_plan(d, rounds, rates, seed):
    """Erasures, measurement erasures and leakage runs as the model's flag
    noise draws them."""
    rng = np.random.default_rng(seed)
    leaks = LeakRuns(d, rates, rng)
    plaqs = all_plaquettes(d)
    data, measurement = {}, {}
    for t in range(rounds):
        data[t] = cells((rng.random((d, d)) < rates.erase) | leaks.step())
        lost = rng.random(len(plaqs)) < rates.measure
        measurement[t] = {plaqs[k] for k in np.flatnonzero(lost)}
    readout = cells((rng.random((d, d)) < rates.erase)
                    | leaks.step(closing=True))
    return FlagPlan(data, measurement, readout)


def full_plan(d, rounds):
    """Every data and measurement flag of the given rounds."""
    qubits = {(r, c) for r in range(d) for c in range(d)}
    plaqs = set(all_plaquettes(d))
    return FlagPlan({t: qubits for t in rounds},
                    {t: plaqs for t in rounds})


def flag_block(d, basis, layers, upper_open, d_max=None):
    """Circuit-level graph of one basis over a whole experiment, closed
    below, as the circuit-level generator draws it."""
    return make_window(Descriptor(
        basis=basis, d=d, layers=layers, lower_open=0, upper_open=upper_open,
        space_lo=0, space_hi=layers - 1, time_lo=0, time_hi=layers - 1,
        graph=GRAPH_CIRCUIT, slab=uniform_slab(d_max or D_MAX, 2)),
        d_max or D_MAX)


def held(block, keys):
    return [key for key in keys if block.edge_exists(*key)]


def blocks_of(d, rounds, basis):
    """The generator's graph per basis: the readout basis holds the
    closing layer and is closed above, the other one open above."""
    return {b: flag_block(d, b, rounds + int(b == basis), int(b != basis))
            for b in BASES}


def circuit_flagged(d, rounds, rate, seed, basis=BASIS_X, plan=None,
                    rates=RANDOM_RATES, forced=None, fault_flags=True):
    """A circuit-level experiment of the circuit bench's generator with
    flag sections. A flagged data qubit gets one Pauli per round, before
    CNOT layer 1 or after CNOT layer 2 with equal chance, whose part in
    each basis is fair, so it lies on an erased edge. A flagged measurement
    faults its time edge with probability 1/2, and a readout flag the
    qubit's space edge in the closing layer. forced maps a basis to edges
    (owner layer, p, slot) that fire as well."""
    if plan is None:
        plan = random_plan(d, rounds, rates, seed)
    rng = np.random.default_rng(seed + 1)
    blocks = blocks_of(d, rounds, basis)
    geos = {b: Geometry(d, D_MAX, b) for b in BASES}
    keys = {b: set((forced or {}).get(b, ())) for b in BASES}
    if fault_flags:
        for t in range(rounds):
            for r, c in sorted(plan.data.get(t, ())):
                late = rng.random() < 0.5
                for b in BASES:
                    edges = held(blocks[b], blocks[b].data_flag_edges(t, r, c))
                    if edges and rng.random() < 0.5:
                        keys[b].add(edges[-1] if late else edges[0])
            for b, i, j in sorted(plan.measurement.get(t, ())):
                edges = held(blocks[b], blocks[b].measurement_flag_edges(
                    t, geos[b].p(i, j)))
                if edges and rng.random() < 0.5:
                    keys[b].add(edges[0])
        for r, c in sorted(plan.readout):
            edges = held(blocks[basis],
                         blocks[basis].data_flag_edges(rounds, r, c))
            if edges and rng.random() < 0.5:
                keys[basis].add(edges[0])

    def fires(b, edge):
        t, i, j = edge.owner
        return (t, geos[b].p(i, j), edge.slot) in keys[b]
    cexp = circuit_experiment(d, rounds, rate, seed, basis, forced=fires)
    add_flag_sections(cexp.exp, plan.data, plan.measurement, plan.readout)
    cexp.plan = plan
    cexp.keys = keys
    return cexp


def quiet(d, rounds, seed, basis=BASIS_X):
    """An experiment without noise, for directed errors."""
    return generate(d, rounds, 0.0, 0.0, seed=seed, init_basis=basis,
                    readout_basis=basis)


def interior(d, basis):
    """A plaquette of the basis away from the first and last rows."""
    plaqs = sorted(Geometry(d, D_MAX, basis).plaquettes)
    inner = [(i, j) for i, j in plaqs if 1 <= i <= d - 1]
    return inner[len(inner) // 2]


def marked_packets(exp, period, label, start=0, gap=0.0):
    out = []
    for n, beats in enumerate(exp.packets):
        kind = "closing" if n == exp.rounds else f"round {exp.indices[n]}"
        out.append(Packet(list(beats), at=start + n * period, gap=gap,
                                tag=exp.tag, label=f"{label} {kind}"))
    return out


# =============================================================================
# Offline prediction
# =============================================================================

@dataclass
class Case:
    """One directed experiment: its configuration, packets and slabs."""
    xcfg: XCfg
    exp: object
    slabs: tuple = ()


def offline(case, d_max=None):
    """The model's windows of an experiment at full BUDGET, in epoch order,
    for a build that decodes flags."""
    d_max = d_max or D_MAX
    stream = StreamModel(d_max, flags_decode=True)
    latched = CircuitCfg(**dict(case.xcfg.__dict__, slabs=tuple(case.slabs)))
    windows = []
    cycle = 0
    for beats in case.exp.packets:
        for n, beat in enumerate(beats):
            cycle += 1
            for event in stream.beat(beat, int(n == len(beats) - 1), cycle,
                                     lambda: latched, marker=int(n == 0)):
                if event.kind == "epoch":
                    windows += predict_record(event.close, d_max).windows
    return windows


def by_name(windows):
    return {w.name: w for w in windows}


def erased_count(windows):
    return sum(len(w.result.erased) for w in windows
               if w.result is not None)


def circuit_slabs():
    return (class_slab(),) * 2


def case_of(graph, d, rounds, xcfg, seed, directed, plan,
            basis=BASIS_X, rate=0.0):
    """A directed case in either graph. directed(exp) injects the errors of
    the phenomenological one, and directed(blocks) returns the edges that
    fire in the circuit-level one, per basis."""
    if graph == GRAPH_PHENOMENOLOGICAL:
        exp = generate(d, rounds, rate, rate, seed=seed, init_basis=basis,
                       readout_basis=basis)
        directed(exp)
        add_flag_sections(exp, plan.data, plan.measurement, plan.readout)
        return Case(xcfg, exp)
    forced = directed(blocks_of(d, rounds, basis))
    cexp = circuit_flagged(d, rounds, rate, seed, basis, plan=plan,
                           forced=forced, fault_flags=False)
    return Case(replace(xcfg, graph=GRAPH_CIRCUIT), cexp.exp,
                circuit_slabs())


# ---------------------------------------------------------------- A/B chain

def chain_case(graph, seed=1):
    """d = 3, C = U = 3. Phenomenological: flipped and flagged measurements
    of one plaquette of each basis in rounds 2 and 3, whose time edges
    cross the top commit boundary of A_0. Circuit-level: a qubit per basis
    flagged in rounds 2 and 3 with a fault after CNOT layer 2 in both, on
    diagonals that cross it. A_0 commits the crossing edge and hands its
    far end to B_0, which closes the chain with an erased edge of its own."""
    d = 3
    xcfg = flag_cfg(d)
    plaqs = {b: interior(d, b) for b in BASES}
    if graph == GRAPH_PHENOMENOLOGICAL:
        rounds = {2: {(b,) + plaqs[b] for b in BASES}}
        rounds[3] = rounds[2]
        plan = FlagPlan({}, rounds)

        def directed(exp):
            for b in BASES:
                for rnd in (2, 3):
                    inject_measurement_error(exp, rnd, b, *plaqs[b])
        return case_of(graph, d, 12, xcfg, seed, directed, plan)

    blocks = blocks_of(d, 12, BASIS_X)
    qubits = {b: diagonal_qubit(blocks[b], d) for b in BASES}
    flagged = set(qubits.values())
    plan = FlagPlan({2: flagged, 3: flagged}, {})

    def diagonals(blocks):
        return {b: {blocks[b].data_flag_edges(t, *qubits[b])[1]
                    for t in (2, 3)} for b in BASES}
    return case_of(graph, d, 12, xcfg, seed, diagonals, plan)


def diagonal_qubit(block, d):
    """A qubit whose fault after CNOT layer 2 lies on a space-time
    diagonal."""
    for r in range(d):
        for c in range(d):
            keys = block.data_flag_edges(2, r, c)
            if len(keys) == 2 and keys[0][1] != keys[1][1]:
                return (r, c)
    raise AssertionError("no qubit with a diagonal mid-round edge")


def chain_holds(windows):
    named = by_name(windows)
    for b in "XZ":
        a0, b0 = named[f"A_0{b}"], named[f"B_0{b}"]
        if not (a0.result.cross_hi and b0.desc.art_lo and b0.result.erased):
            return (f"{b}: A_0 upper crossing 0x{a0.result.cross_hi:x}, "
                    f"B_0 lower artificial 0x{b0.desc.art_lo:x}, B_0 erased "
                    f"{b0.result.erased}")
    return None


# ------------------------------------------------------ open time boundary

def boundary_case(graph, seed=2):
    """d = 3, C = U = 3, 20 rounds, so A_1 spans rounds 3 to 11 with both
    time boundaries open. Flagged faults in round 11 lie on edges to the
    boundary above A_1 (a time edge, and in circuit mode a diagonal too),
    which A_1 erases, a flagged measurement error in round 2 lies on the
    time edge below its open lower boundary, which A_1 never erases, and a
    flagged data error in round 3 lies on a space edge of A_1's layer 0."""
    d = 3
    xcfg = flag_cfg(d)
    rounds = 20
    plaqs = {b: interior(d, b) for b in BASES}
    measured = {(b,) + plaqs[b] for b in BASES}
    qubit = (1, 1)
    plan = FlagPlan({3: {qubit}, 11: {qubit}}, {2: measured, 11: measured})
    if graph == GRAPH_PHENOMENOLOGICAL:
        def directed(exp):
            for b in BASES:
                inject_measurement_error(exp, 11, b, *plaqs[b])
                inject_measurement_error(exp, 2, b, *plaqs[b])
                inject_data_error(exp, 3, b, *qubit)
        return case_of(graph, d, rounds, xcfg, seed, directed, plan)

    def edges(blocks):
        out = {}
        for b in BASES:
            block = blocks[b]
            p = Geometry(d, D_MAX, b).p(*plaqs[b])
            out[b] = {block.data_flag_edges(11, *qubit)[-1],
                      block.data_flag_edges(3, *qubit)[0],
                      block.measurement_flag_edges(11, p)[0],
                      block.measurement_flag_edges(2, p)[0]}
        return out
    return case_of(graph, d, rounds, xcfg, seed, edges, plan)


def boundary_holds(windows):
    named = by_name(windows)
    for b in "XZ":
        a1 = named[f"A_1{b}"]
        top = [key for key in a1.result.erased
               if key[0] == a1.desc.layers]
        if not (a1.desc.upper_open and a1.desc.lower_open and top):
            return f"A_1{b} erases no edge to its open upper boundary"
    return None


# ------------------------------------------------- round 0 and the readout

CHAIN = ((1, 1), (1, 2), (1, 3))
READOUT_CHAIN = ((3, 1), (3, 2), (3, 3))


def ends_case(graph, seed=3):
    """d = 5, X initialized and read out, 20 rounds, so the closing packet
    follows the close of A_1. A flagged chain of data errors of both bases
    in round 0, where the X graph is closed below and the Z graph open, a
    flagged measurement error of a Z plaquette in round 0, whose time edge
    A_0 Z holds above layer 0, and a flagged chain in the readout."""
    d = 5
    xcfg = flag_cfg(d)
    rounds = 20
    plaq = interior(d, BASIS_Z)
    plan = FlagPlan({0: set(CHAIN)}, {0: {(BASIS_Z,) + plaq}},
                    frozenset(READOUT_CHAIN))
    if graph == GRAPH_PHENOMENOLOGICAL:
        def directed(exp):
            for r, c in CHAIN:
                inject_data_error(exp, 0, BASIS_X, r, c)
                inject_data_error(exp, 0, BASIS_Z, r, c)
            inject_measurement_error(exp, 0, BASIS_Z, *plaq)
            for r, c in READOUT_CHAIN:
                inject_data_error(exp, rounds, BASIS_X, r, c)
        return case_of(graph, d, rounds, xcfg, seed, directed, plan)

    def edges(blocks):
        x, z = blocks[BASIS_X], blocks[BASIS_Z]
        p = Geometry(d, D_MAX, BASIS_Z).p(*plaq)
        return {BASIS_X: {x.data_flag_edges(0, r, c)[0] for r, c in CHAIN}
                | {x.data_flag_edges(rounds, r, c)[0]
                   for r, c in READOUT_CHAIN},
                BASIS_Z: {z.data_flag_edges(0, r, c)[0] for r, c in CHAIN}
                | {z.measurement_flag_edges(0, p)[0]}}
    return case_of(graph, d, rounds, xcfg, seed, edges, plan)


def ends_holds(windows):
    named = by_name(windows)
    a0x, a0z = named["A_0X"], named["A_0Z"]
    finals = [w for w in windows if w.kind == KIND_F and w.basis == BASIS_X]
    if not finals:
        return "no F window of the readout basis"
    f = finals[-1]
    if a0x.desc.lower_open or not a0z.desc.lower_open:
        return "A_0 boundaries differ from the plan"
    if not any(key[0] == 0 for key in a0x.result.erased):
        return "A_0X erases nothing in layer 0"
    if not any(key[0] == 1 for key in a0z.result.erased):
        return "A_0Z erases no edge above layer 0"
    top = f.desc.layers - 1
    if f.desc.upper_open or not any(key[0] == top for key in f.result.erased):
        return f"{f.name} erases nothing in the closing layer"
    return None


# ------------------------------------------------ design review E2

def review_e2_case(graph, seed=4):
    """Design review E2: d = 3, C = U = 3, a data error on (0, 0) in round
    5 and a measurement flag of (1, 1) of basis X in round 5. B_0 (rounds 3
    to 5, closed above) drops the flag's time edge, which its graph does not
    hold, and commits (0, 0); A_0 and A_1 erase that edge."""
    d = 3
    xcfg = flag_cfg(d)
    plan = FlagPlan({}, {5: {(BASIS_X, 1, 1)}})
    if graph == GRAPH_PHENOMENOLOGICAL:
        def directed(exp):
            inject_data_error(exp, 5, BASIS_X, 0, 0)
        return case_of(graph, d, 12, xcfg, seed, directed, plan)

    def edges(blocks):
        return {BASIS_X: {blocks[BASIS_X].data_flag_edges(5, 0, 0)[0]}}
    return case_of(graph, d, 12, xcfg, seed, edges, plan)


def review_e2_holds(windows, d_max=None):
    named = by_name(windows)
    b0 = named["B_0X"]
    if (b0.desc.upper_open, b0.result.erased) != (0, []) or \
            not b0.result.data_mask:
        return (f"B_0X upper_open {b0.desc.upper_open}, erased "
                f"{b0.result.erased}, data mask 0x{b0.result.data_mask:x}")
    if not (named["A_0X"].result.erased and named["A_1X"].result.erased):
        return "A_0X or A_1X erases nothing"
    for w in windows:
        check_result(w.desc, w.defects, w.result, d_max or D_MAX)
    return None


# --------------------------------------------- every flag of a window set

def every_flag_case(graph, d, seed=5):
    """d = D_MAX at the real round period: every data and measurement flag
    of the rounds of A_0 set, light Pauli noise, and the closing packet
    two rounds after A_0 closes."""
    xcfg = real_cfg(d)
    rounds = xcfg.period + 2
    plan = full_plan(d, range(xcfg.period))
    if graph == GRAPH_PHENOMENOLOGICAL:
        exp = generate(d, rounds, SPARSE_RATE, seed=seed)
        add_flag_sections(exp, plan.data, plan.measurement, plan.readout)
        return Case(xcfg, exp)
    cexp = circuit_flagged(d, rounds, SPARSE_RATE, seed, plan=plan,
                           fault_flags=False)
    return Case(replace(xcfg, graph=GRAPH_CIRCUIT), cexp.exp,
                circuit_slabs())


def every_flag_holds(windows):
    named = by_name(windows)
    for b in "XZ":
        a0 = named[f"A_0{b}"]
        if not (a0.result.overflow and a0.result.counts.stop == "flags"):
            return (f"A_0{b}: overflow {a0.result.overflow}, stop "
                    f"{a0.result.counts.stop!r}")
    return None


DIRECTED = {
    "chain": (chain_case, chain_holds),
    "boundary": (boundary_case, boundary_holds),
    "ends": (ends_case, ends_holds),
    "review_e2": (review_e2_case, review_e2_holds),
}


# =============================================================================
# Common steps
# =============================================================================

async def load_case_slabs(bench, case, bank=0):
    if case.xcfg.graph == GRAPH_CIRCUIT:
        await load_slabs(bench, bank, case.slabs)


async def run_case(bench, case, label, gap=0.0, period=None):
    """Programs the registers, sends one experiment and waits for its
    records, each checked against the model at exactly L."""
    await program(bench, case.xcfg)
    period = period or scaled_rates(case.xcfg.d)[0]
    sent = marked_packets(case.exp, period, label, gap=gap)
    bench.send(sent)
    await bench.drain()
    return sent


def stimulus(bench, what, problem):
    if problem:
        bench.fail(f"stimulus: {what}: {problem}")


async def directed(dut, name, salt, graph_name):
    bench = await new_bench(dut, f"{name}/graph={graph_name}", salt)
    graph = GRAPH_OF[graph_name]
    build, holds = DIRECTED[name.removeprefix("test_")]
    case = build(graph, bench.seed)
    windows = offline(case)
    stimulus(bench, "the model's windows", holds(windows))
    bench.log.info("erased edges taken by the model: %s", ", ".join(
        f"{w.name} {len(w.result.erased)}" for w in windows))
    await load_case_slabs(bench, case)
    await clear_sticky(bench)
    await run_case(bench, case, name)
    experiments_decoded(bench, 1)
    await bench.check_counters(exact_drop=bench.drops())
    bench.sync()


# =============================================================================
# 1. Random flagged experiments
# =============================================================================

async def random_flagged(dut, name, salt, d):
    """Flagged experiments at the random rates, one per graph and basis
    pair: X initialized and read out, then Z initialized and X read out.
    Every record and strobe leaves at exactly L and equals the model, and
    where no section of the readout basis overflowed, the committed
    corrections leave no plaquette odd."""
    bench = await new_bench(dut, name, salt)
    period = scaled_rates(d)[0]
    await load_slabs(bench, 0, (random_slab(bench.rng),) * 2)
    await clear_sticky(bench)
    runs = 0
    for graph in GRAPHS:
        for n, (init, readout) in enumerate(((BASIS_X, BASIS_X),
                                             (BASIS_Z, BASIS_X))):
            xcfg = flag_cfg(d, graph=graph, init_basis=init,
                            readout_basis=readout)
            rounds = 3 * xcfg.period + 2
            seed = bench.seed + 10 * graph + n
            if graph == GRAPH_PHENOMENOLOGICAL:
                exp = generate_flagged(d, rounds, PAULI_RATE,
                                       rates=RANDOM_RATES, seed=seed,
                                       init_basis=init, readout_basis=readout)
            elif init != readout:
                continue
            else:
                exp = circuit_flagged(d, rounds, SANITY_RATE, seed,
                                      init).exp
            await program(bench, xcfg)
            bench.send(marked_packets(exp, period,
                                      f"{GRAPH_NAMES[graph]} {n}", gap=0.1))
            await bench.drain()
            runs += 1
    experiments_decoded(bench, runs)
    erased = sum(erased_count(pred.windows) for _, _, pred in bench.sb.checked)
    bench.log.info("erased edges taken over every window: %d, overflow "
                   "sections %d", erased, bench.sb.tally["overflow"])
    stimulus(bench, "erased edges taken by the model",
             None if erased else "none")
    await bench.check_counters(exact_drop=0)
    bench.sync()


@cocotb.test()
async def test_flags_random(dut):
    """Random flagged experiments in both graphs at d = D_MAX."""
    await random_flagged(dut, "test_flags_random", 1, D_MAX)


@cocotb.test()
async def test_flags_random_d11(dut):
    """Random flagged experiments in both graphs at d = 11 and the real
    round period."""
    await random_flagged(dut, "test_flags_random_d11", 1, 11)


# =============================================================================
# 2. Directed flags: A/B chain, open boundary, round 0 and readout, E2
# =============================================================================

@cocotb.test()
@cocotb.parametrize(graph=list(GRAPH_OF))
async def test_chain(dut, graph):
    """An erased chain that crosses the upper commit boundary of A_0 in
    both bases: A_0 commits the crossing edge and B_0 takes the far end as
    an artificial defect and closes it with an erased edge. Every record
    equals the model at exactly L."""
    await directed(dut, "test_chain", 2, graph)


@cocotb.test()
@cocotb.parametrize(graph=list(GRAPH_OF))
async def test_boundary(dut, graph):
    """Erased edges at the open time boundaries of A_1: flagged faults on
    edges to the boundary above its top layer, a flagged measurement error
    below its lower boundary, whose flag its stream does not carry, and a
    flagged data error in its layer 0. Every record equals the model at
    exactly L."""
    await directed(dut, "test_boundary", 3, graph)


@cocotb.test()
@cocotb.parametrize(graph=list(GRAPH_OF))
async def test_ends(dut, graph):
    """Flags in round 0 of both bases, the initialized one closed below and
    the other open, and readout flags in the closing packet, which erase
    space edges of the readout basis's closing layer. Every record equals
    the model at exactly L, and the readout basis ends with no odd
    plaquette."""
    await directed(dut, "test_ends", 4, graph)


@cocotb.test()
@cocotb.parametrize(graph=list(GRAPH_OF))
async def test_review_e2(dut, graph):
    """Design review E2: a measurement flag in the top round of B_0, which
    is closed above, beside a data error there. B_0 drops the flag and
    commits the data qubit, every window's corrections reproduce its
    defects in the model, the records equal the model at exactly L, and the
    readout basis ends with no odd plaquette."""
    await directed(dut, "test_review_e2", 5, graph)


# =============================================================================
# 3. Every flag of a window set (design review E1)
# =============================================================================

async def every_flag(dut, name, salt, graph_name):
    """Every flag of the rounds of A_0 set at d = D_MAX and the real round
    period. Both A_0 windows overflow in their first pass and are released
    on time, equal to the model, and no engine reaches its cycle backstop.
    The F windows that follow take the flags of their layers too."""
    bench = await new_bench(dut, f"{name}/graph={graph_name}", salt)
    graph = GRAPH_OF[graph_name]
    d = bench.d_max
    case = every_flag_case(graph, d, bench.seed)
    windows = offline(case)
    stimulus(bench, "the model's windows", every_flag_holds(windows))
    bench.log.info("model: %s", ", ".join(
        f"{w.name} erased {len(w.result.erased)} overflow "
        f"{w.result.overflow} steps {w.result.steps}" for w in windows
        if w.result is not None))
    await load_case_slabs(bench, case)
    await clear_sticky(bench)
    await run_case(bench, case, "every flag", gap=0.2, period=480)
    experiments_decoded(bench, 1)
    expect(bench, "overflow sections", bench.sb.tally["overflow"] >= 2, True)
    expect(bench, "STATUS.backstop", await status_bit(bench, "backstop"), 0)
    await bench.check_counters(exact_drop=0)
    bench.sync()


@cocotb.test()
@cocotb.parametrize(graph=list(GRAPH_OF))
async def test_every_flag(dut, graph):
    """Every flag of an A window set at d = D_MAX (11 or 17)."""
    await every_flag(dut, "test_every_flag", 6, graph)


# =============================================================================
# 4. FLAGS changed back to back
# =============================================================================

@cocotb.test()
async def test_flags_back_to_back(dut):
    """Experiments back to back, each round 0 one round period after the
    previous closing packet: phenomenological d = 5 with flags and twice
    the scaled L, closed right after the close of A_1, so that its A_1 and
    F windows, with their flag streams, are still in flight when the
    d = 3 experiment without flags and C = U = 1 that follows dispatches
    its first windows; then circuit-level d = 3 with flags on bank 1,
    circuit-level d = 5 without flags on bank 0 in the Z basis, and
    phenomenological d = 5 with flags in the Z basis. Every record equals
    the model of its own FLAGS at exactly L."""
    bench = await new_bench(dut, "test_flags_back_to_back", 7)
    high = min(5, D_MAX)
    slabs = {0: (random_slab(bench.rng), random_slab(bench.rng)),
             1: (class_slab(diagonal=1, hook=1),) * 2}
    for bank in (0, 1):
        await load_slabs(bench, bank, slabs[bank])
    await clear_sticky(bench)
    phen, circuit = GRAPH_PHENOMENOLOGICAL, GRAPH_CIRCUIT
    plan = [
        # distance, C = U, graph, FLAGS, bank, basis, closing after an A
        # close, L in scaled L
        (high, high, phen, FLAGS_ON, 0, BASIS_X, True, 2),
        (3, 1, phen, FLAGS_OFF, 0, BASIS_X, False, 1),
        (3, 3, circuit, FLAGS_ON, 1, BASIS_X, False, 1),
        (high, high, circuit, FLAGS_OFF, 0, BASIS_Z, False, 1),
        (high, high, phen, FLAGS_ON, 0, BASIS_Z, False, 1),
    ]
    start = bench.cycle + 8
    previous = None
    for n, entry in enumerate(plan):
        d, window, graph, flags, bank, basis, after_a, scale = entry
        xcfg = flag_cfg(d, flags=flags, c=window, u=window, graph=graph,
                        weight_bank=bank, init_basis=basis,
                        readout_basis=basis)
        xcfg = replace(xcfg, latency=scale * xcfg.latency)
        if previous is not None:
            while len(previous[0].accepted) < len(previous[0].beats):
                await bench.run_cycles(16)
        await program(bench, xcfg)
        period = scaled_rates(d)[0]
        rounds = 2 * xcfg.period + (0 if after_a else 1 + n)
        seed = bench.seed + n
        if graph == GRAPH_CIRCUIT:
            exp = circuit_flagged(d, rounds, SANITY_RATE, seed, basis).exp
            if not flags:
                exp = strip_sections(exp)
        elif flags:
            exp = generate_flagged(d, rounds, PAULI_RATE, rates=RANDOM_RATES,
                                   seed=seed, init_basis=basis)
        else:
            exp = generate(d, rounds, 0.01, seed=seed, init_basis=basis,
                           readout_basis=basis)
        start = max(start, bench.cycle + 4)
        previous = marked_packets(exp, period, f"exp{n}", gap=0.1)
        bench.send(previous, start)
        start = previous[-1].at + period
    await bench.drain()
    experiments_decoded(bench, len(plan))
    latched = [(run.xcfg.graph, run.xcfg.flags) for run in bench.stream.runs]
    expect(bench, "graph and FLAGS latched per experiment", latched,
           [(entry[2], entry[3]) for entry in plan])
    await bench.check_counters(exact_drop=0)
    bench.sync()


def strip_sections(exp):
    """The packets without their flag sections."""
    for n, beats in enumerate(exp.packets):
        exp.packets[n] = beats[:packet_beats(exp.d, n == exp.rounds)]
    return exp


# =============================================================================
# 5. Length errors of the flag section
# =============================================================================

def length_scenarios(d, rounds):
    """(name, index of the packet, its beats as sent) per length error of a
    flagged experiment of `rounds` rounds."""
    full = packet_beats(d, False, FLAGS_ON)
    payload = packet_beats(d, False, FLAGS_OFF)
    closing = packet_beats(d, True, FLAGS_ON)
    middle = rounds - 2
    return [
        ("tlast at the end of the payload", middle, payload),
        ("tlast at the end of the data flags", middle,
         payload + (full - payload) // 2),
        ("tlast missing", middle, full + 1),
        ("closing packet without its flags", rounds,
         packet_beats(d, True, FLAGS_OFF)),
        ("closing packet with a beat too many", rounds, closing + 1),
        ("round 0 without its flags", 0, payload),
    ]


@cocotb.test()
async def test_flag_lengths(dut):
    """Flagged experiments at d = 3, each with one length error in its flag
    section: tlast on the last payload beat (the length without flags), on
    the last data-flag beat, or missing, in a round packet after A_0 has
    closed; a closing packet without its readout flags or with a beat too
    many; and a round 0 without its flags. Each round or closing packet so
    cut aborts the experiment, whose last record leaves at exactly L after
    the detecting beat with the abort flag, and the packet after it is
    dropped. The round 0 starts no experiment and counts a drop. Every
    record equals the model."""
    bench = await new_bench(dut, "test_flag_lengths", 8)
    d = 3
    xcfg = flag_cfg(d)
    period = scaled_rates(d)[0]
    rounds = xcfg.period + 3
    await clear_sticky(bench)
    await program(bench, xcfg)
    scenarios = length_scenarios(d, rounds)
    for n, (name, index, length) in enumerate(scenarios):
        exp = generate_flagged(d, rounds, PAULI_RATE, rates=RANDOM_RATES,
                               seed=bench.seed + n)
        beats = list(exp.packets[index])
        while len(beats) < length:
            beats.append(bench.rng.getrandbits(64))
        sent = marked_packets(exp, period, name)
        sent[index].beats = beats[:length]
        tail = index + 2 if index < rounds else index + 1
        bench.log.info("scenario: %s (packet %d, %d beats)", name, index,
                       length)
        bench.send(sent[:tail])
        await bench.drain()
    wanted = []
    for _, index, _ in scenarios:
        if index == 0:
            wanted += ["length", "drop"]
        elif index < rounds:
            wanted += ["start", "abort", "drop"]
        else:
            wanted += ["start", "abort"]
    expect(bench, "stream events", bench.kinds(), wanted)
    expect(bench, "records with the abort flag", sum(
        ec.abort for ec, _, _ in bench.sb.checked), wanted.count("abort"))
    await bench.check_counters(exact_drop=bench.drops())
    bench.sync()


# =============================================================================
# 6. Header marker
# =============================================================================

def stray(beats, label, at, lasts=None):
    return Packet(list(beats), lasts=lasts, at=at, label=label,
                        markers=[0] * len(beats))


async def header_marker(dut, name, salt, flags):
    """Unmarked beats where a header is expected and marked beats inside
    packets, at d = 3 with FLAGS as given.

    First experiment, decoded whole: before its round 0, an unmarked copy
    of its round-0 packet, which would pass the length check; after round
    2, an unmarked copy of round 3; after round 4, one unmarked beat with
    tlast; after round 6, two unmarked beats without tlast, a run that the
    marked header of round 7 ends; after round 8, two runs, of two beats
    and of one. Each run counts one drop and aborts nothing, so every record
    equals the model at exactly L.

    Second experiment: beat 1 of round 4 carries the marker, a length error
    that aborts it. Round 5 is then dropped at its header, and a marked
    beat inside it that would start a round 0 of the right length only
    continues the drop. Round 6 is dropped too, and a third experiment
    starts and is decoded."""
    bench = await new_bench(dut, name, salt)
    d = 3
    xcfg = flag_cfg(d, flags=flags)
    period = scaled_rates(d)[0]
    rounds = 2 * xcfg.period + 1
    await clear_sticky(bench)
    await program(bench, xcfg)

    def experiment(seed):
        if flags:
            return generate_flagged(d, rounds, PAULI_RATE, rates=RANDOM_RATES,
                                    seed=seed)
        return generate(d, rounds, 0.01, seed=seed)

    rng = bench.rng
    first = experiment(bench.seed)
    sent = marked_packets(first, period, "first", start=period)
    extra = {
        -1: [stray(first.packets[0], "copy of round 0", 0)],
        2: [stray(first.packets[3], "copy of round 3", 0)],
        4: [stray([rng.getrandbits(64)], "lone beat", 0)],
        6: [stray([rng.getrandbits(64) for _ in range(2)], "open run", 0,
                  lasts=[0, 0])],
        8: [stray([rng.getrandbits(64) for _ in range(2)], "run of two", 0),
            stray([rng.getrandbits(64)], "run of one", 0)],
    }
    stream = list(extra[-1])
    for n, packet in enumerate(sent):
        stream.append(packet)
        for offset, item in enumerate(extra.get(n, ())):
            item.at = packet.at + 40 + 8 * offset
            stream.append(item)
    bench.send(stream)
    await bench.drain()
    expect(bench, "stream events of the first experiment", bench.kinds(),
           ["drop", "start", "drop", "drop", "drop", "drop", "drop"])

    second = experiment(bench.seed + 1)
    sent = marked_packets(second, period, "second")
    sent[4].markers = [1] + [0] * (len(sent[4].beats) - 1)
    sent[4].markers[1] = 1
    header = second.packets[0][0] & ~0x7FFF
    length = packet_beats(d, False, flags)
    fake = [second.packets[5][0], header] + [
        rng.getrandbits(64) for _ in range(length - 1)]
    sent[5].beats = fake
    sent[5].markers = [1, 1] + [0] * (length - 1)
    bench.send(sent[:7])
    await bench.drain()
    third = experiment(bench.seed + 2)
    bench.send(marked_packets(third, period, "third"))
    await bench.drain()
    expect(bench, "stream events", bench.kinds(),
           ["drop", "start", "drop", "drop", "drop", "drop", "drop",
            "start", "abort", "drop", "drop", "start"])
    experiments_decoded(bench, 3)
    await bench.check_counters(exact_drop=bench.drops())
    bench.sync()


@cocotb.test()
async def test_marker(dut):
    """Header marker errors without flags."""
    await header_marker(dut, "test_marker", 9, FLAGS_OFF)


@cocotb.test()
async def test_marker_flags(dut):
    """Header marker errors with flags."""
    await header_marker(dut, "test_marker_flags", 10, FLAGS_ON)


# =============================================================================
# 7. Core reset at every beat of a packet (design review E3)
# =============================================================================

async def reset_cuts(dut, name, salt, cut_cfg, next_cfg):
    """A core reset at every beat of a round packet and of a closing
    packet of an experiment with cut_cfg, after software has written
    next_cfg (FLAGS, d, C and U) to the shadow registers. The packet's
    head is accepted, the pin falls, and the source offers the rest of the
    packet from the cycle after the fence rises, unmarked and with its first
    word rewritten to round 0 without the end flag, so that it would pass the
    length check of next_cfg where its length allows. The flag words of the
    cut experiment are all zero, as in the review's case. The tail must be
    taken only after the reset, be dropped as one run, start no
    experiment and release no record or strobe, and the experiment of
    next_cfg that follows is decoded at exactly L."""
    bench = await new_bench(dut, name, salt)
    await clear_sticky(bench)
    cut_period = scaled_rates(cut_cfg.d)[0]
    cuts = []
    for closing in (False, True):
        length = packet_beats(cut_cfg.d, closing, cut_cfg.flags)
        cuts += [(closing, beat) for beat in range(1, length)]
    for n, (closing, beat) in enumerate(cuts):
        exp = generate(cut_cfg.d, 3, 0.01, seed=bench.seed + n)
        if cut_cfg.flags:
            add_flag_sections(exp)
        await program(bench, cut_cfg)
        target = 3 if closing else 2
        sent = marked_packets(exp, cut_period, f"cut {n}")[:target + 1]
        victim = sent[target]
        tail = victim.beats[beat:]
        tail[0] &= ~0xFFFF
        victim.beats = victim.beats[:beat]
        victim.lasts = [0] * beat
        bench.send(sent)
        while len(victim.accepted) < beat:
            await bench.run_cycles(8)
        await program(bench, next_cfg)
        fall = bench.cycle + 4
        bench.pulse_reset("core", fall, RESET_LENGTH)
        rest = stray(tail, f"tail of cut {n}", 0)
        bench.send([rest], start=fall + 4)
        await bench.wait_cycle(fall + RESET_LENGTH + RESET_GRACE)
        await bench.wait_core_ready()
        while len(rest.accepted) < len(tail):
            await bench.run_cycles(16)
        if rest.accepted[0] <= fall + RESET_LENGTH:
            bench.fail(f"tail of cut {n} accepted in cycle "
                       f"{rest.accepted[0]}, before the reset ended")
        after = generate(next_cfg.d, next_cfg.period + 1, 0.01,
                         seed=bench.seed + 100 + n)
        if next_cfg.flags:
            add_flag_sections(after, {1: {(0, 0)}})
        bench.send(marked_packets(after, scaled_rates(next_cfg.d)[0],
                                  f"after cut {n}"))
        await bench.drain()
        bench.log.info("cut %d (%s packet at beat %d): events %s", n,
                       "closing" if closing else "round", beat,
                       bench.kinds()[-3:])
    expect(bench, "drops, one per tail", bench.drops(), len(cuts))
    expect(bench, "experiments started", bench.kinds().count("start"),
           2 * len(cuts))
    experiments_decoded(bench, len(cuts))
    expect(bench, "STATUS.abort", await status_bit(bench, "abort"), 0)
    await bench.check_counters(exact_drop=bench.drops())
    bench.sync()


@cocotb.test()
async def test_reset_cut_flags(dut):
    """d = 5 with flags (4-beat round packets), then FLAGS cleared and
    d = 3 (2-beat packets) in the shadow registers."""
    await reset_cuts(dut, "test_reset_cut_flags", 11, flag_cfg(5),
                     flag_cfg(3, flags=FLAGS_OFF))


@cocotb.test()
async def test_reset_cut_distance(dut):
    """d = 11 without flags (3-beat packets), then d = 5 (2-beat packets)
    in the shadow registers."""
    await reset_cuts(dut, "test_reset_cut_distance", 12,
                     flag_cfg(11, flags=FLAGS_OFF),
                     flag_cfg(5, flags=FLAGS_OFF))


@cocotb.test()
async def test_reset_cut_flags_d11(dut):
    """The review's case: d = 11 with flags (7-beat round packets), then
    FLAGS cleared and d = 5 in the shadow registers."""
    await reset_cuts(dut, "test_reset_cut_flags_d11", 13, flag_cfg(11),
                     flag_cfg(5, flags=FLAGS_OFF))


# =============================================================================
# 8. FLAGS register and the build's FlagsDecode
# =============================================================================

@cocotb.test()
async def test_flags_latched(dut):
    """FLAGS reads 0 after reset and keeps bit 0 only. A flagged round 0
    at d = 3 is rejected at its header when the build does not decode
    flags (STATUS.reject, no record, the rest of the experiment dropped at
    each header), and starts an experiment that equals the model when it
    does. An experiment with FLAGS cleared is then decoded."""
    bench = await new_bench(dut, "test_flags_latched", 14)
    expect(bench, "FLAGS after reset", await bench.read("FLAGS"), 0)
    await bench.write("FLAGS", 0xFFFF_FFFF)
    expect(bench, "FLAGS after writing ones", await bench.read("FLAGS"), 1)
    await bench.write("FLAGS", 0)
    expect(bench, "FLAGS after writing 0", await bench.read("FLAGS"), 0)
    await clear_sticky(bench)
    d = 3
    xcfg = flag_cfg(d)
    rounds = xcfg.period + 1
    exp = generate_flagged(d, rounds, PAULI_RATE, rates=RANDOM_RATES,
                           seed=bench.seed)
    await run_case(bench, Case(xcfg, exp), "flagged")
    first = bench.kinds()
    if FLAGS_DECODE:
        expect(bench, "stream events with flags decoded", first, ["start"])
    else:
        expect(bench, "stream events with flags rejected", first,
               ["reject"] + ["drop"] * rounds)
    expect(bench, "STATUS.reject", await status_bit(bench, "reject"),
           int(not FLAGS_DECODE))
    plain = flag_cfg(d, flags=FLAGS_OFF)
    await run_case(bench, Case(plain, generate(d, rounds, 0.01,
                                               seed=bench.seed + 1)),
                   "plain")
    experiments_decoded(bench, 1 + int(FLAGS_DECODE))
    await bench.check_counters(exact_drop=bench.drops())
    bench.sync()


# =============================================================================
# Harness checks without a simulator
# =============================================================================

def test_circuit_flagged_consistent():
    """The flagged circuit-level packets give back, through the model's
    ingest, the events of the fired edges and the drawn flags, and every
    edge faulted for a flag fires."""
    for d, basis in ((3, BASIS_X), (5, BASIS_Z)):
        rounds = 2 * (2 * d) + 1
        cexp = circuit_flagged(d, rounds, 0.005, 7 + d, basis)
        exp = cexp.exp
        plan = cexp.plan
        fired = {}
        for b in BASES:
            geo = Geometry(d, D_MAX, b)
            fired[b] = {(e.owner[0], geo.p(*e.owner[1:]), e.slot)
                        for e in cexp.fired[b]}
            assert cexp.keys[b] <= fired[b], f"basis {b}: flag faults lost"
        assert any(cexp.keys.values())
        layers = flag_layers(d, exp.packets, basis, D_MAX)
        for b in BASES:
            geo = Geometry(d, D_MAX, b)
            assert len(layers[b]) == rounds + int(b == basis)
            for t in range(rounds):
                assert layers[b][t].data == plan.data[t]
                assert layers[b][t].measurement == {
                    geo.p(i, j) for bb, i, j in plan.measurement[t]
                    if bb == b}
        assert layers[basis][rounds].data == plan.readout
        events = detection_layers(d, exp.packets, basis, basis, D_MAX)
        assert len(events[basis]) == rounds + 1


@pytest.mark.parametrize("name", sorted(DIRECTED))
@pytest.mark.parametrize("graph", GRAPHS)
def test_directed_cases(name, graph):
    """Each directed case has the windows that its test describes in the
    model, before any simulator sees it."""
    build, holds = DIRECTED[name]
    case = build(graph)
    windows = offline(case)
    assert all(w.result is not None for w in windows)
    assert holds(windows) is None, holds(windows)


def test_length_scenarios():
    """The lengths sent by the length test differ from the right ones."""
    for name, index, length in length_scenarios(3, 9):
        right = packet_beats(3, index == 9, FLAGS_ON)
        assert length != right, name


def test_every_flag_case_d11():
    """Every flag of A_0 at d = 11 in the phenomenological graph overflows
    both A_0 windows in their first pass."""
    case = every_flag_case(GRAPH_PHENOMENOLOGICAL, 11)
    windows = offline(case, d_max=11)
    assert every_flag_holds(windows) is None


# =============================================================================
# Builds
# =============================================================================

class FlagBuilds(TopBuilds):
    """Top builds whose tests that decode flags are skipped, with the
    reason, while the package's FlagsDecode is 0."""

    def __init__(self, module, builds, plain=(), **options):
        super().__init__(module, builds, **options)
        self.plain = set(plain)

    def needs_decode(self, test):
        return test.split("/")[0] not in self.plain

    def in_run(self, build, test):
        if not FLAGS_DECODE and self.needs_decode(test):
            return False
        return super().in_run(build, test)

    def params(self, name):
        out = []
        for param in super().params(name):
            tests = param.values[0]
            if not FLAGS_DECODE and all(map(self.needs_decode, tests)):
                marks = [m for m in param.marks if m.name != "skip"]
                param = pytest.param(tests, id=param.id, marks=marks + [
                    pytest.mark.skip(reason=NO_DECODE)])
            out.append(param)
        return out


def cases(test):
    return [f"{test}/graph={name}" for name in GRAPH_OF]


# Tests that fail on the current RTL, with their known issues
KNOWN_ISSUES = {}

# Tests that run whether or not the build decodes flags
PLAIN_TESTS = ["test_marker", "test_reset_cut_distance", "test_flags_latched"]

BUILDS = FlagBuilds("test_top_flags", {
    "dmax5": (5, 4, ["test_flags_random"] + cases("test_chain")
              + cases("test_boundary") + cases("test_ends")
              + cases("test_review_e2")
              + ["test_flags_back_to_back", "test_flag_lengths",
                 "test_marker", "test_marker_flags", "test_reset_cut_flags",
                 "test_flags_latched"]),
    "default": (11, 4, cases("test_every_flag")
                + ["test_reset_cut_distance", "test_reset_cut_flags_d11",
                   "test_flags_random_d11"]),
    "dmax17": (17, 4, cases("test_every_flag")),
}, plain=PLAIN_TESTS, known=KNOWN_ISSUES,
    long=["test_reset_cut_flags_d11", "test_flags_random_d11"])

globals().update(BUILDS.pytest_functions())
