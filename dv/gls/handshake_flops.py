#!/usr/bin/env python3
"""Write the start values of the FIFO handshake flops for the gate-level reset check."""

import argparse
import random
import re
import sys

# Registers of kt_async_fifo that no reset sets, with the flops each gives. A four-state
# simulation never resolves them, so the testbench forces each cell's data for its first
# clock edge to a value taken from the seed. Every other flop stays unknown until its reset.
FIFO_REGISTERS = {
    "wr_req_q": 1,
    "rd_req_q": 1,
    "wr_ack_q": 1,
    "rd_ack_q": 1,
}
FIFO_SYNCHRONIZERS = ("wr_handshake_sync", "rd_handshake_sync")
# Reset flops that every FIFO has, to count the FIFOs of the netlist independently
FIFO_MARKERS = ("wr_hold_q", "rd_up_q")
FLOP_CELLS = re.compile(r"^DFFHQNx[123]_ASAP7_75t_R$")
MODULE = re.compile(r"^\s*module\s+(\S+)\s*\(")
INSTANCE = re.compile(r"^\s*(\S+)\s+(\\\S+|[A-Za-z_][\w$]*)\s*\($")


def check_rtl(path):
    """Each listed register must exist in the RTL with no reset, so a change fails here."""
    text = open(path).read()
    blocks = re.findall(r"^  always_ff .*?^  end$", text, re.S | re.M)
    for name in FIFO_REGISTERS:
        writers = [block for block in blocks if re.search(r"\b%s\s*<=" % name, block)]
        if len(writers) != 1:
            sys.exit("%s: register %s is not written by exactly one block" % (path, name))
        if "rst_n" in writers[0]:
            sys.exit("%s: register %s is reset" % (path, name))
    widths = {}
    for name in FIFO_SYNCHRONIZERS:
        match = re.search(
            r"kt_sync\s*#\(\s*\.WIDTH\((\d+)\)\s*\)\s*%s\s*\(.*?\.rst_n\(1'b1\)" % name, text, re.S)
        if not match:
            sys.exit("%s: synchronizer %s without reset not found" % (path, name))
        widths[name] = int(match.group(1))
    return widths


def read_netlist(path):
    """Modules with their instances: name -> list of (cell or module, instance, clock net)."""
    modules = {}
    current = None
    pending = None
    for line in open(path):
        match = MODULE.match(line)
        if match:
            current = match.group(1)
            modules[current] = []
            continue
        if current is None:
            continue
        match = INSTANCE.match(line)
        if match and match.group(1) not in ("module", "input", "output", "wire", "assign"):
            pending = [match.group(1), match.group(2), None]
            modules[current].append(pending)
            continue
        if pending is not None:
            clock = re.match(r"^\s*\.CLK\((.*)\),?$", line)
            if clock:
                pending[2] = clock.group(1).strip()
            if line.strip() == ");":
                pending = None
    return modules


def handshake_flops(modules, top, top_instance, widths):
    """Hierarchical paths of the flops, with the FIFO each belongs to."""
    names = [re.escape(name) for name in FIFO_REGISTERS]
    pattern = re.compile(r"^\\(\S+)\.(%s)\$_DFF\w*_$" % "|".join(names))
    sync = re.compile(r"^\\(\S+)\.(%s)\.stage_q\[(\d+)\]\$_DFF\w*_$" % "|".join(FIFO_SYNCHRONIZERS))
    marker = re.compile(r"^\\(\S+)\.(%s)\$_\w*DFF\w*_$" % "|".join(FIFO_MARKERS))
    flops = []
    marked = set()

    def walk(module, path):
        for cell, instance, clock in modules[module]:
            if cell in modules:
                walk(cell, path + [instance])
                continue
            found = marker.match(instance)
            if found:
                marked.add(".".join(part.strip("\\") for part in path) + "." + found.group(1))
            match = pattern.match(instance) or sync.match(instance)
            if not match:
                continue
            if not FLOP_CELLS.match(cell):
                sys.exit("%s: unexpected cell %s" % (instance, cell))
            fifo = ".".join(part.strip("\\") for part in path) + "." + match.group(1)
            flops.append((fifo, path + [instance]))

    walk(top, [top_instance])
    fifos = {}
    for fifo, _ in flops:
        fifos[fifo] = fifos.get(fifo, 0) + 1
    expected = sum(FIFO_REGISTERS.values()) + sum(2 * width for width in widths.values())
    for fifo in sorted(marked | set(fifos)):
        if fifos.get(fifo, 0) != expected:
            sys.exit("%s: %d handshake flops in the netlist, %d expected" %
                     (fifo, fifos.get(fifo, 0), expected))
    return flops, sorted(fifos)


def reference(path):
    parts = []
    for part in path:
        parts.append(part + " " if part.startswith("\\") else part)
    return ".".join(parts)


def main():
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    parser.add_argument("--netlist", required=True)
    parser.add_argument("--fifo-source", required=True)
    parser.add_argument("--top", default="kt_switch")
    parser.add_argument("--top-instance", default="u_switch")
    parser.add_argument("--seeds", type=int, default=8)
    parser.add_argument("-o", "--output", required=True)
    args = parser.parse_args()

    if args.seeds < 2 or args.seeds % 2:
        sys.exit("the seeds come in complementary pairs, so their count must be even")
    widths = check_rtl(args.fifo_source)
    modules = read_netlist(args.netlist)
    if args.top not in modules:
        sys.exit("%s: module %s not found" % (args.netlist, args.top))
    flops, fifos = handshake_flops(modules, args.top, args.top_instance, widths)
    if not fifos:
        sys.exit("%s: no FIFO found" % args.netlist)

    # Seeds in pairs, the second the complement of the first, so every flop starts at 0 and
    # at 1. Seed 1 starts every flop at 0, seed 2 at 1, the others at random.
    draw = random.Random(1)
    starts = []
    for pair in range(args.seeds // 2):
        if pair == 0:
            bits = [0] * len(flops)
        else:
            bits = [draw.randint(0, 1) for _ in flops]
        starts.append(bits)
        starts.append([1 - bit for bit in bits])

    with open(args.output, "w") as out:
        out.write("// Written by dv/gls/handshake_flops.py from %s\n" % args.netlist)
        out.write("localparam int unsigned HANDSHAKE_FLOPS = %d;\n" % len(flops))
        out.write("localparam int unsigned HANDSHAKE_FIFOS = %d;\n" % len(fifos))
        out.write("localparam int unsigned START_SEEDS = %d;\n" % args.seeds)
        out.write("localparam logic [HANDSHAKE_FLOPS-1:0] STARTS[START_SEEDS] = '{\n")
        rows = []
        for bits in starts:
            value = "".join(str(bit) for bit in reversed(bits))
            rows.append("    %d'b%s" % (len(flops), value))
        out.write(",\n".join(rows) + "\n};\n\n")
        out.write("logic [HANDSHAKE_FLOPS-1:0] start_bits;\n\n")
        out.write("// The cell holds the inverse of its data pin, so the data is forced to the\n")
        out.write("// inverse of the start value, for the first rising edge of the cell's clock.\n")
        out.write("task automatic start_handshake_flops();\n")
        out.write("  fork\n")
        for index, (_, path) in enumerate(flops):
            cell = reference(path)
            out.write("    begin\n")
            out.write("      force %s.int_fwire_d = !start_bits[%d];\n" % (cell, index))
            out.write("      @(posedge %s.CLK);\n" % cell)
            out.write("      #0.1;\n")
            out.write("      release %s.int_fwire_d;\n" % cell)
            out.write("    end\n")
        out.write("  join\n")
        out.write("endtask\n")
    print("%d handshake flops in %d FIFOs, %d start values each" %
          (len(flops), len(fifos), args.seeds))


if __name__ == "__main__":
    main()
