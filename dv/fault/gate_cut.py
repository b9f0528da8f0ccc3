#!/usr/bin/env python3
# ============================================================================
# gate_cut.py : CUT gate netlist with stuck-at fault sites
# ============================================================================
"""Rewrites the Yosys netlist of amb_cut_flow_logic for the gate-level testbench.

    gate_cut.py NETLIST TABLE OUT

NETLIST is the output of dv/scripts/cut_netlist.ys written with
``write_verilog -noattr -noexpr``. TABLE is the diagnosis expectation file
of fault_run.py, whose netlist line must hold the SHA-256 of NETLIST. OUT
receives module amb_cut_gates, in which every cell is a continuous
assignment and every net named on a ``fault`` line of TABLE passes through
a fault site.

Verilator cannot force a net chosen by name at run time, so the sites are
built in here. Site n replaces the net by fault_value_i while fault_enable_i
is set and fault_site_i equals n, n being the position of the fault among
the fault lines of TABLE. A net with a driver gets the site at its driver,
so every reader and the output port see the stuck value. A primary input
has no driver, so its readers are rewired to the site instead.
"""
import hashlib
import re
import sys

GATES = {
    "AND2X1": "{A} & {B}",
    "NAND2X1": "~({A} & {B})",
    "OR2X1": "{A} | {B}",
    "NOR2X1": "~({A} | {B})",
    "XOR2X1": "{A} ^ {B}",
    "XNOR2X1": "~({A} ^ {B})",
    "INVX1": "~{A}",
    "BUFX1": "{A}",
}

PORT = re.compile(r"^\s*(input|output)\s+(?:\[(\d+):(\d+)\]\s+)?(\w+)\s*;$")
WIRE = re.compile(r"^\s*wire\s+(?:\[(\d+):(\d+)\]\s+)?(\w+)\s*;$")
CELL = re.compile(r"^\s*(\w+)\s+(\\?\S+)\s*\($")
PIN = re.compile(r"^\s*\.(\w+)\((.*)\),?$")
ASSIGN = re.compile(r"^\s*assign\s+(.*?)\s*=\s*(.*?)\s*;$")
SLICE = re.compile(r"^(\w+)(?:\[(\d+)(?::(\d+))?\])?$")
CONST = re.compile(r"^(\d+)'([hb])([0-9a-fA-FxXzZ]+)$")


def fail(text):
    sys.exit(f"gate_cut.py: {text}")


# ============================================================================
# Netlist reader
# ============================================================================


class Netlist:
    def __init__(self, path):
        self.module = None
        self.ports = []  # (direction, name, msb, lsb)
        self.widths = {}
        self.wires = []
        self.cells = []  # (type, name, {pin: bit})
        self.assigns = []  # (lhs bit, rhs bit)
        self.read(path)

    def bits(self, text):
        """Bit names of one expression, most significant first."""
        text = text.strip()
        if text.startswith("{"):
            parts = [part.strip() for part in text[1:-1].split(",")]
            return [bit for part in parts for bit in self.bits(part)]
        match = CONST.match(text)
        if match:
            width, base, digits = int(match[1]), match[2], match[3]
            if re.search("[xXzZ]", digits):
                fail(f"constant {text} is not 0 or 1")
            value = int(digits, 16 if base == "h" else 2)
            return [f"1'b{(value >> b) & 1}" for b in reversed(range(width))]
        match = SLICE.match(text)
        if not match or match[1] not in self.widths:
            fail(f"unknown net {text}")
        name = match[1]
        msb, lsb = self.widths[name]
        if match[2] is None:
            if msb is None:
                return [name]
            high, low = msb, lsb
        else:
            high = int(match[2])
            low = int(match[3]) if match[3] is not None else high
        step = -1 if high >= low else 1
        return [f"{name}[{b}]" for b in range(high, low + step, step)]

    def read(self, path):
        lines = open(path, encoding="ascii").read().splitlines()
        cell = None
        for number, line in enumerate(lines, 1):
            stripped = line.strip()
            if not stripped or stripped.startswith("/*") or stripped.startswith("//"):
                continue
            if cell is not None:
                match = PIN.match(line)
                if match:
                    bits = self.bits(match[2])
                    if len(bits) != 1:
                        fail(f"line {number}: pin {match[1]} is not one bit")
                    cell[2][match[1]] = bits[0]
                elif stripped == ");":
                    self.cells.append(cell)
                    cell = None
                else:
                    fail(f"line {number}: unparsed line in cell {cell[1]}")
                continue
            if stripped.startswith("module "):
                self.module = stripped.split()[1].split("(")[0]
                continue
            if stripped == "endmodule":
                continue
            match = PORT.match(line)
            if match:
                msb = int(match[2]) if match[2] else None
                lsb = int(match[3]) if match[3] else None
                self.ports.append((match[1], match[4], msb, lsb))
                self.widths[match[4]] = (msb, lsb)
                continue
            match = WIRE.match(line)
            if match:
                if match[3] not in self.widths:
                    msb = int(match[1]) if match[1] else None
                    lsb = int(match[2]) if match[2] else None
                    self.widths[match[3]] = (msb, lsb)
                    self.wires.append(match[3])
                continue
            match = ASSIGN.match(line)
            if match:
                lhs, rhs = self.bits(match[1]), self.bits(match[2])
                if len(lhs) != len(rhs):
                    fail(f"line {number}: assignment of {len(rhs)} bits to {len(lhs)}")
                self.assigns.extend(zip(lhs, rhs))
                continue
            match = CELL.match(line)
            if match:
                if match[1] not in GATES:
                    fail(f"line {number}: unknown cell type {match[1]}")
                cell = (match[1], match[2], {})
                continue
            fail(f"line {number}: unparsed line: {stripped}")
        if self.module != "amb_cut_flow_logic" or not self.cells:
            fail(f"{path} holds no amb_cut_flow_logic netlist")


# ============================================================================
# Writer
# ============================================================================


def fault_nets(table_path, netlist_path):
    """Fault nets in table order, from a table made for this very netlist."""
    nets = []
    digest = None
    with open(table_path, encoding="ascii") as table:
        for line in table:
            fields = line.split()
            if fields and fields[0] == "fault":
                nets.append(fields[2])
            elif fields and fields[0] == "netlist":
                digest = fields[1]
    if not nets:
        fail(f"{table_path} lists no faults")
    actual = hashlib.sha256(open(netlist_path, "rb").read()).hexdigest()
    if digest != actual:
        fail(f"{table_path} was made for netlist {digest}, {netlist_path} is {actual}")
    return nets


def write(netlist, nets, out_path):
    inputs = set()
    for direction, name, _, _ in netlist.ports:
        if direction == "input":
            inputs.update(netlist.bits(name))
    drivers = {cell[2]["Y"] for cell in netlist.cells}
    drivers.update(lhs for lhs, _ in netlist.assigns)

    # Site wires
    site_of = {}
    for number, net in enumerate(nets):
        if net not in drivers and net not in inputs:
            fail(f"fault net {net} is not in the netlist")
        site_of.setdefault(net, []).append(number)
    driven = {net: f"site_{site_of[net][0]}_good" for net in site_of if net in drivers}
    read_as = {net: f"site_{site_of[net][0]}" for net in site_of if net in inputs}

    def source(bit):
        return read_as.get(bit, bit)

    def target(bit):
        return driven.get(bit, bit)

    width = netlist.widths["state_i"][0] + 1
    out = [
        "// " + "=" * 76,
        "// amb_cut_gates.sv : CUT netlist with fault sites, generated",
        "// " + "=" * 76,
        "",
        "// Generated by dv/fault/gate_cut.py from the Yosys netlist. Do not edit.",
        "",
        "module amb_cut_gates #(",
        f"    parameter int unsigned FLOPS = {width}",
        ") (",
    ]
    for direction, name, msb, lsb in netlist.ports:
        span = f"[{msb}:{lsb}] " if msb is not None else ""
        out.append(f"    {direction} logic {span}{name},")
    out += [
        "    input logic fault_enable_i,",
        "    input logic [15:0] fault_site_i,",
        "    input logic fault_value_i",
        ");",
        "",
        f"  if (FLOPS != {width}) begin : gen_size_check",
        f'    $error("amb_cut_gates: netlist holds {width} flops, not %0d", FLOPS);',
        "  end",
        "",
    ]
    out += [f"  logic {wire};" for wire in netlist.wires]
    out += [f"  logic {wire};" for wire in driven.values()]
    out += [f"  logic {wire};" for wire in read_as.values()]
    out.append("")

    # Fault sites
    for net, numbers in site_of.items():
        match = " || ".join(f"fault_site_i == 16'd{n}" for n in numbers)
        good = driven.get(net, net)
        wire = net if net in driven else read_as[net]
        out.append(f"  assign {wire} = fault_enable_i && ({match}) ? fault_value_i : {good};")
    out.append("")

    # Cells
    for kind, name, pins in netlist.cells:
        expression = GATES[kind].format(**{pin: source(bit) for pin, bit in pins.items()})
        out.append(f"  assign {target(pins['Y'])} = {expression};  // {name}")
    for lhs, rhs in netlist.assigns:
        out.append(f"  assign {target(lhs)} = {source(rhs)};")
    out += ["", "endmodule", ""]
    # An unchanged file keeps its time stamp, so the testbench is not rebuilt
    text = "\n".join(out)
    try:
        unchanged = open(out_path, encoding="ascii").read() == text
    except OSError:
        unchanged = False
    if not unchanged:
        with open(out_path, "w", encoding="ascii") as handle:
            handle.write(text)
    print(f"gate_cut.py: {len(netlist.cells)} cells, {len(site_of)} fault nets, {len(nets)} faults")


def main(argv):
    if len(argv) != 4:
        fail("usage: gate_cut.py NETLIST TABLE OUT")
    netlist = Netlist(argv[1])
    write(netlist, fault_nets(argv[2], argv[1]), argv[3])


if __name__ == "__main__":
    main(sys.argv)
