#!/usr/bin/env python3
# Mutant runner

import argparse
import csv
import os
import shutil
import subprocess
import sys
from concurrent.futures import ThreadPoolExecutor
from pathlib import Path

ROOT = Path(__file__).resolve().parents[2]
TABLE = Path(__file__).with_name("table.csv")
WAIVED = Path(__file__).with_name("waived.csv")
PROOFS = Path(__file__).with_name("eqy")
WORK = Path(os.environ.get("COA_BUILD", ROOT / "build")) / "mutants"


def apply(row, copy):
    """Write the mutated line into the copy, or return None if the row no longer fits the source."""
    path = copy / row["file"]
    lines = path.read_text().splitlines(keepends=True)
    index = int(row["line"]) - 1
    if index >= len(lines) or lines[index].strip() != row["old"]:
        # Follow a moved line whose old text stands exactly once
        matches = [i for i, line in enumerate(lines) if line.strip() == row["old"]]
        if len(matches) != 1:
            return None
        index = matches[0]
    indent = lines[index][: len(lines[index]) - len(lines[index].lstrip())]
    lines[index] = indent + row["new"] + "\n"
    path.write_text("".join(lines))
    return path


def run_one(row, timeout):
    """Build and run the row's test on a mutated copy; returns the verdict."""
    copy = WORK / row["id"]
    shutil.rmtree(copy, ignore_errors=True)
    copy.mkdir(parents=True)
    shutil.copytree(ROOT / "rtl", copy / "rtl")
    if apply(row, copy) is None:
        return row, "stale", "line no longer matches"
    # Build without coverage and stop each simulation at its first failing test, which is the kill
    env = dict(os.environ, COA_RTL=str(copy / "rtl"), COA_BUILD=str(copy / "build"), COA_COVERAGE="0",
               COCOTB_MAX_FAILURES="1")
    tests = row["test"].split()
    try:
        result = subprocess.run([sys.executable, "-m", "pytest", "-x", "-q", *tests], cwd=ROOT, env=env,
                                capture_output=True, text=True, timeout=timeout)
    except subprocess.TimeoutExpired:
        return row, "timeout", "wall-clock time-out (not a kill)"
    output = result.stdout + result.stderr
    if result.returncode == 0:
        # Rerun the equivalence proof of a survivor that has one
        if (PROOFS / f"{row['id']}.eqy").exists():
            from prove_equivalent import prove

            if prove(row, timeout):
                return row, "equivalent", "proved by eqy"
        return row, "survived", ""
    if "%Error" in output and "Exiting due to" in output:
        return row, "build-error", "did not build (not a kill)"
    last = [line for line in output.splitlines() if line.strip()][-1:]
    return row, "killed", last[0] if last else ""


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--jobs", type=int, default=max(1, (os.cpu_count() or 2) - 1))
    parser.add_argument("--timeout", type=int, default=900)
    parser.add_argument("--only", nargs="*", help="mutant ids")
    args = parser.parse_args()

    rows = list(csv.DictReader(TABLE.open()))
    if args.only:
        rows = [r for r in rows if r["id"] in args.only]
    waived = {r["id"]: r["reason"] for r in csv.DictReader(WAIVED.open())} if WAIVED.exists() else {}
    print(f"mutants: {len(rows)} deliberate test bugs, {args.jobs} at a time")
    failures = 0
    with ThreadPoolExecutor(max_workers=args.jobs) as pool:
        for row, verdict, note in pool.map(lambda r: run_one(r, args.timeout), rows):
            ok = verdict in ("killed", "equivalent") or (verdict == "survived" and row["id"] in waived)
            failures += 0 if ok else 1
            mark = "waived" if verdict == "survived" and row["id"] in waived else verdict
            print(f"mutants: {row['id']} {row['file']}:{row['line']} {mark} {note}", flush=True)
    killed = len(rows) - failures
    print(f"mutants: {killed} passed, {failures} failed")
    return 1 if failures else 0


if __name__ == "__main__":
    sys.exit(main())
