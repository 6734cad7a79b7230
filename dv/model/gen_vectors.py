#!/usr/bin/env python3
"""Write the testbench vectors of one test case or all of them."""

import argparse
import importlib.util
import os
import sys

MODEL_DIR = os.path.dirname(os.path.abspath(__file__))
REPO_DIR = os.path.dirname(os.path.dirname(MODEL_DIR))
CASES_DIR = os.path.join(REPO_DIR, "dv", "tests", "cases")
RNS_CASES_DIR = os.path.join(CASES_DIR, "rns")
MSK_CASES_DIR = os.path.join(CASES_DIR, "msk")
VECTOR_FILES = ("mem_init.hex", "regs.txt", "expect_writes.txt", "optional_writes.txt", "errors.txt", "quiet.txt",
                "meta.txt", "model_log.txt", "stops.txt", "host_options.txt", "entropy.txt", "figures.txt", "shares.txt",
                "sums.txt")

sys.dont_write_bytecode = True
sys.path.insert(0, MODEL_DIR)

from apy_model import Scenario  # noqa: E402
from apy_model.msk_scenario import MaskedScenario  # noqa: E402
from apy_model.rns_scenario import RnsScenario  # noqa: E402


def case_files(cases_dir):
    names = []
    for entry in sorted(os.listdir(cases_dir)):
        path = os.path.join(cases_dir, entry)
        if entry.endswith(".py") and not entry.startswith("_") and os.path.isfile(path):
            names.append(entry[:-3])
    return names


def load_case(cases_dir, name):
    path = os.path.join(cases_dir, name + ".py")
    if not os.path.isfile(path):
        raise SystemExit(f"no test case {name} in {cases_dir}")
    spec = importlib.util.spec_from_file_location(f"apy_case_{name}", path)
    module = importlib.util.module_from_spec(spec)
    spec.loader.exec_module(module)
    for attribute in ("SEED", "build"):
        if not hasattr(module, attribute):
            raise SystemExit(f"test case {name} has no {attribute}")
    return module


def build_case(cases_dir, name, block="engine", lanes=None, label=None):
    module = load_case(cases_dir, name)
    name = label or name
    if block == "rns":
        latency = getattr(module, "READ_LATENCY", None)
        scenario = RnsScenario(name, module.SEED, macs=getattr(module, "MACS", 16),
                               read_latency=latency)
    elif block == "msk":
        scenario = MaskedScenario(name, module.SEED, lanes=lanes or getattr(module, "LANES", 2))
    else:
        scenario = Scenario(name, module.SEED, cores=getattr(module, "CORES", 1),
                            lanes=getattr(module, "LANES", 2))
    module.build(scenario)
    return scenario


def main(argv=None):
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--out", required=True, help="folder that receives one folder per test")
    parser.add_argument("--test", default="all", help="test name, or all")
    parser.add_argument("--block", choices=("engine", "rns", "msk"), default="engine",
                        help="the engine's tests, or those of the RNS or Mask block")
    parser.add_argument("--cases", help="folder of test case definitions")
    parser.add_argument("--list", action="store_true", help="list the tests and exit")
    parser.add_argument("--lanes", type=int,
                        help="Mask block only: build the tests at this LANES in place of their own, each into a "
                             "folder named after the test and this lane count")
    args = parser.parse_args(argv)
    if args.lanes is not None and args.block != "msk":
        parser.error("--lanes is for the Mask block's tests only")
    if args.cases is None:
        args.cases = {"rns": RNS_CASES_DIR, "msk": MSK_CASES_DIR}.get(args.block, CASES_DIR)

    names = case_files(args.cases)
    if args.list:
        for name in names:
            doc = (load_case(args.cases, name).__doc__ or "").strip().splitlines()
            print(f"{name:24s} {doc[0] if doc else ''}")
        return 0
    if args.test != "all":
        names = args.test.split(",")

    for name in names:
        label = f"{name}_lanes{args.lanes}" if args.lanes is not None else name
        scenario = build_case(args.cases, name, args.block, args.lanes, label)
        folder = os.path.join(args.out, label)
        if os.path.isdir(folder):
            for entry in VECTOR_FILES:
                path = os.path.join(folder, entry)
                if os.path.exists(path):
                    os.remove(path)
        scenario.write_vectors(folder)
        print(scenario.summary())
    return 0


if __name__ == "__main__":
    sys.exit(main())
