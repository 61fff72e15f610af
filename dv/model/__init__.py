# =============================================================================
# __init__.py : transaction-level reference model of the decoder
# =============================================================================

from .constants import Cfg
from .geometry import Geometry
from .noise import NoiseGenerator, detection_layers
from .unionfind import Correction, Descriptor, Result, decode
from .checker import InvariantError, check_corrections, check_result
from .windows import decode_all, epochs, plan

__all__ = [
    "Cfg", "Geometry", "NoiseGenerator", "detection_layers", "Correction",
    "Descriptor", "Result", "decode", "InvariantError", "check_corrections",
    "check_result", "decode_all", "epochs", "plan",
]
