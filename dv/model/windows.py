# =============================================================================
# windows.py : A, B and F window scheme and engine descriptors
# =============================================================================

from dataclasses import dataclass, field

from .constants import (BASIS_X, BASIS_Z, GRAPH_PHENOM, KIND_A, KIND_B,
                        KIND_F)
from .flags import FLAGS_OFF, NO_FLAGS
from .unionfind import Descriptor, decode


@dataclass
class PlannedWindow:
    kind: int
    basis: int
    k: int
    lo: int
    hi: int
    commit_first: int
    commit_last: int
    epoch: int
    desc: Descriptor
    lower_from: object = None
    upper_from: object = None
    result: object = None
    defects: list = field(default_factory=list)
    flags: list = None

    @property
    def name(self):
        kind = "ABF"[self.kind]
        return f"{kind}_{self.k}{'XZ'[self.basis]}"

    def stream(self, layers):
        """Defect stream of the window from absolute detection layers."""
        out = []
        for t in range(self.lo, self.hi + 1):
            for p in layers[t]:
                out.append((t - self.lo, p))
        return out

    def flag_stream(self, flag_layers):
        """Flags of the window's layers from absolute flag layers, or None
        when the experiment has no flags."""
        if not self.desc.flags or flag_layers is None:
            return None
        return [flag_layers[t] if t < len(flag_layers) else NO_FLAGS
                for t in range(self.lo, self.hi + 1)]


def descriptor_a(d, basis, k, c, u, init_basis, **common):
    if k == 0:
        n = c + u
        return Descriptor(basis=basis, d=d, layers=n,
                          lower_open=int(basis != init_basis), upper_open=1,
                          space_lo=0, space_hi=c - 1, time_lo=0, time_hi=c,
                          cross_hi_en=1, cross_hi_layer=c, kind=KIND_A,
                          **common)
    return Descriptor(basis=basis, d=d, layers=c + 2 * u, lower_open=1,
                      upper_open=1, space_lo=u, space_hi=u + c - 1,
                      time_lo=u, time_hi=u + c, cross_lo_en=1,
                      cross_lo_layer=u, cross_hi_en=1, cross_hi_layer=u + c,
                      kind=KIND_A, **common)


def descriptor_b(d, basis, n, **common):
    return Descriptor(basis=basis, d=d, layers=n, lower_open=0, upper_open=0,
                      space_lo=0, space_hi=n - 1, time_lo=1, time_hi=n - 1,
                      kind=KIND_B, **common)


def descriptor_f(d, basis, n, alone, upper_open, init_basis, **common):
    lower_open = int(alone and basis != init_basis)
    return Descriptor(basis=basis, d=d, layers=n, lower_open=lower_open,
                      upper_open=int(upper_open), space_lo=0, space_hi=n - 1,
                      time_lo=0 if alone else 1,
                      time_hi=n if upper_open else n - 1, kind=KIND_F,
                      **common)


def plan(d, c, u, rounds, init_basis=BASIS_X, readout_basis=BASIS_X,
         closing=True, w_space=2, w_time=2, limit=5000, graph=GRAPH_PHENOM,
         slab=(), flags=FLAGS_OFF):
    """Windows of one experiment with `rounds` syndrome rounds, ended by the
    closing packet (closing=True) or by an abort after the last round."""
    period = c + u
    common = dict(w_space=w_space, w_time=w_time, limit=limit, graph=graph,
                  slab=tuple(slab), flags=flags)
    windows = []
    last_a = -1
    while True:
        k = last_a + 1
        close = period - 1 if k == 0 else k * period + c + u - 1
        if close > rounds - 1:
            break
        last_a = k
    for basis in (BASIS_X, BASIS_Z):
        a_windows = []
        for k in range(last_a + 1):
            lo = 0 if k == 0 else k * period - u
            desc = descriptor_a(d, basis, k, c, u, init_basis, **common)
            a_windows.append(PlannedWindow(
                KIND_A, basis, k, lo, lo + desc.layers - 1, k * period,
                k * period + c - 1, k, desc))
        windows.extend(a_windows)
        for k in range(last_a):
            lo = k * period + c
            desc = descriptor_b(d, basis, u, **common)
            windows.append(PlannedWindow(
                KIND_B, basis, k, lo, lo + u - 1, lo, lo + u - 1, k + 1, desc,
                lower_from=a_windows[k], upper_from=a_windows[k + 1]))
        readout = closing and basis == readout_basis
        last = rounds if readout else rounds - 1
        alone = last_a < 0
        lo = 0 if alone else last_a * period + c
        n = last - lo + 1
        if n >= 1:
            desc = descriptor_f(d, basis, n, alone, not readout, init_basis,
                                **common)
            windows.append(PlannedWindow(
                KIND_F, basis, max(last_a, 0), lo, last, lo, last,
                last_a + 1, desc,
                lower_from=None if alone else a_windows[last_a]))
    return windows


def decode_all(windows, layers, d_max, flag_layers=None):
    """Decode every window in dependency order, A results feeding the
    artificial masks of B and F windows. layers: {basis: [layer lists]};
    flag_layers: {basis: [LayerFlags]} of an experiment with flags."""
    order = sorted(windows, key=lambda w: w.kind != KIND_A)
    for win in order:
        if win.lower_from is not None:
            win.desc = win.desc.replace(art_lo=win.lower_from.result.cross_hi)
        if win.upper_from is not None:
            win.desc = win.desc.replace(art_hi=win.upper_from.result.cross_lo)
        win.defects = win.stream(layers[win.basis])
        win.flags = win.flag_stream(
            None if flag_layers is None else flag_layers[win.basis])
        win.result = decode(win.desc, win.defects, d_max, win.flags)
    return windows


def epochs(windows):
    """Windows per release epoch in record order: B or F X, B or F Z,
    A X, A Z."""
    out = {}
    for win in windows:
        out.setdefault(win.epoch, []).append(win)
    for key in out:
        out[key].sort(key=lambda w: (w.kind == KIND_A, w.basis))
    return dict(sorted(out.items()))

