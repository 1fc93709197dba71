#!/usr/bin/env python3
import json
import re
import sys
from pathlib import Path

LAYOUT_MARGIN_PS = 150.0

# Notes of gatesyn on a clock: FLOW-040 gives cells, area and slack by the estimate of the
# layout and names the clocks that it misses, FLOW-042 says a clock was out of reach.
MISSED_NOTE = re.compile(r"\[FLOW-040\].*\bmissed\b")
OUT_OF_REACH_NOTE = re.compile(r"\[FLOW-042\]")
# SDC-002 is a constraint that failed or was dropped, SDC-003 registers that no clock reaches.
CONSTRAINT_WARNING = re.compile(r"\[SDC-00[23]\]")
NUMBER = r"(-?[0-9]+(?:\.[0-9]+)?)"


def read_lines(path, faults):
    if not path.is_file():
        faults.append(f"missing report {path.name}")
        return None
    return path.read_text().splitlines()


def check_record(folder, faults):
    path = folder / "run.json"
    if not path.is_file():
        faults.append("missing run record run.json")
        return
    try:
        record = json.loads(path.read_text())
    except json.JSONDecodeError:
        faults.append("run record run.json is not JSON")
        return
    if record.get("exit_code") != 0:
        faults.append(f"gatesyn ended with exit code {record.get('exit_code')}")


def check_log(folder, faults):
    lines = read_lines(folder / "synth.log", faults)
    if lines is None:
        return
    notes = [line for line in lines if "[FLOW-040]" in line]
    if not notes:
        faults.append("synth.log has no FLOW-040 note on the clocks")
    for line in lines:
        if MISSED_NOTE.search(line) or OUT_OF_REACH_NOTE.search(line):
            faults.append("clock not reached: " + line.strip())
        if CONSTRAINT_WARNING.search(line):
            faults.append("constraints: " + line.strip())


def check_results(folder, faults):
    lines = read_lines(folder / "results.txt", faults)
    if lines is None:
        return {}
    figures = {}
    for key, pattern in (("cells", r"cells ([0-9]+)"),
                         ("registers", r"registers ([0-9]+)"),
                         ("worst", r"worst slack " + NUMBER),
                         ("total", r"total negative slack " + NUMBER)):
        for line in lines:
            match = re.fullmatch(pattern, line.strip())
            if match:
                figures[key] = float(match.group(1))
                break
        else:
            faults.append(f"results.txt has no parsable line for {key}")
    if "worst" in figures and figures["worst"] < 0:
        faults.append(f"worst setup slack {figures['worst']:.0f} ps at the slow corner")
    if "total" in figures and figures["total"] < 0:
        faults.append(f"total negative slack {figures['total']:.0f} ps")
    return figures


def check_units(folder, faults):
    lines = read_lines(folder / "units.txt", faults)
    if lines is None:
        return []
    if not lines or not lines[0].startswith("unit"):
        faults.append("units.txt has no header line")
        return []
    columns = lines[0].split()
    clock_columns = columns[5:-1]
    units = []
    for line in lines[1:]:
        words = line.split()
        if len(words) != len(columns):
            faults.append(f"units.txt line not parsed: {line.strip()}")
            continue
        name = words[0]
        try:
            cells, flops, macros, failing = (int(words[2]), int(words[3]), int(words[4]),
                                             int(words[-1]))
            slacks = {clock: float(value) for clock, value in zip(clock_columns, words[5:-1])
                      if value != "-"}
        except ValueError:
            faults.append(f"units.txt line not parsed: {line.strip()}")
            continue
        units.append((name, cells, flops, macros, slacks, failing))
        if failing > 0:
            faults.append(f"{name}: {failing} failing endpoints")
    if not units:
        faults.append("units.txt has no unit")
    return units


def check_failing_lists(folder, faults):
    for name in ("units_failing_registers.txt", "units_failing.txt"):
        lines = read_lines(folder / name, faults)
        if lines:
            faults.append(f"{name} lists {len(lines)} lines of failing endpoints")


def check_clocks(folder, faults):
    lines = read_lines(folder / "clocks.txt", faults)
    if lines is None:
        return
    if not lines:
        faults.append("clocks.txt names no clock")
    for line in lines:
        words = line.split()
        if len(words) != 3 or not words[1].isdigit():
            faults.append(f"clocks.txt line not parsed: {line.strip()}")
            continue
        print(f"  {words[0]:<16s} {words[1]:>8s} timed register inputs, worst slack {words[2]} ps")
        if int(words[1]) == 0:
            faults.append(f"clock {words[0]} reaches no timed register")


def check_resets(folder, faults):
    lines = read_lines(folder / "resets.txt", faults)
    if lines is None:
        return
    resets = [line.split()[1] for line in lines if line.startswith("reset ")]
    if not resets:
        faults.append("resets.txt names no reset input")
    reset = None
    slacks = {}
    for line in lines:
        if line.startswith("reset "):
            reset = line.split()[1]
            continue
        match = re.match(r"Endpoint (\S+), slack " + NUMBER + r", from (\S+)", line)
        if match and reset is not None and reset not in slacks:
            slacks[reset] = (float(match.group(2)), match.group(1))
    for reset in resets:
        if reset not in slacks:
            faults.append(f"resets.txt has no timed path from {reset}")
            continue
        slack, endpoint = slacks[reset]
        print(f"  {reset:<16s} worst slack {slack:7.0f} ps at {endpoint}")


def check_crossings(folder, faults):
    lines = read_lines(folder / "crossings.txt", faults)
    if lines is None:
        return
    registers = [line for line in lines if line.startswith("registers ")]
    crossings = [line for line in lines if line.startswith("crossing ")]
    if not registers or not crossings:
        faults.append("crossings.txt has no register counts or no crossing sections")
        return
    for line in registers:
        print("  " + line)
    worst = {}
    pair = None
    for line in lines:
        if line.startswith("crossing "):
            pair = line.split(maxsplit=1)[1]
            continue
        match = re.match(r"Endpoint (\S+), slack " + NUMBER, line)
        if match and pair is not None:
            slack = float(match.group(2))
            worst[pair] = min(worst.get(pair, slack), slack)
            if slack < 0:
                faults.append(f"crossing {pair}: {line.strip()}")
    for pair in sorted(worst):
        print(f"  from {pair:<16s} worst slack {worst[pair]:7.0f} ps")


def main():
    folder = Path(sys.argv[1])
    faults = []
    check_record(folder, faults)
    check_log(folder, faults)
    figures = check_results(folder, faults)
    units = check_units(folder, faults)
    check_failing_lists(folder, faults)

    print("Clocks:")
    check_clocks(folder, faults)
    print("Crossings between clocks:")
    check_crossings(folder, faults)
    print("Reset inputs:")
    check_resets(folder, faults)

    print(f"Unit margins against the {LAYOUT_MARGIN_PS:.0f} ps kept for layout:")
    under = []
    for name, cells, flops, macros, slacks, failing in units:
        if not slacks:
            print(f"  {name:<18s} no timed endpoint")
            continue
        worst = min(slacks.values())
        margin = worst - LAYOUT_MARGIN_PS
        remark = "under the margin" if margin < 0 else ""
        if margin < 0:
            under.append(name)
        print(f"  {name:<18s} worst slack {worst:7.0f} ps  margin {margin:7.0f} ps  {remark}")
    if figures:
        macros = sum(unit[3] for unit in units)
        print(f"Cells {figures.get('cells', 0):.0f}, flops {figures.get('registers', 0):.0f}, "
              f"macros {macros}, worst slack {figures.get('worst', float('nan')):.0f} ps")
    if under:
        print("Under the margin (reported, not failed): " + ", ".join(under))

    for fault in faults:
        print("FAIL: synth: " + fault)
    return 1 if faults else 0


if __name__ == "__main__":
    sys.exit(main())
