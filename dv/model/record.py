# =============================================================================
# record.py : commit record beats and logical flips
# =============================================================================

from dataclasses import dataclass, field

from .constants import ROUND_W, ceil64
from .geometry import Geometry

# section flag bits, bit 33 of the section header first
FLAG_OVERFLOW = 1 << 0
FLAG_NOT_DECODED = 1 << 1
FLAG_DUPLICATED = 1 << 2
FLAG_VOTED = 1 << 3
FLAG_MISMATCH = 1 << 4
FLAG_ABORT = 1 << 5


def bits_to_beats(value, nbits):
    """An nbits-wide bit vector over ceil(nbits / 64) beats, bit k in beat
    k / 64 at position k mod 64."""
    return [(value >> (64 * beat)) & ((1 << 64) - 1)
            for beat in range(ceil64(nbits))]


def data_mask_raster(geo, engine_mask):
    """Engine data mask (bit r*D_MAX + c) to record order (bit r*d + c)."""
    out = 0
    for r in range(geo.d):
        for c in range(geo.d):
            if (engine_mask >> geo.dq_bit(r, c)) & 1:
                out |= 1 << (r * geo.d + c)
    return out


def cross_raster(geo, engine_mask):
    """Engine crossing mask (bit p) to record order (bit s)."""
    out = 0
    for s, p in enumerate(geo.plaq_p):
        if (engine_mask >> p) & 1:
            out |= 1 << s
    return out


def logical_flip(geo, record_mask):
    """Parity of the committed corrections on the logical support."""
    parity = 0
    for r, c in geo.logical:
        parity ^= (record_mask >> (r * geo.d + c)) & 1
    return parity


@dataclass
class Section:
    kind: int
    basis: int
    first: int
    last: int
    flags: int
    limit: int
    data_mask: int = 0         # record order
    cross_lo: int = 0          # record order, A sections only
    cross_hi: int = 0


@dataclass
class Record:
    round: int
    final: int
    d: int
    abort: int
    epoch: int
    stamp: int
    sections: list = field(default_factory=list)

    def flips(self):
        out = 0
        for sec in self.sections:
            geo = Geometry(self.d, self.d, sec.basis)
            out ^= logical_flip(geo, sec.data_mask) << sec.basis
        return out


def section_header(sec):
    rmask = (1 << ROUND_W) - 1
    return (sec.kind | (sec.basis << 2) | ((sec.first & rmask) << 3)
            | ((sec.last & rmask) << 18) | ((sec.flags & 0x3F) << 33)
            | ((sec.limit & 0xFFFF) << 39))


def record_beats(rec):
    """Beats of a commit record: header, timestamp, then the sections."""
    d = rec.d
    s_bits = (d * d - 1) // 2
    header = ((rec.round & ((1 << ROUND_W) - 1)) | (rec.final << 15)
              | (len(rec.sections) << 16) | (d << 20) | (rec.abort << 25)
              | ((rec.epoch & 0xFFFF) << 32))
    flips = rec.flips()
    beats = [header, (rec.stamp & ((1 << 48) - 1)) | (flips << 48)]
    for sec in rec.sections:
        beats.append(section_header(sec))
        beats.extend(bits_to_beats(sec.data_mask, d * d))
        if sec.kind == 0:
            beats.extend(bits_to_beats(sec.cross_lo, s_bits))
            beats.extend(bits_to_beats(sec.cross_hi, s_bits))
    return beats


def section_from_window(win, d_max, flags=0, limit=None):
    """Record section of a planned, decoded window."""
    geo = Geometry(win.desc.d, d_max, win.basis)
    res = win.result
    if res.overflow:
        flags |= FLAG_OVERFLOW
    sec = Section(win.kind, win.basis, win.commit_first, win.commit_last,
                  flags, win.desc.limit if limit is None else limit,
                  data_mask_raster(geo, res.data_mask))
    if win.kind == 0:
        sec.cross_lo = cross_raster(geo, res.cross_lo)
        sec.cross_hi = cross_raster(geo, res.cross_hi)
    return sec

