#!/usr/bin/env python3
# Mutant line draw

import csv
import hashlib
import re
import subprocess
import sys
from pathlib import Path

ROOT = Path(__file__).resolve().parents[2]
TABLE = Path(__file__).with_name("table.csv")
SEED = "coari-toe-mutants"
TOTAL = 30
FIELDS = ["id", "unit", "file", "line", "class", "old", "new", "test"]

# Units, their files and the test that should catch a fault in them
UNITS = {
    "session_table": (["coa_session_table.v"], "dv/units/session_table"),
    "template_store": (["coa_template_store*.v"], "dv/units/template_store"),
    "launch": (["coa_launch*.v", "coa_csum.v"], "dv/units/launch"),
    "rtx": (["coa_rtx*.v"], "dv/units/rtx"),
    "tx_arbiter": (["coa_tx_*.v"], "dv/units/tx_arbiter"),
    "rx_parser": (["coa_rx_*.v"], "dv/units/rx_parser"),
    "ctrl": (["coa_ctrl*.v"], "dv/units/ctrl"),
    "primitives": (["coa_ram_*.v", "coa_fifo.v"], "dv/units/ram dv/units/fifo"),
    "timer_wheel": (["coa_timer_*.v"], "dv/units/timer_wheel"),
}

# Units of the risk gate, drawn as a block of its own with its own 30 rows
GATE_UNITS = {
    "risk_track": (["coa_risk_track*.v"],
                   "dv/units/risk_track/test_risk_track.py::test_risk_track_runner[small]"),
    "risk_fields_check": (["coa_risk_fields.v", "coa_risk_check*.v"],
                          "dv/units/risk_check/test_risk_check.py::test_risk_check_runner[small]"),
    "risk_exposure": (["coa_risk_exposure.v"],
                      "dv/units/risk_store/test_risk_exposure.py::test_risk_exposure_runner[small]"),
    "risk_rate": (["coa_risk_rate.v"], "dv/units/risk_store/test_risk_rate.py::test_risk_rate_runner[small]"),
    "risk_tables": (["coa_risk_tables.v"],
                    "dv/units/risk_store/test_risk_tables.py::test_risk_tables_runner[small]"),
    "risk_regs": (["coa_risk_regs*.v"], "dv/units/risk_regs/test_risk_regs.py::test_risk_regs_runner[small]"),
}

# Blocks: the id prefix of their rows and their units
BLOCKS = {"M": UNITS, "G": GATE_UNITS}

# Fault operators, tried in this fixed order from a position chosen by the draw
OPERATORS = [
    (r"==", "!="),
    (r"!=", "=="),
    (r"&&", "||"),
    (r"\|\|", "&&"),
    (r" & ", " | "),
    (r" \| ", " & "),
    (r">=", ">"),
    (r"(?<![<>=!-])>(?![=>])", ">="),
    (r"1'b1", "1'b0"),
    (r"1'b0", "1'b1"),
    (r" \+ ", " - "),
    (r" - ", " + "),
    (r"!(?!=)", ""),
    (r"~", ""),
]

CONTROL = re.compile(r"\b(if|case|else)\b|_valid|_ready|state|_en\b|_en_|grant|busy|pending")
SKIP = re.compile(r"^\s*(//|/\*|\*|`|module\b|endmodule|input\b|output\b|inout\b|wire\b|reg\b|"
                  r"localparam\b|parameter\b|integer\b|genvar\b|function\b|endfunction|begin\s*$|end\b)")


def random_bytes():
    """A fixed byte stream for shuf --random-source, derived from the seed."""
    out = bytearray()
    block = SEED.encode()
    while len(out) < 1 << 16:
        block = hashlib.sha256(block).digest()
        out += block
    path = ROOT / "build" / "mutants" / "random.bin"
    path.parent.mkdir(parents=True, exist_ok=True)
    path.write_bytes(bytes(out))
    return path


def candidates(files):
    """Lines with at least one operator site, split into control and datapath."""
    rows = {"control": [], "datapath": []}
    for path in files:
        for number, text in enumerate(path.read_text().splitlines(), 1):
            code = text.split("//")[0]
            if not code.strip() or SKIP.match(code):
                continue
            if not any(re.search(pattern, code) for pattern, _ in OPERATORS):
                continue
            kind = "control" if CONTROL.search(code) else "datapath"
            rows[kind].append(f"{path.relative_to(ROOT)}:{number}")
    return rows


def shuffled(lines, source, tag):
    """Order lines with shuf and the fixed random source."""
    if not lines:
        return []
    result = subprocess.run(["shuf", f"--random-source={source}"], input="\n".join(sorted(lines)) + "\n",
                            capture_output=True, text=True, check=True)
    return result.stdout.split()


def mutate(text, key):
    """Apply the first operator that fits, starting at a position chosen by key."""
    start = int(hashlib.sha256(key.encode()).hexdigest(), 16) % len(OPERATORS)
    code, comment = (text.split("//", 1) + [None])[:2]
    for step in range(len(OPERATORS)):
        pattern, replacement = OPERATORS[(start + step) % len(OPERATORS)]
        if re.search(pattern, code):
            new_code = re.sub(pattern, replacement, code, count=1)
            return new_code + ("//" + comment if comment is not None else "")
    return None


def draw_block(prefix, units, rows, source):
    """Add the rows of every unit of one block that has RTL and no rows yet."""
    block_rows = [row for row in rows if row["id"].startswith(prefix)]
    drawn_units = {row["unit"] for row in block_rows}
    unit_files = {}
    for unit, (patterns, _) in units.items():
        files = sorted({p for pattern in patterns for p in (ROOT / "rtl").glob(pattern)})
        if files:
            unit_files[unit] = files
    lines = {u: sum(len(f.read_text().splitlines()) for f in fs) for u, fs in unit_files.items()}
    # Count the timer wheel at its expected share until its RTL lands
    expected_total = sum(lines.values()) + (0 if prefix != "M" or "timer_wheel" in lines else 700)
    # Number after the highest id, because removed rows leave gaps
    next_id = max((int(row["id"][1:]) for row in block_rows), default=0) + 1
    for unit, files in unit_files.items():
        if unit in drawn_units:
            continue
        share = max(1, round(TOTAL * lines[unit] / expected_total))
        # The last unit to land takes the rows that bring the block to its total
        if all(u in drawn_units or u == unit for u in units):
            share = max(share, TOTAL - len(block_rows))
        pool = candidates(files)
        picks = []
        # Give an odd share's extra row to the class behind, to keep the block half control
        control_rows = sum(1 for row in block_rows if row["class"] == "control")
        extra_to_control = control_rows <= len(block_rows) - control_rows
        control_count = share // 2 + (share % 2 if extra_to_control else 0)
        for kind, count in (("control", control_count), ("datapath", share - control_count)):
            for location in shuffled(pool[kind], source, unit + kind):
                if count == 0:
                    break
                file_name, number = location.rsplit(":", 1)
                old = (ROOT / file_name).read_text().splitlines()[int(number) - 1]
                new = mutate(old, location)
                if new is None or new == old:
                    continue
                picks.append((kind, file_name, number, old, new))
                count -= 1
        for kind, file_name, number, old, new in picks:
            row = {"id": f"{prefix}{next_id:02d}", "unit": unit, "file": file_name, "line": number,
                   "class": kind, "old": old.strip(), "new": new.strip(), "test": units[unit][1]}
            rows.append(row)
            block_rows.append(row)
            drawn_units.add(unit)
            next_id += 1
        print(f"draw: {unit}: {len(picks)} rows from {lines[unit]} lines")

    # Refill a drawn block whose rows fell below its total because lines they stood on were rewritten
    if any(u not in drawn_units for u in unit_files):
        return
    taken = {(row["file"], row["line"]) for row in rows}
    while len(block_rows) < TOTAL:
        # Take the unit furthest below its share, and the class behind
        def deficit(unit):
            have = sum(1 for row in block_rows if row["unit"] == unit)
            return have - TOTAL * lines[unit] / expected_total
        unit = min(sorted(unit_files), key=deficit)
        control_rows = sum(1 for row in block_rows if row["class"] == "control")
        kind = "control" if control_rows < len(block_rows) - control_rows else "datapath"
        pool = candidates(unit_files[unit])[kind]
        pick = None
        for location in shuffled(pool, source, f"{unit}{kind}refill{next_id}"):
            file_name, number = location.rsplit(":", 1)
            if (file_name, number) in taken:
                continue
            old = (ROOT / file_name).read_text().splitlines()[int(number) - 1]
            new = mutate(old, location)
            if new is not None and new != old:
                pick = (file_name, number, old, new)
                break
        if pick is None:
            raise SystemExit(f"draw: no line left to refill {prefix} rows from {unit}")
        file_name, number, old, new = pick
        row = {"id": f"{prefix}{next_id:02d}", "unit": unit, "file": file_name, "line": number,
               "class": kind, "old": old.strip(), "new": new.strip(), "test": units[unit][1]}
        rows.append(row)
        block_rows.append(row)
        taken.add((file_name, number))
        next_id += 1
        print(f"draw: {prefix} block refilled with {row['id']} from {unit}")


def main():
    rows = list(csv.DictReader(TABLE.open())) if TABLE.exists() else []
    source = random_bytes()
    for prefix, units in BLOCKS.items():
        draw_block(prefix, units, rows, source)
    with TABLE.open("w", newline="") as handle:
        writer = csv.DictWriter(handle, fieldnames=FIELDS, lineterminator="\n")
        writer.writeheader()
        writer.writerows(rows)
    print(f"draw: {len(rows)} rows in {TABLE.relative_to(ROOT)}")
    return 0


if __name__ == "__main__":
    sys.exit(main())
