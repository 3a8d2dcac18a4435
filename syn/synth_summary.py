#!/usr/bin/env python3
# Coari-TOE synthesis summary

import sys
from pathlib import Path

FIELDS = ("cells", "buffered_cells", "flops", "macros", "period", "slack", "tns", "reset_slack")


def read_report(path):
    values = {}
    for line in path.read_text().splitlines():
        key, _, value = line.partition(" ")
        values[key] = value.strip()
    row = {}
    for field in FIELDS:
        if field not in values:
            raise ValueError(f"{path}: no {field} line")
        number = float(values[field])
        row[field] = int(number) if field in ("cells", "buffered_cells", "flops", "macros") else number
    row["endpoint"] = values.get("endpoint", "")
    return row


def main():
    build = Path(sys.argv[1])
    units = sys.argv[2:]
    failed = []
    print(f"{'unit':20} {'cells':>9} {'buffered':>9} {'flops':>7} {'macros':>6} {'slack (ps)':>10} {'TNS (ps)':>11} {'reset (ps)':>10} {'setup':>8}  worst endpoint")
    for unit in units:
        path = build / unit / "report.txt"
        try:
            row = read_report(path)
        except (OSError, ValueError) as error:
            print(f"{unit:20} report missing or unparsable: {error}")
            failed.append(unit)
            continue
        if row["period"] != 3103:
            print(f"{unit:20} timed at {row['period']} ps, not 3103 ps")
            failed.append(unit)
            continue
        if row["slack"] >= row["period"]:
            print(f"{unit:20} no constrained path was timed")
            failed.append(unit)
            continue
        print(f"{unit:20} {row['cells']:9d} {row['buffered_cells']:9d} {row['flops']:7d} {row['macros']:6d} "
              f"{row['slack']:10.1f} {row['tns']:11.1f} {row['reset_slack']:10.1f} "
              f"{'met' if min(row['slack'], row['reset_slack']) >= 0 else 'violated':>8}  {row['endpoint']}")
    if failed:
        print(f"synth: no valid report for {' '.join(failed)}")
        return 1
    return 0


if __name__ == "__main__":
    sys.exit(main())
