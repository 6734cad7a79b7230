#!/usr/bin/env python3
"""Run the top-level tests in the simulator and in Verilator, in parallel."""

import argparse
import concurrent.futures
import os
import pathlib
import re
import subprocess
import sys

ROOT = pathlib.Path(__file__).resolve().parent.parent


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


def verdict(name, code, log):
    text = pathlib.Path(log).read_text(errors="replace")
    passed = code == 0 and re.search(rf"TEST {re.escape(name)} PASS", text) is not None
    return passed


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--vectors", required=True)
    parser.add_argument("--build", required=True)
    parser.add_argument("--sim", required=True, help="run template with {files} {top} {seed} {plus}")
    parser.add_argument("--simulators", default="sim,verilator")
    parser.add_argument("--tests", default="all")
    parser.add_argument("--known", default=str(ROOT / "dv/known_failures.txt"))
    parser.add_argument("--jobs", type=int, default=os.cpu_count() or 2)
    parser.add_argument("--timeout", type=int, default=1800)
    parser.add_argument("--rtl", default="rtl/apy.f")
    parser.add_argument("--extra", default="")
    parser.add_argument("--verilator-max-cores", type=int, default=2,
                        help="Verilator builds only up to this many cores, to keep its compile time short")
    parser.add_argument("--bind", default="dv/bind/bind.f")
    parser.add_argument("--tb", default="dv/tb/tb.f")
    parser.add_argument("--coverage", action="store_true",
                        help="Verilator builds count lines, branches and cover properties; one .dat per run")
    parser.add_argument("--cover", default="dv/coverage/cover.f",
                        help="file list of the cover properties compiled in with --coverage")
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
    files = ["-f", args.rtl, "-f", args.bind, "-f", args.tb]
    coverage = ["--coverage-line", "--coverage-user", "-f", args.cover] if args.coverage else []
    configs = {}
    for name in names:
        meta = read_meta(vectors / name)
        configs.setdefault((int(meta["cores"]), int(meta["lanes"])), []).append((name, meta))

    # Verilator builds, one per configuration
    binaries = {}
    if "verilator" in simulators:
        for cores, lanes in configs:
            if cores > args.verilator_max_cores:
                continue
            obj = build / f"verilator_c{cores}_l{lanes}"
            cmd = ["verilator", "--binary", "--timing", "--assert", "-Wno-fatal", "-Wno-lint", "-Wno-style",
                   "-O2", "-j", str(args.jobs), "--top-module", "tb_top", "-Mdir", str(obj),
                   f"+define+APY_CORES={cores}", f"+define+APY_LANES={lanes}", *files, *coverage]
            code = run(cmd, build / f"verilator_c{cores}_l{lanes}.log", args.timeout)
            if code != 0:
                print(f"BUILD verilator cores={cores} lanes={lanes} FAIL (see {obj}.log)")
                return 1
            binaries[(cores, lanes)] = obj / "Vtb_top"

    jobs = []
    for (cores, lanes), tests in configs.items():
        for name, meta in tests:
            seed = meta.get("seed", "1")
            plus = [f"+vectors={vectors / name}", f"+seed={seed}"]
            if "sim" in simulators:
                fill = {"files": [f"+define+APY_CORES={cores}", f"+define+APY_LANES={lanes}", *files],
                        "top": ["tb_top"], "seed": [seed], "plus": [*args.extra.split(), *plus]}
                jobs.append((name, "sim", expand(args.sim, fill), build / f"{name}.sim.log"))
            if (cores, lanes) in binaries:
                cmd = [str(binaries[(cores, lanes)]), f"+verilator+seed+{seed}", *plus]
                if args.coverage:
                    cmd.append(f"+verilator+coverage+file+{build / (name + '.coverage.dat')}")
                jobs.append((name, "verilator", cmd, build / f"{name}.verilator.log"))

    failures = 0
    with concurrent.futures.ThreadPoolExecutor(max_workers=args.jobs) as pool:
        futures = {pool.submit(run, cmd, log, args.timeout): (name, sim, log) for name, sim, cmd, log in jobs}
        for future in concurrent.futures.as_completed(futures):
            name, sim, log = futures[future]
            passed = verdict(name, future.result(), log)
            if passed:
                status = "PASS"
            elif name in known:
                status = "FAIL (known issue)"
            else:
                status = "FAIL"
                failures += 1
            print(f"{name:24s} {sim:10s} {status}  {log}", flush=True)
    print(f"{len(jobs)} runs, {failures} unexpected failures")
    return 1 if failures else 0


if __name__ == "__main__":
    sys.exit(main())
