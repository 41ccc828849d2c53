#!/usr/bin/env bash
# Usage: dv/mutants/draw.sh [--counts]
set -euo pipefail

root=$(cd "$(dirname "${BASH_SOURCE[0]}")/../.." && pwd)
cd "$root"

python=${PYTHON:-python3}
table=dv/mutants/mutants.tsv
work=build/mutants/draw
seed=comber-npu-mutants
total=30

mkdir -p "$work"

# The draw program is kept in this file so that the operator list and the line rules travel
# with the script that uses them.
read -r -d '' program <<'PYTHON' || true
import math
import re
import sys
import textwrap
from pathlib import Path

# UNITS
UNITS = [
    ("spad", ["rtl/cmb_spad*.sv", "rtl/cmb_rr_arb.sv", "rtl/cmb_sram_sp.sv",
              "rtl/cmb_ram_1r1w.sv", "rtl/cmb_fifo.sv"]),
    ("cmdproc", ["rtl/cmb_cmdproc*.sv"]),
    ("dma", ["rtl/cmb_dma.sv", "rtl/cmb_dma_*.sv"]),
    ("store", ["rtl/cmb_dma_store*.sv"]),
    ("dispatch", ["rtl/cmb_dispatch*.sv"]),
    ("pe", ["rtl/cmb_wstage*.sv", "rtl/cmb_pe*.sv", "rtl/cmb_acc*.sv"]),
    ("fire", ["rtl/cmb_fire*.sv"]),
    ("merge", ["rtl/cmb_merge*.sv", "rtl/cmb_seg_mux.sv"]),
    ("ingest", ["rtl/cmb_ingest*.sv"]),
]
UNIT_TARGETS = {
    "spad": "unit-spad",
    "cmdproc": "unit-cmdproc",
    "dma": "unit-dma",
    "store": "unit-store",
    "dispatch": "unit-dispatch",
    "pe": "unit-acc",
    "fire": "unit-fire",
    "merge": "unit-merge",
    "ingest": "unit-ingest",
}
TOP_TARGET = "top-conv3x3_s1_p1_relu"

# Files that their unit's own test does not hold. The scratchpad testbench has no FIFO, so FIFO
# faults go to the DMA test, whose read side is built on FIFOs. The weight stage and its FC entry
# streams have testbenches of their own, apart from the accumulator's. The depthwise streams run
# only in the depthwise dispatcher test, and the merge sequencer and the record multiplexer only
# at the top level, because the command processor's test replaces the sequencer with a model.
FILE_TARGETS = {
    "rtl/cmb_fifo.sv": "unit-dma",
    "rtl/cmb_wstage.sv": "unit-wstage",
    "rtl/cmb_wstage_pe.sv": "unit-acc-stream",
    "rtl/cmb_dispatch_dw.sv": "unit-dispatch-dw",
    "rtl/cmb_dispatch_dw_stream.sv": "unit-dispatch-dw",
    "rtl/cmb_cmdproc_merge.sv": "top-merge_add_relu",
    "rtl/cmb_seg_mux.sv": "top-merge_add_relu",
}

# Rows that left the table keep their id and line here, so that no later draw takes them again.
RETIRED = "dv/mutants/retired.tsv"

# OPERATORS
OPERATORS = [
    "== to != and back",
    "< to >= and back",
    "<= to > and back (comparisons only)",
    "&& to || and back",
    "& to | and back",
    "+ to - and back",
    "drop a ! or ~",
    "add a ! to an if condition",
    "1'b1 to 1'b0 and back",
    "constant + 1 to + 2",
    "index [0] to [1]",
]

CONTROL_WORDS = {
    "valid", "ready", "state", "phase", "busy", "done", "start", "stop", "stall", "grant",
    "req", "ack", "en", "enable", "we", "re", "ce", "count", "cnt", "ptr", "head", "tail",
    "left", "remain", "remaining", "full", "empty", "pending", "outstanding", "credit",
    "flush", "abort", "last", "first", "idle", "active", "running", "push", "pop", "take",
    "taken", "issue", "issued", "hit", "error", "err", "fail", "failed", "irq", "overflow",
    "go", "advance", "accept", "clear", "release", "hold", "wait", "halt", "sel", "select",
    "bad", "ok",
}
NAME_SUFFIXES = {"q", "d", "n", "next", "r"}

TYPE_WORDS = {
    "logic", "bit", "int", "integer", "reg", "wire", "byte", "shortint", "longint", "automatic",
    "static", "localparam", "parameter", "typedef", "genvar", "var", "const", "signed",
    "unsigned",
}
SKIP = re.compile(r"\$(display|error|fatal|warning|info|finish)\b|\b(assert|assume|cover)\b")
CONDITION = re.compile(r"^(end\s+)?(else\s+)?(unique0?\s+|priority\s+)?"
                       r"(if|case|casez|casex|for|while)\b")
BLOCK_ONLY = re.compile(r"^(end|begin|else|endcase|endfunction|endtask|fork|join)"
                        r"(\s*:\s*\w+)?(\s+(else|begin)(\s*:\s*\w+)?)*\s*;?$")


def unit_files():
    taken = {}
    for unit, patterns in UNITS:
        for pattern in patterns:
            for path in sorted(Path(".").glob(pattern)):
                name = path.as_posix()
                if name.endswith("_pkg.sv"):
                    continue
                if unit == "dma" and name.startswith("rtl/cmb_dma_store"):
                    continue
                taken.setdefault(name, unit)
    return taken


# PARSING
def strip_comments(lines):
    code = []
    in_block = False
    for line in lines:
        out = []
        i = 0
        while i < len(line):
            if in_block:
                end = line.find("*/", i)
                if end < 0:
                    i = len(line)
                else:
                    in_block = False
                    i = end + 2
                continue
            if line.startswith("//", i):
                break
            if line.startswith("/*", i):
                in_block = True
                i += 2
                continue
            if line[i] == '"':
                end = line.find('"', i + 1)
                end = len(line) if end < 0 else end + 1
                out.append(line[i:end])
                i = end
                continue
            out.append(line[i])
            i += 1
        code.append("".join(out).rstrip())
    return code


def depth_map(text):
    # Nesting depth of (), [] and {} before each character.
    depths = []
    depth = 0
    for char in text:
        if char in ")]}":
            depth -= 1
        depths.append(depth)
        if char in "([{":
            depth += 1
    return depths


def matching_paren(text, start):
    depth = 0
    for i in range(start, len(text)):
        if text[i] == "(":
            depth += 1
        elif text[i] == ")":
            depth -= 1
            if depth == 0:
                return i
    return -1


def top_level(text, pattern):
    depths = depth_map(text)
    for match in re.finditer(pattern, text):
        if depths[match.start()] == 0:
            return match
    return None


def statement_head(code):
    # Skip the prefix (end, else, begin, if (...), for (...)) and return the offset where an
    # assignment may start, or -1 where a condition goes on past the line.
    text = code
    offset = 0
    while True:
        match = re.match(r"\s*(end|else|begin)\b(\s*:\s*\w+)?", text[offset:])
        if match:
            offset += match.end()
            continue
        match = re.match(r"\s*(if|for|while)\s*\(", text[offset:])
        if match:
            close = matching_paren(text, offset + match.end() - 1)
            if close < 0:
                return -1
            offset = close + 1
            continue
        break
    return offset


def assignment(code, offset):
    # Position and operator of a top-level assignment starting at offset, or None.
    rest = code[offset:]
    match = top_level(rest, r"(?<![=!<>+\-*/&|^%])(<=|=|\+=|-=|\|=|&=)(?!=)")
    if not match:
        match = re.match(r"\s*[\w.\[\]]+\s*(\+\+|--)", rest)
        if match:
            return offset + match.start(1), match.group(1)
        return None
    lhs = rest[:match.start()]
    if not re.fullmatch(r"\s*(assign\s+)?[\w.\[\]\s:+\-*'(),{}]*", lhs) or "?" in lhs:
        return None
    return offset + match.start(), match.group(1)


def case_label(code):
    depths = depth_map(code)
    for i, char in enumerate(code):
        if char in "=?<" and depths[i] == 0:
            return None
        if char == ":" and depths[i] == 0 and not code.startswith("::", i) \
                and (i == 0 or code[i - 1] != ":"):
            return i
    return None


def is_control_name(lhs):
    names = re.findall(r"[A-Za-z_]\w*", re.sub(r"\[[^\]]*\]", "", lhs))
    for name in names:
        if name == "assign":
            continue
        words = [word for word in re.split(r"[_.]", name.lower()) if word]
        words = [word for word in words if word not in NAME_SUFFIXES and not word.isdigit()]
        if any(word in CONTROL_WORDS for word in words):
            return True
    return False


def scan(path, unit):
    raw = Path(path).read_text().splitlines()
    code = strip_comments(raw)
    rows = []
    region = None          # always, function, assign
    region_depth = 0
    region_begun = False
    header_depth = None    # paren depth inside a module header
    begin_depth = 0
    case_depths = []
    function_name = ""
    statement = None       # kind of an unfinished statement
    for index, text in enumerate(code):
        number = index + 1
        stripped = text.strip()
        if not stripped:
            continue

        if header_depth is not None:
            header_depth += stripped.count("(") + stripped.count("[") \
                - stripped.count(")") - stripped.count("]")
            if header_depth <= 0 and stripped.endswith(";"):
                header_depth = None
            continue
        if re.match(r"(module|interface|package)\b", stripped):
            header_depth = stripped.count("(") - stripped.count(")")
            if stripped.endswith(";") and header_depth <= 0:
                header_depth = None
            continue

        words = re.findall(r"\b(begin|end|case|casez|casex|endcase)\b", stripped)
        opened = begin_depth

        if region is None:
            if re.match(r"always(_ff|_comb|_latch)?\b", stripped):
                region, region_depth, region_begun = "always", begin_depth, False
            elif re.match(r"function\b", stripped):
                region = "function"
                match = re.search(r"(\w+)\s*\(", stripped)
                function_name = match.group(1) if match else ""
                continue
            elif re.match(r"assign\b", stripped):
                region = "assign"

        for word in words:
            if word == "begin":
                begin_depth += 1
                region_begun = True
            elif word == "end":
                begin_depth -= 1
            elif word.startswith("case"):
                case_depths.append(begin_depth)
            elif word == "endcase" and case_depths:
                case_depths.pop()

        if region is None:
            continue
        if region == "function" and re.match(r"endfunction\b", stripped):
            region = None
            continue
        if region == "always" and re.match(r"always", stripped):
            if not region_begun and stripped.endswith(";"):
                region = None
            continue

        kind = None
        skip = (SKIP.search(stripped) or "\t" in raw[index]
                or BLOCK_ONLY.match(stripped)
                or stripped.split()[0].rstrip(";") in TYPE_WORDS
                or re.match(r"\w+_t\b", stripped)
                or stripped.startswith("endfunction"))
        if statement is not None:
            kind = statement
        elif not skip:
            if CONDITION.match(stripped):
                kind = "control"
            elif case_depths and case_depths[-1] == opened and case_label(stripped) is not None:
                label_end = case_label(stripped)
                found = assignment(stripped, label_end + 1)
                if found is None:
                    kind = "control"
                else:
                    lhs = stripped[label_end + 1:found[0]]
                    kind = "control" if is_control_name(lhs) else "data"
            elif stripped.startswith("return"):
                kind = "control" if is_control_name(function_name) else "data"
            else:
                found = assignment(stripped, statement_head(stripped))
                if found is not None:
                    lhs = stripped[:found[0]]
                    kind = "control" if found[1] in ("++", "--") or is_control_name(lhs) \
                        else "data"
                    if re.match(r"(assign\s+)?unused", lhs.strip()):
                        kind = "sink"
        if kind not in (None, "sink") and not skip:
            rows.append((unit, kind, path, number, raw[index]))
        statement = None if stripped.endswith((";", "begin")) or kind is None else kind
        if stripped.endswith("begin") or re.search(r"\bbegin\s*:\s*\w+$", stripped):
            statement = None

        if region == "assign" and stripped.endswith(";"):
            region = None
        elif region == "always" and region_begun and begin_depth <= region_depth:
            region = None
        elif region == "always" and not region_begun and stripped.endswith(";") \
                and not case_depths:
            region = None
    return rows


# FAULTS
def ranges(code):
    # Spans of [..:..] part selects, where + and - only change a width.
    spans = []
    depths = depth_map(code)
    for start, char in enumerate(code):
        if char != "[":
            continue
        depth = depths[start]
        for end in range(start + 1, len(code)):
            if code[end] == "]" and depths[end] == depth:
                inner = code[start + 1:end]
                if re.search(r"(?<!:):(?!:)", inner) and "?" not in inner:
                    spans.append((start, end))
                break
    return spans


def nonblocking(code):
    label = case_label(code)
    start = 0 if label is None else label + 1
    head = statement_head(code[start:])
    found = assignment(code, start + head) if head >= 0 else None
    if found and found[1] == "<=":
        return found[0]
    return -1


def first(code, pattern, skip=()):
    for match in re.finditer(pattern, code):
        if not any(start <= match.start() <= end for start, end in skip):
            return match
    return None


def mutate(line):
    code = strip_comments([line])[0]
    tail = line[len(code):]
    nba = nonblocking(code)
    part_selects = ranges(code)
    nba_span = [(nba, nba + 1)] if nba >= 0 else []

    def swap(match, table):
        old = match.group(0)
        return code[:match.start()] + table[old] + code[match.end():]

    # == and !=
    match = first(code, r"(?<![=!<>])(==|!=)(?!=)")
    if match:
        return 0, swap(match, {"==": "!=", "!=": "=="}) + tail
    # < and >=
    match = first(code, r"(?<![<>=-])(<|>=)(?![<=>])")
    if match and not (match.group(0) == ">=" and code[match.start() - 1:match.start()] == ">"):
        return 1, swap(match, {"<": ">=", ">=": "<"}) + tail
    # <= and >, comparisons only
    match = first(code, r"(?<![<>=!|-])(<=|>)(?![=>])", nba_span)
    if match:
        return 2, swap(match, {"<=": ">", ">": "<="}) + tail
    # && and ||
    match = first(code, r"&&|\|\|")
    if match:
        return 3, swap(match, {"&&": "||", "||": "&&"}) + tail
    # & and |
    match = first(code, r"(?<![&|])(&|\|)(?![&|=-])")
    if match:
        return 4, swap(match, {"&": "|", "|": "&"}) + tail
    # + and -
    match = first(code, r"(?<![+\-])(\+|-)(?![+\-:>])", part_selects)
    if match:
        return 5, swap(match, {"+": "-", "-": "+"}) + tail
    # drop ! or ~
    match = first(code, r"!(?!=)|~")
    if match:
        return 6, code[:match.start()] + code[match.end():] + tail
    # add ! to an if condition
    match = re.search(r"\bif\s*\(", code)
    if match:
        close = matching_paren(code, match.end() - 1)
        if close > 0:
            inner = code[match.end():close]
            return 7, code[:match.end()] + "!(" + inner + ")" + code[close:] + tail
    # 1'b1 and 1'b0
    match = first(code, r"1'b[01]\b")
    if match:
        return 8, swap(match, {"1'b1": "1'b0", "1'b0": "1'b1"}) + tail
    # + 1 to + 2
    match = first(code, r"\+\s*(\d*'[dDbBhH])?0*1\b(?!')", part_selects)
    if match:
        sized = re.match(r"\+\s*(\d+)'", match.group(0))
        two = (sized.group(1) + "'d2") if sized and int(sized.group(1)) > 1 else "2"
        return 9, code[:match.start()] + "+ " + two + code[match.end():] + tail
    # [0] to [1]
    match = first(code, r"\[0\]")
    if match:
        return 10, code[:match.start()] + "[1]" + code[match.end():] + tail
    return None


# COMMANDS
def candidates():
    rows = []
    for path, unit in sorted(unit_files().items()):
        rows.extend(scan(path, unit))
    return rows


def cmd_list(out):
    with open(out, "w") as handle:
        for unit, kind, path, number, text in candidates():
            fault = mutate(text)
            new = fault[1] if fault else ""
            handle.write("\t".join([unit, kind, path, str(number), text, new]) + "\n")


def read_list(name):
    rows = []
    for line in Path(name).read_text().splitlines():
        unit, kind, path, number, old, new = line.split("\t")
        rows.append((unit, kind, path, int(number), old, new))
    return rows


def cmd_counts(name):
    rows = read_list(name)
    print(f"{'unit':10s} {'control':>8s} {'data':>8s} {'total':>8s} {'faultable':>10s}")
    for unit, _ in UNITS:
        mine = [row for row in rows if row[0] == unit]
        control = sum(1 for row in mine if row[1] == "control")
        data = len(mine) - control
        faultable = sum(1 for row in mine if row[5])
        print(f"{unit:10s} {control:8d} {data:8d} {len(mine):8d} {faultable:10d}")
    control = sum(1 for row in rows if row[1] == "control")
    print(f"{'all':10s} {control:8d} {len(rows) - control:8d} {len(rows):8d} "
          f"{sum(1 for row in rows if row[5]):10d}")


def largest_remainder(weights, total, low, high):
    ideal = [total * weight / sum(weights) for weight in weights]
    share = [min(max(math.floor(value), lo), hi) for value, lo, hi in zip(ideal, low, high)]
    order = sorted(range(len(weights)), key=lambda i: ideal[i] - math.floor(ideal[i]),
                   reverse=True)
    while sum(share) < total:
        for i in order:
            if sum(share) < total and share[i] < high[i]:
                share[i] += 1
    while sum(share) > total:
        for i in reversed(order):
            if sum(share) > total and share[i] > low[i]:
                share[i] -= 1
    return share


def quotas(rows, total):
    names = [unit for unit, _ in UNITS]
    control = [sum(1 for row in rows if row[0] == unit and row[1] == "control" and row[5])
               for unit in names]
    data = [sum(1 for row in rows if row[0] == unit and row[1] == "data" and row[5])
            for unit in names]
    lines = [sum(1 for row in rows if row[0] == unit) for unit in names]
    per_unit = largest_remainder(lines, total, [1] * len(names),
                                 [c + d for c, d in zip(control, data)])
    low = [max(0, n - d) for n, d in zip(per_unit, data)]
    high = [min(n, c) for n, c in zip(per_unit, control)]
    weights = [n * c / max(c + d, 1) for n, c, d in zip(per_unit, control, data)]
    per_control = largest_remainder(weights, total // 2, low, high)
    result = {}
    for unit, n, c in zip(names, per_unit, per_control):
        result[(unit, "control")] = c
        result[(unit, "data")] = n - c
    return result


def read_table(name):
    header, rows = [], []
    if not Path(name).exists():
        return header, rows
    for line in Path(name).read_text().splitlines():
        if line.startswith("#") or line.startswith("id\t"):
            header.append(line)
        elif line:
            rows.append(line.split("\t"))
    return header, rows


def cmd_pick(order_name, table_name, seed, targets_name, total):
    order = read_list(order_name)
    available = set(Path(targets_name).read_text().split())
    header, table = read_table(table_name)
    _, retired = read_table(RETIRED)
    want = quotas(order, total)
    for row in table:
        want[(row[1], row[2])] = want.get((row[1], row[2]), 0) - 1
    seen = {(row[3], row[5]) for row in table + retired}
    picked = []
    for unit, kind, path, number, old, new in order:
        if len(table) + len(picked) >= total:
            break
        if not new or want[(unit, kind)] <= 0 or (path, old) in seen:
            continue
        want[(unit, kind)] -= 1
        seen.add((path, old))
        picked.append((unit, kind, path, number, old, new))

    names = [unit for unit, _ in UNITS]
    picked.sort(key=lambda row: (names.index(row[0]), row[2], row[3]))
    used = [int(row[0][1:]) for row in table + retired if row[0][1:].isdigit()]
    next_id = max(used, default=0) + 1
    lines = []
    if not header:
        notes = [
            "Deliberate test bugs. Each row is a one-line fault that dv/mutants/run.py plants in "
            "a copy of the design under build/mutants/ to show that the named test catches it. "
            "None of them is ever applied to the design itself.",
            f"The lines were drawn by dv/mutants/draw.sh with shuf and a fixed random source "
            f"(seed {seed}) from the logic lines of each unit's RTL: assignments, conditions and "
            "case items inside always blocks, functions and continuous assignments, leaving out "
            "the lint sinks (unused_*), which drive nothing. A line is control logic when it is "
            "a condition (if, case, case item, for) or assigns a name that contains a control "
            "word (valid, ready, state, busy, count, ptr, done, error and the like). Every other "
            "logic line is datapath. Half of the lines are control, and the units share the "
            "draw in proportion to their candidate lines. Each line takes the first of these "
            "operators that applies, at its first place on the line:",
        ]
        after = (
            "Later draws only add rows. A row leaves only when its mutant does not build or its "
            "line is gone, and then moves to dv/mutants/retired.tsv with the reason in its result "
            "column, so that no later draw takes that line again. The result column stays empty "
            "here (not run). Results are written to build/mutants/results.tsv."
        )
        for note in notes:
            lines += textwrap.wrap(note, 92, initial_indent="# ", subsequent_indent="# ")
            lines.append("#")
        lines.pop()
        lines += [f"#   {i + 1:2d}. {text}" for i, text in enumerate(OPERATORS)]
        lines.append("#")
        lines += textwrap.wrap(after, 92, initial_indent="# ", subsequent_indent="# ")
        lines.append("\t".join(["id", "unit", "kind", "file", "line", "old", "new", "target",
                                "result"]))
    for unit, kind, path, number, old, new in picked:
        target = FILE_TARGETS.get(path) or UNIT_TARGETS[unit]
        if target not in available:
            target = TOP_TARGET
        lines.append("\t".join([f"m{next_id:02d}", unit, kind, path, str(number), old, new,
                                target, ""]))
        next_id += 1
    short = {key: value for key, value in want.items() if value > 0}
    with open(table_name, "a") as handle:
        for line in lines:
            handle.write(line + "\n")
    print(f"draw: {len(picked)} rows added to {table_name}, {len(table) + len(picked)} in all")
    for (unit, kind), value in sorted(short.items()):
        print(f"draw: {unit} {kind} is {value} short, no faultable line left")


command = sys.argv[1]
if command == "list":
    cmd_list(sys.argv[2])
elif command == "counts":
    cmd_counts(sys.argv[2])
elif command == "pick":
    cmd_pick(sys.argv[2], sys.argv[3], sys.argv[4], sys.argv[5], int(sys.argv[6]))
PYTHON

# Fixed random source for shuf: SHA-256 of the seed and a counter, 1 MiB long.
random_source() {
  "$python" -c '
import hashlib, sys
seed = sys.argv[1].encode()
out = sys.stdout.buffer
for block in range(32768):
    out.write(hashlib.sha256(seed + block.to_bytes(4, "big")).digest())
' "$seed"
}

# CANDIDATES
"$python" -c "$program" list "$work/candidates.tsv"
"$python" -c "$program" counts "$work/candidates.tsv"
if [[ ${1:-} == --counts ]]; then
  exit 0
fi

# TARGETS THAT MAKE KNOWS
{ make -pRrq -f Makefile : 2>/dev/null || true; } \
  | sed -n 's/^\(\(unit\|top\)-[A-Za-z0-9_-]*\):.*/\1/p' | sort -u > "$work/targets.txt"

# DRAW
random_source > "$work/random.bin"
shuf --random-source="$work/random.bin" "$work/candidates.tsv" > "$work/order.tsv"
"$python" -c "$program" pick "$work/order.tsv" "$table" "$seed" "$work/targets.txt" "$total"
