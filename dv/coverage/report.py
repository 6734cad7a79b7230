#!/usr/bin/env python3
"""Merge coverage data files and report line, branch and cover-point figures for rtl/."""

import argparse
import collections
import pathlib
import re
import sys

ROOT = pathlib.Path(__file__).resolve().parent.parent.parent
POINT = re.compile(r"^C '(.*)' (\d+)$")
BRANCH_KINDS = {"if", "else", "elsif", "cond_then", "cond_else", "case"}


def parse_point(text):
    fields = {}
    for item in text.split("\x01"):
        if item:
            key, _, value = item.partition("\x02")
            fields[key] = value
    return fields


def parse_span(span):
    lines = set()
    for piece in filter(None, span.split(",")):
        first, _, last = piece.partition("-")
        lines.update(range(int(first), int(last or first) + 1))
    return lines


def read_exclusions(path):
    rules = []
    for number, raw in enumerate(path.read_text().splitlines(), 1):
        text = raw.strip()
        if not text or text.startswith("#"):
            continue
        parts = text.split(None, 2)
        if len(parts) < 3 or not re.fullmatch(r"\d+(-\d+)?", parts[1]):
            sys.exit(f"{path}:{number}: expected 'FILE LINE[-LINE] reason'")
        rules.append((parts[0], parse_span(parts[1]), parts[2]))
    return rules


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("data", nargs="+", help="coverage .dat files")
    parser.add_argument("--exclude", default=str(ROOT / "dv/coverage/exclude.txt"))
    parser.add_argument("--cover-list", default=str(ROOT / "dv/coverage/cover_points.txt"),
                        help="cover points the test plan expects, one label a line")
    parser.add_argument("--target", type=float, default=90.0)
    parser.add_argument("--out", required=True, help="report file")
    parser.add_argument("--missed", help="list of every missed line and branch")
    args = parser.parse_args()

    # Merge: a point is keyed by file, line, column and kind, summed over instances and runs
    lines = collections.defaultdict(int)
    branches = collections.defaultdict(int)
    covers = collections.defaultdict(int)
    for name in args.data:
        path = pathlib.Path(name)
        if not path.is_file() or path.stat().st_size == 0:
            sys.exit(f"missing or empty coverage data {name}")
        text = path.read_text(errors="replace").splitlines()
        if not text or not text[0].startswith("# SystemC::Coverage"):
            sys.exit(f"{name}: not a coverage data file")
        for raw in text[1:]:
            match = POINT.match(raw)
            if not match:
                sys.exit(f"{name}: unparsed line {raw[:80]!r}")
            fields = parse_point(match.group(1))
            count = int(match.group(2))
            kind = fields.get("t", "")
            source = fields.get("f", "")
            if kind == "user" or fields.get("page", "").startswith("v_user"):
                label = fields.get("o", "")
                if not label.startswith("cover_"):
                    label = f"{source}:{fields.get('l', '')}"
                covers[label] += count
                continue
            if not source.startswith("rtl/"):
                continue
            for line in parse_span(fields.get("S", "")):
                lines[(source, line)] += count
            if kind == "branch" or fields.get("o") in BRANCH_KINDS:
                key = (source, int(fields["l"]), int(fields.get("n", "0")), fields.get("o", ""))
                branches[key] += count

    rules = read_exclusions(pathlib.Path(args.exclude))
    used = [False] * len(rules)

    def excluded(source, line):
        for index, (file, span, _) in enumerate(rules):
            if file == source and line in span:
                used[index] = True
                return True
        return False

    per_file = collections.defaultdict(lambda: [0, 0, 0, 0, 0, 0])
    missed = []
    for (source, line), count in sorted(lines.items()):
        row = per_file[source]
        if excluded(source, line):
            row[4] += 1
            continue
        row[0] += 1
        row[1] += count > 0
        if count == 0:
            missed.append(f"{source}:{line} line")
    for (source, line, column, kind), count in sorted(branches.items()):
        row = per_file[source]
        if excluded(source, line):
            row[5] += 1
            continue
        row[2] += 1
        row[3] += count > 0
        if count == 0:
            missed.append(f"{source}:{line}:{column} branch {kind}")

    for index, (file, span, _) in enumerate(rules):
        if not used[index]:
            sys.exit(f"exclusion {file} {min(span)}-{max(span)} matches no coverage point")

    def percent(hit, total):
        return 100.0 * hit / total if total else 100.0

    out = []
    out.append(f"{'file':28s} {'lines':>13s} {'%':>6s} {'branches':>13s} {'%':>6s} {'excluded':>8s}")
    totals = [0, 0, 0, 0, 0, 0]
    for source in sorted(per_file):
        row = per_file[source]
        totals = [a + b for a, b in zip(totals, row)]
        out.append(f"{source:28s} {row[1]:6d}/{row[0]:<6d} {percent(row[1], row[0]):6.1f} "
                   f"{row[3]:6d}/{row[2]:<6d} {percent(row[3], row[2]):6.1f} {row[4] + row[5]:8d}")
    line_percent = percent(totals[1], totals[0])
    branch_percent = percent(totals[3], totals[2])
    out.append(f"{'total':28s} {totals[1]:6d}/{totals[0]:<6d} {line_percent:6.1f} "
               f"{totals[3]:6d}/{totals[2]:<6d} {branch_percent:6.1f} {totals[4] + totals[5]:8d}")
    out.append("")

    # Cover points of the test plan
    expected = []
    cover_list = pathlib.Path(args.cover_list)
    for raw in cover_list.read_text().splitlines():
        label = raw.split("#", 1)[0].strip()
        if label:
            expected.append(label)
    absent = [label for label in expected if label not in covers]
    unhit = [label for label in expected if covers.get(label, 0) == 0]
    out.append("cover point                          count")
    for label in expected + sorted(set(covers) - set(expected)):
        shown = covers[label] if label in covers else "not compiled"
        out.append(f"{label:36s} {shown}")
    out.append("")
    out.append(f"cover points hit: {len(expected) - len(unhit)} of {len(expected)}")
    others = [label for label in covers if label not in expected]
    others_hit = [label for label in others if covers[label]]
    out.append(f"other cover properties of the checkers hit: {len(others_hit)} of {len(others)}")

    verdict = []
    if line_percent < args.target:
        verdict.append(f"lines {line_percent:.1f}% below {args.target:.0f}%")
    if branch_percent < args.target:
        verdict.append(f"branches {branch_percent:.1f}% below {args.target:.0f}%")
    if absent:
        verdict.append(f"cover points missing from the data: {' '.join(absent)}")
    known = set()
    known_file = pathlib.Path(__file__).resolve().parent.parent / "known_failures.txt"
    if known_file.exists():
        for raw in known_file.read_text().splitlines():
            entry = raw.split("#", 1)[0].strip()
            if entry.startswith("cover:"):
                known.add(entry[len("cover:"):])
    known_unhit = [u for u in unhit if u in known and u not in absent]
    if known_unhit:
        out.append(f"cover points never hit, listed as known issues: {' '.join(known_unhit)}")
    unhit = [u for u in unhit if u not in known]
    if unhit:
        verdict.append(f"cover points never hit: {' '.join(u for u in unhit if u not in absent)}")
    out.append("COVERAGE " + ("PASS" if not verdict else "FAIL: " + "; ".join(verdict)))

    report = "\n".join(out) + "\n"
    pathlib.Path(args.out).write_text(report)
    if args.missed:
        pathlib.Path(args.missed).write_text("\n".join(missed) + "\n")
    print(report, end="")
    return 0 if not verdict else 1


if __name__ == "__main__":
    sys.exit(main())
