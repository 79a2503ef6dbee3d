#!/usr/bin/env python3
"""Mutant equivalence proof."""

import argparse
import json
import re
import shutil
import subprocess
import sys
import time
from pathlib import Path

import run

ROOT = run.ROOT
HERE = run.HERE
FILE_LIST = "rtl/msk_pmu.f"
SMALL_BUILD = {"NUM_CORES": 16, "NUM_RAILS": 2, "NUM_EVENTS": 8}
SHELL = "msk_equiv_shell"
MITER = "msk_equiv_miter"
CHECK = "msk_equiv_check"
ENGINES = {"pdr": "abc pdr", "kind": "smtbmc yices"}
ABC_ENGINES = ("scorr", "dprove")
VERDICT_PREFIX = "equivalent: proved by"


def say(text):
    print(text, flush=True)


def source_files(tree):
    files = []
    for line in (tree / FILE_LIST).read_text().splitlines():
        line = line.split("//", 1)[0].strip()
        if line.endswith(".sv") and not line.startswith("rtl/checkers/"):
            files.append(str(tree / line))
    return files


def module_name(path):
    match = re.search(r"^\s*module\s+(\w+)", path.read_text(), re.M)
    if not match:
        sys.exit(f"equiv: no module in {path}")
    return match.group(1)


def find_module(tree, name):
    for path in source_files(tree):
        if re.search(rf"^\s*module\s+{name}\b", Path(path).read_text(), re.M):
            return Path(path)
    sys.exit(f"equiv: module {name} is not in {FILE_LIST}")


def interface_parameters(tree, name):
    for path in source_files(tree):
        text = Path(path).read_text()
        match = re.search(rf"^\s*interface\s+{name}\b(.*?)\);", text,
                          re.M | re.S)
        if match:
            return re.findall(r"parameter\s+[\w\s]*?(\w+)\s*=", match.group(1))
    sys.exit(f"equiv: interface {name} is not in {FILE_LIST}")


def strip_comments(text):
    text = re.sub(r"/\*.*?\*/", "", text, flags=re.S)
    return re.sub(r"//[^\n]*", "", text)


def shell_text(tree, module, build):
    """Wraps the module in a portless shell whose nets carry its port names."""
    text = strip_comments(find_module(tree, module).read_text())
    header = re.search(rf"\bmodule\s+{module}\b(.*?)\)\s*;", text, re.S)
    if not header:
        sys.exit(f"equiv: cannot read the header of {module}")
    body = header.group(1)
    imports = re.findall(r"import\s+[\w:*,\s]+;", body)
    parameters = {}
    derived = {}
    ports_part = body
    if "#(" in body:
        start = body.index("#(")
        depth, index = 0, start + 1
        while True:
            depth += {"(": 1, ")": -1}.get(body[index], 0)
            if depth == 0:
                break
            index += 1
        declarations = body[start + 2:index]
        for match in re.finditer(
                r"\b(localparam|parameter)\s+([^=,]*?)\s*(\w+)\s*=\s*([^,]+)",
                declarations):
            keyword, kind, name, value = match.groups()
            if keyword == "localparam":
                derived[name] = (kind or "int", value.strip())
            else:
                parameters[name] = (kind or "int", value.strip())
        ports_part = body[index + 1:]
    ports_part = ports_part.strip()
    if ports_part.startswith("("):
        ports_part = ports_part[1:]

    unknown = sorted(set(build) - set(SMALL_BUILD) - set(parameters))
    if unknown:
        sys.exit(f"equiv: {module} has no parameter {', '.join(unknown)}")

    lines = [f"module {SHELL}"] + [f"  {line}" for line in imports] + [" ();"]
    for name, (kind, value) in parameters.items():
        value = build.get(name, value)
        lines.append(f"  localparam {kind} {name} = {value};")

    # Local parameters of the header follow from the others and take no
    # override
    for name, (kind, value) in derived.items():
        lines.append(f"  localparam {kind} {name} = {value};")
    for port in [part.strip() for part in ports_part.split(",")]:
        if not port:
            continue
        interface = re.fullmatch(r"(\w+)\.(\w+)\s+(\w+)", port)
        if interface:
            if_name, _, net = interface.groups()
            values = {}
            for name in interface_parameters(tree, if_name):
                if name in parameters:
                    values[name] = name
                elif name in build:
                    values[name] = build[name]
            overrides = ", ".join(f".{name}({value})"
                                  for name, value in values.items())
            overrides = f" #({overrides})" if overrides else ""
            lines.append(f"  {if_name}{overrides} {net} ();")
            continue
        declaration = re.sub(r"^(input|output|inout)\s+", "", port)
        lines.append(f"  {declaration};")
    overrides = ", ".join(f".{name}({name})" for name in parameters)
    overrides = f" #({overrides})" if overrides else ""
    lines.append(f"  {module}{overrides} dut (.*);")
    lines.append("endmodule")
    return "\n".join(lines) + "\n"


def yosys(script, log_path):
    result = subprocess.run(["yosys", "-q", "-l", str(log_path), "-p", script],
                            stdin=subprocess.DEVNULL, capture_output=True,
                            text=True)
    if result.returncode != 0:
        tail = "\n".join(log_path.read_text().splitlines()[-15:]) \
            if log_path.is_file() else result.stderr
        sys.exit(f"equiv: yosys failed, log {log_path}\n{tail}")


def classify_nets(json_path):
    """Splits the shell's own nets into free inputs and outputs."""
    module = json.loads(json_path.read_text())["modules"][SHELL]

    # The frontend drives a variable that nothing assigns through a buffer
    # from x, so such a net becomes a free input.
    undriven = {}
    for name, cell in module["cells"].items():
        if cell["type"] == "$buf" and \
                all(bit == "x" for bit in cell["connections"]["A"]):
            for bit in cell["connections"]["Y"]:
                undriven[bit] = name
    inputs, outputs, internal = [], [], 0
    for name, net in module["netnames"].items():
        bits = [bit for bit in net["bits"] if isinstance(bit, int)]
        loose = sum(1 for bit in bits if bit in undriven)
        if name.startswith("$") or name.startswith("dut."):
            internal += loose > 0
            continue
        if loose and loose != len(bits):
            sys.exit(f"equiv: shell net {name} is partly driven")
        (inputs if loose else outputs).append(name)
    return sorted(inputs), sorted(outputs), internal


def elaborate(side, tree, module, work, build):
    """Writes the flattened shell of one side with free inputs as ports."""
    folder = work / side
    folder.mkdir(parents=True, exist_ok=True)
    (folder / "shell.sv").write_text(shell_text(tree, module, build))
    (folder / "files.f").write_text("\n".join(source_files(tree)) + "\n")
    yosys(f"read_slang -f {folder / 'files.f'} {folder / 'shell.sv'} "
          f"--top {SHELL}; proc; write_rtlil {folder / 'raw.il'}; "
          f"write_json {folder / 'raw.json'}", folder / "read.log")
    inputs, outputs, internal = classify_nets(folder / "raw.json")
    script = [f"read_rtlil {folder / 'raw.il'}"]
    script += [f"expose -input w:{name}" for name in inputs]
    script += [f"expose w:{name}" for name in outputs]
    script += ["opt_clean", f"rename {SHELL} {side}",
               f"write_rtlil {folder / (side + '.il')}"]
    (folder / "expose.ys").write_text("\n".join(script) + "\n")
    yosys(f"script {folder / 'expose.ys'}", folder / "expose.log")
    return inputs, outputs, internal


def check_text(ports):
    """Passes every miter input out as a free input of the check."""
    lines = [f"module {CHECK} (", "    input clk,", "    input rst_n"]
    extra = {name: width for name, width in ports.items()
             if name not in ("in_clk", "in_rst_n")}
    for name, width in sorted(extra.items()):
        lines[-1] += ","
        lines.append(f"    input [{width - 1}:0] \\{name} ")
    lines += [");", "  wire trigger;", "  reg started = 1'b0;", "",
              f"  {MITER} miter ("]
    connections = [f"      .\\{name} (\\{name} )" for name in sorted(extra)]
    if "in_clk" in ports:
        connections.append("      .in_clk(clk)")
    connections += ["      .in_rst_n(rst_n)", "      .trigger(trigger)"]
    lines.append(",\n".join(connections))
    lines += ["  );", "",
              "  always @(posedge clk) started <= 1'b1;", "",
              "  always @(*) begin",
              "    if (!started) assume (!rst_n);",
              "    else assert (!trigger);",
              "  end", "endmodule"]
    return "\n".join(lines) + "\n"


def read_cells(lines, kind):
    """Finds the cells of one type in an RTLIL module, with their lines."""
    cells = []
    index = 0
    while index < len(lines):
        line = lines[index]
        if line.startswith(f"  cell {kind} "):
            start = index
            while start > 0 and lines[start - 1].startswith("  attribute "):
                start -= 1
            cell = {"name": line.split()[2], "start": start, "src": "",
                    "parameters": {}, "connections": {}}
            for attribute in lines[start:index]:
                if attribute.startswith("  attribute \\src "):
                    cell["src"] = attribute.split(" ", 4)[4]
            index += 1
            while lines[index] != "  end":
                words = lines[index].split(None, 2)
                if words[0] == "parameter":
                    cell["parameters"][words[1].lstrip("\\")] = words[2]
                elif words[0] == "connect":
                    cell["connections"][words[1].lstrip("\\")] = words[2]
                index += 1
            cell["end"] = index
            cells.append(cell)
        index += 1
    return cells


def cut_multipliers(path, tree):
    """Replaces each pair of matching multipliers by free values.

    A gold and a gate multiplier match when they come from the same source,
    have the same parameters and read the same nets of their own copy. Both
    outputs become free values that are equal whenever the two copies present
    equal operands. Every real run of the miter is then a run of the cut one,
    so a proof of the cut miter holds for the real one, while a
    counterexample of the cut miter may be spurious.
    """
    text = path.read_text()
    head, marker, rest = text.partition(f"module \\{MITER}\n")
    body, _, tail = rest.partition("\nend\n")
    lines = body.split("\n")

    def side(name):
        for copy in ("gold", "gate"):
            if name.startswith(f"$flatten\\{copy}."):
                return copy
        return None

    def neutral(signal, copy):
        return signal.replace(f"\\{copy}.", "\\SIDE.")

    # The mutated copy is read from its own tree
    prefixes = (f"{tree}/", f"{tree.relative_to(ROOT)}/")

    def source(src):
        for prefix in prefixes:
            src = src.replace(prefix, "")
        return src

    groups = {}
    for cell in read_cells(lines, "$mul"):
        copy = side(cell["name"])
        if copy is None:
            continue
        key = (source(cell["src"]), tuple(sorted(cell["parameters"].items())),
               neutral(cell["connections"]["A"], copy),
               neutral(cell["connections"]["B"], copy))
        groups.setdefault(key, {}).setdefault(copy, []).append(cell)
    pairs = [(group["gold"][0], group["gate"][0]) for group in groups.values()
             if len(group.get("gold", [])) == 1
             and len(group.get("gate", [])) == 1]

    # Drop the paired cells, then add the free values and their condition
    dropped = set()
    for gold, gate in pairs:
        for cell in (gold, gate):
            dropped.update(range(cell["start"], cell["end"] + 1))
    kept = [line for index, line in enumerate(lines) if index not in dropped]
    added = []
    for number, (gold, gate) in enumerate(pairs):
        width = gold["parameters"]["Y_WIDTH"]
        name = f"\\equiv_cut_{number}"
        added += [f"  wire width {width} {name}_gold",
                  f"  wire width {width} {name}_gate",
                  f"  wire {name}_same_a", f"  wire {name}_same_b",
                  f"  wire {name}_same"]
        for copy in ("gold", "gate"):
            added += [f"  cell $anyseq {name}_{copy}_free",
                      f"    parameter \\WIDTH {width}",
                      f"    connect \\Y {name}_{copy}", "  end"]
        for operand in ("A", "B"):
            operand_width = gold["parameters"][f"{operand}_WIDTH"]
            added += [f"  cell $eq {name}_eq_{operand.lower()}",
                      "    parameter \\A_SIGNED 0",
                      f"    parameter \\A_WIDTH {operand_width}",
                      "    parameter \\B_SIGNED 0",
                      f"    parameter \\B_WIDTH {operand_width}",
                      "    parameter \\Y_WIDTH 1",
                      f"    connect \\A {gold['connections'][operand]}",
                      f"    connect \\B {gate['connections'][operand]}",
                      f"    connect \\Y {name}_same_{operand.lower()}", "  end"]
        added += [f"  cell $and {name}_and",
                  "    parameter \\A_SIGNED 0", "    parameter \\A_WIDTH 1",
                  "    parameter \\B_SIGNED 0", "    parameter \\B_WIDTH 1",
                  "    parameter \\Y_WIDTH 1",
                  f"    connect \\A {name}_same_a",
                  f"    connect \\B {name}_same_b",
                  f"    connect \\Y {name}_same", "  end",
                  f"  cell $mux {name}_mux",
                  f"    parameter \\WIDTH {width}",
                  f"    connect \\A {name}_gate",
                  f"    connect \\B {name}_gold",
                  f"    connect \\S {name}_same",
                  f"    connect \\Y {gate['connections']['Y']}", "  end",
                  f"  connect {gold['connections']['Y']} {name}_gold"]
    path.write_text(head + marker + "\n".join(kept + added) + "\nend\n" + tail)
    single = sum(1 for group in groups.values() for cells in group.values()
                 for _ in cells) - 2 * len(pairs)
    return len(pairs), single


def prove(row, options):
    work = ROOT / "build" / "mutants" / "equiv" / row["id"]
    shutil.rmtree(work, ignore_errors=True)
    tree = work / "tree"
    shutil.copytree(ROOT / "rtl", tree / "rtl")
    problem = run.apply_mutant(tree, row)
    if problem:
        return "line-gone", problem, 0.0
    module = options.scope.get(row["id"]) or module_name(ROOT / row["file"])
    say(f"{row['id']}: {module} at {build_text(options.build)}, "
        f"{row['file']}:{row['line']}")

    # Elaborate both sides
    gold = elaborate("gold", ROOT, module, work, options.build)
    gate = elaborate("gate", tree, module, work, options.build)
    if gold[:2] != gate[:2]:
        return "error", "the two sides expose different nets", 0.0
    inputs, outputs, internal = gold
    say(f"{row['id']}: {len(inputs)} free inputs, {len(outputs)} outputs "
        f"compared, {internal} undriven inner nets")
    if not outputs:
        return "error", "nothing to compare", 0.0

    # Build the miter
    yosys(f"read_rtlil {work / 'gold' / 'gold.il'}; "
          f"read_rtlil {work / 'gate' / 'gate.il'}; "
          f"miter -equiv -flatten gold gate {MITER}; "
          f"hierarchy -top {MITER}; write_json {work / 'miter.json'}; "
          f"write_rtlil {work / 'miter.il'}", work / "miter.log")
    miter = json.loads((work / "miter.json").read_text())["modules"][MITER]
    ports = {name: len(port["bits"]) for name, port in miter["ports"].items()
             if port["direction"] == "input"}
    if "in_rst_n" not in ports:
        return "error", "the module has no rst_n", 0.0
    (work / "check.v").write_text(check_text(ports))
    if options.cut_multipliers:
        pairs, single = cut_multipliers(work / "miter.il", tree)
        say(f"{row['id']}: {pairs} multiplier pairs cut, {single} kept")
        if not pairs:
            return "error", "no multiplier pair to cut", 0.0

    # Prove
    # Memories and shifts are mapped before setundef because their
    # out-of-range reads give x. Every x and every power-up value then reads
    # as zero in both copies.
    script = (f"[script]\nread_rtlil miter.il\nread_verilog -formal check.v\n"
              f"prep -top {CHECK}\nmemory_map\ntechmap\nopt -fast\n"
              f"setundef -zero -init\n\n"
              f"[files]\n{work / 'miter.il'}\n{work / 'check.v'}\n")
    if options.engine in ABC_ENGINES:
        return prove_abc(row, work, script, options)
    engine = ENGINES[options.engine]
    (work / "equiv.sby").write_text(
        f"[options]\nmode prove\ntimeout {options.timeout}\n\n"
        f"[engines]\n{engine}\n\n" + script)
    say(f"{row['id']}: proving with {engine}, limit {options.timeout} s")
    start = time.monotonic()
    result = subprocess.run(["sby", "-f", "equiv.sby"], cwd=work,
                            stdin=subprocess.DEVNULL, capture_output=True,
                            text=True)
    elapsed = time.monotonic() - start
    (work / "sby.log").write_text(result.stdout + result.stderr)
    done = re.search(r"DONE \((\w+)", result.stdout)
    status = done.group(1) if done else "CRASH"
    if re.search(r"summary: engine_\d+ .* returned FAIL", result.stdout):
        status = "FAIL"
    if status == "PASS" and result.returncode == 0:
        return "equivalent", engine, elapsed
    if status == "FAIL":
        traces = sorted(work.glob("equiv/engine_*/*.vcd"))
        trace = traces[0].relative_to(ROOT) if traces else "no trace"
        if options.cut_multipliers:
            return ("undecided", f"counterexample {trace} with the "
                    "multipliers cut, which may be spurious", elapsed)
        return "different", f"counterexample {trace}", elapsed
    return "undecided", f"sby ended {status}, which is no proof", elapsed


def aiger_outputs(path):
    """Reads the output literals of a binary AIGER file."""
    with open(path, "rb") as aiger:
        header = aiger.readline().split()
        if len(header) < 6 or header[0] != b"aig":
            return None
        latches, outputs = int(header[3]), int(header[4])
        lines = [aiger.readline() for _ in range(latches + outputs)]
    return [line.split()[0].decode() for line in lines[latches:]]


def prove_abc(row, work, script, options):
    """Proves the miter with ABC's sequential equivalence commands.

    scorr proves by k-step induction which signals of the two copies are
    equal in every reachable state and merges them. The copies are
    equivalent when the folded miter output is left as the constant 0.
    dprove adds retiming, interpolation and pdr to the same sweep.
    """
    (work / "equiv.sby").write_text(
        "[options]\nmode prep\nmake_model aig\n\n" + script)
    if options.engine == "scorr":
        engine = f"scorr -F {options.frames}"
    else:
        # Leave a quarter of the limit to the sweeps before pdr
        engine = f"dprove -T {max(60, options.timeout * 3 // 4)}"
    say(f"{row['id']}: proving with {engine}, limit {options.timeout} s")
    start = time.monotonic()
    result = subprocess.run(["sby", "-f", "equiv.sby"], cwd=work,
                            stdin=subprocess.DEVNULL, capture_output=True,
                            text=True)
    (work / "sby.log").write_text(result.stdout + result.stderr)
    model = work / "equiv" / "model" / "design_aiger.aig"
    if result.returncode != 0 or not model.is_file():
        return "undecided", "no model was written", time.monotonic() - start

    # Fold the reset assumption into the output, then prove
    reduced = work / "reduced.aig"
    reduced.unlink(missing_ok=True)
    command = (f"read_aiger {model}; fold; strash; print_stats; {engine} -v; "
               f"print_stats; write_aiger {reduced}")
    try:
        proof = subprocess.run(["yosys-abc", "-c", command], cwd=work,
                               stdin=subprocess.DEVNULL, capture_output=True,
                               text=True, timeout=options.timeout)
        log = proof.stdout + proof.stderr
    except subprocess.TimeoutExpired as error:
        partial = error.stdout or ""
        if isinstance(partial, bytes):
            partial = partial.decode(errors="replace")
        log = partial + "\nABC hit the time limit\n"
    (work / "abc.log").write_text(log)
    elapsed = time.monotonic() - start
    if options.engine == "dprove":
        if re.search(r"^Networks are equivalent\.", log, re.M):
            return "equivalent", engine, elapsed
        if re.search(r"^Networks are NOT EQUIVALENT", log, re.M):
            if options.cut_multipliers:
                return ("undecided", "dprove found a counterexample with the "
                        "multipliers cut, which may be spurious", elapsed)
            return "different", "dprove found a counterexample", elapsed
        return "undecided", "dprove ended without a verdict", elapsed
    outputs = aiger_outputs(reduced) if reduced.is_file() else None
    if outputs == ["0"]:
        return "equivalent", engine, elapsed
    if outputs is None:
        return "undecided", "scorr ended without a result", elapsed
    return "undecided", "scorr left the miter output open", elapsed


def build_text(build):
    if build == SMALL_BUILD:
        return "the small build"
    return ", ".join(f"{name}={value}" for name, value in build.items()
                     if value != SMALL_BUILD.get(name))


def parse_build(items):
    build = dict(SMALL_BUILD)
    for item in items:
        name, _, value = item.partition("=")
        if not re.fullmatch(r"[A-Z_][A-Z0-9_]*", name) or \
                not value.isdigit():
            sys.exit(f"equiv: --build takes a parameter name with a number, "
                     f"not {item}")
        build[name] = int(value)
    return build


def record(table, ident, text):
    lines = table.read_text().splitlines()
    for index, line in enumerate(lines):
        fields = line.split("\t")
        if fields[0] == ident:
            fields += [""] * (len(run.COLUMNS) - len(fields))
            fields[run.COLUMNS.index("waiver")] = text
            lines[index] = "\t".join(fields)
    table.write_text("\n".join(lines) + "\n")


def main():
    parser = argparse.ArgumentParser(
        description="Proves mutants equivalent to the original module.")
    parser.add_argument("ids", nargs="+", help="mutant ids (M003 ...)")
    parser.add_argument("--table", type=Path, default=HERE / "mutants.tsv")
    parser.add_argument("--engine", choices=sorted(ENGINES) + list(ABC_ENGINES),
                        default="pdr")
    parser.add_argument("--frames", type=int, default=2,
                        help="induction depth of the scorr engine")
    parser.add_argument("--timeout", type=int, default=900,
                        help="proof limit in seconds")
    parser.add_argument("--scope", action="append", default=[],
                        metavar="ID=MODULE",
                        help="prove at an enclosing module instead")
    parser.add_argument("--build", action="append", default=[],
                        metavar="NAME=VALUE",
                        help="change a parameter of the small build or of "
                             "the module, for a proof that does not finish "
                             "there")
    parser.add_argument("--cut-multipliers", action="store_true",
                        help="replace matching multipliers of the two copies "
                             "by free values that agree on equal operands")
    parser.add_argument("--record", action="store_true",
                        help="write the verdict of a proof into the table")
    options = parser.parse_args()
    options.scope = dict(item.split("=", 1) for item in options.scope)
    options.build = parse_build(options.build)

    rows = {row["id"]: row for row in run.read_table(options.table)}
    missing = [ident for ident in options.ids if ident not in rows]
    if missing:
        sys.exit(f"equiv: not in the table: {', '.join(missing)}")

    failed = 0
    for ident in options.ids:
        status, detail, elapsed = prove(rows[ident], options)
        say(f"{ident}  {status:<10} {detail} ({elapsed:.0f} s)")
        if status != "equivalent":
            failed += 1
            continue
        if options.record:
            module = options.scope.get(ident)
            where = f" at {module}" if module else ""
            if options.build != SMALL_BUILD:
                where += f" at {build_text(options.build)}"
            if options.cut_multipliers:
                where += " with the multipliers cut"
            record(options.table, ident,
                   f"{VERDICT_PREFIX} dv/mutants/equiv.py{where}, "
                   f"{detail}, {elapsed:.0f} s")
    say(f"equiv: {len(options.ids) - failed} proved, {failed} not proved")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
