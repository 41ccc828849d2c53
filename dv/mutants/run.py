#!/usr/bin/env python3
import argparse
import concurrent.futures
import os
import re
import shutil
import signal
import subprocess
import sys
import threading
import time
from pathlib import Path

ROOT = Path(__file__).resolve().parents[2]
TABLE = ROOT / "dv" / "mutants" / "mutants.tsv"
WAIVERS = ROOT / "dv" / "mutants" / "waivers.tsv"
EQUIVALENT = ROOT / "dv" / "mutants" / "equivalent.tsv"
PROVE = ROOT / "dv" / "mutants" / "prove.py"
WORK = ROOT / "build" / "mutants"
RESULTS = WORK / "results.tsv"
COLUMNS = ["id", "unit", "kind", "file", "line", "old", "new", "target", "result"]
MAX_WAIVERS = 2
LOG_KEEP = 1 << 20
PASSING = ("killed", "proved")

# Make's own settings would carry the caller's job server and overrides into every copy.
MAKE_VARIABLES = ("MAKEFLAGS", "MFLAGS", "MAKELEVEL", "MAKEOVERRIDES")

# A compile diagnostic starts its line with the source file and line number, then "error"
# ("rtl/cmb_fifo.sv:42: error: ..."). Checks, assertions and the testbench watchdog report through
# $error and $fatal at run time and never take that form.
COMPILE_ERROR = re.compile(r"^\S+\.(sv|svh|v|vh):\d+:(\d+:)?\s*error\b", re.MULTILINE)

running = set()
running_lock = threading.Lock()


# JOB SLOTS
# Under make -j every run holds one of make's job slots, so that the mutants share the cores with
# the rest of the test command. make gave this script one slot, which its first run takes.
class Slots:
    def __init__(self):
        found = re.search(r"--jobserver-auth=fifo:(\S+)", os.environ.get("MAKEFLAGS", ""))
        self.fifo = os.open(found[1], os.O_RDWR) if found else None
        self.own = threading.Lock()

    def take(self):
        if self.fifo is None or self.own.acquire(blocking=False):
            return None
        return os.read(self.fifo, 1)

    def give(self, token):
        if token:
            os.write(self.fifo, token)
        elif self.fifo is not None:
            self.own.release()


slots = Slots()


# TABLES
def read_table():
    rows = []
    for text in TABLE.read_text().splitlines():
        if not text or text.startswith("#") or text.startswith("id\t"):
            continue
        fields = text.split("\t")
        fields += [""] * (len(COLUMNS) - len(fields))
        rows.append(dict(zip(COLUMNS, fields)))
    return rows


def read_reasons(path, known):
    reasons = {}
    if not path.exists():
        return reasons
    for number, text in enumerate(path.read_text().splitlines(), 1):
        if not text.strip() or text.startswith("#"):
            continue
        fields = text.split("\t", 1)
        reason = fields[1].strip() if len(fields) > 1 else ""
        if not reason:
            sys.exit(f"{path.name}:{number}: {fields[0]} needs a reason")
        if fields[0] not in known:
            sys.exit(f"{path.name}:{number}: no mutant {fields[0]} in the table")
        reasons[fields[0]] = reason
    return reasons


def read_waivers(known, proved):
    waivers = read_reasons(WAIVERS, known)
    if len(waivers) > MAX_WAIVERS:
        sys.exit(f"{WAIVERS.name}: {len(waivers)} waivers, at most {MAX_WAIVERS} are allowed")
    both = sorted(set(waivers) & set(proved))
    if both:
        sys.exit(f"{WAIVERS.name}: {' '.join(both)} also listed as proved equivalent")
    return waivers


def write_results(results):
    previous = {}
    if RESULTS.exists():
        for text in RESULTS.read_text().splitlines()[1:]:
            fields = text.split("\t")
            previous[fields[0]] = fields
    for result in results:
        previous[result[0]] = result
    header = ["id", "unit", "kind", "file", "line", "target", "result", "seconds", "waiver"]
    lines = ["\t".join(header)]
    lines += ["\t".join(previous[key]) for key in sorted(previous)]
    RESULTS.write_text("\n".join(lines) + "\n")


# COPIES
def source_files():
    try:
        listing = subprocess.run(
            ["git", "ls-files", "-z", "--cached", "--others", "--exclude-standard"],
            cwd=ROOT, check=True, capture_output=True).stdout.decode()
        names = [name for name in listing.split("\0") if name]
    except (OSError, subprocess.CalledProcessError):
        names = [path.relative_to(ROOT).as_posix() for path in ROOT.rglob("*")
                 if path.is_file() and ".git" not in path.relative_to(ROOT).parts]
    return [name for name in names
            if not name.startswith("build/") and (ROOT / name).is_file()]


def make_copy(files, dest):
    if dest.exists():
        shutil.rmtree(dest)
    for name in files:
        target = dest / name
        target.parent.mkdir(parents=True, exist_ok=True)
        shutil.copy2(ROOT / name, target)


def plant(row, dest):
    path = dest / row["file"]
    if not path.exists():
        return False
    lines = path.read_text().split("\n")
    index = int(row["line"]) - 1
    if index >= len(lines) or lines[index] != row["old"]:
        return False
    lines[index] = row["new"]
    path.write_text("\n".join(lines))
    return True


def line_present(row):
    path = ROOT / row["file"]
    if not path.exists():
        return False
    lines = path.read_text().split("\n")
    index = int(row["line"]) - 1
    return index < len(lines) and lines[index] == row["old"]


# RUNS
def run_logged(command, cwd, log, limit=None, env=None):
    # One process group, so that a time-out or an interrupt stops every child of it.
    token = slots.take()
    start = time.monotonic()
    with open(log, "w") as handle:
        process = subprocess.Popen(command, cwd=cwd, env=env, stdout=handle,
                                   stderr=subprocess.STDOUT, stdin=subprocess.DEVNULL,
                                   start_new_session=True)
        with running_lock:
            running.add(process)
        try:
            code = process.wait(timeout=limit)
            timed_out = False
        except subprocess.TimeoutExpired:
            os.killpg(process.pid, signal.SIGKILL)
            process.wait()
            code, timed_out = None, True
        finally:
            with running_lock:
                running.discard(process)
            slots.give(token)
    return code, timed_out, time.monotonic() - start


def run_make(dest, target, make_args, limit):
    env = {key: value for key, value in os.environ.items() if key not in MAKE_VARIABLES}
    # Keep git inside the copy from finding the repository that holds it.
    env["GIT_CEILING_DIRECTORIES"] = str(WORK)
    return run_logged(["make", "--no-print-directory", target, *make_args], dest,
                      dest / "mutant.log", limit, env)


def compile_failed(dest):
    # Logs are read line by line, because a fault that floods a testbench with errors can write
    # gigabytes of them.
    paths = [dest / "mutant.log"]
    build = dest / "build"
    if build.exists():
        paths += sorted(build.rglob("*.log"))
    for path in paths:
        with open(path, errors="replace") as handle:
            if any(COMPILE_ERROR.match(line) for line in handle):
                return True
    return False


def outcome(dest, code, timed_out):
    # A wall-clock time-out and a compile error are not kills. Any other failure of the target,
    # which passed in an unchanged copy, is a kill by a check, an assertion, a mismatch or the
    # testbench watchdog.
    if timed_out:
        return "time-out"
    if code == 0:
        return "survived"
    if compile_failed(dest):
        return "build error"
    return "killed"


def baseline(files, target, make_args, limit):
    dest = WORK / "baseline" / target
    make_copy(files, dest)
    code, timed_out, seconds = run_make(dest, target, make_args, limit)
    return target, code == 0 and not timed_out, seconds


def mutant(files, row, make_args, limit):
    dest = WORK / row["id"]
    make_copy(files, dest)
    if not plant(row, dest):
        return row, "line gone", 0.0
    code, timed_out, seconds = run_make(dest, row["target"], make_args, limit)
    result = outcome(dest, code, timed_out)
    # The copy's build can hold gigabytes of logs. Its own log keeps its last megabyte.
    shutil.rmtree(dest / "build", ignore_errors=True)
    log = dest / "mutant.log"
    if log.stat().st_size > LOG_KEEP:
        with open(log, "rb") as handle:
            handle.seek(-LOG_KEEP, os.SEEK_END)
            tail = handle.read()
        log.write_bytes(tail)
    return row, result, seconds


# A row proved equivalent runs its proof in this tree instead of its test, because the proof
# reads the design and plants the fault in its own copy of the one file.
def proof(row, limit):
    dest = WORK / row["id"]
    if dest.exists():
        shutil.rmtree(dest)
    dest.mkdir(parents=True)
    command = [sys.executable, str(PROVE), row["id"]]
    if limit:
        command += ["--timeout", str(limit)]
    # prove.py bounds each engine by its own time-out, so the process has none here.
    code, _, seconds = run_logged(command, ROOT, dest / "proof.log")
    lines = (dest / "proof.log").read_text(errors="replace").splitlines()
    verdict = next((line for line in lines if line.startswith(("PASS", "FAIL"))), "no verdict")
    print(f"{row['id']:5s} {verdict}", flush=True)
    result = "proved" if code == 0 and verdict.startswith("PASS") else "not proved"
    return dict(row, target="proof"), result, seconds


def stop_all():
    with running_lock:
        for process in running:
            try:
                os.killpg(process.pid, signal.SIGKILL)
            except ProcessLookupError:
                pass


# MAIN
def main():
    parser = argparse.ArgumentParser(description="Run the planted faults of the mutant table.")
    parser.add_argument("ids", nargs="*", metavar="ID|VAR=VALUE",
                        help="rows to run (default: all), and variables handed to make")
    parser.add_argument("-j", "--jobs", type=int, default=4)
    parser.add_argument("--unit", action="append", default=[], help="run one unit's rows")
    parser.add_argument("--timeout", type=float,
                        help="seconds for one mutant (default: three times its target's "
                             "unchanged run, at least 1200)")
    parser.add_argument("--baseline-timeout", type=float, default=3600.0)
    parser.add_argument("--proofs", action="store_true",
                        help="run only the rows proved equivalent")
    parser.add_argument("--check", action="store_true",
                        help="only check that every row's line still reads its old text")
    args = parser.parse_args()

    # A relative path handed to make would point into the copy, which has no build/.
    make_args = []
    for arg in (arg for arg in args.ids if "=" in arg):
        name, value = arg.split("=", 1)
        if value and not os.path.isabs(value) and "/" in value and (ROOT / value).exists():
            value = str(ROOT / value)
        make_args.append(f"{name}={value}")
    wanted = [arg for arg in args.ids if "=" not in arg]
    table = read_table()
    known = {row["id"] for row in table}
    unknown = [name for name in wanted if name not in known]
    if unknown:
        sys.exit(f"no such mutant: {' '.join(unknown)}")
    proved = read_reasons(EQUIVALENT, known)
    waivers = read_waivers(known, proved)
    rows = [row for row in table
            if (not wanted or row["id"] in wanted) and (not args.unit or row["unit"] in args.unit)
            and (not args.proofs or row["id"] in proved)]
    if not rows:
        sys.exit("no mutant selected")

    if args.check:
        gone = [row for row in rows if not line_present(row)]
        same = [row for row in rows if row["old"] == row["new"]]
        for row in gone:
            print(f"{row['id']:5s} line gone   {row['file']}:{row['line']}")
        for row in same:
            print(f"{row['id']:5s} no change   {row['file']}:{row['line']}")
        print(f"mutants: {len(rows) - len(gone)} lines in place, {len(gone)} gone")
        return 1 if gone or same else 0

    WORK.mkdir(parents=True, exist_ok=True)
    files = source_files()
    targets = sorted({row["target"] for row in rows if row["id"] not in proved})
    results = []
    counts = {}
    try:
        with concurrent.futures.ThreadPoolExecutor(max_workers=max(1, args.jobs)) as pool:
            # PROOFS
            proofs = [pool.submit(proof, row, args.timeout) for row in rows if row["id"] in proved]

            # UNCHANGED COPIES
            # A target that fails with no fault planted would count every mutant as killed. The
            # mutants of a target start as soon as its unchanged copy has passed.
            checks = [pool.submit(baseline, files, target, make_args, args.baseline_timeout)
                      for target in targets]
            jobs = proofs
            for job in concurrent.futures.as_completed(checks):
                target, passed, seconds = job.result()
                print(f"{'base':5s} {'passed' if passed else 'FAILED':12s} {target} "
                      f"({seconds:.0f} s)", flush=True)

                # MUTANTS
                for row in rows:
                    if row["id"] in proved or row["target"] != target:
                        continue
                    if not passed:
                        results.append(report(row, "baseline failed", 0.0, waivers))
                        continue
                    limit = args.timeout or max(1200.0, 3.0 * seconds)
                    jobs.append(pool.submit(mutant, files, row, make_args, limit))
            for job in concurrent.futures.as_completed(jobs):
                row, result, seconds = job.result()
                results.append(report(row, result, seconds, waivers))
    except KeyboardInterrupt:
        stop_all()
        raise

    for fields in results:
        name = "waived" if fields[8] else fields[6]
        counts[name] = counts.get(name, 0) + 1
    write_results(results)
    order = [*PASSING, "waived", "survived", "not proved", "build error", "time-out", "line gone",
             "baseline failed"]
    print("mutants: " + ", ".join(f"{counts.get(name, 0)} {name}" for name in order))
    failed = [fields for fields in results if fields[6] not in PASSING and not fields[8]]
    print(f"mutants: {len(results) - len(failed)} passed, {len(failed)} failed")
    return 1 if failed else 0


def report(row, result, seconds, waivers):
    waiver = waivers.get(row["id"], "") if result not in PASSING else ""
    note = f"  waived: {waiver}" if waiver else ""
    print(f"{row['id']:5s} {result:12s} {row['unit']:9s} {row['kind']:8s} "
          f"{row['file']}:{row['line']}  {row['target']}  ({seconds:.0f} s){note}", flush=True)
    return [row["id"], row["unit"], row["kind"], row["file"], row["line"], row["target"], result,
            f"{seconds:.0f}", waiver]


if __name__ == "__main__":
    sys.exit(main())
