# =============================================================================
# noise.py : phenomenological noise and syndrome round packets
# =============================================================================

from dataclasses import dataclass, field

import numpy as np

from .constants import BASIS_X, BASIS_Z, ROUND_W, ceil64
from .geometry import Geometry, all_plaquettes, plaquette_support

ROUND_MASK = (1 << ROUND_W) - 1


def next_round_index(index):
    """Index 0 is reserved for the start of an experiment."""
    index = (index + 1) & ROUND_MASK
    return 1 if index == 0 else index


def header_beat(round_index, end, stamp):
    return (round_index & ROUND_MASK) | (int(end) << 15) | (
        (stamp & ((1 << 48) - 1)) << 16)


def pack_bits(bits):
    """Payload bits to 64-bit beats, bit k in beat k / 64 at k mod 64."""
    beats = [0] * ceil64(len(bits))
    for k, bit in enumerate(bits):
        if bit:
            beats[k >> 6] |= 1 << (k & 63)
    return beats


@dataclass
class Experiment:
    """One generated experiment of a patch and its packets."""
    d: int
    rounds: int
    init_basis: int
    readout_basis: int
    packets: list = field(default_factory=list)
    indices: list = field(default_factory=list)
    stamps: list = field(default_factory=list)
    # true per-round syndromes [round][basis] as {(i, j): bit}
    syndromes: list = field(default_factory=list)
    readout: list = field(default_factory=list)
    # cumulative error frame per basis at readout and at round 0, d x d
    frame: dict = field(default_factory=dict)
    frame0: dict = field(default_factory=dict)


class NoiseGenerator:
    """Independent data and measurement errors, one seeded Generator.

    Each round, before its measurement, every data qubit gets an error
    detected by basis X with probability p and, independently, one detected
    by basis Z with probability p. Every stabilizer measurement is flipped
    with probability q. The basis that is not initialized starts from a
    random stabilizer state."""

    def __init__(self, d, p, q=None, seed=1):
        self.d = d
        self.p = p
        self.q = p if q is None else q
        self.rng = np.random.default_rng(seed)
        self.plaqs = all_plaquettes(d)

    def _syndrome(self, frame, basis):
        out = {}
        for b, i, j in self.plaqs:
            if b != basis:
                continue
            value = 0
            for r, c in plaquette_support(self.d, i, j):
                value ^= int(frame[r, c])
            out[(i, j)] = value
        return out

    def experiment(self, rounds, init_basis=BASIS_X, readout_basis=None,
                   first_stamp=0, stamp_step=1000, first_index=0):
        d = self.d
        readout_basis = init_basis if readout_basis is None else readout_basis
        exp = Experiment(d, rounds, init_basis, readout_basis)
        frame = {b: np.zeros((d, d), dtype=np.uint8)
                 for b in (BASIS_X, BASIS_Z)}
        base = {init_basis: np.zeros((d, d), dtype=np.uint8)}
        other = 1 - init_basis
        base[other] = self.rng.integers(0, 2, size=(d, d), dtype=np.uint8)
        reference = {b: self._syndrome(base[b], b) for b in base}

        index = first_index
        for rnd in range(rounds):
            for b in (BASIS_X, BASIS_Z):
                frame[b] ^= (self.rng.random((d, d)) < self.p).astype(np.uint8)
            if rnd == 0:
                exp.frame0 = {b: frame[b].copy() for b in frame}
            flips = self.rng.random(len(self.plaqs)) < self.q
            per_basis = {b: self._syndrome(frame[b], b) for b in (0, 1)}
            bits = []
            measured = {BASIS_X: {}, BASIS_Z: {}}
            for k, (b, i, j) in enumerate(self.plaqs):
                value = reference[b][(i, j)] ^ per_basis[b][(i, j)] ^ int(
                    flips[k])
                measured[b][(i, j)] = value
                bits.append(value)
            stamp = first_stamp + rnd * stamp_step
            exp.packets.append([header_beat(index, 0, stamp)]
                               + pack_bits(bits))
            exp.indices.append(index)
            exp.stamps.append(stamp)
            exp.syndromes.append(measured)
            index = next_round_index(index)

        # readout, after one more layer of data errors
        rb = readout_basis
        frame[rb] ^= (self.rng.random((d, d)) < self.p).astype(np.uint8)
        data = base[rb] ^ frame[rb]
        bits = [int(data[r, c]) for r in range(d) for c in range(d)]
        stamp = first_stamp + rounds * stamp_step
        exp.packets.append([header_beat(index, 1, stamp)] + pack_bits(bits))
        exp.indices.append(index)
        exp.stamps.append(stamp)
        exp.readout = bits
        exp.frame = {b: frame[b].copy() for b in frame}
        return exp


def detection_layers(d, packets, init_basis, readout_basis, d_max):
    """Ingest reference: packets of one experiment to detection layers.

    Returns {basis: [sorted list of p per layer]}. The readout basis gets one
    extra layer from the closing packet."""
    plaqs = all_plaquettes(d)
    geos = {b: Geometry(d, d_max, b) for b in (BASIS_X, BASIS_Z)}
    layers = {BASIS_X: [], BASIS_Z: []}
    previous = None
    for packet in packets:
        header = packet[0]
        end = (header >> 15) & 1
        payload = packet[1:]
        if end:
            bits = [(payload[k >> 6] >> (k & 63)) & 1 for k in range(d * d)]
            rb = readout_basis
            out = []
            for i, j in geos[rb].plaquettes:
                value = 0
                for r, c in plaquette_support(d, i, j):
                    value ^= bits[r * d + c]
                if value ^ previous[rb][(i, j)]:
                    out.append(geos[rb].p(i, j))
            layers[rb].append(sorted(out))
            break
        measured = {BASIS_X: {}, BASIS_Z: {}}
        for k, (b, i, j) in enumerate(plaqs):
            measured[b][(i, j)] = (payload[k >> 6] >> (k & 63)) & 1
        for b in (BASIS_X, BASIS_Z):
            out = []
            if previous is None:
                if b == init_basis:
                    out = [geos[b].p(i, j) for (i, j), v in measured[b].items()
                           if v]
            else:
                out = [geos[b].p(i, j) for (i, j), v in measured[b].items()
                       if v ^ previous[b][(i, j)]]
            layers[b].append(sorted(out))
        previous = measured
    return layers
