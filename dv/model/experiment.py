# =============================================================================
# experiment.py : stream-level prediction of experiments and commit records
# =============================================================================

from dataclasses import dataclass, field

from .circuit_noise import CircuitNoise
from .constants import (BASIS_X, COST_FINISH, COST_LOAD, COST_START,
                        DISPATCH_SLACK, GRAPH_CIRCUIT, KIND_A, KIND_B,
                        KIND_F, MODE_COSTS, ROUND_W, TAIL)
from .flags import (COST_ERASE_PASS, COST_FLAG, FLAGS_DECODE, FLAGS_OFF,
                    flag_layers, packet_beats)
from .geometry import Geometry, all_plaquettes, plaquette_support
from .noise import detection_layers, next_round_index, pack_bits
from .record import (FLAG_ABORT, FLAG_NOT_DECODED, FLAG_OVERFLOW, Record,
                     Section, cross_raster, data_mask_raster, logical_flip)
from .unionfind import decode
from .windows import decode_all, plan

ROUND_MASK = (1 << ROUND_W) - 1
BUDGET_MIN = 128

# GRAPH register values
GRAPH_PHENOMENOLOGICAL = 0
GRAPH_CIRCUIT = 1


# =============================================================================
# Per-experiment configuration
# =============================================================================

@dataclass(frozen=True)
class XCfg:
    """Register values latched at round 0."""
    d: int = 11
    c: int = 11
    u: int = 11
    w_space: int = 2
    w_time: int = 2
    latency: int = 10_560
    budget: int = 5_000
    init_basis: int = BASIS_X
    readout_basis: int = BASIS_X
    graph: int = GRAPH_PHENOMENOLOGICAL
    weight_bank: int = 0
    # the latched bank is loaded for both bases (weight table model)
    bank_loaded: bool = False
    # slab words of the latched bank, X then Z, VPL words each
    slabs: tuple = field(default=(), repr=False)
    # every packet carries a flag section
    flags: int = FLAGS_OFF

    @property
    def period(self):
        return self.c + self.u

    def valid(self, d_max, flags_decode=None):
        """flags_decode: the build decodes FLAGS (the package's bit when
        None); without it a round 0 with FLAGS set is rejected."""
        if flags_decode is None:
            flags_decode = FLAGS_DECODE
        return (self.d % 2 == 1 and 3 <= self.d <= d_max
                and (not self.flags or flags_decode)
                and 1 <= self.c <= d_max and 1 <= self.u <= d_max
                and self.w_space >= 1 and self.w_time >= 1
                and self.budget >= BUDGET_MIN
                and self.latency >= 2 * self.budget + TAIL
                and (self.graph == GRAPH_PHENOMENOLOGICAL
                     or self.graph == GRAPH_CIRCUIT and self.bank_loaded))


def scaled_rates(d):
    """Round period, L and BUDGET of the scaled test rates."""
    period = 40 * max(d + 1, 6)
    return period, 2 * d * period, d * period - 280


def dispatch_threshold(entries, slab_words=0, flag_words=0, flags=FLAGS_OFF):
    """Least work limit at which a window is dispatched. A window with
    FLAGS set adds its flag stream and the start of its first pass."""
    return (COST_START + MODE_COSTS[GRAPH_CIRCUIT]["CostSlab"] * slab_words
            + COST_LOAD * entries + COST_FLAG * flag_words
            + (COST_ERASE_PASS if flags else 0) + COST_FINISH
            + DISPATCH_SLACK)


# =============================================================================
# Directed physical errors on a generated experiment
# =============================================================================

def _repack_round(exp, rnd):
    bits = [exp.syndromes[rnd][b][(i, j)] for b, i, j in all_plaquettes(exp.d)]
    exp.packets[rnd] = [exp.packets[rnd][0]] + pack_bits(bits)


def _repack_readout(exp):
    exp.packets[exp.rounds] = [exp.packets[exp.rounds][0]] + pack_bits(
        exp.readout)


def inject_measurement_error(exp, rnd, basis, i, j):
    """Flip one stabilizer outcome of one round."""
    exp.syndromes[rnd][basis][(i, j)] ^= 1
    _repack_round(exp, rnd)


def inject_data_error(exp, rnd, basis, r, c):
    """Data-qubit error detected by `basis`, occurring before round `rnd`
    is measured, kept in every later round and in the readout."""
    d = exp.d
    for t in range(rnd, exp.rounds):
        for i, j in ((i, j) for i in (r, r + 1) for j in (c, c + 1)):
            if (i, j) in exp.syndromes[t][basis] and (r, c) in \
                    plaquette_support(d, i, j):
                exp.syndromes[t][basis][(i, j)] ^= 1
        _repack_round(exp, t)
    exp.frame[basis][r, c] ^= 1
    if rnd == 0:
        exp.frame0[basis][r, c] ^= 1
    if basis == exp.readout_basis:
        exp.readout[r * d + c] ^= 1
        _repack_readout(exp)


def inject_random_errors(exp, rng, first, last, p, q):
    """Extra independent errors in rounds first .. last."""
    d = exp.d
    for rnd in range(first, last + 1):
        for basis in (0, 1):
            for r in range(d):
                for c in range(d):
                    if rng.random() < p:
                        inject_data_error(exp, rnd, basis, r, c)
            for i, j in list(exp.syndromes[rnd][basis]):
                if rng.random() < q:
                    inject_measurement_error(exp, rnd, basis, i, j)


def residual_syndrome(exp, committed):
    """Readout-basis plaquettes left odd after XORing the committed data
    corrections (record order, r*d + c) into the true error frame."""
    d = exp.d
    rb = exp.readout_basis
    total = exp.frame[rb].copy()
    if rb != exp.init_basis:
        total ^= exp.frame0[rb]
    for r in range(d):
        for c in range(d):
            total[r, c] ^= (committed >> (r * d + c)) & 1
    geo = Geometry(d, d, rb)
    odd = [(i, j) for i, j in geo.plaquettes
           if sum(int(total[r, c]) for r, c in geo.support(i, j)) & 1]
    logical = 0
    for r, c in geo.logical:
        logical ^= int(total[r, c])
    return odd, logical


# =============================================================================
# Ingest prediction from accepted beats
# =============================================================================

@dataclass
class EpochClose:
    """An epoch whose closing beat was accepted."""
    run: object
    epoch: int
    t_close: int
    final: bool
    abort: bool
    rounds: int            # good syndrome rounds at the close
    closing: bool          # the closing packet is part of the experiment
    round_index: int
    stamp: int
    sections: int

    @property
    def release(self):
        return self.t_close + self.run.xcfg.latency

    @property
    def name(self):
        return f"exp{self.run.number} epoch {self.epoch}"


@dataclass
class ExperimentRun:
    """One experiment as ingest sees it."""
    number: int
    xcfg: XCfg
    start_cycle: int
    tag: object = None
    packets: list = field(default_factory=list)
    indices: list = field(default_factory=list)
    stamps: list = field(default_factory=list)
    closes: list = field(default_factory=list)
    a_results: dict = field(default_factory=dict)
    state: str = "active"      # active, closed, aborted, cut
    abort_reason: str = ""

    @property
    def rounds(self):
        """Good syndrome rounds (the closing packet excluded)."""
        return len(self.packets) - int(self.state == "closed")


@dataclass
class StreamEvent:
    kind: str              # start, epoch, abort, drop, reject, length
    cycle: int
    detail: str = ""
    close: EpochClose = None


class StreamModel:
    """Parses accepted syndrome beats as ingest does and reports every
    experiment start, epoch close, abort and dropped packet."""

    def __init__(self, d_max, flags_decode=None):
        self.d_max = d_max
        self.flags_decode = flags_decode
        self.runs = []
        self.run = None
        self.in_packet = False
        self.skipping = False
        self.pending = None        # round-0 packet not yet length checked
        self.current = None        # beats of the packet being parsed
        self.expect = 0
        self.kind = ""
        self.tag = None
        self.stray = False         # in a run of unmarked beats

    def reset(self):
        """Core reset: every window and record is cleared."""
        if self.run is not None and self.run.state == "active":
            self.run.state = "cut"
        self.run = None
        self.in_packet = False
        self.skipping = False
        self.pending = None
        self.current = None
        self.stray = False

    # ------------------------------------------------------------------ beats

    def beat(self, data, last, cycle, xcfg_now, tag=None, marker=None):
        """One accepted beat. xcfg_now() gives the registers at this beat.
        marker is s_axis_syn_tuser[0], or None where the stimulus does not
        drive it and every beat at a header position is a header."""
        events = []
        if not self.in_packet:
            if marker is not None and not marker:
                # A run of unmarked beats where a header is expected is one
                # dropped packet, which ends after a tlast beat.
                if not self.stray:
                    events.append(StreamEvent("drop", cycle, "no marker"))
                self.stray = not last
                return events
            self.stray = False
            self.in_packet = not last
            self._header(data, last, cycle, xcfg_now, tag, events)
            return events
        if last:
            self.in_packet = False
        if self.skipping:
            if last:
                self.skipping = False
            return events
        if marker:
            self._length_error(cycle, "marked payload beat", events)
            self.skipping = not last
            return events
        self.current.append(data)
        position = len(self.current) - 1
        if last and position < self.expect - 1:
            self._length_error(cycle, "tlast early", events)
        elif position == self.expect - 1 and not last:
            self._length_error(cycle, "tlast missing", events)
            self.skipping = True
        elif last:
            self._complete(cycle, events)
        return events

    def _header(self, data, last, cycle, xcfg_now, tag, events):
        index = data & ROUND_MASK
        end = (data >> 15) & 1
        self.skipping = False
        self.current = [data]
        self.tag = tag
        run = self.run
        if run is not None:
            previous = run.indices[-1]
            if index == 0:
                self._abort(cycle, "restart", events)
            elif index == previous:
                self._abort(cycle, "duplicate", events)
                self._skip(last)
                return
            elif index != next_round_index(previous):
                self._abort(cycle, "gap", events)
                self._skip(last)
                return
            else:
                self.kind = "closing" if end else "round"
                self.expect = packet_beats(run.xcfg.d, bool(end),
                                           run.xcfg.flags)
                if last:
                    self._length_error(cycle, "tlast early", events)
                return
        if index != 0 or end:
            events.append(StreamEvent("drop", cycle, f"index {index}"))
            self._skip(last)
            return
        xcfg = xcfg_now()
        if not xcfg.valid(self.d_max, self.flags_decode):
            events.append(StreamEvent("reject", cycle, str(xcfg)))
            self._skip(last)
            return
        self.pending = xcfg
        self.kind = "start"
        self.expect = packet_beats(xcfg.d, False, xcfg.flags)
        if last:
            self._length_error(cycle, "tlast early", events)

    def _skip(self, last):
        self.skipping = not last

    def _length_error(self, cycle, what, events):
        if self.kind == "start":
            self.pending = None
            events.append(StreamEvent("length", cycle, f"round 0, {what}"))
        else:
            self._abort(cycle, f"length ({what})", events)

    def _complete(self, cycle, events):
        packet = self.current
        header = packet[0]
        if self.kind == "start":
            run = ExperimentRun(len(self.runs), self.pending, cycle, self.tag)
            self.runs.append(run)
            self.run = run
            self.pending = None
            events.append(StreamEvent("start", cycle, str(run.xcfg)))
        run = self.run
        run.packets.append(list(packet))
        run.indices.append(header & ROUND_MASK)
        run.stamps.append(header >> 16)
        if self.kind == "closing":
            run.state = "closed"
            self._close(run, cycle, final=True, abort=False, closing=True,
                        events=events)
            self.run = None
            return
        layer = len(run.packets) - 1
        if (layer + 1) % run.xcfg.period == 0:
            self._close(run, cycle, final=False, abort=False, closing=False,
                        events=events)

    def _abort(self, cycle, reason, events):
        run = self.run
        run.state = "aborted"
        run.abort_reason = reason
        self.run = None
        events.append(StreamEvent("abort", cycle, reason))
        self._close(run, cycle, final=True, abort=True, closing=False,
                    events=events)

    def _close(self, run, cycle, final, abort, closing, events):
        rounds = len(run.packets) - int(closing)
        period = run.xcfg.period
        if final:
            epoch = rounds // period
        else:
            epoch = rounds // period - 1
        sections = 2 if final or epoch == 0 else 4
        named = len(run.packets) - 1
        ec = EpochClose(run, epoch, cycle, final, abort, rounds, closing,
                        run.indices[named], run.stamps[named], sections)
        run.closes.append(ec)
        events.append(StreamEvent("epoch", cycle, ec.name, ec))


# =============================================================================
# Record prediction
# =============================================================================

@dataclass
class WindowCase:
    """One window of a predicted record, for checking and for replay."""
    name: str
    kind: int
    basis: int
    desc: object
    defects: list
    limit: int
    threshold: int
    not_decoded: bool
    result: object
    flags: list = None


@dataclass
class Prediction:
    record: Record
    windows: list


def _round_of(run, layer):
    return run.indices[layer]


def epoch_windows(ec, d_max):
    """Planned windows of an epoch in record order."""
    run = ec.run
    x = run.xcfg
    period = x.period
    rounds = ec.rounds if ec.final else (ec.epoch + 1) * period
    windows = plan(x.d, x.c, x.u, rounds, x.init_basis, x.readout_basis,
                   closing=ec.closing, w_space=x.w_space, w_time=x.w_time,
                   limit=x.budget, graph=x.graph, flags=x.flags)
    if x.graph == GRAPH_CIRCUIT:
        for win in windows:
            win.desc = win.desc.replace(slab=tuple(x.slabs[win.basis]))
    if ec.final:
        chosen = [w for w in windows if w.kind == KIND_F]
    else:
        chosen = [w for w in windows
                  if (w.kind == KIND_A and w.k == ec.epoch)
                  or (w.kind == KIND_B and w.k == ec.epoch - 1)]
    chosen.sort(key=lambda w: (w.kind == KIND_A, w.basis))
    return chosen


def predict_record(ec, d_max, limits=None, lost=()):
    """Expected record of an epoch, each window run with the work limit of
    its section (BUDGET when limits is None). Duplicated, voted and mismatch
    flags are left clear; they depend on scheduling. Windows whose index is
    in `lost` are released not decoded whatever their limit, as when the
    engine of their only copy is retired before the verdict."""
    run = ec.run
    x = run.xcfg
    windows = epoch_windows(ec, d_max)
    if limits is None:
        limits = [x.budget] * len(windows)
    packet_count = ec.rounds + int(ec.closing)
    layers = detection_layers(x.d, run.packets[:packet_count], x.init_basis,
                              x.readout_basis, d_max)
    flagged = (flag_layers(x.d, run.packets[:packet_count], x.readout_basis,
                           d_max) if x.flags else None)
    cases = {}
    order = sorted(range(len(windows)),
                   key=lambda n: windows[n].kind != KIND_A)
    for n in order:
        win = windows[n]
        desc = win.desc.replace(limit=limits[n])
        if win.kind != KIND_A:
            lower = run.a_results.get((win.basis, win.k))
            art_lo = lower.cross_hi if lower is not None else 0
            art_hi = 0
            if win.kind == KIND_B:
                upper = run.a_results.get((win.basis, win.k + 1))
                art_hi = upper.cross_lo if upper is not None else 0
            if win.kind == KIND_F and win.lower_from is None:
                art_lo = 0
            desc = desc.replace(art_lo=art_lo, art_hi=art_hi)
        defects = win.stream(layers[win.basis])
        flags = win.flag_stream(None if flagged is None
                                else flagged[win.basis])
        threshold = dispatch_threshold(desc.entries(defects),
                                       desc.slab_words(d_max),
                                       desc.flag_words(), desc.flags)
        not_decoded = limits[n] < threshold or n in lost
        result = (None if not_decoded
                  else decode(desc, defects, d_max, flags))
        cases[n] = WindowCase(win.name, win.kind, win.basis, desc, defects,
                              limits[n], threshold, not_decoded, result,
                              flags)
        if win.kind == KIND_A:
            run.a_results[(win.basis, win.k)] = _EmptyResult() \
                if not_decoded else result

    sections = []
    for n, win in enumerate(windows):
        case = cases[n]
        geo = Geometry(x.d, d_max, win.basis)
        flags = FLAG_ABORT if ec.abort else 0
        sec = Section(win.kind, win.basis, _round_of(run, win.commit_first),
                      _round_of(run, win.commit_last), flags, limits[n])
        if case.not_decoded:
            sec.flags |= FLAG_NOT_DECODED
        else:
            res = case.result
            if res.overflow:
                sec.flags |= FLAG_OVERFLOW
            sec.data_mask = data_mask_raster(geo, res.data_mask)
            if win.kind == KIND_A:
                sec.cross_lo = cross_raster(geo, res.cross_lo)
                sec.cross_hi = cross_raster(geo, res.cross_hi)
        sections.append(sec)
    rec = Record(round=ec.round_index, final=int(ec.final), d=x.d,
                 abort=int(ec.abort), epoch=ec.epoch, stamp=ec.stamp,
                 sections=sections)
    return Prediction(rec, [cases[n] for n in range(len(windows))])


class _EmptyResult:
    """Result of a window released not decoded."""
    overflow = 0
    data_mask = 0
    cross_lo = 0
    cross_hi = 0


# =============================================================================
# Circuit-level experiments
# =============================================================================

CIRCUIT_CLASSES = ("space", "space_boundary", "time", "time_boundary",
                   "diagonal", "diagonal_boundary", "hook", "hook_boundary")


@dataclass
class CircuitTrial:
    """One circuit-level experiment of one basis, windowed and decoded."""
    logical: int
    odd: list
    overflow: int
    defects: int
    faults: int
    windows: list


class CircuitExperiments:
    """Experiments of `rounds` syndrome rounds closed by the data-qubit
    readout, initialized and read out in `basis`, with every edge of the
    basis's circuit-level graph faulted independently at the probability of
    its class. Each is decoded in A, B and F windows (C = U = d) with the
    slab, and fails when the committed data masks leave the logical
    flipped."""

    def __init__(self, d, d_max, basis, rounds, probabilities, slab,
                 budget=5_000, seed=1):
        if not isinstance(probabilities, dict):
            probabilities = {name: probabilities for name in CIRCUIT_CLASSES}
        self.d = d
        self.d_max = d_max
        self.basis = basis
        self.rounds = rounds
        self.slab = tuple(slab)
        self.budget = budget
        # the closing layer is the extra top layer, closed above
        self.noise = CircuitNoise(d, d_max, basis, rounds + 1, probabilities,
                                  0, 0, seed)
        self.geo = Geometry(d, d_max, basis)

    def windows(self):
        return [w for w in plan(self.d, self.d, self.d, self.rounds,
                                self.basis, self.basis, closing=True,
                                limit=self.budget, graph=GRAPH_CIRCUIT,
                                slab=self.slab)
                if w.basis == self.basis]

    def decode(self, layers, flips, flag_layers=None):
        """Windowed decoding of given detection layers and true data
        flips (d x d), with the flag layers of an experiment with flags."""
        windows = decode_all(self.windows(), {self.basis: layers},
                             self.d_max, flag_layers)
        committed = 0
        overflow = 0
        for win in windows:
            committed ^= win.result.data_mask
            overflow += win.result.overflow
        total = {(r, c): int(flips[r, c]) ^ ((committed >> self.geo.dq_bit(
            r, c)) & 1) for r in range(self.d) for c in range(self.d)}
        odd = [(i, j) for i, j in self.geo.plaquettes
               if sum(total[q] for q in self.geo.support(i, j)) & 1]
        logical = 0
        for q in self.geo.logical:
            logical ^= total[q]
        return CircuitTrial(logical, odd, overflow,
                            sum(len(layer) for layer in layers), 0, windows)

    def trial(self):
        layers, flips, fired = self.noise.sample()
        result = self.decode(layers, flips)
        result.faults = len(fired)
        return result

