#!/usr/bin/env python3
# Coverage merge and threshold check

import argparse
import os
import re
import subprocess
import sys
from collections import defaultdict
from pathlib import Path

ROOT = Path(__file__).resolve().parents[2]
EXCLUSIONS = Path(__file__).with_name("exclusions.txt")
BUILDS = ("large", "small")
THRESHOLD = 90.0
GATE_PREFIXES = ("rtl/coa_risk_", "dv/checkers/coa_risk_")
KEY_FIELD = re.compile(r"\x01([^\x02]+)\x02([^\x01]*)")


def read_exclusions():
    """Return {(file, line)} from the exclusion list, where every entry needs a reason."""
    excluded = set()
    for number, text in enumerate(EXCLUSIONS.read_text().splitlines(), 1):
        text = text.strip()
        if not text or text.startswith("#"):
            continue
        match = re.fullmatch(r"(rtl/\S+\.v)\s+(\d+)(?:-(\d+))?\s+(\S.*)", text)
        if not match:
            sys.exit(f"coverage: {EXCLUSIONS.name} line {number} is not 'file line[-line] reason'")
        path, first, last = match.group(1), int(match.group(2)), int(match.group(3) or match.group(2))
        if not (ROOT / path).exists():
            sys.exit(f"coverage: {EXCLUSIONS.name} line {number} names a missing file {path}")
        excluded.update((path, line) for line in range(first, last + 1))
    return excluded


def normalize(files, excluded, output):
    """Write the points of rtl/ and the checkers' cover points of every run, keyed by source only.

    Verilator names each point after its module with the parameters mangled in (coa_rtx__S2_R12).
    The module suffix and the instance path are dropped, because a unit testbench and the top level
    would otherwise count one line twice.
    """
    counts = defaultdict(int)
    for path in files:
        for text in path.read_text(errors="surrogateescape").splitlines():
            if not text.startswith("C '"):
                continue
            key, count = text[3:].rsplit("' ", 1)
            fields = dict(KEY_FIELD.findall(key))
            source = Path(fields["f"])
            try:
                relative = source.resolve().relative_to(ROOT).as_posix()
            except ValueError:
                continue
            kind = fields.get("t")
            if relative.startswith("rtl/") and kind in ("line", "branch"):
                if (relative, int(fields["l"])) in excluded:
                    continue
            elif not (relative.startswith("dv/checkers/") and kind == "user"):
                continue
            fields["f"] = relative
            fields["page"] = fields["page"].split("__")[0]
            fields.pop("h", None)
            counts["".join(f"\x01{k}\x02{v}" for k, v in fields.items())] += int(count)
    if output is None:
        return counts
    with output.open("w", errors="surrogateescape") as out:
        out.write("# SystemC::Coverage-3\n")
        for key, count in sorted(counts.items()):
            out.write(f"C '{key}' {count}\n")
    return counts


def summary(path, kinds=("line", "branch", "user")):
    """Run verilator_coverage on merged data and return {kind: (hit, total)}."""
    result = subprocess.run(["verilator_coverage", "--report", "summary", str(path)],
                            capture_output=True, text=True, cwd=ROOT)
    if result.returncode != 0:
        sys.exit(f"coverage: verilator_coverage failed: {result.stderr.strip()}")
    figures = {}
    for text in result.stdout.splitlines():
        match = re.fullmatch(r"\s*(\w+)\s*:\s*[\d.]+%\s*\(\s*(\d+)/\s*(\d+)\)", text)
        if match:
            figures[match.group(1)] = (int(match.group(2)), int(match.group(3)))
        elif text.strip() and text.strip() != "Coverage Summary:":
            sys.exit(f"coverage: unparsed summary line: {text}")
    for kind in kinds:
        if kind not in figures:
            sys.exit(f"coverage: the summary has no {kind} figure")
    return figures


def per_file(counts, kind):
    """Return {file: (hit, total)} for one point type."""
    files = defaultdict(lambda: [0, 0])
    for key, count in counts.items():
        fields = dict(KEY_FIELD.findall(key))
        if fields.get("t") == kind:
            files[fields["f"]][1] += 1
            files[fields["f"]][0] += count > 0
    return files


def list_hits(data):
    """Print every cover point with the runs that hit it."""
    hits = defaultdict(set)
    for path in sorted(data.glob("*/*.dat")):
        for key, count in normalize([path], set(), None).items():
            fields = dict(KEY_FIELD.findall(key))
            if fields.get("t") == "user":
                name = f"{fields['f']}:{fields['l']} {fields.get('o', '')}"
                hits[name].update([f"{path.parent.name}/{path.stem}"] if count else [])
    for name in sorted(hits):
        print(f"{name}: {', '.join(sorted(hits[name])) or 'never hit'}")


def block_of(name):
    """Name the block a source file belongs to."""
    return "risk gate" if name.startswith(GATE_PREFIXES) else "engine"


def split_blocks(counts):
    """Split merged points into the engine's and the risk gate's."""
    blocks = {"engine": {}, "risk gate": {}}
    for key, count in counts.items():
        fields = dict(KEY_FIELD.findall(key))
        blocks[block_of(fields["f"])][key] = count
    return blocks


def write_counts(counts, output):
    """Write points in Verilator's coverage format."""
    with output.open("w", errors="surrogateescape") as out:
        out.write("# SystemC::Coverage-3\n")
        for key, count in sorted(counts.items()):
            out.write(f"C '{key}' {count}\n")


def check_block(build, block, counts, figures):
    """Print one block's figures and return its shortfalls."""
    failures = []
    if not counts:
        return [f"{build} {block}: no coverage points"]
    for kind in ("line", "branch"):
        for name, (hit, total) in sorted(per_file(counts, kind).items()):
            if name.startswith("rtl/") and hit < total * THRESHOLD / 100:
                print(f"coverage:   {name} {kind} {hit}/{total}")

    for kind in ("line", "branch"):
        hit, total = figures[kind]
        percent = 100.0 * hit / total if total else 0.0
        verdict = "ok" if percent >= THRESHOLD else "below 90%"
        print(f"coverage: {build} {block} {kind} {hit}/{total} = {percent:.1f}% {verdict}")
        if percent < THRESHOLD:
            failures.append(f"{build} {block} {kind} {percent:.1f}%")

    # Every cover property of the checkers must be hit
    missed = []
    for key, count in counts.items():
        fields = dict(KEY_FIELD.findall(key))
        if fields.get("t") == "user" and count == 0:
            missed.append(f"{fields['f']}:{fields['l']} {fields.get('o', '')}")
    hit, total = figures.get("user", (0, 0))
    print(f"coverage: {build} {block} cover points {hit}/{total} hit")
    for name in sorted(missed):
        print(f"coverage:   missed {name}")
        failures.append(f"{build} {block} cover point {name}")
    return failures


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--build-dir", default=os.environ.get("COA_BUILD", str(ROOT / "build")))
    parser.add_argument("--hits", action="store_true", help="list the runs that hit each cover point")
    args = parser.parse_args()
    data = Path(args.build_dir) / "coverage"
    excluded = read_exclusions()
    if args.hits:
        list_hits(data)
        return 0
    failures = []

    for build in BUILDS:
        files = sorted((data / build).glob("*.dat")) + sorted((data / "common").glob("*.dat"))
        if not list((data / build).glob("*.dat")):
            sys.exit(f"coverage: no coverage data for the {build} build in {data / build}; run make test first")
        print(f"coverage: {build} build, {len(files)} runs")
        merged = data / f"{build}.dat"
        counts = normalize(files, excluded, merged)
        for block, block_counts in split_blocks(counts).items():
            block_file = data / f"{build}_{block.replace(' ', '_')}.dat"
            write_counts(block_counts, block_file)
            has_user = any("\x01t\x02user" in key for key in block_counts)
            kinds = ("line", "branch", "user") if has_user else ("line", "branch")
            failures += check_block(build, block, block_counts, summary(block_file, kinds) if block_counts else {})

        # Annotate the sources to show the unhit lines
        subprocess.run(["verilator_coverage", "--annotate", str(data / f"annotate_{build}"), str(merged)],
                       capture_output=True, cwd=ROOT, check=True)

    if failures:
        print(f"coverage: {len(failures)} failed: " + ", ".join(failures))
        return 1
    print("coverage: every figure at or above 90% and every cover point hit, for both blocks")
    return 0


if __name__ == "__main__":
    sys.exit(main())
