#!/usr/bin/env python3
import argparse
import difflib
import hashlib
import math
import re
import subprocess
import sys
import tempfile
from pathlib import Path

ROOT = Path(__file__).resolve().parents[2]
TABLE = ROOT / "dv/mutants/mutants.tsv"
RETIRED = ROOT / "dv/mutants/retired.tsv"
SEED = "comber-npu-mutants"
COLUMNS = ["id", "unit", "kind", "file", "line", "old", "new", "target", "result"]

# UNITS
# A file belongs to the first unit whose pattern takes it.
UNITS = {
    "spad": ["cmb_spad*", "cmb_rr_arb", "cmb_sram_sp", "cmb_ram_1r1w", "cmb_fifo"],
    "cmdproc": ["cmb_cmdproc*"],
    "store": ["cmb_dma_store*"],
    "dma": ["cmb_dma", "cmb_dma_*"],
    "dispatch": ["cmb_dispatch*"],
    "pe": ["cmb_wstage*", "cmb_pe*", "cmb_acc*"],
    "fire": ["cmb_fire*"],
    "merge": ["cmb_merge*", "cmb_seg_mux"],
    "ingest": ["cmb_ingest*"],
}
UNIT_TARGETS = {"spad": "unit-spad", "cmdproc": "unit-cmdproc", "store": "unit-store",
                "dma": "unit-dma", "dispatch": "unit-dispatch", "pe": "unit-acc",
                "fire": "unit-fire", "merge": "unit-merge", "ingest": "unit-ingest"}
TOP_TARGET = "top-conv3x3_s1_p1_relu"

# Files that their unit's own test does not hold. The scratchpad testbench has no FIFO, so FIFO
# faults go to the DMA test. The weight stage and its FC entry streams have testbenches of their
# own. The depthwise streams run only in the depthwise dispatcher test, and the merge sequencer
# and the record multiplexer only at the top level, because the command processor's test
# replaces the sequencer with a model.
FILE_TARGETS = {
    "rtl/cmb_fifo.sv": "unit-dma",
    "rtl/cmb_wstage.sv": "unit-wstage",
    "rtl/cmb_wstage_pe.sv": "unit-acc-stream",
    "rtl/cmb_dispatch_dw.sv": "unit-dispatch-dw",
    "rtl/cmb_dispatch_dw_place.sv": "unit-dispatch-dw",
    "rtl/cmb_dispatch_dw_stream.sv": "unit-dispatch-dw",
    "rtl/cmb_cmdproc_merge.sv": "top-merge_add_relu",
    "rtl/cmb_seg_mux.sv": "top-merge_add_relu",
}

# OPERATORS
# Each line takes the first operator that applies, at its first place on the line. The pattern
# skips part selects, and <= to > skips the nonblocking assignment.
OPERATORS = [
    ("== to != and back", r"(?<![=!<>])(==|!=)(?!=)", {"==": "!=", "!=": "=="}),
    ("< to >= and back", r"(?<![<>=-])(<|>=)(?![<=>])", {"<": ">=", ">=": "<"}),
    ("<= to > and back (comparisons only)", r"(?<![<>=!|-])(<=|>)(?![=>])", {"<=": ">", ">": "<="}),
    ("&& to || and back", r"&&|\|\|", {"&&": "||", "||": "&&"}),
    ("& to | and back", r"(?<![&|])(&|\|)(?![&|=-])", {"&": "|", "|": "&"}),
    ("+ to - and back", r"(?<![+\-])(\+|-)(?![+\-:>])", {"+": "-", "-": "+"}),
    ("drop a ! or ~", r"!(?!=)|~", None),
    ("add a ! to an if condition", r"\bif\s*\(", None),
    ("1'b1 to 1'b0 and back", r"1'b[01]\b", {"1'b1": "1'b0", "1'b0": "1'b1"}),
    ("constant + 1 to + 2", r"\+\s*(\d*'[dDbBhH])?0*1\b(?!')", None),
    ("index [0] to [1]", r"\[0\]", {"[0]": "[1]"}),
]

CONTROL_WORDS = set("""valid ready state phase busy done start stop stall grant req ack en enable
    we re ce count cnt ptr head tail left remain remaining full empty pending outstanding credit
    flush abort last first idle active running push pop take taken issue issued hit error err fail
    failed irq overflow go advance accept clear release hold wait halt sel select bad ok""".split())
TYPE_WORDS = set("""logic bit int integer reg wire byte shortint longint automatic static
    localparam parameter typedef genvar var const signed unsigned""".split())
SKIP = re.compile(r"\$(display|error|fatal|warning|info|finish)\b|\b(assert|assume|cover)\b")
CONDITION = re.compile(r"^(end\s+)?(else\s+)?(unique0?\s+|priority\s+)?(if|case[zx]?|for|while)\b")
BLOCK_ONLY = re.compile(r"^((end|begin|else|endcase|endfunction|endtask|fork|join)"
                        r"(\s*:\s*\w+)?\s*)+;?$")
ASSIGN = re.compile(r"(?<![=!<>+\-*/&|^%])(<=|=|\+=|-=|\|=|&=)(?!=)")


# PARSING
def strip_comment(line, in_block):
    out, i = [], 0
    while i < len(line):
        if in_block:
            end = line.find("*/", i)
            in_block, i = end < 0, len(line) if end < 0 else end + 2
        elif line.startswith("//", i):
            break
        elif line.startswith("/*", i):
            in_block, i = True, i + 2
        else:
            out.append(line[i])
            i += 1
    return "".join(out).rstrip(), in_block


def depths(text):
    level, out = 0, []
    for char in text:
        level -= char in ")]}"
        out.append(level)
        level += char in "([{"
    return out


def close_paren(text, start):
    level = depths(text)
    return next((i for i in range(start + 1, len(text))
                 if text[i] == ")" and level[i] == level[start]), -1)


def selects(text):
    # Part selects [a:b], where + and - change only a width.
    level = depths(text)
    spans = []
    for start, char in enumerate(text):
        end = next((i for i in range(start + 1, len(text))
                    if char == "[" and text[i] == "]" and level[i] == level[start]), None)
        inner = text[start + 1:end] if end else ""
        if re.search(r"(?<!:):(?!:)", inner) and "?" not in inner:
            spans.append((start, end))
    return spans


def head(text):
    # Offset past end, else, begin and an if or for condition on the same line.
    offset = 0
    while True:
        match = re.match(r"\s*(end|else|begin)\b(\s*:\s*\w+)?", text[offset:])
        if match:
            offset += match.end()
            continue
        match = re.match(r"\s*(if|for|while)\s*\(", text[offset:])
        if not match:
            return offset
        offset = close_paren(text, offset + match.end() - 1) + 1
        if offset == 0:
            return -1


def assignment(text, offset):
    # Offset and operator of a top-level assignment at or after offset.
    level = depths(text)
    for match in ASSIGN.finditer(text, offset):
        if level[match.start()] == 0:
            lhs = text[offset:match.start()]
            if "?" in lhs or not re.fullmatch(r"\s*(assign\s+)?[\w.\[\]\s:+\-*'(),{}]*", lhs):
                return None
            return match.start(), match.group(1)
    match = re.match(r"\s*[\w.\[\]]+\s*(\+\+|--)", text[offset:])
    return (offset + match.start(1), match.group(1)) if match else None


def case_label(text):
    level = depths(text)
    for i, char in enumerate(text):
        if char in "=?<" and level[i] == 0:
            return None
        if char == ":" and level[i] == 0 and text[i - 1:i + 2].count(":") == 1:
            return i
    return None


def control_name(text):
    names = re.findall(r"[A-Za-z_]\w*", re.sub(r"\[[^\]]*\]", "", text))
    return any(word in CONTROL_WORDS for name in names if name != "assign"
               for word in re.split(r"[_.]", name.lower()))


def classify(text, in_case, function):
    if CONDITION.match(text):
        return "control"
    label = case_label(text) if in_case else None
    if label is not None:
        found = assignment(text, label + 1)
        return "control" if found is None or control_name(text[label + 1:found[0]]) else "data"
    if text.startswith("return"):
        return "control" if control_name(function) else "data"
    found = assignment(text, max(head(text), 0))
    if found is None:
        return None
    lhs = text[:found[0]]
    if re.match(r"\s*(assign\s+)?unused", lhs):
        return "sink"
    return "control" if found[1] in ("++", "--") or control_name(lhs) else "data"


def logic_lines(path):
    # Lines of always blocks, functions and continuous assignments, with their kind.
    raw = path.read_text().splitlines()
    region, start_depth, begun, header, carry = None, 0, False, None, None
    depth, cases, function, in_block = 0, [], "", False
    for number, line in enumerate(raw, 1):
        text, in_block = strip_comment(line, in_block)
        text = text.strip()
        if not text:
            continue
        if header is not None or re.match(r"(module|interface|package)\b", text):
            header = (header or 0) + text.count("(") - text.count(")")
            header = None if header <= 0 and text.endswith(";") else header
            continue
        opened = depth
        if region is None:
            match = re.match(r"(always|function|assign)\w*\b", text)
            if match:
                region, start_depth, begun = match.group(1), depth, False
                if region == "function":
                    name = re.search(r"(\w+)\s*\(", text)
                    function = name.group(1) if name else ""
                    continue
        for word in re.findall(r"\b(begin|end|case[zx]?|endcase)\b", text):
            if word == "begin":
                depth, begun = depth + 1, True
            elif word == "end":
                depth -= 1
            elif word == "endcase":
                cases.pop()
            else:
                cases.append(depth)
        if region is None or text.startswith("endfunction"):
            region = None
            continue
        if region == "always" and text.startswith("always"):
            continue
        skipped = (SKIP.search(text) or "\t" in line or BLOCK_ONLY.match(text)
                   or text.split()[0].rstrip(";") in TYPE_WORDS or re.match(r"\w+_t\b", text))
        kind = carry if carry else None if skipped else \
            classify(text, bool(cases) and cases[-1] == opened, function)
        if kind not in (None, "sink") and not skipped:
            yield kind, number, line
        carry = None if kind is None or text.endswith((";", "begin")) \
            or re.search(r"\bbegin\s*:\s*\w+$", text) else kind
        if region == "assign" and text.endswith(";") or region == "always" and (
                begun and depth <= start_depth or not begun and text.endswith(";") and not cases):
            region = None


def mutate(line):
    text, _ = strip_comment(line, False)
    tail = line[len(text):]
    label = case_label(text)
    start = 0 if label is None else label + 1
    offset = head(text[start:])
    nba = assignment(text, start + offset) if offset >= 0 else None
    keep = selects(text)
    if nba and nba[1] == "<=":
        keep = keep + [(nba[0], nba[0] + 1)]
    for index, (_, pattern, table) in enumerate(OPERATORS):
        spans = keep if index in (2, 5, 9) else []
        match = next((m for m in re.finditer(pattern, text)
                      if not any(a <= m.start() <= b for a, b in spans)), None)
        if not match or index == 1 and match.group(0) == ">=" and text[match.start() - 1] == ">":
            continue
        before, after = text[:match.start()], text[match.end():]
        if table:
            return before + table[match.group(0)] + after + tail
        if index == 6:
            return before + after + tail
        if index == 7:
            close = close_paren(text, match.end() - 1)
            if close > 0:
                return text[:match.end()] + "!(" + text[match.end():close] + ")" + \
                    text[close:] + tail
            continue
        sized = re.match(r"\+\s*(\d+)'", match.group(0))
        two = sized.group(1) + "'d2" if sized and int(sized.group(1)) > 1 else "2"
        return before + "+ " + two + after + tail
    return None


# TABLES
def read(path):
    if not path.exists():
        return [], []
    lines = [line.rstrip() for line in path.read_text().splitlines()]
    notes = [line for line in lines if line.startswith("#") or line.startswith("id\t")]
    rows = [dict(zip(COLUMNS, line.split("\t"))) for line in lines
            if line and not line.startswith("#") and not line.startswith("id\t")]
    return notes, rows


def write(path, notes, rows):
    notes = notes or ["\t".join(COLUMNS)]
    body = ["\t".join(row.get(column, "") for column in COLUMNS) for row in rows]
    path.write_text("\n".join(notes + body) + "\n")


def candidates():
    found = []
    for unit, patterns in UNITS.items():
        for pattern in patterns:
            for path in sorted(ROOT.glob(f"rtl/{pattern}.sv")):
                name = path.relative_to(ROOT).as_posix()
                if name.endswith("_pkg.sv") or any(row[2] == name for row in found):
                    continue
                found += [(unit, kind, name, number, line, mutate(line))
                          for kind, number, line in logic_lines(path)]
    return found


def shares(weights, total, low, high):
    # Largest remainder, held between low and high.
    ideal = [total * weight / max(sum(weights), 1) for weight in weights]
    share = [min(max(math.floor(value), lo), hi) for value, lo, hi in zip(ideal, low, high)]
    order = sorted(range(len(ideal)), key=lambda i: math.floor(ideal[i]) - ideal[i])
    for step, pick in ((1, order), (-1, order[::-1])):
        for i in pick * len(ideal):
            if (sum(share) - total) * step < 0 and low[i] <= share[i] + step <= high[i]:
                share[i] += step
    return share


def quotas(found, total):
    units = list(UNITS)
    lines = [sum(row[0] == unit for row in found) for unit in units]
    faults = {(unit, kind): sum(row[0] == unit and row[1] == kind and bool(row[5])
                                for row in found) for unit in units for kind in ("control", "data")}
    per_unit = shares(lines, total, [1] * len(units),
                      [faults[unit, "control"] + faults[unit, "data"] for unit in units])
    low = [max(0, n - faults[unit, "data"]) for unit, n in zip(units, per_unit)]
    high = [min(n, faults[unit, "control"]) for unit, n in zip(units, per_unit)]
    weights = [n * faults[unit, "control"] / max(faults[unit, "control"] + faults[unit, "data"], 1)
               for unit, n in zip(units, per_unit)]
    control = shares(weights, total // 2, low, high)
    return {**{(u, "control"): c for u, c in zip(units, control)},
            **{(u, "data"): n - c for u, n, c in zip(units, per_unit, control)}}


def make_targets():
    listing = subprocess.run(["make", "-pRrq", "-f", "Makefile", ":"], cwd=ROOT,
                             capture_output=True, text=True).stdout
    return set(re.findall(r"^((?:unit|top)-[\w-]+):", listing, re.MULTILINE))


def shuffled(found):
    # shuf with a fixed random source: SHA-256 of the seed and a counter.
    source = b"".join(hashlib.sha256(SEED.encode() + block.to_bytes(4, "big")).digest()
                      for block in range(32768))
    with tempfile.NamedTemporaryFile() as random_file:
        random_file.write(source)
        random_file.flush()
        lines = "".join("\t".join(map(str, row[:5])) + "\t" + (row[5] or "") + "\n"
                        for row in found)
        order = subprocess.run(["shuf", f"--random-source={random_file.name}"], input=lines,
                               capture_output=True, text=True, check=True).stdout
    return [tuple(line.split("\t")) for line in order.splitlines()]


# RELOCATION
def loose(text):
    return "".join(r"\s*" if char.isspace() else re.escape(char) for char in text)


def placed(row, line):
    # The row's old and new text on a line that holds the old text, perhaps with other spacing
    # or joined to its neighbours. The fault stays at the same operator.
    old, new = row["old"], row["new"]
    if line == old:
        return old, new
    start = next((i for i, (a, b) in enumerate(zip(old, new)) if a != b), min(len(old), len(new)))
    end = next((i for i in range(min(len(old), len(new)) - start)
                if old[-1 - i] != new[-1 - i]), min(len(old), len(new)) - start)
    pattern = (r"(?<!\w)" + loose(old[:start].lstrip()) + "(" + loose(old[start:len(old) - end])
               + ")" + loose(old[len(old) - end:].rstrip()) + r"(?!\w)")
    match = re.search(pattern, line)
    if not match:
        return None
    return line, line[:match.start(1)] + new[start:len(new) - end] + line[match.end(1):]


def git(*args):
    return subprocess.run(["git", *args], cwd=ROOT, capture_output=True, text=True).stdout


def carry(before, after, number):
    # Line number across one change, into the most similar line of a changed block.
    matcher = difflib.SequenceMatcher(None, before, after, autojunk=False)
    for tag, low, high, new_low, new_high in matcher.get_opcodes():
        if low < number <= high:
            if tag == "equal":
                return new_low + number - low
            text = " ".join(before[number - 1].split())
            score = {i + 1: difflib.SequenceMatcher(None, text, " ".join(after[i].split())).ratio()
                     for i in range(new_low, new_high)}
            best = max(score, key=score.get, default=None)
            return best if best and score[best] > 0.6 else None
    return None


def follow(row, lines):
    # The row's line carried through each commit of its file since the table's last commit, and
    # through the changes not yet committed.
    since = git("log", "-1", "--format=%H", "--", str(TABLE)).strip()
    number = int(row["line"])
    for start in (since, "HEAD") if since else ("HEAD",):
        before = git("show", f"{start}:{row['file']}").split("\n")
        if number > len(before) or not placed(row, before[number - 1]):
            continue
        commits = git("log", "--reverse", "--format=%H", f"{start}..HEAD", "--", row["file"])
        for commit in commits.split():
            after = git("show", f"{commit}:{row['file']}").split("\n")
            number, before = carry(before, after, number), after
            if number is None:
                return None
        return carry(before, lines, number)
    return None


def relocate(notes, rows, retired_notes, retired):
    # A row follows its text to where the diff takes its line, else to the copy nearest its old
    # line, and keeps its fault on a line that was only re-indented or joined. A row whose text
    # is nowhere in its file is retired.
    kept = []
    for row in rows:
        path = ROOT / row["file"]
        lines = path.read_text().split("\n") if path.exists() else []
        places = [i for i, line in enumerate(lines, 1) if placed(row, line)]
        places = [i for i in places if lines[i - 1] == row["old"]] or places
        if not places:
            print(f"{row['id']}: line gone, retired")
            retired.append({**row, "result": "line gone"})
            continue
        guess = follow(row, lines)
        number = guess if guess in places else \
            min(places, key=lambda i: abs(i - (guess or int(row["line"]))))
        old, new = placed(row, lines[number - 1])
        if number != int(row["line"]) or old != row["old"]:
            change = "moved" if old == row["old"] else "reformatted"
            print(f"{row['id']}: line {row['line']} {change}, now {number}")
        kept.append({**row, "line": str(number), "old": old, "new": new})
    write(TABLE, notes, kept)
    write(RETIRED, retired_notes, retired)
    return kept


# COMMANDS
def draw(total):
    notes, rows = read(TABLE)
    retired_notes, retired = read(RETIRED)
    rows = relocate(notes, rows, retired_notes, retired)
    found = candidates()
    want = quotas(found, total)
    for row in rows:
        want[row["unit"], row["kind"]] -= 1
    taken = {(row["file"], row["old"]) for row in rows + retired}
    targets = make_targets()
    next_id = 1 + max(int(row["id"][1:]) for row in rows + retired)
    added = []
    for unit, kind, name, number, old, new in shuffled(found):
        if len(rows) + len(added) >= total:
            break
        if not new or want[unit, kind] <= 0 or (name, old) in taken:
            continue
        want[unit, kind] -= 1
        taken.add((name, old))
        target = FILE_TARGETS.get(name, UNIT_TARGETS[unit])
        added.append({"id": f"m{next_id:02d}", "unit": unit, "kind": kind, "file": name,
                      "line": number, "old": old, "new": new,
                      "target": target if target in targets else TOP_TARGET})
        next_id += 1
    units = list(UNITS)
    added.sort(key=lambda row: (units.index(row["unit"]), row["file"], int(row["line"])))
    for number, row in enumerate(added, next_id - len(added)):
        row["id"] = f"m{number:02d}"
    write(TABLE, notes, rows + added)
    print(f"draw: {len(added)} rows added, {len(rows) + len(added)} in all")
    for (unit, kind), short in sorted(want.items()):
        if short > 0:
            print(f"draw: {unit} {kind} is {short} short, no faultable line left")


def counts():
    found = candidates()
    print(f"{'unit':10s} {'control':>8s} {'data':>8s} {'faultable':>10s}")
    for unit in list(UNITS) + ["all"]:
        mine = [row for row in found if unit in (row[0], "all")]
        control = sum(row[1] == "control" for row in mine)
        print(f"{unit:10s} {control:8d} {len(mine) - control:8d} "
              f"{sum(bool(row[5]) for row in mine):10d}")


def main():
    parser = argparse.ArgumentParser(description="Draw mutant rows into the table.")
    parser.add_argument("--counts", action="store_true", help="only count candidate lines")
    parser.add_argument("--relocate", action="store_true", help="only relocate the rows")
    parser.add_argument("--total", type=int, default=60, help="rows the table should hold")
    args = parser.parse_args()
    if args.counts:
        counts()
    elif args.relocate:
        notes, rows = read(TABLE)
        retired_notes, retired = read(RETIRED)
        relocate(notes, rows, retired_notes, retired)
    else:
        draw(args.total)


if __name__ == "__main__":
    sys.exit(main())
