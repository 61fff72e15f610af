# =============================================================================
# constants.py : build configuration and package constants
# =============================================================================

import re
from dataclasses import dataclass
from pathlib import Path

PKG_PATH = Path(__file__).resolve().parents[2] / "rtl" / "sbq_pkg.sv"


def read_localparams(path=PKG_PATH):
    """Integer localparams of the package, by name: literals, and sums and
    products of earlier ones."""
    values = {}
    pattern = re.compile(
        r"localparam\s+int\s+unsigned\s+(\w+)\s*=\s*([\w\s+*()]+?)\s*;")
    for match in pattern.finditer(Path(path).read_text()):
        expr = re.sub(r"\b([A-Za-z]\w*)\b",
                      lambda m: str(values.get(m.group(1), "?")),
                      match.group(2).replace("_", ""))
        if re.fullmatch(r"[0-9+* ()]+", expr):
            values[match.group(1)] = int(eval(expr))  # digits and + * only
    return values


PKG = read_localparams()

# Specification constants
TAIL = PKG["Tail"]
SPACING_LEAD = PKG["SpacingLead"]
DISPATCH_SLACK = PKG["DispatchSlack"]
SCRUB_DIVISOR = PKG["ScrubDivisor"]
ABORT_CYCLES = PKG["AbortCycles"]
RESET_FENCE = PKG["ResetFence"]

# Step costs of the specification. The package must hold the same values,
# which the engine tests check, so the model does not take them from it.
STEP_COSTS = {
    "CostStart":    32,
    "CostLoad":     2,
    "CostGrowPass": 24,
    "CostFusePass": 16,
    "CostStop":     12,
    "CostVisit":    2,
    "CostFuse":     2,
    "CostLink":     2,
    "CostTree":     4,
    "CostFinish":   48,
}
COST_START = STEP_COSTS["CostStart"]
COST_LOAD = STEP_COSTS["CostLoad"]
COST_GROW_PASS = STEP_COSTS["CostGrowPass"]
COST_FUSE_PASS = STEP_COSTS["CostFusePass"]
COST_STOP = STEP_COSTS["CostStop"]
COST_VISIT = STEP_COSTS["CostVisit"]
COST_FUSE = STEP_COSTS["CostFuse"]
COST_LINK = STEP_COSTS["CostLink"]
COST_TREE = STEP_COSTS["CostTree"]
COST_FINISH = STEP_COSTS["CostFinish"]

# Graph modes of the GRAPH field
GRAPH_PHENOM, GRAPH_CIRCUIT = 0, 1

# Step costs per graph mode. The circuit-level graph keeps every step cost
# of the phenomenological one and adds the slab load, one weight word per
# plaquette index of the run-time rows, derived in the decoding engine
# reference.
MODE_COSTS = {
    GRAPH_PHENOM:  dict(STEP_COSTS, CostSlab=0),
    GRAPH_CIRCUIT: dict(STEP_COSTS, CostSlab=1),
}

# Most edges that one visit can bring to their weight, which is also the
# most next-frontier appends of one visit
VISIT_FANOUT = {
    GRAPH_PHENOM:  6,
    GRAPH_CIRCUIT: 12,
}

# Interface field widths
ROUND_W = PKG["RoundW"]
STAMP_W = PKG["StampW"]
STEP_W = PKG["StepW"]
CHECK_W = PKG["CheckW"]
BUDGET_W = PKG["BudgetW"]
DATA_W = PKG["DataW"]

# Directions and slots
DIR_UL, DIR_UR, DIR_TD, DIR_TU, DIR_DL, DIR_DR = 1, 2, 3, 4, 5, 6
SLOT_DL, SLOT_DR, SLOT_TD = 0, 1, 2
BASIS_X, BASIS_Z = 0, 1
KIND_A, KIND_B, KIND_F = 0, 1, 2


def clog2(value):
    """sbq_clog2: at least one bit."""
    return 1 if value <= 1 else (value - 1).bit_length()


def link_max(d_max):
    """Largest root height under union by size: a tree of height h holds
    at least 2^h of the LAYERS_MAX * S_MAX real vertices."""
    return (3 * d_max * (d_max * d_max - 1) // 2).bit_length() - 1


def ceil64(bits):
    return (bits + 63) // 64


def flag_words(d):
    """Flag words of one layer: d^2 data flags and the S measurement flags
    of one basis, packed from bit 0."""
    return ceil64(d * d + (d * d - 1) // 2)


def record_beats(d):
    dq_beats = ceil64(d * d)
    s_beats = ceil64((d * d - 1) // 2)
    return 2 + 2 * (1 + dq_beats) + 2 * (1 + dq_beats + 2 * s_beats)


def release_gap(d_max):
    """Least distance of two release cycles: the longer of the longest
    record and the frame's cycles for a four-section record, both at
    D_MAX."""
    return max(record_beats(d_max), 8 * d_max + 28)


@dataclass(frozen=True)
class Cfg:
    """Mirror of sbq_pkg::sbq_cfg()."""
    D_MAX: int
    NUM_ENGINES: int = 4

    @property
    def S_MAX(self):
        return (self.D_MAX * self.D_MAX - 1) // 2

    @property
    def HALF(self):
        return (self.D_MAX + 1) // 2

    @property
    def VPL(self):
        return ((self.D_MAX + 1) ** 2 + 1) // 2

    @property
    def LAYERS_MAX(self):
        return 3 * self.D_MAX

    @property
    def RING_SLOTS(self):
        return 7 * self.D_MAX

    @property
    def DQ_BITS(self):
        return self.D_MAX * self.D_MAX

    @property
    def WIN_ENTRIES(self):
        return 16

    @property
    def REL_ENTRIES(self):
        return 8

    @property
    def R_MAX(self):
        return record_beats(self.D_MAX)

    @property
    def REL_GAP(self):
        return release_gap(self.D_MAX)

    @property
    def LINK_MAX(self):
        return link_max(self.D_MAX)

    @property
    def ROW_W(self):
        return clog2(self.D_MAX + 1)

    @property
    def COL_W(self):
        return clog2(self.HALF)

    @property
    def PLAQ_W(self):
        return clog2(self.VPL)

    @property
    def LAYER_W(self):
        return clog2(self.LAYERS_MAX + 2)

    @property
    def VTX_W(self):
        return clog2((self.LAYERS_MAX + 1) * self.VPL)

    @property
    def SLOT_W(self):
        return clog2(self.RING_SLOTS)

    @property
    def ENG_W(self):
        return clog2(self.NUM_ENGINES)

    @property
    def WIN_W(self):
        return clog2(self.WIN_ENTRIES)

    @property
    def REL_W(self):
        return clog2(self.REL_ENTRIES)

    @property
    def DEFECT_W(self):
        return clog2(self.LAYERS_MAX * self.S_MAX + 1)

    @property
    def BEAT_W(self):
        return clog2(self.R_MAX + 1)

    @property
    def FLAG_WORDS(self):
        return flag_words(self.D_MAX)

    @property
    def FLAG_STORE(self):
        return self.LAYERS_MAX * self.FLAG_WORDS

    @property
    def FLAG_ADDR_W(self):
        return clog2(self.FLAG_STORE)

    @property
    def FLAG_RING_W(self):
        return clog2(self.RING_SLOTS * self.FLAG_WORDS)

    def field(self, name):
        return getattr(self, name)
