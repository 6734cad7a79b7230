#!/usr/bin/env python3
"""Run the top-level tests in the simulator and in Verilator, in parallel."""

import argparse
import collections
import concurrent.futures
import os
import pathlib
import re
import select
import subprocess
import sys
import threading
import time

ROOT = pathlib.Path(__file__).resolve().parent.parent
CYCLES = re.compile(r"^tb: cycles (\d+),", re.MULTILINE)


def read_meta(folder):
    meta = {}
    for line in (folder / "meta.txt").read_text().splitlines():
        if line.strip():
            key, value = line.split(None, 1)
            meta[key] = value.strip()
    return meta


def expand(template, fill):
    """Split a command template and put each {key} word's list in its place."""
    words = []
    for word in template.split():
        key = word.strip("{}")
        words += fill[key] if word.startswith("{") and key in fill else [word]
    return words


def run(cmd, log, timeout):
    with open(log, "w") as out:
        try:
            proc = subprocess.run(cmd, stdout=out, stderr=subprocess.STDOUT, cwd=ROOT, timeout=timeout)
            return proc.returncode
        except subprocess.TimeoutExpired:
            out.write("\nwall-clock time-out\n")
            return 124


def first_error(log):
    """The first line of a failed build's log that names its cause."""
    pattern = re.compile(r"error|Killed|No space left|time-out", re.IGNORECASE)
    text = pathlib.Path(log).read_text(errors="replace") if pathlib.Path(log).is_file() else ""
    lines = [line.strip() for line in text.splitlines() if pattern.search(line)]
    return lines[0][:160] if lines else "no error line in its log"


def verdict(name, code, log):
    text = pathlib.Path(log).read_text(errors="replace")
    passed = code == 0 and re.search(rf"TEST {re.escape(name)} PASS", text) is not None
    return passed


class Slots:
    """Processors, granted in the order they were asked for.

    Under make's job server (make -j) the slots are its tokens, shared with every other job
    of the run, and the slot of this recipe is the first; otherwise there are a fixed number.
    """

    def __init__(self, total):
        self.waiting = collections.deque()
        self.condition = threading.Condition()
        self.fifo = None
        for flag in os.environ.get("MAKEFLAGS", "").split():
            if flag.startswith("--jobserver-auth=fifo:"):
                path = flag.split(":", 1)[1]
                self.fifo = os.open(path, os.O_RDWR)
                self.poll = os.open(path, os.O_RDWR | os.O_NONBLOCK)
        self.free = [b""] if self.fifo is not None else [b""] * total

    def take(self):
        ticket = object()
        with self.condition:
            self.waiting.append(ticket)
            self.condition.wait_for(lambda: self.waiting[0] is ticket and (self.free or self.fifo is not None))
            token = self.free.pop() if self.free else None
        # Only the first in line waits on the job server, so slots stay in the order asked
        while token is None:
            ready = select.select([self.fifo], [], [], 1)[0]
            with self.condition:
                token = self.free.pop() if self.free else None
            if token is None and ready:
                token = self.read_token()
        with self.condition:
            self.waiting.popleft()
            self.condition.notify_all()
        return token

    def take_more(self, count):
        """Up to count more slots that are free now, without waiting."""
        tokens = []
        with self.condition:
            while len(tokens) < count and self.free:
                tokens.append(self.free.pop())
            while len(tokens) < count and self.fifo is not None:
                token = self.read_token()
                if token is None:
                    break
                tokens.append(token)
        return tokens

    def read_token(self):
        try:
            return os.read(self.poll, 1) or None
        except BlockingIOError:
            return None

    def give(self, *tokens):
        with self.condition:
            for token in tokens:
                if token and self.fifo is not None:
                    os.write(self.fifo, token)
                else:
                    self.free.append(token)
            self.condition.notify_all()


def first_difference(path_a, path_b):
    """Line number and the two lines where two traces first differ, or None."""
    lines_a = path_a.read_text().splitlines() if path_a.exists() else None
    lines_b = path_b.read_text().splitlines() if path_b.exists() else None
    if lines_a is None or lines_b is None:
        return 0, "missing trace", ""
    for number, (a, b) in enumerate(zip(lines_a, lines_b), 1):
        if a != b:
            return number, a, b
    if len(lines_a) != len(lines_b):
        number = min(len(lines_a), len(lines_b)) + 1
        return number, "end" if number > len(lines_a) else lines_a[number - 1], \
            "end" if number > len(lines_b) else lines_b[number - 1]
    return None


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--vectors", required=True)
    parser.add_argument("--build", required=True)
    parser.add_argument("--sim", required=True, help="run template with {files} {top} {seed} {plus}")
    parser.add_argument("--sim-batch", default="",
                        help="template of a batch of runs of one build, with {rows} {out} {jobs} {files} "
                             "{top} {extra}; the simulator's runs then go in batches")
    parser.add_argument("--batch-rows", type=int, default=4, help="tests in one batch at most")
    parser.add_argument("--simulators", default="sim,verilator")
    parser.add_argument("--tests", default="all")
    parser.add_argument("--known", default=str(ROOT / "dv/known_failures.txt"))
    parser.add_argument("--jobs", type=int, default=os.cpu_count() or 2)
    parser.add_argument("--timeout", type=int, default=1800)
    parser.add_argument("--build-timeout", type=int, default=3600)
    parser.add_argument("--block", choices=("ntt", "rns", "msk"), default="ntt",
                        help="the NTT engine (builds by cores and lanes), the RNS pipeline (by MACS) "
                             "or the Mask block (by LANES)")
    parser.add_argument("--rtl", default="rtl/apy.f")
    parser.add_argument("--extra", default="")
    parser.add_argument("--verilator-max-cores", type=int, default=8,
                        help="Verilator builds only up to this many cores, to keep its compile time short")
    parser.add_argument("--verilator-build-jobs", type=int, default=2,
                        help="compile jobs of a Verilator build at most, each taking a slot")
    parser.add_argument("--verilator-make-flags", default="",
                        help="variables for the make that compiles a Verilator model, such as OPT_FAST=-O1")
    parser.add_argument("--verilator-large-cores", type=int, default=0,
                        help="builds of at least this many cores compile with --verilator-large-make-flags")
    parser.add_argument("--verilator-large-make-flags", default="")
    parser.add_argument("--bind", default="dv/bind/bind.f")
    parser.add_argument("--tb", default="dv/tb/tb.f")
    parser.add_argument("--coverage", action="store_true",
                        help="Verilator builds count lines, branches and cover properties; one .dat per run")
    parser.add_argument("--cover", default="dv/coverage/cover.f",
                        help="file list of the cover properties compiled in with --coverage")
    parser.add_argument("--compare", action="store_true",
                        help="a test run in both simulators must end on the same cycle with the same "
                             "manager-port trace")
    args = parser.parse_args()

    vectors = pathlib.Path(args.vectors)
    build = pathlib.Path(args.build)
    build.mkdir(parents=True, exist_ok=True)
    names = sorted(p.name for p in vectors.iterdir() if (p / "meta.txt").exists())
    if args.tests != "all":
        wanted = args.tests.split(",")
        missing = [w for w in wanted if w not in names]
        if missing:
            sys.exit(f"no vectors for {missing}")
        names = wanted
    known = set()
    if pathlib.Path(args.known).exists():
        for line in pathlib.Path(args.known).read_text().splitlines():
            line = line.split("#", 1)[0].strip()
            if line:
                known.add(line)

    simulators = args.simulators.split(",")
    files = ["-f", args.rtl, *(["-f", args.bind] if args.bind else []), "-f", args.tb]
    coverage = ["--coverage-line", "--coverage-user", *(["-f", args.cover] if args.cover else [])] \
        if args.coverage else []
    # A build is (cores, lanes) of the engine, (MACS,) of the RNS pipeline or (LANES,) of Mask
    top = "tb_msk_top" if args.block == "msk" else "tb_top"

    def build_key(meta):
        if args.block == "rns":
            return (int(meta["macs"]),)
        if args.block == "msk":
            return (int(meta["lanes"]),)
        return int(meta["cores"]), int(meta["lanes"])

    def build_defines(key):
        if args.block == "rns":
            return [f"+define+APY_RNS_MACS={key[0]}"]
        if args.block == "msk":
            return [f"+define+APY_MSK_LANES={key[0]}"]
        return [f"+define+APY_CORES={key[0]}", f"+define+APY_LANES={key[1]}"]

    def build_label(key):
        if args.block == "msk":
            return f"lanes{key[0]}"
        return f"macs{key[0]}" if args.block == "rns" else f"c{key[0]}_l{key[1]}"

    def make_flags(key):
        large = args.block == "ntt" and args.verilator_large_cores and key[0] >= args.verilator_large_cores
        flags = args.verilator_large_make_flags if large else args.verilator_make_flags
        return ["-MAKEFLAGS", flags] if flags else []

    def build_small(key):
        return args.block in ("rns", "msk") or key[0] <= args.verilator_max_cores

    configs = {}
    for name in names:
        meta = read_meta(vectors / name)
        configs.setdefault(build_key(meta), []).append((name, meta))
    compare = args.compare and "sim" in simulators and "verilator" in simulators

    # Largest builds first, because they take longest. Every build, run and batch holds a
    # slot, and a Verilator build compiles with as many jobs as it finds slots free.
    slots = Slots(max(1, args.jobs))
    built = [key for key in sorted(configs, reverse=True) if build_small(key)] \
        if "verilator" in simulators else []
    lock = threading.Lock()
    results = []
    failures = 0

    unexpected = []

    def report(name, sim, passed, log, detail=""):
        nonlocal failures
        if passed:
            status = "PASS"
        elif name in known:
            status = "FAIL (known issue)"
        else:
            status = "FAIL"
        with lock:
            if status == "FAIL":
                failures += 1
                unexpected.append((name, sim, pathlib.Path(log), detail))
            results.append((name, sim, passed))
            print(f"{name:24s} {sim:10s} {status}  {log}{detail}", flush=True)

    def plus_args(name, seed, sim):
        plus = [f"+vectors={vectors / name}", f"+seed={seed}"]
        if compare:
            plus.append(f"+trace={build / (name + '.' + sim + '.trace')}")
        return plus

    def simulate(name, sim, cmd, log):
        token = slots.take()
        start = time.monotonic()
        try:
            code = run(cmd, log, args.timeout)
        finally:
            slots.give(token)
        report(name, sim, verdict(name, code, log), log, f" ({time.monotonic() - start:.0f} s)")

    # The simulator compiles a build once for a batch of its tests
    def simulate_batch(key, part, tests):
        label = f"{build_label(key)}_{part}"
        out = build / f"batch_{label}"
        rows = build / f"batch_{label}.rows"
        rows.write_text("".join(f"{name} {' '.join(plus_args(name, meta.get('seed', '1'), 'sim'))}\n"
                                for name, meta in tests))
        fill = {"rows": [str(rows)], "out": [str(out)], "jobs": ["1"], "top": [top],
                "files": [*build_defines(key), *files], "extra": args.extra.split()}
        token = slots.take()
        start = time.monotonic()
        try:
            run(expand(args.sim_batch, fill), build / f"batch_{label}.log", args.timeout * len(tests))
        finally:
            slots.give(token)
        with lock:
            print(f"BATCH {label} of {len(tests)} tests done in {time.monotonic() - start:.0f} s", flush=True)
        for name, _ in tests:
            log = build / f"{name}.sim.log"
            status = out / f"{name}.status"
            code = int(status.read_text()) if status.exists() else 1
            if (out / f"{name}.log").exists():
                (out / f"{name}.log").replace(log)
            else:
                log.write_text(f"no log from batch {out}\n")
            report(name, "sim", verdict(name, code, log), log)

    def verilate(pool, key):
        obj = build / f"verilator_{build_label(key)}"
        log = build / f"verilator_{build_label(key)}.log"
        tokens = [slots.take()]
        tokens += slots.take_more(args.verilator_build_jobs - 1)
        cmd = ["verilator", "--binary", "--timing", "--assert", "-Wno-fatal", "-Wno-lint", "-Wno-style",
               "-O2", "-j", str(len(tokens)), *make_flags(key), "--top-module", top, "-Mdir", str(obj),
               *build_defines(key), *files, *coverage]
        start = time.monotonic()
        try:
            code = run(cmd, log, args.build_timeout)
        finally:
            slots.give(*tokens)
        seconds = time.monotonic() - start
        if code != 0:
            cause = first_error(log)
            for name, _ in configs[key]:
                report(name, "verilator", False, log, f" (build failed: {cause})")
            return []
        with lock:
            print(f"BUILD verilator {build_label(key)} done in {seconds:.0f} s with {len(tokens)} jobs",
                  flush=True)
        runs = []
        for name, meta in configs[key]:
            seed = meta.get("seed", "1")
            cmd = [str(obj / f"V{top}"), f"+verilator+seed+{seed}", *plus_args(name, seed, "verilator")]
            if args.coverage:
                cmd.append(f"+verilator+coverage+file+{build / (name + '.coverage.dat')}")
            runs.append(pool.submit(simulate, name, "verilator", cmd, build / f"{name}.verilator.log"))
        return runs

    workers = len(built) + sum(len(tests) for tests in configs.values()) * len(simulators)
    with concurrent.futures.ThreadPoolExecutor(max_workers=max(1, workers)) as pool:
        pending = [pool.submit(verilate, pool, key) for key in built]
        for key in sorted(configs, reverse=True):
            tests = configs[key]
            if "sim" not in simulators:
                continue
            if args.sim_batch:
                for part, first in enumerate(range(0, len(tests), args.batch_rows)):
                    pending.append(pool.submit(simulate_batch, key, part, tests[first:first + args.batch_rows]))
                continue
            for name, meta in tests:
                seed = meta.get("seed", "1")
                fill = {"files": [*build_defines(key), *files],
                        "top": [top], "seed": [seed],
                        "plus": [*args.extra.split(), *plus_args(name, seed, "sim")]}
                pending.append(pool.submit(simulate, name, "sim", expand(args.sim, fill),
                                           build / f"{name}.sim.log"))
        while pending:
            future = pending.pop(0)
            pending += future.result() or []

    # Both simulators must agree on every test they both ran and passed
    compared = 0
    if compare:
        both = collections.Counter(name for name, _, passed in results if passed)
        for name in sorted(name for name, count in both.items() if count == 2):
            compared += 1
            cycles = []
            for sim in ("sim", "verilator"):
                match = CYCLES.search((build / f"{name}.{sim}.log").read_text(errors="replace"))
                cycles.append(match.group(1) if match else "none")
            difference = first_difference(build / f"{name}.sim.trace", build / f"{name}.verilator.trace")
            if cycles[0] == cycles[1] != "none" and difference is None:
                continue
            detail = f" cycles {cycles[0]} and {cycles[1]}"
            if difference is not None:
                detail += f", traces differ at line {difference[0]}: '{difference[1]}' and '{difference[2]}'"
            report(name, "compare", False, build / f"{name}.sim.trace", detail)

    # The unexpected failures again at the end, each with the last lines of its log
    for name, sim, log, detail in unexpected:
        print(f"UNEXPECTED {name} {sim}{detail}")
        lines = [line for line in log.read_text(errors="replace").splitlines() if line.strip()] \
            if log.is_file() else [f"no log {log}"]
        for line in lines[-4:]:
            print(f"    {line[:200]}")

    runs = sum(1 for _, sim, _ in results if sim != "compare")
    print(f"{runs} runs, {compared} compared between simulators, {failures} unexpected failures")
    return 1 if failures else 0


if __name__ == "__main__":
    sys.exit(main())
