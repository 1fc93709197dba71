#!/usr/bin/env python3
import argparse
import json
import re
import subprocess
import sys
import tempfile
from pathlib import Path


def read_filelist(path):
    files = []
    for line in Path(path).read_text().splitlines():
        line = re.sub(r"//.*$", "", line).strip()
        if line:
            files.append(line)
    return files


def elaborate(files, top, params):
    with tempfile.TemporaryDirectory() as folder:
        out = Path(folder) / "ast.json"
        command = ["slang", "-q", "--top", top, "--ast-json", str(out)]
        command += [f"-G{param}" for param in params] + files
        # An interface port left open at the top is an error here, but the tree is still written.
        subprocess.run(command, stdout=subprocess.DEVNULL, stderr=subprocess.DEVNULL)
        if not out.exists():
            sys.exit(f"no syntax tree for {top}")
        design = json.loads(out.read_text())["design"]
    for member in design["members"]:
        if member.get("kind") == "Instance" and member.get("name") == top:
            return member["body"]
    sys.exit(f"{top} not found")


def parse_value(text):
    match = re.fullmatch(r"(?:\d+'[sS]?([bdh]))?([0-9a-fA-F]+)", text)
    if not match:
        return None
    base = {"b": 2, "h": 16}.get(match.group(1), 10)
    return int(match.group(2), base)


def array_sizes(source, names, values):
    # The syntax tree leaves out the size of an interface array, so read it from the header.
    sizes = {}
    for name in names:
        match = re.search(r"\b" + name + r"\s*\[\s*(\w+)\s*\]", source)
        if match:
            size = match.group(1)
            sizes[name] = int(size) if size.isdigit() else values[size]
    return sizes


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--unit", required=True)
    parser.add_argument("--filelist", required=True)
    parser.add_argument("--source", required=True, help="file that holds the unit")
    parser.add_argument("--param", action="append", default=[], help="NAME=VALUE of the unit")
    parser.add_argument("--interface-param", action="append", default=[],
                        help="INTERFACE.NAME=VALUE")
    parser.add_argument("--name", required=True)
    parser.add_argument("-o", "--output", required=True)
    args = parser.parse_args()

    files = read_filelist(args.filelist)
    body = elaborate(files, args.unit, args.param)
    values = {m["name"]: parse_value(m["value"]) for m in body["members"]
              if m["kind"] == "Parameter"}

    ports = [m for m in body["members"] if m["kind"] in ("Port", "InterfacePort")]
    interfaces = {}
    for port in ports:
        if port["kind"] == "InterfacePort":
            interfaces.setdefault(port["interfaceDef"], set()).add(port["modport"])

    interface_params = {}
    for item in args.interface_param:
        key, value = item.split("=", 1)
        interface, name = key.split(".", 1)
        interface_params.setdefault(interface, []).append((name, value))

    def instance_params(interface):
        pairs = interface_params.get(interface, [])
        if not pairs:
            return ""
        return " #(" + ", ".join(f".{name}({value})" for name, value in pairs) + ")"

    # MEMBERS OF EACH INTERFACE
    probe_lines = ["module kt_flat_probe;"]
    for index, interface in enumerate(sorted(interfaces)):
        probe_lines.append(f"  {interface}{instance_params(interface)} u_{index} ();")
    probe_lines.append("endmodule")
    with tempfile.NamedTemporaryFile("w", suffix=".sv", delete=False) as probe:
        probe.write("\n".join(probe_lines) + "\n")
    probe_body = elaborate(files + [probe.name], "kt_flat_probe", []) if interfaces else {}
    Path(probe.name).unlink()

    members = {}
    for instance in probe_body.get("members", []):
        if instance.get("kind") != "Instance":
            continue
        interface = instance["body"]["name"]
        types = {}
        modports = {}
        for member in instance["body"]["members"]:
            if member["kind"] in ("Variable", "Net"):
                types[member["name"]] = re.sub(r"^\d+ ", "", member["type"])
            if member["kind"] == "Modport":
                modports[member["name"]] = [(p["name"], p["direction"]) for p in member["members"]
                                            if p["kind"] == "ModportPort"]
        members[interface] = (types, modports)

    source = Path(args.source).read_text()
    header = source[:source.index(");")]
    sizes = array_sizes(header, [p["name"] for p in ports if p["kind"] == "InterfacePort"],
                        values)

    # WRAPPER
    declarations = []
    body_lines = []
    connections = []
    direction_words = {"In": "input", "Out": "output"}

    def split_type(text):
        match = re.fullmatch(r"(logic|bit)((?:\[\d+:\d+\])*)", text)
        if match:
            return match.group(1), match.group(2)
        return text, ""

    for port in ports:
        name = port["name"]
        if port["kind"] == "Port":
            base, dims = split_type(re.sub(r"^\d+ ", "", port["type"]))
            declarations.append(f"{direction_words[port['direction']]} {base} {dims} {name}")
            connections.append((name, name))
            continue
        interface = port["interfaceDef"]
        types, modports = members[interface]
        count = sizes.get(name)
        if count is None:
            body_lines.append(f"  {interface}{instance_params(interface)} {name} ();")
            elements = [("", name)]
        else:
            body_lines.append(f"  {interface}{instance_params(interface)} {name} [{count}] ();")
            elements = [(f"_{index}", f"{name}[{index}]") for index in range(count)]
        for suffix, reference in elements:
            for member, direction in modports[port["modport"]]:
                flat = f"{name}{suffix}_{member}"
                base, dims = split_type(types[member])
                declarations.append(f"{direction_words[direction]} {base} {dims} {flat}")
                if direction == "In":
                    body_lines.append(f"  assign {reference}.{member} = {flat};")
                else:
                    body_lines.append(f"  assign {flat} = {reference}.{member};")
        connections.append((name, name))

    unit_params = [param.split("=", 1) for param in args.param]
    lines = [f"// Flat ports of {args.unit} for layout, written by syn/layout/flat_ports.py.",
             f"module {args.name} ("]
    lines += [f"    {text}," for text in declarations[:-1]] + [f"    {declarations[-1]}", ");"]
    lines += ["", "  // INTERFACES"] + body_lines + ["", "  // UNIT"]
    if unit_params:
        lines.append(f"  {args.unit} #(")
        lines += [f"      .{n}({v})," for n, v in unit_params[:-1]]
        lines.append(f"      .{unit_params[-1][0]}({unit_params[-1][1]})")
        lines.append("  ) u_unit (")
    else:
        lines.append(f"  {args.unit} u_unit (")
    lines += [f"      .{port}({signal})," for port, signal in connections[:-1]]
    lines += [f"      .{connections[-1][0]}({connections[-1][1]})", "  );", "", "endmodule"]
    Path(args.output).write_text("\n".join(lines) + "\n")


if __name__ == "__main__":
    main()
