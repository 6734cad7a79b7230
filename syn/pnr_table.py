#!/usr/bin/env python3
"""Table of the routed blocks from their sign-off reports."""

import argparse
import pathlib
import sys

FIELDS = ["cells", "macros", "unrouted", "drc", "reset_pins", "reset_pins_timed",
          "setup_WC", "hold_WC", "setup_BC", "hold_BC"]
COLUMNS = ["block", "parameters", "synth cells", "cells", "macros", "setup WC", "hold WC", "setup BC", "hold BC",
           "DRC", "unrouted", "proof", "layout min", "result"]


def read_signoff(path):
    values = {}
    for number, line in enumerate(path.read_text().splitlines(), 1):
        words = line.split()
        if len(words) != 2:
            raise ValueError(f"{path}:{number}: cannot parse '{line}'")
        name, value = words
        if name in ("block", "parasitics"):
            values[name] = value
        elif name in FIELDS:
            values[name] = float(value)
            if name.startswith(("setup", "hold")) and abs(values[name]) >= 1e20:
                raise ValueError(f"{path}:{number}: no timed path for {name}")
        else:
            raise ValueError(f"{path}:{number}: unknown figure '{name}'")
    missing = [name for name in FIELDS + ["block", "parasitics"] if name not in values]
    if missing:
        raise ValueError(f"{path}: no figure for {', '.join(missing)}")
    return values


def row_of(build, block, whole):
    folder = build / block
    signoff = folder / "reports" / "asap7" / block / "base" / "signoff.txt"
    params = (folder / "params.txt").read_text().strip() if (folder / "params.txt").exists() else "?"
    if not signoff.exists():
        return [block, params] + ["-"] * 11 + [f"no report {signoff}"], False
    values = read_signoff(signoff)
    if values.get("block") != block:
        raise ValueError(f"{signoff}: report of block {values.get('block')}")

    proof_file = folder / "equivalence.txt"
    proof = proof_file.read_text().strip() if proof_file.exists() else ""
    synth_cells = int((folder / "synth_cells.txt").read_text())
    seconds_file = folder / "flow_seconds.txt"
    minutes = f"{int(seconds_file.read_text()) / 60:.1f}" if seconds_file.exists() else "-"

    faults = []
    if values["parasitics"] != "extracted":
        faults.append(f"{values['parasitics']} parasitics")
    for name in ("setup_WC", "hold_WC", "setup_BC", "hold_BC"):
        if values[name] < 0:
            faults.append(f"{name} negative")
    if values["drc"] > 0:
        faults.append("DRC")
    if values["unrouted"] > 0:
        faults.append("unrouted nets")
    if values["reset_pins_timed"] != values["reset_pins"]:
        faults.append("reset pins untimed")
    if synth_cells > 40000 and block not in whole:
        faults.append("over 40,000 cells")
    if proof != "0":
        faults.append("not proved" if proof else "no proof")

    row = [block, params or "default", str(synth_cells), f"{values['cells']:.0f}", f"{values['macros']:.0f}",
           *(f"{values[name]:.1f}" for name in ("setup_WC", "hold_WC", "setup_BC", "hold_BC")),
           f"{values['drc']:.0f}", f"{values['unrouted']:.0f}",
           "equal" if proof == "0" else (f"exit {proof}" if proof else "-"),
           minutes, ", ".join(faults) or ("pass, whole" if synth_cells > 40000 else "pass")]
    return row, not faults


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--build", required=True)
    parser.add_argument("--whole", default="", help="blocks laid out whole past 40,000 cells")
    parser.add_argument("blocks", nargs="+")
    args = parser.parse_args()

    build = pathlib.Path(args.build)
    rows = []
    passed = True
    for block in args.blocks:
        try:
            row, good = row_of(build, block, args.whole.split())
        except (OSError, ValueError) as error:
            print(error, file=sys.stderr)
            row, good = [block] + ["?"] * 12 + ["unreadable report"], False
        rows.append(row)
        passed = passed and good

    widths = [max(len(str(row[i])) for row in rows + [COLUMNS]) for i in range(len(COLUMNS))]
    print("Slacks in ps at 400 MHz")
    for row in [COLUMNS] + rows:
        print("  ".join(str(cell).ljust(width) for cell, width in zip(row, widths)).rstrip())
    return 0 if passed else 1


if __name__ == "__main__":
    sys.exit(main())
