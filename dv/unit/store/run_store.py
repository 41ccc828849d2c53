#!/usr/bin/env python3
"""Generates the store engine's unit test cases and runs them in the simulators.

The team simulator's command line comes from the SIM_RUN environment variable, a template with
{files}, {top} and {seed} that the tool settings in tools/ provide. SIM_RANDOM_STATE, a template
with {seed} and {module}, is added to it when set, so that the engine starts from random state.
Verilator builds the same testbench once and runs every case from that build.
"""

import argparse
import os
import shlex
import subprocess
import sys

HERE = os.path.dirname(os.path.abspath(__file__))
ROOT = os.path.normpath(os.path.join(HERE, "..", "..", ".."))
FILES = "dv/unit/store/store.f"
LINT_CONFIG = "dv/unit/store/lint.vlt"
TOP = "tb_store"
DUT = "cmb_dma_store"

sys.path.insert(0, HERE)
import gen_store  # noqa: E402


def run(command, log_path):
    with open(log_path, "w", encoding="utf-8") as log:
        result = subprocess.run(command, cwd=ROOT, stdout=log, stderr=subprocess.STDOUT,
                                check=False)
    with open(log_path, encoding="utf-8", errors="replace") as log:
        text = log.read()
    return result.returncode, text


def passed(code, text):
    lines = text.splitlines()
    return (code == 0 and any(line.startswith("PASS tb_store") for line in lines)
            and not any(line.startswith("FAIL") for line in lines))


def build_verilator(build):
    obj_dir = os.path.join(build, "verilator")
    command = ["verilator", "--binary", "--timing", "--assert", "-Wall", "--top-module", TOP,
               "-Mdir", obj_dir, "-o", TOP, "-j", str(os.cpu_count() or 2), LINT_CONFIG,
               "-f", FILES]
    code, text = run(command, os.path.join(build, "verilator_build.log"))
    if code != 0:
        print(text[-4000:])
        return None
    return os.path.join(obj_dir, TOP)


def main():
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    parser.add_argument("--sim", choices=["team", "verilator", "both"], default="both")
    parser.add_argument("--seeds", default="1,2", help="comma-separated seeds")
    parser.add_argument("--build", default=os.path.join(ROOT, "build", "store"))
    parser.add_argument("case", nargs="*", help="cases to run (default: all)")
    args = parser.parse_args()

    names = args.case or list(gen_store.cases())
    seeds = [int(seed) for seed in args.seeds.split(",")]
    os.makedirs(args.build, exist_ok=True)
    sims = ["team", "verilator"] if args.sim == "both" else [args.sim]

    template = os.environ.get("SIM_RUN", "")
    random_state = os.environ.get("SIM_RANDOM_STATE", "")
    binary = None
    failures = []
    results = 0
    if "team" in sims and not template:
        print("SIM_RUN is not set: the team simulator's command line is kept with the tool settings")
        failures.append("team simulator not configured")
    if "verilator" in sims:
        binary = build_verilator(args.build)
        if binary is None:
            failures.append("verilator build")

    for seed in seeds:
        case_root = os.path.join(args.build, f"seed{seed}")
        for name in names:
            case_dir = os.path.join(case_root, name)
            gen_store.write_case(name, case_dir, seed)
            with open(os.path.join(case_dir, "plusargs"), encoding="ascii") as handle:
                plusargs = handle.read().split()
            plusargs = [f"+CASE={case_dir}"] + plusargs
            for sim in sims:
                if sim == "team" and template:
                    command = shlex.split(template.format(files=FILES, top=TOP, seed=seed))
                    command += shlex.split(random_state.format(seed=seed, module=DUT))
                elif sim == "verilator" and binary:
                    command = [binary, f"+verilator+seed+{seed}"]
                else:
                    continue
                log_path = os.path.join(case_root, f"{name}.{sim}.log")
                code, text = run(command + plusargs, log_path)
                ok = passed(code, text)
                results += 1
                print(f"{'PASS' if ok else 'FAIL'}  {name:<14} seed {seed:<3} {sim:<9} {log_path}")
                if not ok:
                    failures.append(f"{name} seed {seed} {sim}")

    print(f"{results - len([f for f in failures if ' seed ' in f])} passed, {len(failures)} failed")
    return 1 if failures else 0


if __name__ == "__main__":
    sys.exit(main())
