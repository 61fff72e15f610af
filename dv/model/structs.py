# =============================================================================
# structs.py : packed struct layouts read from the RTL declarations
# =============================================================================

import re

from .constants import PKG, PKG_PATH

TYPEDEF_PATH = PKG_PATH.parent / "sbq_typedef.svh"

_STRUCT = re.compile(r"typedef\s+struct\s+packed\s*\{(.*?)\}\s*(\w+)\s*;",
                     re.S)
_ENUM = re.compile(r"typedef\s+enum\s+logic\s*(\[[^\]]*\])?\s*\{.*?\}\s*(\w+)"
                   r"\s*;", re.S)
_FIELD = re.compile(r"^\s*([\w:]+)\s*(\[[^\]]*\])?\s*(\w+)\s*;\s*$")


def _strip(text):
    text = re.sub(r"//[^\n]*", "", text)
    return text.replace("\\", " ")


class Layout:
    """Fields of one packed struct, first field most significant."""

    def __init__(self, name, fields):
        self.name = name
        self.fields = fields          # [(name, width, sub_layout or None)]
        self.width = sum(w for _, w, _ in fields)

    def offsets(self):
        out = {}
        pos = self.width
        for name, width, sub in self.fields:
            pos -= width
            out[name] = (pos, width, sub)
        return out

    def pack(self, values):
        """values: dict per field; nested structs take a dict too."""
        word = 0
        offs = self.offsets()
        for name, value in values.items():
            pos, width, sub = offs[name]
            if sub is not None and isinstance(value, dict):
                value = sub.pack(value)
            value = int(value)
            if value < 0 or value >> width:
                raise ValueError(f"{self.name}.{name} = {value} does not fit "
                                 f"in {width} bits")
            word |= value << pos
        return word

    def unpack(self, word, nested=True):
        word = int(word)
        out = {}
        for name, (pos, width, sub) in self.offsets().items():
            value = (word >> pos) & ((1 << width) - 1)
            if sub is not None and nested:
                value = sub.unpack(value)
            out[name] = value
        return out


class Types:
    """Struct layouts of the package and of SBQ_TYPEDEF_ALL for one build."""

    def __init__(self, cfg):
        self.cfg = cfg
        self.layouts = {}
        self.enums = {}
        pkg_text = _strip(PKG_PATH.read_text())
        for match in _ENUM.finditer(pkg_text):
            rng = match.group(1)
            self.enums[match.group(2)] = (self._range_width(rng)
                                          if rng else 1)
        for match in _STRUCT.finditer(pkg_text):
            if match.group(2) == "sbq_cfg_t":
                continue
            self._add(match.group(2), match.group(1))
        svh = _strip(TYPEDEF_PATH.read_text())
        for match in _STRUCT.finditer(svh):
            self._add(match.group(2), match.group(1))

    def __getitem__(self, name):
        return self.layouts[name]

    def _eval(self, expr):
        expr = re.sub(r"\(CFG\)\.(\w+)",
                      lambda m: str(self.cfg.field(m.group(1))), expr)
        expr = re.sub(r"sbq_pkg::(\w+)", lambda m: str(PKG[m.group(1)]), expr)
        expr = re.sub(r"\b([A-Z]\w*)\b",
                      lambda m: str(PKG[m.group(1)]), expr)
        if not re.fullmatch(r"[0-9+\-*/() ]+", expr):
            raise ValueError(f"cannot evaluate width {expr}")
        return int(eval(expr))  # digits and operators only

    def _range_width(self, rng):
        hi, lo = re.split(r"(?<!:):(?!:)", rng.strip("[]"))
        return self._eval(hi) - self._eval(lo) + 1

    def _add(self, name, body):
        fields = []
        for stmt in body.split(";"):
            stmt = stmt.strip()
            if not stmt:
                continue
            match = _FIELD.match(stmt + ";")
            if not match:
                raise ValueError(f"cannot parse field '{stmt}' of {name}")
            base, rng, field_name = match.groups()
            base = base.split("::")[-1]
            sub = None
            if base == "logic":
                width = self._range_width(rng) if rng else 1
            elif base in self.enums:
                width = self.enums[base]
            elif base in self.layouts:
                sub = self.layouts[base]
                width = sub.width
            else:
                raise ValueError(f"unknown type {base} in {name}")
            if base != "logic" and rng:
                width *= self._range_width(rng)
                sub = None
            fields.append((field_name, width, sub))
        self.layouts[name] = Layout(name, fields)

