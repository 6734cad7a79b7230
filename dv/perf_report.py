#!/usr/bin/env python3
"""Collect the measured figures from top-level test logs and compare constant-time traces."""

import argparse
import pathlib
import re
import sys

DEFAULT_CORES = 8
DEFAULT_LANES = 4

HEADER = re.compile(r"tb: cycle \d+: test (\S+), cores (\d+), lanes (\d+), seed (\d+)")
FIELD = re.compile(r"([a-z_]+)=(\S+)$")
TRACE_LINE = re.compile(r"(\d+) (AW|W|AR|R|B|C)( [a-z]+=\S+)+$")

# Fields every PERF line of a figure must carry
PERF_FIELDS = {
    "utilization": {"unit", "op", "n", "lanes", "stream", "alone", "start", "issue", "span", "steals",
                    "value"},
    "utilization_interleaved": {"unit", "ops", "n", "lanes", "commands", "start", "stagger", "issue",
                                "span", "steals", "value"},
    "key_read_latency": {"reads", "pending", "min", "max", "unloaded", "cycles"},
    "cores_busy": {"cores", "jobs", "completions", "window", "busy", "value"},
}

TRANSFORMS = {"NTT", "INTT"}


class ReportError(Exception):
    pass


def parse_perf(line, where):
    words = line.split()
    figure = words[1] if len(words) > 1 else ""
    if figure not in PERF_FIELDS:
        raise ReportError(f"{where}: unknown figure in: {line}")
    fields = {}
    for word in words[2:]:
        match = FIELD.match(word)
        if not match:
            raise ReportError(f"{where}: field not understood ({word}) in: {line}")
        fields[match.group(1)] = match.group(2)
    missing = PERF_FIELDS[figure] - fields.keys()
    if missing:
        raise ReportError(f"{where}: {figure} line lacks {sorted(missing)}")
    return figure, fields


def read_log(path):
    """One simulation log: its test, build, verdict and PERF lines."""
    name, simulator = path.name[:-len(".log")].rsplit(".", 1)
    text = path.read_text(errors="replace")
    header = HEADER.search(text)
    if not header or header.group(1) != name:
        raise ReportError(f"{path}: no testbench header for test {name}")
    run = {"test": name, "simulator": simulator, "cores": int(header.group(2)),
           "lanes": int(header.group(3)), "passed": f"TEST {name} PASS" in text, "lines": []}
    for index, line in enumerate(text.splitlines(), 1):
        if line.startswith("PERF"):
            run["lines"].append(parse_perf(line, f"{path}:{index}"))
    return run


def number(fields, key):
    try:
        return float(fields[key]) if "." in fields[key] else int(fields[key])
    except ValueError as error:
        raise ReportError(f"field {key}={fields[key]} is not a number") from error


# Figures: each picks its samples from the default build's passing runs

def utilization_samples(runs):
    samples = []
    for run in runs:
        for figure, fields in run["lines"]:
            if (figure == "utilization" and fields["op"] == "NTT" and number(fields, "n") == 1024
                    and fields["alone"] == "1"):
                samples.append((run, number(fields, "value"), 1))
    return samples


def interleaved_samples(runs):
    """Pairs of transforms at N = 64 that started together.

    A pair counts when the second transform's first read comes within one
    layer's issue cycles (N / (2 LANES)) of the first one's. A later start
    means its operands arrived late, and the pair then runs partly alone.
    """
    samples = []
    for run in runs:
        for figure, fields in run["lines"]:
            if figure != "utilization_interleaved":
                continue
            ops = fields["ops"].split("+")
            points = number(fields, "n")
            layer = points // (2 * number(fields, "lanes"))
            if (points == 64 and number(fields, "commands") == 2 and set(ops) <= TRANSFORMS
                    and number(fields, "stagger") <= layer):
                samples.append((run, number(fields, "value"), 1))
    return samples


def busy_samples(runs):
    samples = []
    for run in runs:
        for figure, fields in run["lines"]:
            if figure == "cores_busy" and number(fields, "jobs") >= 64:
                samples.append((run, number(fields, "value"), 1))
    return samples


def latency_samples(runs):
    samples = []
    for run in runs:
        for figure, fields in run["lines"]:
            if figure == "key_read_latency" and number(fields, "unloaded") > 0:
                samples.append((run, number(fields, "unloaded_max"), number(fields, "unloaded")))
    return samples


FIGURES = [
    # name, description, target text, sample picker, worst of the samples, pass test, unit
    ("utilization_n1024", "butterfly utilization, forward NTT, N = 1,024", ">= 85.0 %",
     utilization_samples, min, lambda value: value >= 85.0, "%"),
    ("utilization_n64_pair", "utilization, two transforms interleaved, N = 64", ">= 60.0 %",
     interleaved_samples, min, lambda value: value >= 60.0, "%"),
    ("cores_busy", "cores busy, 64 jobs queued, keys resident", ">= 90.0 %",
     busy_samples, min, lambda value: value >= 90.0, "%"),
    ("key_read_latency", "unloaded key-memory read latency", "<= 8 cycles",
     latency_samples, max, lambda value: value <= 8, "cycles"),
]


def compare_traces(path_a, path_b):
    """Return (passed, text) for two handshake traces, which must match line by line."""
    traces = []
    for path in (path_a, path_b):
        if not path.is_file():
            return False, f"trace {path} missing"
        lines = path.read_text().splitlines()
        for index, line in enumerate(lines, 1):
            if not TRACE_LINE.match(line):
                return False, f"{path}:{index} not understood: {line}"
        if not lines:
            return False, f"trace {path} is empty"
        if not any(line.split()[1] == "C" for line in lines):
            return False, f"trace {path} has no completion"
        traces.append(lines)
    lines_a, lines_b = traces
    for index, (line_a, line_b) in enumerate(zip(lines_a, lines_b), 1):
        if line_a != line_b:
            return False, (f"first difference at line {index}:\n  a: {line_a}\n  b: {line_b}")
    if len(lines_a) != len(lines_b):
        shorter = "a" if len(lines_a) < len(lines_b) else "b"
        return False, (f"trace {shorter} ends after {min(len(lines_a), len(lines_b))} lines, "
                       f"the other has {max(len(lines_a), len(lines_b))}")
    completions = sum(1 for line in lines_a if line.split()[1] == "C")
    return True, f"identical, {len(lines_a)} lines, {completions} completions"


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--build", help="folder of a top-level test run")
    parser.add_argument("--trace-a", help="handshake trace of the first constant-time test")
    parser.add_argument("--trace-b", help="handshake trace of the second constant-time test")
    parser.add_argument("--out", required=True, help="results table to write")
    parser.add_argument("--known", default=str(pathlib.Path(__file__).resolve().parent /
                                               "known_failures.txt"),
                        help="known issues, figures named as perf:NAME")
    args = parser.parse_args()
    if not args.build and not (args.trace_a or args.trace_b):
        parser.error("give --build, the two traces, or both")
    if bool(args.trace_a) != bool(args.trace_b):
        parser.error("give both traces or neither")

    known = set()
    known_path = pathlib.Path(args.known)
    if known_path.is_file():
        for line in known_path.read_text().splitlines():
            line = line.split("#", 1)[0].strip()
            if line.startswith("perf:"):
                known.add(line[len("perf:"):])

    rows = []
    details = []
    failures = 0

    def add_row(name, description, target, measured, passed, samples):
        nonlocal failures
        if passed:
            result = "pass"
        elif name in known:
            result = "miss (known issue)"
        else:
            result = "miss"
            failures += 1
        rows.append((description, target, measured, result, samples))

    try:
        if args.build:
            build = pathlib.Path(args.build)
            logs = sorted(build.glob("*.sim.log")) + sorted(build.glob("*.verilator.log"))
            if not logs:
                raise ReportError(f"no simulation logs in {build}")
            runs = [read_log(path) for path in logs]
            failed = sorted(f"{run['test']} ({run['simulator']})" for run in runs
                            if not run["passed"])
            default = [run for run in runs if run["passed"] and run["cores"] == DEFAULT_CORES
                       and run["lanes"] == DEFAULT_LANES]
            if failed:
                details.append("Runs left out because they did not pass: " + ", ".join(failed))
            for name, description, target, pick, worst, check, unit in FIGURES:
                samples = pick(default)
                if not samples:
                    add_row(name, description, target, "no sample", False, "0")
                    continue
                value = worst(value for _, value, _ in samples)
                measured = f"{value:.1f} {unit}" if isinstance(value, float) else f"{value} {unit}"
                tests = sorted({run["test"] for run, _, _ in samples})
                count = sum(weight for _, _, weight in samples)
                add_row(name, description, target, measured, check(value),
                        f"{count} in {', '.join(tests)}")
                details.append(f"{description}:")
                groups = {}
                for run, sample, weight in samples:
                    group = groups.setdefault((run["test"], run["simulator"]), [0, []])
                    group[0] += weight
                    group[1].append(sample)
                for (test, simulator), (weight, values) in sorted(groups.items()):
                    details.append(f"  {test:24s} {simulator:10s} {weight:5d} samples, "
                                   f"{min(values)} to {max(values)}")

        if args.trace_a:
            passed, text = compare_traces(pathlib.Path(args.trace_a), pathlib.Path(args.trace_b))
            add_row("ct_trace", "constant-time pair, manager-port handshakes", "identical",
                    "identical" if passed else "differ", passed, "2 traces")
            details.append(f"constant-time traces: {text}")
    except ReportError as error:
        print(f"perf_report: {error}", file=sys.stderr)
        return 1

    headings = ("Figure", "Target", "Measured", "Result", "Samples")
    widths = [max(len(str(row[column])) for row in [headings, *rows]) for column in range(5)]
    table = [" | ".join(str(cell).ljust(width) for cell, width in zip(row, widths)).rstrip()
             for row in [headings, *rows]]
    table.insert(1, "-+-".join("-" * width for width in widths))
    text = "\n".join(table) + "\n"
    if details:
        text += "\n" + "\n".join(details) + "\n"
    out = pathlib.Path(args.out)
    out.parent.mkdir(parents=True, exist_ok=True)
    out.write_text(text)
    print(text, end="")
    return 1 if failures else 0


if __name__ == "__main__":
    sys.exit(main())
