# ============================================================================
# pkg_layout.py : packed struct layouts read from sbr_pkg
# ============================================================================

import re
from pathlib import Path

PKG = Path(__file__).resolve().parents[3] / "rtl" / "sbr_pkg.sv"


class Struct:
    """A packed struct; fields are listed most significant first."""

    def __init__(self, name, fields):
        self.name = name
        self.fields = fields
        self.width = sum(width for _, width, _ in fields)

    def pack(self, values):
        word = 0
        for field, width, sub in self.fields:
            value = values.get(field, 0)
            if isinstance(sub, Struct):
                value = sub.pack(value) if isinstance(value, dict) else value
            word = (word << width) | (int(value) & ((1 << width) - 1))
        return word

    def unpack(self, word):
        values = {}
        shift = self.width
        for field, width, sub in self.fields:
            shift -= width
            value = (word >> shift) & ((1 << width) - 1)
            values[field] = sub.unpack(value) if isinstance(sub, Struct) else value
        return values


def _strip_comments(text):
    text = re.sub(r"/\*.*?\*/", "", text, flags=re.S)
    return re.sub(r"//[^\n]*", "", text)


def _clog2(value):
    return max(0, (value - 1).bit_length())


def _range_width(text, params):
    high, low = text.split(":")
    return eval(high, {}, params) - eval(low, {}, params) + 1


def load(path=PKG):
    text = _strip_comments(Path(path).read_text())
    params = {}
    for name, expr in re.findall(r"localparam\s+int\s+(\w+)\s*=\s*([^;]+);", text):
        params[name] = eval(expr.replace("$clog2", "clog2"), {"clog2": _clog2}, params)

    types = {}
    for rng, name in re.findall(r"typedef\s+enum\s+logic\s*(\[[^\]]+\])?\s*\{[^}]*\}\s*(\w+);",
                                text):
        types[name] = (_range_width(rng[1:-1], params) if rng else 1, None)
    for rng, name in re.findall(r"typedef\s+logic\s*\[([^\]]+)\]\s*(\w+);", text):
        types[name] = (_range_width(rng, params), None)

    for body, name in re.findall(r"typedef\s+struct\s+packed\s*\{(.*?)\}\s*(\w+);", text, re.S):
        fields = []
        for line in body.split(";"):
            line = line.strip()
            if not line:
                continue
            match = re.match(r"(\w+(?:\s+unsigned)?)\s*(\[[^\]]+\])?\s*(\w+)$", line)
            if match is None:
                raise ValueError(f"cannot read field '{line}' of {name}")
            kind, rng, field = match.groups()
            if kind == "logic":
                width = _range_width(rng[1:-1], params) if rng else 1
                fields.append((field, width, None))
            elif kind in types:
                width, sub = types[kind]
                fields.append((field, width, sub))
            else:
                break
        else:
            struct = Struct(name, fields)
            types[name] = (struct.width, struct)
    structs = {name: sub for name, (_, sub) in types.items() if isinstance(sub, Struct)}
    return params, structs


def enum_codes(path=PKG):
    """Every enumeration member of the package and its value."""
    text = _strip_comments(Path(path).read_text())
    bases = {"b": 2, "d": 10, "h": 16}
    codes = {}
    for body in re.findall(r"typedef\s+enum\s+logic[^{]*\{([^}]*)\}", text):
        for name, base, digits in re.findall(r"(\w+)\s*=\s*\d*'([bdh])([0-9a-fA-F_]+)", body):
            codes[name] = int(digits.replace("_", ""), bases[base])
    return codes
