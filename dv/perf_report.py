#!/usr/bin/env python3
"""Collect the measured figures from top-level test logs and compare constant-time traces."""

import argparse
import collections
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
    "job": {"core", "tag", "n", "status", "promoted", "accept", "current", "seed_taken",
            "seed_first", "seed_last", "seed_ready", "seeds_early", "first_transform",
            "to_transform", "previous_write", "lane_gap", "seed_wait", "hazard_wait", "end"},
    "transform": {"core", "tag", "op", "n", "first_read", "last_write"},
    "load": {"core", "tag", "job_id", "slot", "beats", "first", "last", "rate", "port_before",
             "port_through"},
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


SHORT_JOB_PREFIX = "busy_short_"

# Windows of these tests hold short jobs or a slow host memory, which is not
# the condition the target is stated for, so the target's row leaves them out
NOT_BUSY_TARGET = (SHORT_JOB_PREFIX, "ctl_")


def busy_samples(runs):
    samples = []
    for run in runs:
        if run["test"].startswith(NOT_BUSY_TARGET):
            continue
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


# Review cases. Each picks the passing runs of its own tests and returns rows
# and lines of detail. A row's result is pass, miss or reported, the last for
# a figure that has no target. Its name is the one the known-issue list uses.
Row = collections.namedtuple("Row", "name description target measured result samples")


def case_runs(runs, prefix, default_build=False):
    picked = [run for run in runs if run["passed"] and run["test"].startswith(prefix)]
    if default_build:
        picked = [run for run in picked
                  if run["cores"] == DEFAULT_CORES and run["lanes"] == DEFAULT_LANES]
    return picked


def lines_of(run, figure):
    return [fields for kind, fields in run["lines"] if kind == figure]


def optional(fields, key):
    return None if fields[key] == "none" else number(fields, key)


def test_names(picked):
    return ", ".join(sorted({run["test"] for run in picked}))


def count(amount, noun):
    return f"{amount} {noun}" + ("" if amount == 1 else "s")


def no_sample(name, description, target, prefix):
    return Row(name, description, target, "no sample", "miss", f"0 in {prefix}*")


def promoted_jobs(picked):
    """Jobs that completed OK after waiting in the pending slot."""
    return [(run, fields) for run in picked for fields in lines_of(run, "job")
            if fields["promoted"] == "1" and number(fields, "status") == 0]


def job_detail(run, fields):
    return (f"  {run['test']:24s} {run['simulator']:10s} core {fields['core']} job {fields['tag']} "
            f"N {fields['n']}: current {fields['current']}, seeds in {fields['seed_ready']}, "
            f"first transform read {fields['first_transform']}, seed wait {fields['seed_wait']}")


def case8(runs):
    """Design review 8: a promoted job's wait for its seeds, and its start."""
    wait = ("review8_seed_wait",
            "seed wait of a job promoted behind a loading job, new modulus (design review 8)",
            "0 cycles")
    start = ("review8_start", "  its cycles from becoming current to its first transform read",
             "reported")
    picked = case_runs(runs, "dr8_")
    jobs = promoted_jobs(picked)
    if not jobs:
        return [no_sample(*wait, "dr8_"), no_sample(*start, "dr8_")], []
    waits = [number(fields, "seed_wait") for _, fields in jobs]
    early = sum(fields["seeds_early"] == "1" for _, fields in jobs)
    starts = [optional(fields, "to_transform") for _, fields in jobs]
    samples = f"{count(len(jobs), 'job')} in {test_names(picked)}"
    rows = [Row(*wait, f"{max(waits)} cycles, seeds in before promotion for {early} of "
                f"{len(jobs)}", "pass" if max(waits) == 0 else "miss", samples)]
    if None in starts:
        rows.append(Row(*start, "a job without a transform", "miss", samples))
    else:
        rows.append(Row(*start, f"{min(starts)} to {max(starts)} cycles", "reported", samples))
    details = ["Design review 8, jobs promoted from pending:"] + [job_detail(*job) for job in jobs]
    return rows, details


def case9(runs):
    """Design review 9: cores busy and seed waits with a new modulus for every job."""
    busy_row = ("review9_busy", "cores busy, N = 4,096, new modulus per job (design review 9)",
                "reported")
    promoted_row = ("review9_seed_wait", "  seed wait of its jobs promoted from pending",
                    "0 cycles")
    started_row = ("review9_seed_wait_idle", "  seed wait of its jobs started on an idle core",
                   "reported")
    picked = case_runs(runs, "dr9_", default_build=True)
    busy = [number(fields, "value") for run in picked for fields in lines_of(run, "cores_busy")]
    jobs = [(run, fields) for run in picked for fields in lines_of(run, "job")
            if number(fields, "status") == 0]
    promoted = [number(fields, "seed_wait") for _, fields in jobs if fields["promoted"] == "1"]
    started = [number(fields, "seed_wait") for _, fields in jobs if fields["promoted"] == "0"]
    if not busy or not promoted or not started:
        return [no_sample(*busy_row, "dr9_"), no_sample(*promoted_row, "dr9_"),
                no_sample(*started_row, "dr9_")], []
    samples = f"{count(len(jobs), 'job')} in {test_names(picked)}"
    waited = [wait for wait in started if wait > 0]
    rows = [
        Row(*busy_row, f"{min(busy):.1f} %", "reported",
            f"{count(len(busy), 'window')} in {test_names(picked)}"),
        Row(*promoted_row, f"{sum(promoted)} cycles over {count(len(promoted), 'job')}",
            "pass" if sum(promoted) == 0 else "miss", samples),
        Row(*started_row, f"{sum(waited)} cycles, {len(waited)} of {len(started)} jobs waited",
            "reported", samples),
    ]
    details = ["Design review 9, every job:"] + [job_detail(*job) for job in jobs]
    return rows, details


def port_rate(loads):
    """Read beats of the manager port per cycle over the span of a group of loads."""
    first = min(number(fields, "first") for fields in loads)
    last = max(number(fields, "last") for fields in loads)
    beats = (max(number(fields, "port_through") for fields in loads)
             - min(number(fields, "port_before") for fields in loads))
    return beats / (last - first + 1)


def case10(runs):
    """Design review 10: loads while one core transforms, and the same loads alone.

    A load runs during a transform when its span overlaps any transform's span,
    and alone when it starts after the last transform of its run has ended.
    The transforming core's own loads during its transform are kept apart.
    """
    port_row = ("review10_port",
                "host port read rate, one core transforming, all cores loading (design review 10)",
                "reported beside the same loads alone")
    other_row = ("review10_other", "  lowest load rate of another core during the transform",
                 "above 1/17 beat a cycle")
    own_row = ("review10_own", "  load rate into s1 of the transforming core", "reported")
    picked = case_runs(runs, "dr10_", default_build=True)
    during_other, during_own, alone = [], [], []
    details = ["Design review 10, loads (beats per cycle from first to last beat):"]
    for run in picked:
        spans = [(number(fields, "first_read"), number(fields, "last_write"), fields["tag"])
                 for fields in lines_of(run, "transform")]
        if not spans:
            continue
        end = max(last for _, last, _ in spans)
        for fields in lines_of(run, "load"):
            first, last = number(fields, "first"), number(fields, "last")
            tags = {tag for start, stop, tag in spans if first <= stop and last >= start}
            if fields["tag"] in tags:
                group, phase = during_own, "transforming core"
            elif tags:
                group, phase = during_other, "during transform"
            elif first > end:
                group, phase = alone, "alone"
            else:
                continue
            group.append(fields)
            details.append(f"  {run['test']:24s} {run['simulator']:10s} {phase:18s} core "
                           f"{fields['core']} slot {fields['slot']} {fields['beats']:>4s} beats "
                           f"{fields['first']} to {fields['last']}: {fields['rate']}")
    if not during_other or not during_own or not alone:
        return [no_sample(*port_row, "dr10_"), no_sample(*other_row, "dr10_"),
                no_sample(*own_row, "dr10_")], []
    samples = test_names(picked)
    during_rate = port_rate(during_other + during_own)
    alone_rate = port_rate(alone)
    lowest = min(number(fields, "rate") for fields in during_other)
    lowest_alone = min(number(fields, "rate") for fields in alone)
    own = min(number(fields, "rate") for fields in during_own)
    own_alone = [number(fields, "rate") for fields in alone
                 if any(fields["beats"] == load["beats"] and fields["slot"] == load["slot"]
                        for load in during_own)]
    own_measured = f"{own:.3f} beats/cycle"
    if own_alone:
        own_measured += f" (alone {min(own_alone):.3f})"
    rows = [
        Row(*port_row, f"{during_rate:.3f} beats/cycle, {100 * during_rate / alone_rate:.0f} % "
            f"of {alone_rate:.3f}", "reported",
            f"{count(len(during_other) + len(during_own), 'load')} and {len(alone)} alone "
            f"in {samples}"),
        Row(*other_row, f"{lowest:.3f} beats/cycle (alone {lowest_alone:.3f})",
            "pass" if lowest > 1 / 17 else "miss",
            f"{count(len(during_other), 'load')} in {samples}"),
        Row(*own_row, own_measured, "reported", f"{count(len(during_own), 'load')} in {samples}"),
    ]
    details.append(f"  port rate during the transform {during_rate:.3f}, alone {alone_rate:.3f} "
                   "beats/cycle")
    return rows, details


def case_sr6(runs):
    """Second review 6: lane idle cycles after a short job that are due to seeds."""
    row = ("review2_6_seed_idle",
           "lane idle cycles due to seeds, N = 64 job then N = 4,096 (second review 6)",
           "0 cycles")
    picked = case_runs(runs, "sr6_")
    jobs = [(run, fields) for run, fields in promoted_jobs(picked)
            if optional(fields, "lane_gap") is not None]
    if not jobs:
        return [no_sample(*row, "sr6_")], []
    worst = max(jobs, key=lambda job: number(job[1], "seed_wait"))[1]
    waited = number(worst, "seed_wait")
    drain = number(worst, "current") - number(worst, "previous_write") - 1
    measured = (f"{waited} of {worst['lane_gap']} idle cycles ({worst['hazard_wait']} waiting "
                f"for its own HLOAD, {drain} before it became current)")
    rows = [Row(*row, measured, "pass" if waited == 0 else "miss",
                f"{count(len(jobs), 'job')} in {test_names(picked)}")]
    details = ["Second review 6, the job after the short one:"]
    for run, fields in jobs:
        details.append(job_detail(run, fields) + f", lane gap {fields['lane_gap']}, "
                       f"hazard wait {fields['hazard_wait']}")
    return rows, details


def short_jobs(runs):
    """Cores busy with 64 short jobs on resident keys, at 8 and 16 cores and N = 64 and 256.

    These are reported beside the target, which is stated for the default
    build's multicore test. A run whose 64 jobs fell into several windows
    (every core idle in between) has no sample and is shown in the detail.
    """
    rows, details = [], ["Cores busy with short jobs (window of the 64 jobs):"]
    picked = case_runs(runs, SHORT_JOB_PREFIX)
    for cores in (DEFAULT_CORES, 16):
        for points in (64, 256):
            name = f"short_busy_c{cores}_n{points}"
            description = f"cores busy, 64 jobs at N = {points}, keys resident, {cores} cores"
            samples, tests = [], set()
            for run in picked:
                sizes = {number(fields, "n") for fields in lines_of(run, "job")}
                if run["cores"] != cores or sizes != {points}:
                    continue
                tests.add(run["test"])
                windows = lines_of(run, "cores_busy")
                full = [fields for fields in windows if number(fields, "jobs") >= 64]
                samples += [number(fields, "value") for fields in full]
                jobs = sorted((fields for fields in lines_of(run, "job")
                               if number(fields, "status") == 0),
                              key=lambda fields: number(fields, "current"))[-64:]
                lengths = [number(fields, "end") - number(fields, "current") + 1 for fields in jobs]
                promoted = sum(fields["promoted"] == "1" for fields in jobs)
                for fields in windows:
                    per_job = number(fields, "window") / max(number(fields, "jobs"), 1)
                    details.append(f"  {run['test']:24s} {run['simulator']:10s} window of "
                                   f"{fields['jobs']} jobs: {fields['window']} cycles "
                                   f"({per_job:.0f} a job), {fields['busy']} core cycles "
                                   f"busy, {fields['value']} %")
                if jobs:
                    details.append(f"  {run['test']:24s} {run['simulator']:10s} last {len(jobs)} "
                                   f"jobs of {min(lengths)} to {max(lengths)} cycles (mean "
                                   f"{sum(lengths) / len(jobs):.0f}), {promoted} promoted "
                                   "from pending")
            if not samples:
                rows.append(Row(name, description, "reported", "no sample", "miss",
                                f"0 in {SHORT_JOB_PREFIX}*"))
                continue
            rows.append(Row(name, description, "reported", f"{min(samples):.1f} %", "reported",
                            f"{count(len(samples), 'window')} in {', '.join(sorted(tests))}"))
    return rows, details


REVIEW_CASES = [case8, case9, case10, case_sr6, short_jobs]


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

    def add_row(name, description, target, measured, passed, samples, reported=False):
        nonlocal failures
        if reported:
            result = "reported"
        elif passed:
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
            # The runner fails any test whose two simulators disagree, so the
            # figures take one simulator's runs and count no sample twice
            sim_runs = [run for run in runs if run["simulator"] == "sim"]
            default = [run for run in sim_runs if run["passed"]
                       and run["cores"] == DEFAULT_CORES and run["lanes"] == DEFAULT_LANES]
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
            for case in REVIEW_CASES:
                case_rows, case_details = case(sim_runs)
                for row in case_rows:
                    add_row(row.name, row.description, row.target, row.measured,
                            row.result == "pass", row.samples, reported=row.result == "reported")
                details += case_details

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
