# =============================================================================
# sbq_regmap.py : register tables read from the interface specification
# =============================================================================

import re
from dataclasses import dataclass
from pathlib import Path

SPEC = Path(__file__).resolve().parents[2] / "doc" / "interface.rst"
ID_TEXT = "0x5342_5101"


def record_beats(d):
    """Longest commit record at distance d, from section Record layout."""
    dq_beats = -(-d * d // 64)
    s_beats = -(-((d * d - 1) // 2) // 64)
    return 2 + 2 * (1 + dq_beats) + 2 * (1 + dq_beats + 2 * s_beats)


def list_table(title, text=None):
    """Rows of the list-table with this title, header row first, each cell
    as one line of plain text."""
    text = text if text is not None else SPEC.read_text()
    lines = text.splitlines()
    start = lines.index(f".. list-table:: {title}")
    rows = []
    for line in lines[start + 1:]:
        if line.startswith("   * - "):
            rows.append([line[7:].strip()])
        elif line.startswith("     - "):
            rows[-1].append(line[7:].strip())
        elif line.startswith("       ") and rows:
            rows[-1][-1] += " " + line.strip()
        elif line.strip() == "" or line.startswith("   :"):
            if rows and line.strip() == "":
                break
        else:
            break
    return rows


def plain(cell):
    return cell.replace("``", "")


@dataclass
class Field:
    register: str
    name: str
    msb: int
    lsb: int
    access: str
    reset: int
    description: str

    @property
    def width(self):
        return self.msb - self.lsb + 1

    @property
    def mask(self):
        return ((1 << self.width) - 1) << self.lsb


class RegisterMap:
    """Offsets, fields, access and reset values of the register map at one
    build, as the specification gives them."""

    def __init__(self, d_max, engines, text=None):
        self.d_max = d_max
        self.engines = engines
        self.r_max = record_beats(d_max)
        map_rows = list_table("Register map", text)
        if map_rows[0] != ["Offset", "Name", "Content"]:
            raise ValueError(f"register map header {map_rows[0]}")
        self.offsets = {plain(name): int(offset, 16)
                        for offset, name, _ in map_rows[1:]}
        field_rows = list_table("Register fields", text)
        if field_rows[0] != ["Register", "Bits", "Field", "Access", "Reset",
                             "Description"]:
            raise ValueError(f"register field header {field_rows[0]}")
        self.fields = [self._field(row) for row in field_rows[1:]]
        self.events = list_table("Status and counter events", text)[1:]
        unknown = {f.register for f in self.fields} - set(self.offsets)
        missing = set(self.offsets) - {f.register for f in self.fields}
        if unknown or missing:
            raise ValueError(f"fields of unmapped registers {unknown}, "
                             f"registers without fields {missing}")

    def _bits(self, text):
        text = plain(text).replace("NUM_ENGINES - 1", str(self.engines - 1))
        parts = [int(p) for p in text.split(":")]
        return (parts[0], parts[-1])

    def _reset(self, text, name, mask):
        text = plain(text)
        if re.fullmatch(r"0x[0-9A-Fa-f_]+", text):
            return int(text.replace("_", ""), 16)
        if re.fullmatch(r"[0-9,]+", text):
            return int(text.replace(",", ""))
        if text in ("min(11, D_MAX)", "reset d"):
            return min(11, self.d_max)
        if text == "all ones":
            return mask
        if text == "build":
            return {"d_max": self.d_max, "num_engines": self.engines,
                    "r_max": self.r_max}[name]
        raise ValueError(f"reset value {text!r} of field {name}")

    def _field(self, row):
        register, bits, name, access, reset, description = row
        msb, lsb = self._bits(bits)
        name = plain(name)
        field = Field(plain(register), name, msb, lsb, access, 0,
                      plain(description))
        if access not in ("RO", "RW", "W1C", "WO"):
            raise ValueError(f"access {access} of {register}.{name}")
        field.reset = self._reset(reset, name, (1 << field.width) - 1)
        if field.reset >> field.width:
            raise ValueError(f"reset of {register}.{name} wider than the field")
        return field

    # ------------------------------------------------------------- queries

    def of(self, register):
        return [f for f in self.fields if f.register == register]

    def access(self, register):
        """Access of a register whose fields share one access type."""
        kinds = {f.access for f in self.of(register)}
        if len(kinds) != 1:
            raise ValueError(f"{register} mixes access types {kinds}")
        return kinds.pop()

    def mask(self, register, access=None):
        return sum(f.mask for f in self.of(register)
                   if access is None or f.access == access)

    def reset(self, register):
        return sum(f.reset << f.lsb for f in self.of(register))

    def status_bits(self):
        """STATUS bit names by bit number, from the event table."""
        bits = {}
        for _, bit, _ in self.events:
            if bit != "none":
                number, name = plain(bit).split()
                bits[int(number)] = name
        return bits
