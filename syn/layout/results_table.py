#!/usr/bin/env python3
"""Print the results tables of doc/layout.rst from the figures of finished layouts."""
import argparse
import sys
from pathlib import Path

from check_layout import read_figures

CROSSINGS = ("pointer", "storage", "mark", "steps", "gate")


def number(text):
    if text is None or text == "none":
        return "none"
    return f"{round(float(text)):,}"


def slack(slacks, *key):
    figure = slacks.get(key)
    return figure[0] if figure else None


def equivalence(folder):
    result = folder / "eq" / "result"
    if not result.exists():
        return "not run"
    exits = [line.split()[-1] for line in result.read_text().splitlines() if line.strip()]
    if exits and all(code == "0" for code in exits):
        return "proved" if len(exits) == 1 else f"proved, {len(exits)} proofs"
    return "not proved (exit " + ", ".join(code for code in exits if code != "0") + ")"


def row(cells):
    lines = [f"   * - {cells[0]}"]
    lines += [f"     - {cell}" for cell in cells[1:]]
    return "\n".join(lines)


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("pnr_dir", type=Path)
    parser.add_argument("layouts", nargs="+")
    args = parser.parse_args()

    summary = []
    crossings = []
    for layout in args.layouts:
        folder = args.pnr_dir / layout
        figures = folder / "figures.txt"
        commit = (folder / "src" / "commit").read_text().strip()[:7]
        if not figures.exists() or not figures.read_text().strip():
            summary.append(row([f"``{layout}``", commit] + ["none"] * 5 +
                               ["no, routing did not finish", equivalence(folder), "none"]))
            continue
        slacks, counts, faults = read_figures(figures)
        if faults:
            sys.exit(f"{figures}: " + "; ".join(faults))
        routed = counts.get("drc") == "0" and counts.get("unrouted") == "0"
        summary.append(row([
            f"``{layout}``", commit, number(counts.get("cells")), counts.get("macros", "none"),
            counts.get("utilization", "none"),
            number(slack(slacks, "setup", "WC", "all")), number(slack(slacks, "hold", "BC", "all")),
            "yes" if routed else f"no: {counts.get('drc')} DRC, {counts.get('unrouted')} unrouted",
            equivalence(folder), counts.get("minutes", "none")]))
        if ("pointer", "WC", "") in slacks:
            crossings.append(row([f"``{layout}``"] + [
                f"{number(slack(slacks, kind, 'WC', ''))} / {number(slack(slacks, kind, 'BC', ''))}"
                for kind in CROSSINGS]))

    print(".. list-table:: Layouts, slack in ps\n   :header-rows: 1\n")
    print(row(["Layout", "Commit", "Cells", "Macros", "Utilization (%)", "Setup, slow corner",
               "Hold, fast corner", "Routed without DRC", "Equivalence", "Minutes"]))
    print("\n".join(summary))
    print("\n.. list-table:: Crossing bounds and clock gates of the MAC Merge layouts, "
          "slack in ps at the slow / fast corner\n   :header-rows: 1\n")
    print(row(["Layout", "Gray pointers", "FIFO storage", "``mark``, ``mark_steps``", "``steps``",
               "Through the latch to the gate"]))
    print("\n".join(crossings))


if __name__ == "__main__":
    main()
