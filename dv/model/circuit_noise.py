# =============================================================================
# circuit_noise.py : independent edge faults of the circuit-level graph
# =============================================================================

import numpy as np

from .circuit import graph


class CircuitNoise:
    """Samples every edge of one basis's circuit-level graph over a block of
    layers, each with the probability of its edge class."""

    def __init__(self, d, d_max, basis, layers, probabilities, lower_open=0,
                 upper_open=0, seed=1):
        self.graph = graph(d, d_max, basis)
        self.d = d
        self.layers = layers
        self.rng = np.random.default_rng(seed)
        self.edges = self.graph.edges(layers, lower_open, upper_open)
        missing = {e.edge_class for e in self.edges} - set(probabilities)
        assert not missing, f"no probability for {sorted(missing)}"
        self.prob = np.array([probabilities[e.edge_class]
                              for e in self.edges])

        # incidence of real ends and of data qubits
        vpl = self.graph.vpl
        ends, end_rows, qubits, qubit_rows = [], [], [], []
        for row, edge in enumerate(self.edges):
            for end, real in ((edge.owner, edge.owner_real),
                              (edge.far, edge.far_real)):
                if real:
                    ends.append(self.graph.vertex(*end))
                    end_rows.append(row)
            for r, c in edge.support:
                qubits.append(r * d + c)
                qubit_rows.append(row)
        self.vertices = layers * vpl
        self.ends = np.array(ends, dtype=np.int64)
        self.end_rows = np.array(end_rows, dtype=np.int64)
        self.qubits = np.array(qubits, dtype=np.int64)
        self.qubit_rows = np.array(qubit_rows, dtype=np.int64)

    def apply(self, fired):
        """Detection events per layer (sorted p) and the d x d data-qubit
        flips of a boolean vector over the edges."""
        fired = np.asarray(fired, dtype=bool)
        hits = fired[self.end_rows]
        events = np.bincount(self.ends[hits], minlength=self.vertices) & 1
        flips = np.bincount(self.qubits[fired[self.qubit_rows]],
                            minlength=self.d * self.d) & 1
        vpl = self.graph.vpl
        layers = [sorted(int(v) - t * vpl for v in np.flatnonzero(
            events[t * vpl:(t + 1) * vpl]) + t * vpl)
            for t in range(self.layers)]
        return layers, flips.reshape(self.d, self.d).astype(np.uint8)

    def sample(self):
        """One draw: (detection layers, data flips, fired edge indices)."""
        fired = self.rng.random(len(self.edges)) < self.prob
        layers, flips = self.apply(fired)
        return layers, flips, np.flatnonzero(fired)
