#!/usr/bin/env python3
"""Mutant line draw."""

import argparse
import re
import subprocess
import sys
import zlib
from pathlib import Path

ROOT = Path(__file__).resolve().parents[2]
HERE = Path(__file__).resolve().parent
TABLE = HERE / "mutants.tsv"
RANDOM_SOURCE = HERE / "shuf_seed.bin"
COLUMNS = ["id", "unit", "file", "line", "kind", "operator",
           "old", "new", "test", "waiver"]
EXCLUDED_UNITS = {"pkg", "if", "checkers"}

DECLARATION = re.compile(
    r"^(module|endmodule|interface|endinterface|package|endpackage|import|"
    r"input|output|inout|logic|wire|reg|bit|byte|int|integer|longint|"
    r"localparam|parameter|typedef|genvar|function|endfunction|task|endtask|"
    r"generate|endgenerate|for|foreach|always_ff|always_comb|always_latch|"
    r"always|initial|final|assert|assume|cover|property|endproperty|"
    r"sequence|endsequence|modport)\b|^[`.()#]")
STRUCTURE = re.compile(
    r"^(begin|end|endcase|join|end else|else|end else begin|else begin|"
    r"default: begin|\);?)$")
TYPED_DECLARATION = re.compile(r"^[A-Za-z_]\w*_(t|e)\b(\s*\[[^\]]*\])*\s+\w")
SIMULATION_ONLY = re.compile(r"\$(display|error|fatal|warning|info)|assert")
CONTROL_WORDS = {
    "state", "valid", "ready", "req", "ack", "grant", "en", "enable",
    "busy", "done", "start", "stall", "pending", "fault", "timeout", "hold",
    "flag", "sel", "select", "lock", "clr", "clear", "set", "irq", "error",
    "swap", "phase", "fire", "strobe", "pulse", "active", "idle", "wait",
    "close", "open", "run", "go", "last", "first", "load", "commit", "issue",
    "launch", "retire", "floored", "saturated", "trip", "hot", "crit",
    "wake", "gate", "iso", "stretch", "throttle", "raise", "lower",
    "accept",
}
NAME_SUFFIXES = {"q", "d", "r", "n", "reg", "next", "nxt", "o", "i"}
RESET_CONDITION = re.compile(r"\bif\s*\(\s*(!|~)\s*rst_n\s*\)")


def code_part(line, in_block_comment):
    """Returns the code of a line and whether a block comment stays open."""
    text, index = "", 0
    while index < len(line):
        if in_block_comment:
            end = line.find("*/", index)
            if end < 0:
                return text, True
            index, in_block_comment = end + 2, False
        elif line.startswith("//", index):
            break
        elif line.startswith("/*", index):
            in_block_comment = True
            index += 2
        else:
            text += line[index]
            index += 1
    return text, in_block_comment


def depth_map(text):
    """Bracket depth before each character."""
    depths, depth = [], 0
    for char in text:
        if char in ")]}":
            depth -= 1
        depths.append(depth)
        if char in "([{":
            depth += 1
    return depths


def previous_char(text, index):
    index -= 1
    while index >= 0 and text[index] == " ":
        index -= 1
    return text[index] if index >= 0 else ""


def is_operand_end(char):
    return bool(char) and (char.isalnum() or char in "_)]'")


def replace_at(text, index, length, new):
    return text[:index] + new + text[index + length:]


def swap_equality(text, reset):
    for match in re.finditer(r"(?<![=!<>])(==|!=)(?!=)", text):
        new = "!=" if match.group(1) == "==" else "=="
        return replace_at(text, match.start(), 2, new)
    return None


def shift_relation(text, reset):
    depths = depth_map(text)
    pattern = r"<<<|>>>|<<=|>>=|<<|>>|->|=>|<=|>=|==|!=|<|>"
    for match in re.finditer(pattern, text):
        token, index = match.group(0), match.start()
        if token in ("<", ">"):
            return replace_at(text, index, 1, token + "=")
        if token == ">=":
            return replace_at(text, index, 2, ">")
        if token == "<=" and depths[index] > 0:
            return replace_at(text, index, 2, "<")
    return None


def square_depths(text):
    """Square-bracket depth before each character."""
    depths, depth = [], 0
    for char in text:
        if char == "]":
            depth -= 1
        depths.append(depth)
        if char == "[":
            depth += 1
    return depths


def swap_add_sub(text, reset):
    inside = square_depths(text)
    for match in re.finditer(r"(?<![+\-])([+\-])(?![+\-:=])", text):
        index = match.start()
        if inside[index] == 0 and is_operand_end(previous_char(text, index)):
            new = "-" if match.group(1) == "+" else "+"
            return replace_at(text, index, 1, new)
    return None


def swap_and_or(text, reset):
    match = re.search(r"&&|\|\|", text)
    if match:
        new = "||" if match.group(0) == "&&" else "&&"
        return replace_at(text, match.start(), 2, new)
    for match in re.finditer(r"(?<![&|~])([&|])(?![&|=])", text):
        index = match.start()
        if is_operand_end(previous_char(text, index)):
            new = "|" if match.group(1) == "&" else "&"
            return replace_at(text, index, 1, new)
    return None


def drop_negation(text, reset):
    for match in re.finditer(r"~(?![&|^])|!(?!=)", text):
        if RESET_CONDITION.search(text):
            return None
        return replace_at(text, match.start(), 1, "")
    return None


def one_to_zero(text, reset):
    match = re.search(r"1'b1\b|'1\b", text)
    if match:
        new = "1'b0" if match.group(0) == "1'b1" else "'0"
        return replace_at(text, match.start(), len(match.group(0)), new)
    depths = depth_map(text)
    inside = square_depths(text)
    assignment = re.search(r"<=|(?<![=!<>])=(?!=)", text)
    for match in re.finditer(r"(?<![\w'.:])1(?![\w'.:])", text):
        after_assignment = assignment and match.start() > assignment.end()
        if inside[match.start()] > 0:
            continue
        if after_assignment or depths[match.start()] > 0:
            return replace_at(text, match.start(), 1, "0")
    return None


def invert_reset_value(text, reset):
    if not reset:
        return None
    match = re.search(r"<=\s*('0|'1|1'b0|1'b1|0|1)\s*;", text)
    if not match:
        return None
    flipped = {"'0": "'1", "'1": "'0", "1'b0": "1'b1", "1'b1": "1'b0",
               "0": "1", "1": "0"}[match.group(1)]
    return replace_at(text, match.start(1), len(match.group(1)), flipped)


def swap_ternary_arms(text, reset):
    depths = depth_map(text)
    question = text.find("?")
    if question < 0 or text.count("?") != 1:
        return None
    level = depths[question]
    colon = None
    for index in range(question + 1, len(text)):
        if depths[index] < level:
            break
        if text[index] == ":" and depths[index] == level and \
                text[index - 1] != ":" and text[index + 1:index + 2] != ":":
            colon = index
            break
    if colon is None:
        return None
    end = colon + 1
    while end < len(text) and depths[end] >= level:
        if depths[end] == level and text[end] in ";,":
            break
        end += 1
    first = text[question + 1:colon].strip()
    second = text[colon + 1:end].strip()
    if not first or not second or first == second:
        return None
    return f"{text[:question + 1]} {second} : {first}{text[end:]}"


def force_enable(text, reset):
    match = re.match(r"^((?:end\s+)?(?:else\s+)?if\s*)\((.*)\)(\s*begin)?$",
                     text)
    if not match or "rst_n" in match.group(2) or match.group(2) == "1'b1":
        return None
    return f"{match.group(1)}(1'b1){match.group(3) or ''}"


OPERATORS = [
    ("swap-equality", swap_equality),
    ("shift-relation", shift_relation),
    ("swap-add-sub", swap_add_sub),
    ("swap-and-or", swap_and_or),
    ("drop-negation", drop_negation),
    ("one-to-zero", one_to_zero),
    ("invert-reset-value", invert_reset_value),
    ("swap-ternary-arms", swap_ternary_arms),
    ("force-enable", force_enable),
]


def classify(text):
    if re.search(r"=\s*1'b[01]\s*;$", text):
        return "control"
    if re.match(r"^((end\s+)?else\s+)?if\b|^(unique\s+|priority\s+)?case",
                text):
        return "control"
    target = re.split(r"<=|(?<![=!<>])=(?!=)", text)[0]
    target = re.sub(r"^assign\s+|\[[^\]]*\]", "", target).strip()
    name = target.split(".")[-1].lower()
    words = [word for word in name.split("_")
             if word and word not in NAME_SUFFIXES]
    return "control" if words and words[-1] in CONTROL_WORDS else "datapath"


def code_lines(path):
    """Returns each line's number, raw text and code, comments removed."""
    lines, in_comment = [], False
    for number, raw in enumerate(path.read_text().splitlines(), start=1):
        code, in_comment = code_part(raw, in_comment)
        lines.append((number, raw, " ".join(code.split())))
    return lines


def guards_message(lines, index):
    """Tells whether a block opened here only prints a message.

    Such a block is an elaboration check of the parameters, not logic.
    """
    if not lines[index][2].endswith("begin") and \
            not re.search(r"\bbegin\s*:\s*\w+$", lines[index][2]):
        return False
    following = [text for _, _, text in lines[index + 1:] if text]
    return len(following) >= 2 and \
        bool(SIMULATION_ONLY.search(following[0])) and \
        following[1].startswith("end")


def candidates(path, unit):
    found = []
    in_reset = False
    lines = code_lines(path)
    for index, (number, raw, text) in enumerate(lines):

        # Follow the reset branch of a register block
        reset_line = bool(RESET_CONDITION.search(text))
        if reset_line:
            in_reset = True
        elif re.match(r"^(end )?else\b", text):
            in_reset = False
        if not text or text != raw.strip() or STRUCTURE.match(text) or \
                DECLARATION.match(text) or TYPED_DECLARATION.match(text) or \
                SIMULATION_ONLY.search(text) or guards_message(lines, index):
            continue

        # Try every operator on the line
        options = []
        for name, operator in OPERATORS:
            new = operator(text, in_reset and (not reset_line or "<=" in text))
            if new and new != text:
                options.append((name, new))
        if options:
            found.append({"unit": unit, "file": str(path.relative_to(ROOT)),
                          "line": number, "kind": classify(text),
                          "old": text, "options": options})
    return found


def unit_files(unit):
    folder = ROOT / "rtl" / unit
    if unit in EXCLUDED_UNITS:
        sys.exit(f"draw: {unit} is not drawn from")
    if not folder.is_dir():
        sys.exit(f"draw: no folder rtl/{unit}")
    files = sorted(folder.rglob("*.sv"))
    if not files:
        sys.exit(f"draw: rtl/{unit} holds no sources")
    return files


def read_table():
    if not TABLE.is_file():
        return []
    lines = TABLE.read_text().splitlines()
    if not lines or lines[0].split("\t") != COLUMNS:
        sys.exit(f"draw: {TABLE.name} does not start with the header")
    return [dict(zip(COLUMNS, line.split("\t"))) for line in lines[1:] if line]


def shuffle(keys):
    """Orders keys with shuf and the committed random source."""
    if not keys:
        return []
    result = subprocess.run(
        ["shuf", f"--random-source={RANDOM_SOURCE}"],
        input="\n".join(keys) + "\n", capture_output=True, text=True,
        check=True)
    return result.stdout.split()


def main():
    parser = argparse.ArgumentParser(
        description="Draws mutant lines from RTL units into mutants.tsv.")
    parser.add_argument("units", nargs="+",
                        help="unit folders under rtl/ (est, regs, ...)")
    parser.add_argument("-n", "--count", type=int, required=True,
                        help="rows to add, half of them in control logic")
    parser.add_argument("--file", dest="files", action="append", default=[],
                        metavar="PATH",
                        help="draw only from this source of the units "
                             "(repeatable)")
    parser.add_argument("--dry-run", action="store_true",
                        help="print the rows without writing the table")
    options = parser.parse_args()

    if not RANDOM_SOURCE.is_file():
        sys.exit(f"draw: random source {RANDOM_SOURCE.name} is missing")
    rows = read_table()
    taken = {(row["file"], row["old"]) for row in rows}

    # Gather candidate lines
    chosen = {(ROOT / name).resolve() for name in options.files}
    sources = {path.resolve() for unit in options.units
               for path in unit_files(unit)}
    for path in sorted(chosen - sources):
        sys.exit(f"draw: {path.relative_to(ROOT)} is not a source of "
                 f"{', '.join(options.units)}")
    pool = {}
    for unit in options.units:
        for path in unit_files(unit):
            if chosen and path.resolve() not in chosen:
                continue
            for found in candidates(path, unit):
                key = f"{found['file']}:{found['line']}"
                if (found["file"], found["old"]) not in taken:
                    pool[key] = found
    print(f"draw: {len(pool)} candidate lines in {', '.join(options.units)}")

    # Draw each kind with shuf
    wanted = {"control": (options.count + 1) // 2,
              "datapath": options.count // 2}
    ordered = {kind: shuffle(sorted(key for key, found in pool.items()
                                    if found["kind"] == kind))
               for kind in wanted}
    drawn = []
    for kind in wanted:
        drawn += ordered[kind][:wanted[kind]]
    for kind in wanted:
        spare = [key for key in ordered[kind] if key not in drawn]
        missing = options.count - len(drawn)
        if missing > 0 and spare:
            print(f"draw: short of the other kind, {min(missing, len(spare))} "
                  f"more {kind} lines")
            drawn += spare[:missing]
    if len(drawn) < options.count:
        print(f"draw: only {len(drawn)} lines could be drawn")

    # Pick each line's fault and append
    next_id = 1 + max((int(row["id"][1:]) for row in rows), default=0)
    added = []
    for key in drawn:
        found = pool[key]
        choice = zlib.crc32(key.encode()) % len(found["options"])
        operator, new = found["options"][choice]
        added.append({"id": f"M{next_id:03d}", "unit": found["unit"],
                      "file": found["file"], "line": str(found["line"]),
                      "kind": found["kind"], "operator": operator,
                      "old": found["old"], "new": new, "test": "",
                      "waiver": ""})
        next_id += 1
    for row in added:
        print("\t".join(row[column] for column in COLUMNS[:8]))
    if options.dry_run:
        print(f"draw: dry run, {len(added)} rows not written")
        return 0
    new_table = not TABLE.is_file() or TABLE.stat().st_size == 0
    with open(TABLE, "a") as table:
        if new_table:
            table.write("\t".join(COLUMNS) + "\n")
        for row in added:
            table.write("\t".join(row[column] for column in COLUMNS) + "\n")
    print(f"draw: {len(added)} rows added to {TABLE.relative_to(ROOT)}")
    return 0


if __name__ == "__main__":
    sys.exit(main())
