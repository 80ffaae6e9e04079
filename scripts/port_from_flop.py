#!/usr/bin/env python3
"""Check that output ports of a flat gate-level Verilog netlist are driven by flops."""

import argparse
import re
import sys

TOKEN = re.compile(r"\\\S+|[A-Za-z_][A-Za-z0-9_$]*|\d*'[sS]?[bBoOdDhH][0-9a-fA-FxXzZ_?]+|\d+|\S")
TYPE_WORDS = {"wire", "reg", "logic", "signed", "unsigned", "var", "tri"}


class NetlistError(Exception):
    pass


def strip_comments(text):
    text = re.sub(r"/\*.*?\*/", " ", text, flags=re.S)
    return re.sub(r"//[^\n]*", " ", text)


def plain(token):
    return token[1:] if token.startswith("\\") else token


def net_name(items):
    """The single net of a connection or assign, or None for a constant or expression."""
    if len(items) == 1 and TOKEN.fullmatch(items[0]) and re.match(r"\\|[A-Za-z_]", items[0]):
        return plain(items[0])
    if len(items) == 4 and items[1] == "[" and items[2].isdigit() and items[3] == "]":
        return f"{plain(items[0])}[{items[2]}]"
    return None


def read_cell_pins(paths):
    """Pin directions of each module of the cell models: {cell: {pin: direction}}."""
    cells = {}
    declaration = re.compile(r"\b(input|output|inout)\b(.*?)(?=;|\)\s*;|\binput\b|\boutput\b|\binout\b)", re.S)
    for path in paths:
        with open(path, encoding="utf-8", errors="replace") as handle:
            text = strip_comments(handle.read())
        for module in re.finditer(r"\bmodule\s+(\\?\S+?)\s*[#(;].*?\bendmodule\b", text, flags=re.S):
            pins = {}
            for found in declaration.finditer(module.group(0)):
                segment = re.sub(r"\[[^\]]*\]", " ", found.group(2))
                for name in re.findall(r"\\?[A-Za-z_][A-Za-z0-9_$]*", segment):
                    if name not in TYPE_WORDS:
                        pins[plain(name)] = found.group(1)
            cells[plain(module.group(1))] = pins
    return cells


def statements(path):
    """Token lists of the netlist, one per statement, with endmodule standing alone."""
    with open(path, encoding="utf-8", errors="replace") as handle:
        text = strip_comments(handle.read())
    for piece in re.finditer(r"[^;]+", text):
        words = TOKEN.findall(piece.group(0))
        while "endmodule" in words:
            cut = words.index("endmodule")
            if words[:cut]:
                yield words[:cut]
            yield ["endmodule"]
            words = words[cut + 1:]
        if words:
            yield words


class Netlist:
    """Ports, assigns and cell output drivers of one flat module."""

    def __init__(self, path, top, cells, single):
        self.cells = cells
        self.single = single
        self.ports = {}
        self.drivers = {}
        self.unresolved = set()
        self.inputs = {}
        modules = []
        inside = False
        for words in statements(path):
            if words[0] == "module":
                modules.append(plain(words[1]))
                inside = top is None or modules[-1] == top
                if top is None and len(modules) > 1:
                    raise NetlistError(f"{path}: several modules, name the top")
            elif words[0] == "endmodule":
                inside = False
            elif inside:
                self.statement(words)
        if top is not None and top not in modules:
            raise NetlistError(f"{path}: no module {top}")

    def statement(self, words):
        head = words[0]
        if head in ("input", "output", "inout"):
            names = words[1:]
            if "]" in names:
                names = names[len(names) - names[::-1].index("]"):]
            for name in names:
                if name != "," and name not in TYPE_WORDS:
                    self.ports[plain(name)] = head
        elif head == "assign":
            equals = words.index("=")
            left = net_name(words[1:equals])
            if left is None:
                raise NetlistError(f"assign to more than one net: {' '.join(words)}")
            self.drive(left, ("assign", net_name(words[equals + 1:])))
        elif head not in ("wire", "supply0", "supply1"):
            self.instance(words)

    def drive(self, net, driver):
        self.drivers.setdefault(net, []).append(driver)

    def instance(self, words):
        cell = plain(words[0])
        if len(words) < 4 or words[2] != "(" or words[-1] != ")":
            raise NetlistError(f"unparsed statement: {' '.join(words[:8])}")
        if cell not in self.cells:
            raise NetlistError(f"no model gives the pin directions of {cell}")
        name = plain(words[1])
        index = 3
        while index < len(words) - 1:
            if words[index] == ",":
                index += 1
                continue
            if words[index] != "." or words[index + 2] != "(":
                raise NetlistError(f"instance {name}: only named connections are read")
            pin = plain(words[index + 1])
            start = index = index + 3
            depth = 0
            while depth > 0 or words[index] != ")":
                depth += {"(": 1, ")": -1}.get(words[index], 0)
                index += 1
            items = words[start:index]
            index += 1
            direction = self.cells[cell].get(pin)
            if direction is None:
                raise NetlistError(f"instance {name}: {cell} has no pin {pin}")
            net = net_name(items)
            if direction == "input":
                if self.single.search(cell):
                    self.inputs.setdefault(name, []).append(net)
            elif net is not None:
                self.drive(net, (cell, name, pin))
            else:
                self.unresolved.update(plain(item) for item in items)

    def driver(self, net):
        base = net.split("[")[0]
        if base in self.unresolved:
            raise NetlistError(f"net {net} is driven inside an expression, which is not resolved")
        found = self.drivers.get(net, []) + (self.drivers.get(base, []) if base != net else [])
        if self.ports.get(base) == "input":
            found.append(("port", net))
        if len(found) != 1:
            raise NetlistError(f"net {net} has {len(found)} drivers")
        return found[0]


def trace(netlist, port, flop, max_stages):
    """Follow a port back through buffers and inverters. Returns (passed, path, reason)."""
    if netlist.ports.get(port) != "output":
        raise NetlistError(f"no output port {port}")
    net = port
    path = []
    stages = 0
    for _ in range(len(netlist.drivers) + 1):
        driver = netlist.driver(net)
        if driver[0] == "port":
            return False, path, f"from input port {driver[1]}"
        if driver[0] == "assign":
            if driver[1] is None:
                return False, path, f"{net} is assigned a constant or an expression"
            net = driver[1]
            continue
        cell, name, pin = driver
        path.append(f"{name} ({cell}) pin {pin}")
        if flop.search(cell):
            return True, path, ""
        if not netlist.single.search(cell):
            return False, path, "not a flop, buffer or inverter"
        stages += 1
        if stages > max_stages:
            return False, path, f"more than {max_stages} buffer or inverter stages"
        inputs = netlist.inputs.get(name, [])
        if len(inputs) != 1 or inputs[0] is None:
            raise NetlistError(f"{cell} {name} is not a buffer or inverter with one input net")
        net = inputs[0]
    raise NetlistError(f"a loop of assigns behind {port}")


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("netlist", help="flat gate-level Verilog netlist")
    parser.add_argument("--top", help="module to read (default: the only one)")
    parser.add_argument("--port", action="append", required=True, help="output port to check (repeatable)")
    parser.add_argument("--cells", nargs="+", required=True, help="Verilog models giving the cells' pin directions")
    parser.add_argument("--flop", required=True, help="regular expression of flop cell names")
    parser.add_argument("--single", required=True, help="regular expression of buffer and inverter cell names")
    parser.add_argument("--max-stages", type=int, default=1, help="buffers or inverters allowed after the flop")
    args = parser.parse_args()

    try:
        cells = read_cell_pins(args.cells)
        if not cells:
            raise NetlistError("no module in the cell models")
        netlist = Netlist(args.netlist, args.top, cells, re.compile(args.single))
        failed = False
        for port in args.port:
            passed, path, reason = trace(netlist, port, re.compile(args.flop), args.max_stages)
            chain = "".join(f" <- {step}" for step in path)
            print(f"{'PASS' if passed else 'FAIL'} {port}{chain}" + (f": {reason}" if reason else ""))
            failed = failed or not passed
    except (NetlistError, OSError, ValueError, IndexError, re.error) as error:
        print(f"FAIL port_from_flop: {error}")
        return 2
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
