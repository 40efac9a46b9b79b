"""Package constants and packed-struct layouts read from rtl/sbr_pkg.sv."""

import math
import re
from pathlib import Path

PKG = Path(__file__).resolve().parents[3] / "rtl" / "sbr_pkg.sv"

_LOCALPARAM = re.compile(
    r"localparam\s+(?:int|logic(?:\s*\[[^\]]*\])?)\s+(\w+)\s*=\s*([^;]+);")
_TYPEDEF = re.compile(r"typedef\s+(struct\s+packed|enum\s+logic\s*\[[^\]]*\])"
                      r"\s*\{(.*?)\}\s*(\w+)\s*;", re.S)
_TYPEDEF_VECTOR = re.compile(r"typedef\s+logic\s*((?:\[[^\]]*\]\s*)+)(\w+)\s*;")
_FIELD = re.compile(r"^\s*(\w+)\s*((?:\[[^\]]*\]\s*)*)(\w+)\s*$")
_RANGE = re.compile(r"\[([^:\]]+):([^\]]+)\]")


def _strip_conditionals(text, defines):
    """Keep the lines selected by `ifdef/`else/`endif for the given defines."""
    kept = []
    stack = []
    for line in text.splitlines():
        stripped = line.strip()
        if stripped.startswith("`ifdef") or stripped.startswith("`ifndef"):
            name = stripped.split()[1]
            active = (name in defines) == stripped.startswith("`ifdef")
            stack.append(active)
        elif stripped.startswith("`else"):
            stack[-1] = not stack[-1]
        elif stripped.startswith("`endif"):
            stack.pop()
        elif all(stack):
            kept.append(line.split("//")[0])
    return "\n".join(kept)


def _sv_literal(match):
    width, base, digits = match.groups()
    radix = {"b": 2, "d": 10, "h": 16, "o": 8}[base.lower()]
    return str(int(digits.replace("_", ""), radix))


class Package:
    """Parameters (as attributes) and struct layouts of sbr_pkg."""

    def __init__(self, small=False, path=PKG):
        text = _strip_conditionals(Path(path).read_text(), {"SBR_SMALL"} if small else set())
        self.small = small
        self.values = {}
        self.widths = {}
        self.layouts = {}
        self.enums = {}

        for name, expr in _LOCALPARAM.findall(text):
            if "$bits" in expr:
                continue
            self.values[name] = self._eval(expr)

        for kind, body, name in _TYPEDEF.findall(text):
            if kind.startswith("enum"):
                width = self._range_width(kind)
                self.widths[name] = width
                members = {}
                for entry in body.split(","):
                    label, value = entry.split("=")
                    members[label.strip()] = self._eval(value)
                self.enums[name] = members
            else:
                self._add_struct(name, body)
        for dims, name in _TYPEDEF_VECTOR.findall(text):
            self.widths[name] = math.prod(self._dims(dims))

        for name, expr in _LOCALPARAM.findall(text):
            if "$bits" in expr:
                inner = re.search(r"\$bits\((\w+)\)", expr).group(1)
                self.values[name] = self.widths[inner]

    def __getattr__(self, name):
        values = self.__dict__.get("values", {})
        if name in values:
            return values[name]
        raise AttributeError(name)

    def _eval(self, expr):
        expr = " ".join(expr.split())
        expr = re.sub(r"(\d*)'([bdhoBDHO])([0-9a-fA-F_]+)", _sv_literal, expr)
        expr = expr.replace("$clog2", "_clog2")
        ternary = re.fullmatch(r"\s*\((.*)\)\s*\?(.*):(.*)", expr)
        if ternary:
            condition, first, second = ternary.groups()
            expr = f"(({first}) if ({condition}) else ({second}))"
        expr = expr.replace("/", "//").strip()
        scope = dict(self.values)
        scope["_clog2"] = lambda value: max(0, math.ceil(math.log2(value)))
        return int(eval(expr, {"__builtins__": {}}, scope))

    def _range_width(self, text):
        high, low = _RANGE.search(text).groups()
        return abs(self._eval(high) - self._eval(low)) + 1

    def _dims(self, text):
        return [abs(self._eval(high) - self._eval(low)) + 1
                for high, low in _RANGE.findall(text)]

    def _add_struct(self, name, body):
        fields = []
        for line in body.split(";"):
            line = line.strip()
            if not line:
                continue
            kind, dims, field = _FIELD.match(line).groups()
            shape = self._dims(dims)
            if kind == "logic":
                # The last dimension of a logic vector is the element
                element = shape.pop() if shape else 1
            else:
                element = self.widths[kind]
            fields.append((field, kind, shape, element))

        # First field is the most significant
        total = sum(math.prod(shape) * element for _, _, shape, element in fields)
        layout = {}
        position = total
        for field, kind, shape, element in fields:
            width = math.prod(shape) * element
            position -= width
            layout[field] = (position, width, kind, shape, element)
        self.layouts[name] = layout
        self.widths[name] = total

    def unpack(self, type_name, value):
        """Split a packed value into a dict of its fields (nested structs too)."""
        out = {}
        for field, (low, width, kind, shape, element) in self.layouts[type_name].items():
            raw = (value >> low) & ((1 << width) - 1)
            if shape:
                out[field] = _split(raw, shape, element)
            elif kind in self.layouts:
                out[field] = self.unpack(kind, raw)
            else:
                out[field] = raw
        return out

    def pack(self, type_name, fields):
        """Inverse of unpack. Missing fields are zero."""
        value = 0
        for field, (low, width, kind, shape, element) in self.layouts[type_name].items():
            item = fields.get(field, 0)
            if shape:
                raw = _join(item, shape, element)
            elif kind in self.layouts and isinstance(item, dict):
                raw = self.pack(kind, item)
            else:
                raw = int(item)
            value |= (raw & ((1 << width) - 1)) << low
        return value


def _split(raw, shape, element):
    """Packed array [d0][d1]... with index 0 at the least significant end."""
    if not shape:
        return raw & ((1 << element) - 1)
    inner = math.prod(shape[1:]) * element
    return [_split(raw >> (index * inner), shape[1:], element) for index in range(shape[0])]


def _join(item, shape, element):
    if not shape:
        return int(item) & ((1 << element) - 1)
    inner = math.prod(shape[1:]) * element
    value = 0
    for index in range(shape[0]):
        value |= _join(item[index], shape[1:], element) << (index * inner)
    return value


FULL = Package(small=False)
SMALL = Package(small=True)

