"""Sequential cone of influence of chosen outputs of a synthesized netlist."""

import argparse
import re
import sys
import time
from array import array
from pathlib import Path

IDENTIFIER = r"\\\S+|[A-Za-z_][A-Za-z0-9_$]*"
TOKEN = re.compile(r"\s*(" + IDENTIFIER + r"|\d+'[bhdoBHDO][0-9a-fA-FxXzZ_]+|\d+|[\[\]{}(),.:;#=])")
DECLARATION = re.compile(r"^(input|output|inout|wire|reg)\b\s*(?:signed\s*)?(?:\[\s*(\d+)\s*:\s*(\d+)\s*\])?\s*(.*)$", re.S)
ATTRIBUTE = re.compile(r"\(\*.*?\*\)", re.S)
COMMENT = re.compile(r"/\*.*?\*/|//[^\n]*", re.S)
CONSTANT = "const"


class NetlistError(RuntimeError):
    pass


def log(message):
    print(f"gls: {message}", flush=True)


def tokens(text):
    position = 0
    found = []
    while True:
        match = TOKEN.match(text, position)
        if not match:
            if text[position:].strip():
                raise NetlistError(f"cannot read {text[position:position + 60]!r}")
            return found
        found.append(match.group(1))
        position = match.end()


def plain(name):
    return name[1:] if name.startswith("\\") else name


class Module:
    """One module of the netlist with its bits numbered from 0."""

    def __init__(self, name):
        self.name = name
        self.nets = {}
        self.width = 0
        self.ports = {}
        self.cells = []

    def declare(self, name, msb, lsb, direction):
        if name in self.nets:
            known = self.nets[name]
            if direction != "wire":
                self.ports[name] = direction
            return known
        high, low = max(msb, lsb), min(msb, lsb)
        self.nets[name] = (self.width, msb, lsb)
        self.width += high - low + 1
        if direction != "wire":
            self.ports[name] = direction
        return self.nets[name]

    def bits(self, name, select=None):
        """Bits of a net, least significant first."""
        if name not in self.nets:
            raise NetlistError(f"{self.name}: undeclared net {name}")
        base, msb, lsb = self.nets[name]
        low = min(msb, lsb)
        if select is None:
            indices = range(low, max(msb, lsb) + 1)
            ordered = list(indices) if msb >= lsb else list(reversed(indices))
        else:
            high_select, low_select = select
            step = 1 if high_select >= low_select else -1
            ordered = list(range(low_select, high_select + step, step))
        if msb >= lsb:
            return [base + index - lsb for index in ordered]
        return [base + lsb - index for index in ordered]


def parse_expression(module, items, index):
    """Bits of the expression starting at items[index], least significant first, and the next index."""
    token = items[index]
    if token == "{":
        parts = []
        index += 1
        while items[index] != "}":
            bits, index = parse_expression(module, items, index)
            parts.append(bits)
            if items[index] == ",":
                index += 1
        result = []
        for bits in reversed(parts):
            result.extend(bits)
        return result, index + 1
    if "'" in token:
        size, value = token.split("'")
        base = value[0].lower()
        digits = value[1:].replace("_", "").lower()
        width = {"b": 1, "h": 4, "o": 3}.get(base)
        if width is None:
            digits = bin(int(digits))[2:]
            width = 1
        text = "".join(character * width if character in "xz" else bin(int(character, 16))[2:].zfill(width) for character in digits)
        text = text[-int(size):].rjust(int(size), "0")
        return [(CONSTANT, character) for character in reversed(text)], index + 1
    name = token
    index += 1
    if index < len(items) and items[index] == "[":
        high = int(items[index + 1])
        if items[index + 2] == ":":
            low = int(items[index + 3])
            index += 5
        else:
            low = high
            index += 3
        return module.bits(name, (high, low)), index
    return module.bits(name), index


def parse_netlist(path):
    """Modules of a structural netlist as written by Yosys."""
    text = COMMENT.sub("", ATTRIBUTE.sub("", Path(path).read_text()))
    modules = {}
    for chunk in re.split(r"\bendmodule\b", text):
        statements = chunk.split(";")
        header = statements[0].strip()
        if not header:
            continue
        found = re.match(r"module\s+(" + IDENTIFIER + r")", header)
        if not found:
            raise NetlistError(f"expected a module, found {header[:60]!r}")
        module = Module(found.group(1))
        modules[module.name] = module
        for statement in statements[1:]:
            statement = statement.strip()
            if not statement:
                continue
            declared = DECLARATION.match(statement)
            if declared:
                direction, msb, lsb, names = declared.groups()
                msb = int(msb) if msb is not None else 0
                lsb = int(lsb) if lsb is not None else 0
                for name in names.split(","):
                    name = name.strip()
                    if name:
                        module.declare(name, msb, lsb, direction)
                continue
            if statement.startswith("assign"):
                items = tokens(statement[len("assign") :])
                left, index = parse_expression(module, items, 0)
                right, _ = parse_expression(module, items, index + 1)
                module.cells.append(("=", "assign", {"left": left, "right": right}))
                continue
            items = tokens(statement)
            kind, name = items[0], items[1]
            if items[2] != "(":
                raise NetlistError(f"{module.name}: cannot read {statement[:80]!r}")
            pins = {}
            index = 3
            while items[index] != ")":
                if items[index] == ",":
                    index += 1
                    continue
                if items[index] != ".":
                    raise NetlistError(f"{module.name}: positional connection in {name}")
                pin = items[index + 1]
                index += 3
                if items[index] == ")":
                    pins[pin] = []
                else:
                    pins[pin], index = parse_expression(module, items, index)
                index += 1
            module.cells.append((kind, name, pins))
    return modules


def leaf_outputs(paths):
    """Output pins of every leaf cell model, by cell name."""
    outputs = {}
    for path in paths:
        text = COMMENT.sub("", Path(path).read_text())
        for found in re.finditer(r"^\s*module\s+(\w+)\s*\((.*?)\);(.*?)endmodule", text, re.S | re.M):
            name, header, body = found.groups()
            pins = set()
            for declared in re.finditer(r"\boutput\b\s*(?:reg\s*)?(?:\[[^\]]*\])?\s*([\w\s,]+?)\s*[;,)]", header + ";" + body):
                pins.update(part.strip() for part in declared.group(1).split(",") if part.strip())
            outputs[name] = pins
    return outputs


class Flat:
    """The netlist flattened into leaf cells over one numbering of bits."""

    def __init__(self):
        self.parent = array("q")
        self.cell_kind = []
        self.cell_name = []
        self.cell_scope = []
        self.cell_pins = []
        self.scopes = []
        self.constants = {}

    def allocate(self, count):
        base = len(self.parent)
        self.parent.extend(range(base, base + count))
        return base

    def find(self, bit):
        parent = self.parent
        root = bit
        while parent[root] != root:
            root = parent[root]
        while parent[bit] != root:
            parent[bit], bit = root, parent[bit]
        return root

    def union(self, first, second):
        first, second = self.find(first), self.find(second)
        if first != second:
            self.parent[max(first, second)] = min(first, second)

    def constant(self, value):
        if value not in self.constants:
            self.constants[value] = self.allocate(1)
        return self.constants[value]


def flatten(modules, top, outputs):
    flat = Flat()
    top_module = modules[top]
    top_base = flat.allocate(top_module.width)

    def global_bit(base, bit):
        if isinstance(bit, tuple):
            return flat.constant(bit[1])
        return base + bit

    stack = [(top_module, top_base, "")]
    while stack:
        module, base, scope = stack.pop()
        scope_index = len(flat.scopes)
        flat.scopes.append(scope)
        for kind, name, pins in module.cells:
            if kind == "=":
                for left, right in zip(pins["left"], pins["right"]):
                    flat.union(global_bit(base, left), global_bit(base, right))
                continue
            child = modules.get(kind)
            if child is not None:
                child_base = flat.allocate(child.width)
                for pin, bits in pins.items():
                    child_bits = child.bits(pin)
                    if len(child_bits) != len(bits):
                        raise NetlistError(f"{scope}{plain(name)}: {pin} has {len(bits)} bits, {kind} expects {len(child_bits)}")
                    for inner, outer in zip(child_bits, bits):
                        flat.union(child_base + inner, global_bit(base, outer))
                stack.append((child, child_base, f"{scope}{plain(name)}."))
                continue
            if kind not in outputs:
                raise NetlistError(f"no model for the cell {kind} ({scope}{plain(name)})")
            flat.cell_kind.append(kind)
            flat.cell_name.append(name)
            flat.cell_scope.append(scope_index)
            flat.cell_pins.append(tuple((pin, tuple(global_bit(base, bit) for bit in bits)) for pin, bits in pins.items()))
    return flat, top_module, top_base


def cone(flat, outputs, roots):
    """Indices of the leaf cells in the sequential fan-in of the root bits."""
    driver = {}
    for index, (kind, pins) in enumerate(zip(flat.cell_kind, flat.cell_pins)):
        for pin, bits in pins:
            if pin in outputs[kind]:
                for bit in bits:
                    root = flat.find(bit)
                    if root in driver:
                        raise NetlistError(f"net driven twice, by {flat.cell_name[driver[root]]} and {flat.cell_name[index]}")
                    driver[root] = index
    kept = set()
    pending = [flat.find(bit) for bit in roots]
    seen = set(pending)
    while pending:
        bit = pending.pop()
        index = driver.get(bit)
        if index is None or index in kept:
            continue
        kept.add(index)
        kind = flat.cell_kind[index]
        for pin, bits in flat.cell_pins[index]:
            if pin in outputs[kind]:
                continue
            for other in bits:
                root = flat.find(other)
                if root not in seen:
                    seen.add(root)
                    pending.append(root)
    return sorted(kept)


def write_report(flat, top_module, top_base, outputs, names, kept, path):
    """Cells of the cone of each output, and of the whole cone by unit of the top."""

    def unit(index):
        scope = flat.scopes[flat.cell_scope[index]]
        return scope.split(".", 1)[0] if scope else "(top)"

    lines = []
    for name in names:
        key = name if name in top_module.nets else "\\" + name
        single = cone(flat, outputs, [top_base + bit for bit in top_module.bits(key)])
        units = {}
        for index in single:
            units[unit(index)] = units.get(unit(index), 0) + 1
        biggest = ", ".join(f"{scope} {count}" for scope, count in sorted(units.items(), key=lambda item: -item[1])[:6])
        lines.append(f"{name}: {len(single)} cells ({biggest})")
    units = {}
    for index in kept:
        units[unit(index)] = units.get(unit(index), 0) + 1
    lines.append("whole cone by unit:")
    lines += [f"  {scope} {count}" for scope, count in sorted(units.items(), key=lambda item: -item[1])]
    Path(path).write_text("\n".join(lines) + "\n")


def escape(name):
    return "\\" + name + " "


def write_cone(flat, top_module, top_base, kept, keep_outputs, path):
    """A flat netlist of the kept cells with the ports of the top."""
    used = set()
    lines = []
    for index in kept:
        connections = []
        for pin, bits in flat.cell_pins[index]:
            roots = [flat.find(bit) for bit in bits]
            used.update(roots)
            if not roots:
                connections.append(f".{pin}()")
            elif len(roots) == 1:
                connections.append(f".{pin}(n{roots[0]})")
            else:
                connections.append(f".{pin}({{{', '.join(f'n{root}' for root in reversed(roots))}}})")
        name = escape(flat.scopes[flat.cell_scope[index]] + plain(flat.cell_name[index]))
        lines.append(f"  {flat.cell_kind[index]} {name}({', '.join(connections)});")

    ports = []
    declarations = []
    assigns = []
    inputs = []
    for name, direction in top_module.ports.items():
        base, msb, lsb = top_module.nets[name]
        ports.append(name)
        width = "" if msb == lsb == 0 else f"[{msb}:{lsb}] "
        declarations.append(f"  {direction} {width}{name};")
        low = min(msb, lsb)
        for offset, bit in enumerate(top_module.bits(name)):
            root = flat.find(top_base + bit)
            select = f"{name}[{low + offset}]" if width else name
            if direction == "input":
                inputs.append((root, select))
            elif direction == "output" and plain(name) in keep_outputs:
                used.add(root)
                assigns.append(f"  assign {select} = n{root};")
    assigns += [f"  assign n{root} = {select};" for root, select in inputs if root in used]
    constants = {flat.find(bit): value for value, bit in flat.constants.items()}
    for root, value in constants.items():
        if root in used:
            assigns.append(f"  assign n{root} = 1'b{value};")

    with open(path, "w") as handle:
        handle.write(f"module {top_module.name} ({', '.join(ports)});\n")
        handle.write("\n".join(declarations) + "\n")
        for root in sorted(used):
            handle.write(f"  wire n{root};\n")
        handle.write("\n".join(assigns) + "\n")
        handle.write("\n".join(lines) + "\n")
        handle.write("endmodule\n")


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("netlist", type=Path)
    parser.add_argument("--top", default="sk_top")
    parser.add_argument("--models", nargs="+", type=Path, required=True, help="Verilog models of the leaf cells and macros")
    parser.add_argument("--outputs", nargs="+", required=True, help="top-level outputs whose cone is kept")
    parser.add_argument("--out", type=Path, required=True)
    parser.add_argument("--report", type=Path, help="cells of the cone of each output, by unit")
    args = parser.parse_args()

    started = time.monotonic()
    modules = parse_netlist(args.netlist)
    if args.top not in modules:
        raise SystemExit(f"gls: no module {args.top} in {args.netlist}")
    outputs = leaf_outputs(args.models)
    log(f"read {len(modules)} modules in {time.monotonic() - started:.0f} s")
    flat, top_module, top_base = flatten(modules, args.top, outputs)
    log(f"flattened to {len(flat.cell_kind)} cells in {time.monotonic() - started:.0f} s")
    roots = []
    for name in args.outputs:
        key = name if name in top_module.nets else "\\" + name
        if key not in top_module.nets or top_module.ports.get(key) != "output":
            raise SystemExit(f"gls: {name} is not an output of {args.top}")
        roots += [top_base + bit for bit in top_module.bits(key)]
    kept = cone(flat, outputs, roots)
    macros = sum(1 for index in kept if flat.cell_kind[index].startswith("fake"))
    log(f"cone of {len(kept)} cells ({macros} macros) of {len(flat.cell_kind)} in {time.monotonic() - started:.0f} s")
    write_cone(flat, top_module, top_base, kept, set(args.outputs), args.out)
    log(f"wrote {args.out}")
    if args.report:
        write_report(flat, top_module, top_base, outputs, args.outputs, kept, args.report)
        log(f"wrote {args.report}")


if __name__ == "__main__":
    sys.exit(main())
