#!/usr/bin/env python3
import argparse
import sys
from pathlib import Path

CORNERS = ("WC", "BC")
BOUNDS = {
    "pointer": "Gray pointer bound",
    "storage": "FIFO storage bound",
    "mark": "mark bound",
    "steps": "step count bound",
}
LATCHES = {
    "latch": "setup at a clock gate's latch",
    "gate": "setup through a clock gate's latch",
}


def read_figures(path):
    slacks = {}
    counts = {}
    faults = []
    for line in Path(path).read_text().splitlines():
        words = line.split()
        if not words:
            continue
        kind = words[0]
        if kind in ("setup", "hold") and len(words) >= 4:
            slacks[(kind, words[1], words[2])] = words[3:]
        elif (kind in BOUNDS or kind in LATCHES) and len(words) >= 3:
            slacks[(kind, words[1], "")] = words[2:]
        elif kind in ("cells", "macros", "area", "utilization", "unrouted", "wiring_faults", "drc",
                      "unconstrained", "minutes", "equivalence") and len(words) >= 2:
            counts[kind] = words[-1]
        else:
            faults.append(f"unparsed line: {line}")
    return slacks, counts, faults


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("figures")
    parser.add_argument("--clocks", nargs="+", required=True)
    args = parser.parse_args()

    slacks, counts, faults = read_figures(args.figures)

    # TIMING
    for corner in CORNERS:
        for clock in args.clocks:
            for check in ("setup", "hold"):
                figure = slacks.get((check, corner, clock))
                if figure is None or figure[0] == "none":
                    faults.append(f"no {check} figure for {clock} at {corner}")
                elif float(figure[0]) < 0:
                    faults.append(f"{check} misses at {corner} on {clock}: {figure[0]} ps "
                                  f"from {figure[1]} to {figure[2]}")
        for check in ("setup", "hold"):
            figure = slacks.get((check, corner, "all"))
            if figure is None or figure[0] == "none":
                faults.append(f"no {check} figure at {corner}")
            elif float(figure[0]) < 0:
                faults.append(f"{check} misses at {corner}: {figure[0]} ps "
                              f"from {figure[1]} to {figure[2]}")
        for kind, title in LATCHES.items():
            figure = slacks.get((kind, corner, ""))
            if figure is None:
                continue
            if figure[0] == "none":
                faults.append(f"no {title} figure at {corner}")
            elif float(figure[0]) < 0:
                faults.append(f"{title} misses at {corner}: {figure[0]} ps "
                              f"from {figure[1]} to {figure[2]}")
        if len(args.clocks) > 1:
            for kind, title in BOUNDS.items():
                figure = slacks.get((kind, corner, ""))
                if figure is None or figure[0] == "none":
                    faults.append(f"no {title} at {corner}")
                elif float(figure[0]) < 0:
                    faults.append(f"{title} misses at {corner}: {figure[0]} ps "
                                  f"from {figure[1]} to {figure[2]}")

    # ROUTING
    for kind in ("unrouted", "wiring_faults", "drc"):
        value = counts.get(kind)
        if value is None or not value.isdigit():
            faults.append(f"no {kind} count")
        elif int(value) != 0:
            faults.append(f"{kind}: {value}")
    for kind in ("cells", "area", "utilization", "minutes"):
        if kind not in counts:
            faults.append(f"no {kind} figure")
    if counts.get("unconstrained", "0") != "0":
        print(f"note: {counts['unconstrained']} endpoints without a timing constraint")

    for fault in faults:
        print(f"FAIL: {fault}")
    if faults:
        sys.exit(1)
    print(f"PASS: {args.figures}")


if __name__ == "__main__":
    main()
