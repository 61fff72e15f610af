# =============================================================================
# flags.py : erasure and leakage flags, packet sections and flag layers
# =============================================================================

import re
from dataclasses import dataclass
from pathlib import Path

from .constants import BASIS_X, BASIS_Z, PKG_PATH, ceil64, flag_words
from .geometry import Geometry, all_plaquettes
from .noise import pack_bits

# FLAGS field values
FLAGS_OFF, FLAGS_ON = 0, 1


def read_flags_decode(path=PKG_PATH):
    """Whether the build decodes experiments with FLAGS set (the package's
    FlagsDecode bit). A package without the bit does not."""
    match = re.search(r"localparam\s+bit\s+FlagsDecode\s*=\s*1'b([01])",
                      Path(path).read_text())
    return match is not None and match.group(1) == "1"


FLAGS_DECODE = read_flags_decode()

# Step costs of the flag stream and the first pass. They stay out of
# STEP_COSTS, whose names the engine bench checks against the package.
FLAG_COSTS = {
    "CostFlag":      1,
    "CostErasePass": 24,
    "CostErase":     2,
}
COST_FLAG = FLAG_COSTS["CostFlag"]
COST_ERASE_PASS = FLAG_COSTS["CostErasePass"]
COST_ERASE = FLAG_COSTS["CostErase"]

# Growth signature words of flags
SIG_ERASE = 0xE0000000
SIG_SPREAD = 0xA0000000


def erase_word(code, addr):
    """Word folded for an erased edge taken by the first pass, named by its
    real end and four-bit direction code as a tree edge is."""
    return SIG_ERASE | code << 16 | addr


def spread_word(spread, addr):
    """Word folded after the visit words of a visit that spread over
    complete edges, with the mask of those edges as reach has it."""
    return SIG_SPREAD | spread << 16 | addr


# =============================================================================
# Flags of one layer
# =============================================================================

@dataclass(frozen=True)
class LayerFlags:
    """Flags of one round slot of one basis: the data flags (r, c) of the
    round, or the readout flags in the closing layer, and the measurement
    flags of the basis's plaquettes by index p."""
    data: frozenset = frozenset()
    measurement: frozenset = frozenset()


NO_FLAGS = LayerFlags()


def flag_stream_words(d, layers):
    """Beats of the flag stream of a window of `layers` layers."""
    return layers * flag_words(d)


def layer_words(d, d_max, basis, flags):
    """Flag-store words of one layer: data flags in raster order r*d + c,
    then the basis's measurement flags in plaquette raster order."""
    geo = Geometry(d, d_max, basis)
    bits = [int((r, c) in flags.data) for r in range(d) for c in range(d)]
    bits += [int(p in flags.measurement) for p in geo.plaq_p]
    return pack_bits(bits)


# =============================================================================
# Packet flag sections
# =============================================================================

def round_section(d, data=(), measurement=()):
    """Flag section of a round packet: the d^2 data flags in raster order
    of (r, c), packed as the readout is, then from the next beat one
    measurement flag per plaquette of both bases in ancilla order, packed
    as the ancilla payload is. measurement holds (basis, i, j)."""
    data, measurement = set(data), set(measurement)
    return (pack_bits([int((r, c) in data)
                            for r in range(d) for c in range(d)])
            + pack_bits([int(plaq in measurement)
                              for plaq in all_plaquettes(d)]))


def closing_section(d, readout=()):
    """Flag section of a closing packet: d^2 readout flags."""
    readout = set(readout)
    return pack_bits([int((r, c) in readout)
                           for r in range(d) for c in range(d)])


def payload_beats(d, closing=False):
    return ceil64(d * d if closing else d * d - 1)


def section_beats(d, closing=False):
    return ceil64(d * d) + (0 if closing else ceil64(d * d - 1))


def packet_beats(d, closing=False, flags=FLAGS_OFF):
    """Packet length in beats, header included. Each part of the flag
    section starts on a new beat."""
    beats = 1 + payload_beats(d, closing)
    if flags:
        beats += section_beats(d, closing)
    return beats


def _bits(beats, count):
    return [(beats[k >> 6] >> (k & 63)) & 1 for k in range(count)]


def parse_section(d, packet):
    """Flags of a packet with a flag section: (data, measurement) sets as
    round_section takes them, or (readout, empty) for a closing packet.
    Bits past the run-time d's flags in the last beat are ignored."""
    closing = bool((packet[0] >> 15) & 1)
    section = packet[1 + payload_beats(d, closing):]
    data = frozenset((k // d, k % d)
                     for k, bit in enumerate(_bits(section, d * d)) if bit)
    if closing:
        return data, frozenset()
    plaqs = all_plaquettes(d)
    bits = _bits(section[ceil64(d * d):], len(plaqs))
    measurement = frozenset(plaqs[k] for k in range(len(plaqs)) if bits[k])
    return data, measurement


def flag_layers(d, packets, readout_basis, d_max):
    """Ingest reference for flags: the flag layer of every round slot per
    basis, {basis: [LayerFlags]}, aligned with detection_layers. The closing
    packet adds the readout flags to the readout basis's closing layer as
    its data flags, with no measurement flags."""
    geos = {b: Geometry(d, d_max, b) for b in (BASIS_X, BASIS_Z)}
    layers = {BASIS_X: [], BASIS_Z: []}
    for packet in packets:
        data, measurement = parse_section(d, packet)
        if (packet[0] >> 15) & 1:
            layers[readout_basis].append(LayerFlags(data, frozenset()))
            break
        for basis in (BASIS_X, BASIS_Z):
            ps = frozenset(geos[basis].p(i, j) for b, i, j in measurement
                           if b == basis)
            layers[basis].append(LayerFlags(data, ps))
    return layers


def zeroed(layers):
    """The same flag layers with every flag cleared."""
    return {basis: [NO_FLAGS] * len(per) for basis, per in layers.items()}
