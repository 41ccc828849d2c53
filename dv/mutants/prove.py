#!/usr/bin/env python3
import argparse
import json
import re
import resource
import shutil
import subprocess
import sys
import time
from pathlib import Path

ROOT = Path(__file__).resolve().parents[2]
TABLE = ROOT / "dv" / "mutants" / "mutants.tsv"
FILELIST = ROOT / "rtl" / "top.f"
WORK = ROOT / "build" / "prove"
COLUMNS = ["id", "unit", "kind", "file", "line", "old", "new", "target", "result"]
MITER = "prove_miter"


class ProofError(Exception):
    pass


# ROW AND COPY
def read_row(name):
    for text in TABLE.read_text().splitlines():
        fields = text.split("\t")
        if fields[0] == name and not text.startswith("#"):
            fields += [""] * (len(COLUMNS) - len(fields))
            return dict(zip(COLUMNS, fields))
    raise ProofError(f"no mutant {name} in the table")


def plant(row, dest):
    if row["old"] == row["new"]:
        raise ProofError("the row changes nothing")
    lines = (ROOT / row["file"]).read_text().split("\n")
    index = int(row["line"]) - 1
    if index >= len(lines) or lines[index] != row["old"]:
        raise ProofError(f"{row['file']}:{row['line']} no longer reads the row's old text")
    lines[index] = row["new"]
    text, found = re.subn(r"^(\s*module\s+)(\w+)", r"\1\2_mutant", "\n".join(lines),
                          flags=re.MULTILINE)
    if found != 1:
        raise ProofError(f"{row['file']} holds {found} modules, the proof needs exactly one")
    module = re.search(r"^\s*module\s+(\w+)_mutant", text, re.MULTILINE).group(1)
    path = dest / f"{module}_mutant.sv"
    path.write_text(text)
    return module, path


def sources():
    names = [line.strip() for line in FILELIST.read_text().splitlines()]
    return [str(ROOT / name) for name in names if name and not name.startswith("#")]


# PORTS
def run(command, log, cwd, limit=None):
    with open(log, "w") as handle:
        try:
            return subprocess.run(command, cwd=cwd, stdout=handle, stderr=subprocess.STDOUT,
                                  stdin=subprocess.DEVNULL, timeout=limit).returncode
        except FileNotFoundError:
            raise ProofError(f"{command[0]} is not installed")
        except subprocess.TimeoutExpired:
            raise ProofError(f"{command[0]} ran past {limit:.0f} s, log in {log}")


def elaborate(top, files, params, dest, tag):
    out = dest / f"{tag}.json"
    command = ["slang", "--quiet", "--allow-toplevel-iface-ports", "--top", top,
               "--ast-json", str(out), *[f"-G{param}" for param in params], *files]
    if run(command, dest / f"{tag}.log", dest) != 0:
        raise ProofError(f"slang failed on {top}, log in {dest / f'{tag}.log'}")
    return json.loads(out.read_text())


def bodies(node):
    if isinstance(node, dict):
        if node.get("kind") == "InstanceBody":
            yield node
        for value in node.values():
            yield from bodies(value)
    elif isinstance(node, list):
        for value in node:
            yield from bodies(value)


def type_name(text):
    # Named types come with the address of their symbol in front ("9475 cmb_pkg::cmb_err_e").
    name = text.split(" ", 1)[-1] if re.match(r"^\d+ ", text) else text
    if "$" in name:
        raise ProofError(f"port type {name} cannot be declared in the miter")
    return name


def module_ports(module, files, params, dest):
    body = next(bodies(elaborate(module, files, params, dest, "ports")))
    ports, interfaces = [], []
    for member in body["members"]:
        if member.get("kind") == "Port":
            if member["direction"] not in ("In", "Out"):
                raise ProofError(f"port {member['name']} is {member['direction']}, not supported")
            ports.append((member["name"], member["direction"], type_name(member["type"])))
        elif member.get("kind") == "InterfacePort":
            if member.get("isGeneric") or not member.get("modport"):
                raise ProofError(f"interface port {member['name']} names no modport")
            interfaces.append((member["name"], member["interfaceDef"], member["modport"]))
    return ports, interfaces


def modport_members(interfaces, files, dest):
    if not interfaces:
        return {}
    kinds = sorted({kind for _, kind, _ in interfaces})
    probe = dest / "probe.sv"
    probe.write_text("module prove_probe;\n" + "".join(
        f"  {kind} u_{kind} ();\n" for kind in kinds) + "endmodule\n")
    tree = elaborate("prove_probe", [*files, str(probe)], [], dest, "probe")
    members = {}
    for body in bodies(tree):
        for item in body.get("members", []):
            if item.get("kind") != "Modport":
                continue
            signals = []
            for port in item.get("members", []):
                if port.get("kind") != "ModportPort" or port["direction"] not in ("In", "Out"):
                    raise ProofError(f"modport {body['name']}.{item['name']} has a member "
                                     "that is not an input or output")
                signals.append((port["name"], port["direction"], type_name(port["type"])))
            members[(body["name"], item["name"])] = signals
    for name, kind, modport in interfaces:
        if (kind, modport) not in members:
            raise ProofError(f"modport {kind}.{modport} of port {name} not found")
    return members


# MITER
def write_miter(module, ports, interfaces, members, params, dest):
    names = {name for name, _, _ in ports}
    if not {"clk", "rst_n"} <= names:
        raise ProofError(f"{module} has no clk and rst_n ports")
    inputs = [f"    input {kind} {name}" for name, direction, kind in ports if direction == "In"]
    outputs = [(name, kind) for name, direction, kind in ports if direction == "Out"]
    for port, interface, modport in interfaces:
        for name, direction, kind in members[(interface, modport)]:
            if direction == "In":
                inputs.append(f"    input {kind} {port}_{name}")
    overrides = ", ".join(f".{name}({value})" for name, value in
                          (param.split("=", 1) for param in params))
    lines = [f"module {MITER} (", ",\n".join(inputs), ");", "",
             "  logic started_q = 1'b0;", "  (* keep *) logic first_cycle;", "",
             "  always_ff @(posedge clk) started_q <= 1'b1;",
             "  assign first_cycle = !started_q;", ""]
    checks = []
    for copy in ("orig", "mutant"):
        connections = [f".{name}({name})" for name, direction, _ in ports if direction == "In"]
        for name, kind in outputs:
            lines.append(f"  {kind} {copy}_{name};")
            connections.append(f".{name}({copy}_{name})")
        for port, interface, modport in interfaces:
            lines.append(f"  {interface} {copy}_{port} ();")
            for name, direction, _ in members[(interface, modport)]:
                if direction == "In":
                    lines.append(f"  assign {copy}_{port}.{name} = {port}_{name};")
            connections.append(f".{port}({copy}_{port})")
        definition = module if copy == "orig" else f"{module}_mutant"
        lines.append(f"  {definition} #({overrides}) u_{copy} (" if overrides
                     else f"  {definition} u_{copy} (")
        lines.append("      " + ",\n      ".join(connections))
        lines += ["  );", ""]
    for name, _ in outputs:
        checks.append(f"match_{name}: assert (orig_{name} == mutant_{name});")
    for port, interface, modport in interfaces:
        for name, direction, _ in members[(interface, modport)]:
            if direction == "Out":
                checks.append(f"match_{port}_{name}: assert (orig_{port}.{name} == "
                              f"mutant_{port}.{name});")
    if not checks:
        raise ProofError(f"{module} has no outputs to compare")
    lines += ["  always_comb begin", "    if (!started_q) assume (!rst_n);",
              "    if (started_q) begin"]
    lines += [f"      {check}" for check in checks]
    lines += ["    end", "  end", "", "endmodule", ""]
    path = dest / "miter.sv"
    path.write_text("\n".join(lines))
    return path


# SHARED START STATE
# Both copies start from one arbitrary state, because registers without a reset (RAM words)
# would otherwise differ at the outputs before their first write. Every register of the mutant
# reads its twin in the unchanged copy in the first cycle rather than assuming the two equal,
# so that signal correspondence can pair them.
def flatten(files, miter, mutant, dest):
    script = dest / "flatten.ys"
    script.write_text(
        f"read_slang --top {MITER} {' '.join(files)} {mutant} {miter}\n"
        f"prep -flatten -top {MITER}\n"
        "memory_map\n"
        "opt_clean\n"
        "write_json flat.json\n")
    if run(["yosys", "-q", "-s", str(script)], dest / "flatten.log", dest) != 0:
        raise ProofError(f"elaboration of the miter failed, log in {dest / 'flatten.log'}")
    return json.loads((dest / "flat.json").read_text())


def share_state(netlist, dest):
    design = netlist["modules"][MITER]
    state = set()
    for cell in design["cells"].values():
        state.update(bit for bit in cell["connections"].get("Q", []) if isinstance(bit, int))
    names = {name: net["bits"] for name, net in design["netnames"].items()
             if not net.get("hide_name")}
    twins = {}
    for name, bits in sorted(names.items()):
        if not name.startswith("u_orig."):
            continue
        other = names.get("u_mutant." + name[len("u_orig."):], [])
        if len(other) != len(bits):
            continue
        for bit, twin in zip(bits, other):
            if bit in state and twin in state and bit != twin:
                twins.setdefault(twin, bit)
    # One start state needs the register bits of the two copies to match one to one. A register
    # that the netlist optimization merged across the copies is already one.
    orig_bits, mutant_bits = ({bit for name, bits in names.items() if name.startswith(prefix)
                     for bit in bits if bit in state} for prefix in ("u_orig.", "u_mutant."))
    named = {bit for bits in names.values() for bit in bits}
    if (not twins or state - named or set(twins) != mutant_bits - orig_bits
            or set(twins.values()) != orig_bits - mutant_bits
            or len(set(twins.values())) != len(twins) or "first_cycle" not in names):
        raise ProofError(f"the copies' registers do not match one to one ({len(twins)} twins "
                         f"of {len(orig_bits)} and {len(mutant_bits)} bits)")

    raw = {}
    next_bit = max(bit for net in design["netnames"].values() for bit in net["bits"]
                   if isinstance(bit, int)) + 1
    for cell in design["cells"].values():
        if "Q" not in cell["connections"]:
            continue
        for index, bit in enumerate(cell["connections"]["Q"]):
            if bit in twins:
                raw[bit] = next_bit
                cell["connections"]["Q"][index] = next_bit
                next_bit += 1
    mutant = sorted(raw)
    width = format(len(mutant), "032b")
    design["netnames"]["share_raw"] = {"hide_name": 0, "bits": [raw[bit] for bit in mutant],
                                       "attributes": {}}
    design["cells"]["share_start"] = {
        "hide_name": 0, "type": "$mux", "parameters": {"WIDTH": width}, "attributes": {},
        "port_directions": {"A": "input", "B": "input", "S": "input", "Y": "output"},
        "connections": {"A": [raw[bit] for bit in mutant], "B": [twins[bit] for bit in mutant],
                        "S": names["first_cycle"], "Y": mutant}}
    (dest / "shared.json").write_text(json.dumps(netlist))
    return len(mutant)


# PROOF
# Signal correspondence first merges every register pair that induction shows equal, so pdr
# is left with the logic that the fault reaches. Plain pdr did not close the wide copies.
ENGINES = {"pdr": "abc &get; &scorr; &put; --keep-going pdr", "kind": "smtbmc bitwuzla"}


def prove(dest, engine, depth, limit):
    name = f"proof_{engine}"
    (dest / f"{name}.sby").write_text(
        "[options]\nmode prove\n" + (f"depth {depth}\n" if engine == "kind" else "") +
        f"timeout {int(limit)}\n\n"
        f"[engines]\n{ENGINES[engine]}\n\n"
        f"[script]\nread_json shared.json\nprep -top {MITER}\n\n"
        f"[files]\n{dest / 'shared.json'}\n")
    log = dest / f"{name}.log"
    code = run(["sby", "-f", f"{name}.sby"], log, dest, limit + 120)
    text = log.read_text(errors="replace")
    if code == 0 and "DONE (PASS, rc=0)" in text:
        counts = re.search(r"Properties: +All = (\d+)\. Proved = (\d+)\.", text)
        if engine == "pdr" and counts and counts[1] == counts[2]:
            return f"full proof by pdr after signal correspondence, {counts[1]} outputs", log
        if engine == "kind" and "successful proof by k-induction" in text:
            return f"full proof by k-induction, depth {depth}", log
    # Outputs that fail stop the proof even when others are still open at the time limit.
    failures = [line.split("summary:", 1)[1].strip() for line in text.splitlines()
                if "summary:" in line and re.search(r"failed assertion|counterexample", line)]
    if failures or "DONE (FAIL" in text:
        raise ProofError("counterexample, the mutant is not equivalent:\n  " +
                         "\n  ".join(failures[:24]) + f"\nlog in {log}")
    return None, log


# MAIN
def main():
    parser = argparse.ArgumentParser(description="Prove a planted fault equivalent.")
    parser.add_argument("id")
    parser.add_argument("-G", dest="params", action="append", default=[], metavar="NAME=VALUE",
                        help="parameter of both copies (default: the module's own)")
    parser.add_argument("--timeout", type=float, default=1800.0, help="seconds per engine")
    parser.add_argument("--depth", type=int, default=20, help="k-induction depth")
    args = parser.parse_args()

    start = time.monotonic()
    try:
        row = read_row(args.id)
        dest = WORK / args.id
        if dest.exists():
            shutil.rmtree(dest)
        dest.mkdir(parents=True)
        module, mutant = plant(row, dest)
        files = sources()
        ports, interfaces = module_ports(module, files, args.params, dest)
        members = modport_members(interfaces, files, dest)
        miter = write_miter(module, ports, interfaces, members, args.params, dest)
        shared = share_state(flatten(files, miter, mutant, dest), dest)
        result = None
        for engine in ("pdr", "kind"):
            result, log = prove(dest, engine, args.depth, args.timeout)
            if result:
                break
            print(f"{args.id}: {engine} left the proof open, log in {log}", flush=True)
        if not result:
            raise ProofError("no engine closed the proof")
    except ProofError as error:
        print(f"FAIL prove-{args.id}: {error}")
        return 1

    seconds = time.monotonic() - start
    memory = resource.getrusage(resource.RUSAGE_CHILDREN).ru_maxrss / 1024
    sizes = ", ".join(args.params) or "module defaults"
    print(f"PASS prove-{args.id} ({module}, {sizes}): {result}, {shared} "
          f"register bits start from their twins, {seconds:.0f} s, "
          f"{memory:.0f} MiB peak")
    return 0


if __name__ == "__main__":
    sys.exit(main())
