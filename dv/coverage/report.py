#!/usr/bin/env python3
"""Merges the coverage data of every run and checks line and branch coverage of the design."""

import argparse
import glob
import os
import re
import subprocess
import sys
from collections import defaultdict

LINE_TARGET = 95.0
BRANCH_TARGET = 90.0
UNIT_LINE_TARGET = 90.0

# Files go to the first unit whose prefix they carry, and to shared otherwise.
UNITS = [
    ("cmdproc", "cmb_cmdproc"),
    ("dma", "cmb_dma"),
    ("dispatch", "cmb_dispatch"),
    ("fire", "cmb_fire"),
    ("merge", "cmb_merge"),
    ("ingest", "cmb_ingest"),
    ("spad", "cmb_spad"),
    ("wstage", "cmb_wstage"),
    ("pe", "cmb_pe"),
    ("pe", "cmb_acc"),
]

# Arms of if, else and case statements are line points, ternaries and lone ifs branch points.
ARMS = {"if", "else", "elsif", "case"}
REASONS = ("unreachable", "parameter")


def unit_of(path):
    name = os.path.basename(path)
    for unit, prefix in UNITS:
        if name.startswith(prefix):
            return unit
    return "shared"


def design_files(file_list):
    files = []
    with open(file_list, encoding="ascii") as handle:
        for text in handle:
            path = text.strip()
            if re.fullmatch(r"rtl/[^/]+\.sv", path):
                files.append(path)
    return files


def read_points(path):
    """Yields the keys and count of every point of a coverage data file, and raises ValueError on a line
    that is neither a comment nor a point."""
    with open(path, encoding="utf-8", errors="replace") as handle:
        for number, text in enumerate(handle, 1):
            text = text.rstrip("\n")
            if text.startswith("#"):
                continue
            match = re.fullmatch(r"C '(.*)' (\d+)", text)
            if not match:
                raise ValueError(f"{path}:{number}: not a coverage point: {text[:80]}")
            keys = {}
            for field in match.group(1).split("\x01"):
                if "\x02" in field:
                    key, value = field.split("\x02", 1)
                    keys[key] = value
            yield keys, int(match.group(2))


def line_range(text):
    lines = set()
    for part in text.split(","):
        if "-" in part:
            low, high = part.split("-")
            lines.update(range(int(low), int(high) + 1))
        elif part:
            lines.add(int(part))
    return lines


def table_lines(path):
    """Numbered lines of a table file, split into three fields, without blank and comment lines."""
    with open(path, encoding="utf-8") as handle:
        for number, text in enumerate(handle, 1):
            text = text.strip()
            if text and not text.startswith("#"):
                yield number, text, text.split(None, 2)


def read_exclusions(path):
    """Entries of the form 'file:line kind reason', kind being line, branch or branch:ARM.

    An excluded branch takes the lines of its arm with it.
    """
    entries = []
    errors = []
    for number, text, parts in table_lines(path):
        match = re.fullmatch(r"(rtl/[^:]+):(\d+)", parts[0])
        if len(parts) < 3 or not match or not re.fullmatch(r"line|branch(:\w+)?", parts[1]):
            errors.append(f"{path}:{number}: not 'file:line kind reason': {text}")
            continue
        if not parts[2].startswith(REASONS):
            errors.append(f"{path}:{number}: the reason must begin with {' or '.join(REASONS)}")
            continue
        entries.append({"file": match.group(1), "line": int(match.group(2)), "kind": parts[1],
                        "reason": parts[2], "used": False, "where": f"{path}:{number}"})
    return entries, errors


def excluded(entries, path, line, arm=None):
    for entry in entries:
        if entry["file"] != path or entry["line"] != line:
            continue
        if arm is None and entry["kind"] == "line":
            return entry
        if arm is not None and entry["kind"] in ("branch", f"branch:{arm}"):
            return entry
    return None


def read_reasons(path):
    """Entries of the form 'covergroup.point pattern reason'. The pattern has one field per coverpoint of the
    point, separated by commas, each a bin name, several joined by '|', or '*' for any bin."""
    entries = []
    errors = []
    for number, text, parts in table_lines(path):
        if len(parts) < 3 or parts[0].count(".") != 1:
            errors.append(f"{path}:{number}: not 'covergroup.point pattern reason': {text}")
            continue
        fields = [field.split("|") for field in parts[1].split(",")]
        entries.append({"point": parts[0], "fields": fields, "text": parts[1], "reason": parts[2],
                        "where": f"{path}:{number}"})
    return entries, errors


def reason_of(entries, group, point, name):
    components = name.split("_x_")
    for entry in entries:
        if entry["point"] != f"{group}.{point}" or len(entry["fields"]) != len(components):
            continue
        if all(field == ["*"] or component in field for field, component in zip(entry["fields"], components)):
            return entry
    return None


def read_known(path, units):
    """Entries of the form 'scope measure reason', scope being design or a unit and measure lines or
    branches: thresholds that are known to be missed."""
    known = {}
    errors = []
    for number, text, parts in table_lines(path):
        if len(parts) < 3 or parts[0] not in units | {"design"} or parts[1] not in ("lines", "branches"):
            errors.append(f"{path}:{number}: not 'design|UNIT lines|branches reason': {text}")
            continue
        known[(parts[0], parts[1])] = {"reason": parts[2], "where": f"{path}:{number}", "used": False}
    return known, errors


def print_phases(runs_folder, builds_folder, started_path):
    """Wall time of the builds, the unit runs and the top-level runs, each from the first start to the last
    end of its jobs, counted from the start of make coverage."""
    with open(started_path, encoding="ascii") as handle:
        started = int(handle.read())
    phases = defaultdict(list)
    for folder, name in ((builds_folder, "builds"), (runs_folder, None)):
        for path in glob.glob(os.path.join(folder, "*.time")):
            with open(path, encoding="ascii") as handle:
                start, end = (int(word) for word in handle.read().split())
            phase = name or ("top runs" if os.path.basename(path).startswith("top-") else "unit runs")
            phases[phase].append((start - started, end - started))
    for phase in ("builds", "unit runs", "top runs"):
        spans = phases.get(phase)
        if not spans:
            print(f"{phase}: none ran")
            continue
        first = min(start for start, _ in spans)
        last = max(end for _, end in spans)
        busy = sum(end - start for start, end in spans)
        print(f"{phase}: {len(spans)} jobs from {first} s to {last} s, {last - first} s of wall time, "
              f"{busy} s summed")


def percent(hit, total):
    return 100.0 * hit / total if total else 100.0


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--runs", required=True, help="file with the names of every run")
    parser.add_argument("--data", required=True, help="folder of the runs' data, pass markers and logs")
    parser.add_argument("--files", required=True, help="file list of the design")
    parser.add_argument("--exclude", required=True)
    parser.add_argument("--bins", required=True, help="reasons of the functional coverage bins left empty")
    parser.add_argument("--known", required=True, help="thresholds known to be missed, with their reasons")
    parser.add_argument("--out", required=True)
    parser.add_argument("--builds", help="folder of the builds' time files, printed with the runs' as phases")
    parser.add_argument("--started", help="file with the start time of make coverage")
    args = parser.parse_args()
    failures = []

    # PHASES
    if args.builds and args.started:
        print_phases(args.data, args.builds, args.started)

    # RUNS
    with open(args.runs, encoding="ascii") as handle:
        runs = handle.read().split()
    failed = [run for run in runs if not os.path.exists(os.path.join(args.data, run + ".pass"))]
    print(f"runs: {len(runs) - len(failed)} passed, {len(failed)} failed")
    for run in failed:
        print(f"  failed: {run}, log in {os.path.join(args.data, run + '.log')}")
    if failed:
        failures.append(f"{len(failed)} runs failed")

    # MERGE
    # A run writes its own data file, or one per case named after the run.
    data = []
    for run in runs:
        files = glob.glob(os.path.join(args.data, run + ".dat")) or \
            glob.glob(os.path.join(args.data, glob.escape(run) + "-*.dat"))
        if not files:
            failures.append(f"run {run} left no coverage data in {args.data}")
        data.extend(files)
    if not data:
        print("FAIL coverage: no coverage data")
        return 1
    merged = os.path.join(args.out, "merged.dat")
    result = subprocess.run(["verilator_coverage", "--write", merged] + data, capture_output=True, text=True,
                            check=False)
    if result.returncode != 0 or not os.path.exists(merged):
        print(result.stdout + result.stderr)
        print("FAIL coverage: verilator_coverage could not merge the data")
        return 1

    # POINTS
    design = set(design_files(args.files))
    lines = defaultdict(dict)
    branches = defaultdict(dict)
    bins = defaultdict(dict)
    arm_lines = defaultdict(dict)
    try:
        points = list(read_points(merged))
    except ValueError as error:
        print(f"FAIL coverage: {error}")
        return 1
    for keys, count in points:
        path = os.path.relpath(keys.get("f", ""))
        kind = keys.get("t", "")
        if kind == "covergroup":
            group = keys.get("page", "").split("/", 1)[-1]
            name = keys.get("h", "")
            bins[group][name] = bins[group].get(name, 0) + count
            continue
        if path not in design:
            continue
        arm = keys.get("o", "")
        if kind == "branch" or (kind == "line" and arm in ARMS):
            key = (int(keys["l"]), int(keys.get("n", 0)), arm)
            branches[path][key] = max(branches[path].get(key, 0), count)
            arm_lines[path][key] = line_range(keys.get("S", ""))
        if kind in ("line", "branch"):
            for line in line_range(keys.get("S", "")):
                lines[path][line] = max(lines[path].get(line, 0), count)
    # Packages of declarations and modules of instances alone have no points.
    for path in sorted(design - set(lines)):
        print(f"no coverage points in {path}")

    # EXCLUSIONS
    entries, errors = read_exclusions(args.exclude)
    failures.extend(errors)
    totals = defaultdict(lambda: [0, 0, 0, 0])
    missed = []
    for path in sorted(design):
        unit = unit_of(path)

        # The lines of an excluded arm go with it.
        arm_entries = {}
        for key in branches[path]:
            entry = excluded(entries, path, key[0], key[2])
            if entry:
                for line in arm_lines[path][key]:
                    arm_entries[line] = entry

        for line, count in sorted(lines[path].items()):
            entry = excluded(entries, path, line) or arm_entries.get(line)
            if entry:
                entry["used"] = True
                if count:
                    failures.append(f"{entry['where']}: {path}:{line} is excluded but was reached")
                continue
            totals[unit][0] += count > 0
            totals[unit][1] += 1
            if not count:
                missed.append(f"{path}:{line} line")
        for (line, column, arm), count in sorted(branches[path].items()):
            entry = excluded(entries, path, line, arm)
            if entry:
                entry["used"] = True
                if count:
                    failures.append(f"{entry['where']}: {path}:{line} {arm} is excluded but was reached")
                continue
            totals[unit][2] += count > 0
            totals[unit][3] += 1
            if not count:
                missed.append(f"{path}:{line}:{column} branch {arm}")
    for entry in entries:
        if not entry["used"]:
            failures.append(f"{entry['where']}: {entry['file']}:{entry['line']} {entry['kind']} matches no point")

    # CODE COVERAGE
    known, errors = read_known(args.known, {unit for unit, _ in UNITS} | {"shared"})
    failures.extend(errors)
    known_misses = []

    def check(scope, measure, value, target):
        entry = known.get((scope, measure))
        if value >= target:
            return
        if entry:
            entry["used"] = True
            known_misses.append(f"known miss: {scope} {measure} {value:.1f} %, below {target} %: {entry['reason']}")
        else:
            failures.append(f"{scope}: {value:.1f} % of {measure}, below {target} %")

    print()
    print(f"{'unit':<10} {'lines':<15} {'%':>6}  {'branches':<15} {'%':>6}")
    whole = [0, 0, 0, 0]
    for unit in sorted(totals):
        figures = totals[unit]
        whole = [a + b for a, b in zip(whole, figures)]
        line_percent = percent(figures[0], figures[1])
        print(f"{unit:<10} {f'{figures[0]}/{figures[1]}':<15} {line_percent:>6.1f}  {f'{figures[2]}/{figures[3]}':<15} "
              f"{percent(figures[2], figures[3]):>6.1f}")
        check(unit, "lines", line_percent, UNIT_LINE_TARGET)
    line_percent = percent(whole[0], whole[1])
    branch_percent = percent(whole[2], whole[3])
    print(f"{'design':<10} {f'{whole[0]}/{whole[1]}':<15} {line_percent:>6.1f}  {f'{whole[2]}/{whole[3]}':<15} "
          f"{branch_percent:>6.1f}")
    print(f"excluded: {sum(entry['used'] for entry in entries)} entries of {args.exclude}")
    check("design", "lines", line_percent, LINE_TARGET)
    check("design", "branches", branch_percent, BRANCH_TARGET)
    for miss in known_misses:
        print(miss)
    # A known miss whose threshold is met again is only noted, so that its line can be removed.
    for (scope, measure), entry in sorted(known.items()):
        if not entry["used"]:
            print(f"note: {entry['where']}: {scope} {measure} meets its threshold")
    missed_path = os.path.join(args.out, "missed.txt")
    with open(missed_path, "w", encoding="ascii") as handle:
        handle.write("\n".join(missed) + "\n")
    print(f"lines and branches never reached: {missed_path}")

    # FUNCTIONAL COVERAGE
    # The empty bins are listed by their reason, and those without one by name.
    if not bins:
        failures.append("no covergroup data")
    reasons, errors = read_reasons(args.bins)
    failures.extend(errors)
    used = set()
    report = []
    summary = []
    for group in sorted(bins):
        by_point = defaultdict(dict)
        for name, count in bins[group].items():
            parts = name.split(".")
            point = parts[1] if len(parts) > 2 else group
            by_point[point][parts[-1]] = count
        report.append(f"covergroup {group}")
        summary.append(f"covergroup {group}")
        for point in sorted(by_point):
            values = by_point[point]
            hit = sum(1 for count in values.values() if count)
            report.append(f"  {point}: {hit} of {len(values)} bins hit")
            summary.append(f"  {point}: {hit} of {len(values)} bins hit")
            grouped = defaultdict(list)
            for name in sorted(name for name, count in values.items() if not count):
                entry = reason_of(reasons, group, point, name)
                grouped[entry["where"] if entry else None].append(name)
                report.append(f"    missed {name}")
            for entry in reasons:
                if entry["where"] in grouped:
                    used.add(entry["where"])
                    summary.append(f"    {len(grouped[entry['where']])} empty {entry['text']}: {entry['reason']}")
            for name in grouped.get(None, []):
                summary.append(f"    empty {name}: no reason given")
    # A reason whose bins were all hit is only noted, because new cases fill bins.
    for entry in reasons:
        if entry["where"] not in used:
            summary.append(f"note: {entry['where']}: {entry['point']} {entry['text']} matches no empty bin")
    functional_path = os.path.join(args.out, "functional.txt")
    with open(functional_path, "w", encoding="ascii") as handle:
        handle.write("\n".join(report) + "\n")
    print()
    print("\n".join(summary))
    print(f"every bin hit count and every missed bin: {functional_path}")

    print()
    for failure in failures:
        print(f"FAIL coverage: {failure}")
    if not failures:
        print("PASS coverage")
    return 1 if failures else 0


if __name__ == "__main__":
    sys.exit(main())
