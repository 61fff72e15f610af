# =============================================================================
# flag_noise.py : erasure and leakage noise with flagged packets
# =============================================================================

from dataclasses import dataclass, field

import numpy as np

from .circuit_noise import CircuitNoise
from .constants import BASIS_X, BASIS_Z, GRAPH_CIRCUIT
from .experiment import (CIRCUIT_CLASSES, CircuitExperiments,
                         residual_syndrome)
from .flags import (FLAGS_ON, LayerFlags, closing_section, flag_layers,
                    round_section, zeroed)
from .geometry import Geometry
from .noise import (Experiment, NoiseGenerator, detection_layers,
                    header_beat, next_round_index, pack_bits)
from .record import data_mask_raster
from .unionfind import Descriptor, make_window
from .windows import decode_all, plan


@dataclass(frozen=True)
class FlagRates:
    """Erasure and leakage rates per round.

    erase: a data qubit is erased in a round, flagged and given a random
    Pauli, and its readout likewise. measure: a stabilizer measurement is
    erased, flagged and given a random outcome. leak: a data qubit that is
    not leaked starts to leak, and its run goes on into each later round,
    the readout included, with probability stay. In every round of the run
    the qubit is flagged and gets a random Pauli as an erased one does."""
    erase: float = 0.0
    measure: float = 0.0
    leak: float = 0.0
    stay: float = 0.75


class LeakRuns:
    """Leaked data qubits of a d x d patch, round by round."""

    def __init__(self, d, rates, rng):
        self.rates = rates
        self.rng = rng
        self.leaked = np.zeros((d, d), dtype=bool)

    def step(self, closing=False):
        """Qubits flagged by leakage in this round or, with closing set, at
        the readout, which no run starts at (bool d x d)."""
        draw = self.rng.random(self.leaked.shape)
        stays = self.leaked & (draw < self.rates.stay)
        starts = ~self.leaked & (draw < self.rates.leak) & (not closing)
        self.leaked = stays | starts
        return self.leaked.copy()


def _cells(mask):
    return frozenset((int(r), int(c)) for r, c in zip(*np.nonzero(mask)))


# =============================================================================
# Phenomenological experiments with flags
# =============================================================================

@dataclass
class FlaggedExperiment(Experiment):
    """A generated experiment whose packets carry flag sections."""
    data_flags: list = field(default_factory=list)
    measurement_flags: list = field(default_factory=list)
    readout_flags: frozenset = frozenset()


class FlagNoiseGenerator(NoiseGenerator):
    """The Pauli noise of NoiseGenerator with erasure and leakage flags.

    Each round draws the Pauli data errors, then the erasures and leakage of
    the round's data qubits, each flagged qubit getting a uniformly random
    Pauli (each basis's error bit fair and independent), then the
    measurements, each flipped with probability q or, when erased, given a
    fair random outcome. The readout draws one more layer of Pauli errors
    and the readout erasures and leakage, each flagged qubit getting a
    random error of the readout basis."""

    def __init__(self, d, p, q=None, rates=FlagRates(), seed=1):
        super().__init__(d, p, q, seed)
        self.rates = rates

    def experiment(self, rounds, init_basis=BASIS_X, readout_basis=None,
                   first_stamp=0, stamp_step=1000, first_index=0):
        d = self.d
        rng = self.rng
        readout_basis = init_basis if readout_basis is None else readout_basis
        exp = FlaggedExperiment(d, rounds, init_basis, readout_basis)
        frame = {b: np.zeros((d, d), dtype=np.uint8)
                 for b in (BASIS_X, BASIS_Z)}
        base = {init_basis: np.zeros((d, d), dtype=np.uint8)}
        other = 1 - init_basis
        base[other] = rng.integers(0, 2, size=(d, d), dtype=np.uint8)
        reference = {b: self._syndrome(base[b], b) for b in base}
        leaks = LeakRuns(d, self.rates, rng)

        index = first_index
        for rnd in range(rounds):
            for b in (BASIS_X, BASIS_Z):
                frame[b] ^= (rng.random((d, d)) < self.p).astype(np.uint8)
            erased = rng.random((d, d)) < self.rates.erase
            flagged = erased | leaks.step()
            for b in (BASIS_X, BASIS_Z):
                frame[b] ^= (flagged & (rng.random((d, d)) < 0.5)).astype(
                    np.uint8)
            if rnd == 0:
                exp.frame0 = {b: frame[b].copy() for b in frame}
            flips = rng.random(len(self.plaqs)) < self.q
            lost = rng.random(len(self.plaqs)) < self.rates.measure
            outcomes = rng.random(len(self.plaqs)) < 0.5
            per_basis = {b: self._syndrome(frame[b], b) for b in (0, 1)}
            bits = []
            measured = {BASIS_X: {}, BASIS_Z: {}}
            for k, (b, i, j) in enumerate(self.plaqs):
                if lost[k]:
                    value = int(outcomes[k])
                else:
                    value = reference[b][(i, j)] ^ per_basis[b][(i, j)] ^ int(
                        flips[k])
                measured[b][(i, j)] = value
                bits.append(value)
            data_flags = _cells(flagged)
            measurement_flags = frozenset(
                plaq for k, plaq in enumerate(self.plaqs) if lost[k])
            stamp = first_stamp + rnd * stamp_step
            exp.packets.append([header_beat(index, 0, stamp)]
                               + pack_bits(bits)
                               + round_section(d, data_flags,
                                               measurement_flags))
            exp.indices.append(index)
            exp.stamps.append(stamp)
            exp.syndromes.append(measured)
            exp.data_flags.append(data_flags)
            exp.measurement_flags.append(measurement_flags)
            index = next_round_index(index)

        # readout, after one more layer of data errors and its erasures
        rb = readout_basis
        frame[rb] ^= (rng.random((d, d)) < self.p).astype(np.uint8)
        flagged = ((rng.random((d, d)) < self.rates.erase)
                   | leaks.step(closing=True))
        frame[rb] ^= (flagged & (rng.random((d, d)) < 0.5)).astype(np.uint8)
        data = base[rb] ^ frame[rb]
        bits = [int(data[r, c]) for r in range(d) for c in range(d)]
        stamp = first_stamp + rounds * stamp_step
        exp.readout_flags = _cells(flagged)
        exp.packets.append([header_beat(index, 1, stamp)] + pack_bits(bits)
                           + closing_section(d, exp.readout_flags))
        exp.indices.append(index)
        exp.stamps.append(stamp)
        exp.readout = bits
        exp.frame = {b: frame[b].copy() for b in frame}
        return exp


@dataclass
class FlagTrial:
    """One experiment decoded with its flags and with its flags zeroed."""
    logical: int
    logical_zeroed: int
    odd: list
    odd_zeroed: list
    overflow: int
    overflow_zeroed: int
    flag_count: int
    windows: list


class FlagExperiments:
    """Phenomenological experiments of `rounds` rounds closed by the readout,
    initialized and read out in `basis`, with flags. Each is decoded in A, B
    and F windows (C = U = d) of that basis twice, from the same packets:
    with the flag sections and with them zeroed."""

    def __init__(self, d, d_max, basis, rounds, p, rates, budget=5_000,
                 seed=1):
        self.d = d
        self.d_max = d_max
        self.basis = basis
        self.rounds = rounds
        self.budget = budget
        self.noise = FlagNoiseGenerator(d, p, rates=rates, seed=seed)
        self.geo = Geometry(d, d_max, basis)

    def windows(self):
        return [w for w in plan(self.d, self.d, self.d, self.rounds,
                                self.basis, self.basis, closing=True,
                                limit=self.budget, flags=FLAGS_ON)
                if w.basis == self.basis]

    def decode(self, exp, flags):
        layers = detection_layers(self.d, exp.packets, self.basis,
                                  self.basis, self.d_max)
        windows = decode_all(self.windows(), layers, self.d_max, flags)
        committed = 0
        overflow = 0
        for win in windows:
            committed ^= data_mask_raster(self.geo, win.result.data_mask)
            overflow += win.result.overflow
        odd, logical = residual_syndrome(exp, committed)
        return odd, logical, overflow, windows

    def trial(self):
        exp = self.noise.experiment(self.rounds, self.basis, self.basis)
        flags = flag_layers(self.d, exp.packets, self.basis, self.d_max)
        odd, logical, overflow, windows = self.decode(exp, flags)
        odd0, logical0, overflow0, _ = self.decode(exp, zeroed(flags))
        count = sum(len(layer.data) + len(layer.measurement)
                    for layer in flags[self.basis])
        return FlagTrial(logical, logical0, odd, odd0, overflow, overflow0,
                         count, windows)


# =============================================================================
# Circuit-level experiments with flags
# =============================================================================

class CircuitFlagNoise(CircuitNoise):
    """Independent edge faults of one basis's circuit-level graph over a
    block of layers closed at both ends, with erasure and leakage flags.
    A flagged data qubit gets a random Pauli before the first CNOT layer
    or after the second with equal chance, which faults, with probability
    1/2 for the basis, its first or its second erased edge (the first again
    where the qubit has one). A flagged measurement faults its time edge
    with probability 1/2. The last layer is the closing layer, whose data
    flags are the readout flags."""

    def __init__(self, d, d_max, basis, layers, probabilities, rates,
                 slab, seed=1):
        super().__init__(d, d_max, basis, layers, probabilities, 0, 0, seed)
        self.rates = rates
        self.block = make_window(Descriptor(
            basis=basis, d=d, layers=layers, lower_open=0, upper_open=0,
            space_lo=0, space_hi=layers - 1, time_lo=0, time_hi=layers - 1,
            graph=GRAPH_CIRCUIT, slab=tuple(slab)), d_max)
        self.rows = {}
        for row, edge in enumerate(self.edges):
            t, i, j = edge.owner
            self.rows[(t, self.graph.geo.p(i, j), edge.slot)] = row

    def draw_flags(self):
        """LayerFlags of every layer of the block."""
        d = self.d
        rng = self.rng
        geo = self.graph.geo
        leaks = LeakRuns(d, self.rates, rng)
        out = []
        for t in range(self.layers):
            closing = t == self.layers - 1
            erased = rng.random((d, d)) < self.rates.erase
            data = _cells(erased | leaks.step(closing))
            measurement = frozenset()
            if not closing:
                lost = rng.random(len(geo.plaq_p)) < self.rates.measure
                measurement = frozenset(p for k, p in enumerate(geo.plaq_p)
                                        if lost[k])
            out.append(LayerFlags(data, measurement))
        return out

    def sample(self):
        """One draw: (detection layers, data flips, fired edge indices,
        flag layers)."""
        fired = self.rng.random(len(self.edges)) < self.prob
        flags = self.draw_flags()
        block = self.block
        for t, layer in enumerate(flags):
            for r, c in sorted(layer.data):
                keys = [key for key in block.data_flag_edges(t, r, c)
                        if block.edge_exists(*key)]
                flip, late = self.rng.random(2) < 0.5
                if flip:
                    fired[self.rows[keys[-1] if late else keys[0]]] ^= True
            for p in sorted(layer.measurement):
                key, = block.measurement_flag_edges(t, p)
                if self.rng.random() < 0.5:
                    fired[self.rows[key]] ^= True
        layers, flips = self.apply(fired)
        return layers, flips, np.flatnonzero(fired), flags


class CircuitFlagExperiments(CircuitExperiments):
    """Circuit-level experiments of one basis with erasure and leakage
    flags, decoded with the flags and with them zeroed."""

    def __init__(self, d, d_max, basis, rounds, probabilities, rates, slab,
                 budget=5_000, seed=1):
        if not isinstance(probabilities, dict):
            probabilities = {name: probabilities for name in CIRCUIT_CLASSES}
        super().__init__(d, d_max, basis, rounds, probabilities, slab,
                         budget, seed)
        self.noise = CircuitFlagNoise(d, d_max, basis, rounds + 1,
                                      probabilities, rates, slab, seed)

    def windows(self):
        return [w for w in plan(self.d, self.d, self.d, self.rounds,
                                self.basis, self.basis, closing=True,
                                limit=self.budget, graph=GRAPH_CIRCUIT,
                                slab=self.slab, flags=FLAGS_ON)
                if w.basis == self.basis]

    def trial(self):
        layers, flips, fired, flags = self.noise.sample()
        with_flags = self.decode(layers, flips, {self.basis: flags})
        without = self.decode(layers, flips,
                              zeroed({self.basis: flags}))
        count = sum(len(layer.data) + len(layer.measurement)
                    for layer in flags)
        return FlagTrial(with_flags.logical, without.logical, with_flags.odd,
                         without.odd, with_flags.overflow, without.overflow,
                         count, with_flags.windows)

