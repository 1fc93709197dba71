#!/usr/bin/env python3
"""Apply each drawn fault to a copy of the tree and run the test named in its row."""
import argparse
import concurrent.futures
import csv
import os
import pathlib
import re
import shutil
import subprocess
import signal
import sys
import threading
import time

COPIED = ["Makefile", "rtl", "dv", "tools", "include", "syn"]


def prepare(row, root):
    work = root / f"m{int(row['id']):02d}"
    if work.exists():
        shutil.rmtree(work)
    work.mkdir(parents=True)
    for name in COPIED:
        source = pathlib.Path(name)
        if source.is_dir():
            shutil.copytree(source, work / name)
        elif source.exists():
            shutil.copy2(source, work / name)
    target = work / row["file"]
    lines = target.read_text().splitlines(keepends=True)
    number = int(row["line"]) - 1
    if number >= len(lines) or row["old"] not in lines[number]:
        # A line that only moved is found again by its text, if that text is unique.
        found = [index for index, text in enumerate(lines) if row["old"] in text]
        if len(found) != 1:
            return work, "line gone"
        number = found[0]
    lines[number] = lines[number].replace(row["old"], row["new"], 1)
    target.write_text("".join(lines))
    return work, None


def run(row, root, seconds):
    # A row proved equivalent cannot be caught by any test, so its proof runs first.
    if row.get("proof", "").strip():
        outcome = prove(row, root)
        if outcome == "proved equivalent":
            return row, outcome
    work, problem = prepare(row, root)
    if problem:
        return row, problem
    log = work / "mutant.log"
    with log.open("w") as handle:
        # A caught fault only needs its first failing test, so the run stops there. The
        # row's make runs one job at a time on the slot that the row holds, without the -k
        # and the job server of CI's make, so it starts nothing after the first failure.
        # A recipe that runs several tests may go on, so the run is also ended as soon as
        # the log shows a failed test.
        environment = {name: value for name, value in os.environ.items()
                       if name not in ("MAKEFLAGS", "MFLAGS")}
        environment["KT_FIRST_FAIL"] = "1"
        # Top-level runs use the simulator build, which compiles in about an eighth of the time
        # of the coverage build that CI's own runs use. Its builds take one job, the slot
        # that the row holds.
        process = subprocess.Popen(["make", "-C", str(work), row["test"], "JOBS=1",
                                    "TOP_SIM=plain"],
                                   stdout=handle, stderr=subprocess.STDOUT, env=environment,
                                   start_new_session=True)
        waited = 0
        text = None
        while process.poll() is None:
            # The verdict is taken from the log as it stood here, since the runs that are
            # ended next report their own failures.
            seen = log.read_text()
            if failed_tests(seen) or waited >= seconds:
                text = seen
                os.killpg(process.pid, signal.SIGTERM)
                process.wait()
                break
            time.sleep(5)
            waited += 5
    if text is None:
        text = log.read_text()
    if not failed_tests(text) and waited >= seconds:
        return row, "timeout"
    if process.returncode == 0:
        return row, "survived"
    if "%Error" in text and "Exiting due to" in text:
        return row, "does not build"
    # A kill needs a test that ran and failed; a make error anywhere else proves nothing.
    if not failed_tests(text):
        return row, "no test failed"
    shutil.rmtree(work / "build", ignore_errors=True)
    return row, "killed"


def failed_tests(text):
    return [line for line in text.splitlines()
            if re.match(r"FAIL[: ]", line) and not line.rstrip().endswith("_build")]


def prove(row, root):
    """Run the row's equivalence proof on its own copy; only a passing proof counts."""
    proof = pathlib.Path(row["proof"])
    work = root / f"m{int(row['id']):02d}-proof"
    if work.exists():
        shutil.rmtree(work)
    shutil.copytree(proof.parent, work)
    with (work / "eqy.log").open("w") as handle:
        try:
            result = subprocess.run(["eqy", "-f", proof.name], cwd=work, stdout=handle,
                                    stderr=subprocess.STDOUT, timeout=300)
        except subprocess.TimeoutExpired:
            return "survived, proof timed out"
    return "proved equivalent" if result.returncode == 0 else "survived, proof failed"


class Slots:
    """Job slots of the make above: the one that its recipe holds, then tokens from its job
    server. A row holds one while it runs, so the rows stay within the -j of CI instead of
    adding one process per row."""

    def __init__(self):
        self.own = threading.Lock()
        found = re.search(r"--jobserver-auth=fifo:(\S+)", os.environ.get("MAKEFLAGS", ""))
        self.server = os.open(found.group(1), os.O_RDWR) if found else None

    def take(self):
        if self.own.acquire(blocking=False):
            return None
        if self.server is None:
            return b""
        return os.read(self.server, 1)

    def give(self, token):
        if token is None:
            self.own.release()
        elif token:
            os.write(self.server, token)


def run_in_slot(row, root, seconds, slots):
    token = slots.take()
    try:
        return run(row, root, seconds)
    finally:
        slots.give(token)


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--table", default="dv/mutants/mutants.tsv")
    parser.add_argument("--units", nargs="*", default=[])
    parser.add_argument("--ids", nargs="*", default=[], help="only these rows of the units")
    parser.add_argument("--jobs", type=int, default=4)
    parser.add_argument("--seconds", type=int, default=2400)
    parser.add_argument("--build", default="build")
    args = parser.parse_args()

    with open(args.table) as handle:
        rows = [row for row in csv.DictReader(handle, delimiter="\t")
                if row["unit"] in args.units and (not args.ids or row["id"] in args.ids)]
    if not rows:
        print("RESULT FAIL mutants (no rows for the enabled units)")
        return 1
    root = pathlib.Path(args.build) / "mutants"
    root.mkdir(parents=True, exist_ok=True)
    failures = 0
    slots = Slots()
    with concurrent.futures.ThreadPoolExecutor(max_workers=args.jobs) as pool:
        for row, outcome in pool.map(lambda r: run_in_slot(r, root, args.seconds, slots), rows):
            waived = row.get("waiver", "").strip()
            ok = outcome in ("killed", "proved equivalent") or (outcome == "survived" and waived)
            failures += 0 if ok else 1
            print(f"RESULT {'PASS' if ok else 'FAIL'} mutant-{row['id']} {row['unit']} "
                  f"{row['file']}:{row['line']} {outcome}")
    return 1 if failures else 0


if __name__ == "__main__":
    sys.exit(main())
