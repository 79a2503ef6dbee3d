#!/usr/bin/env python3
"""Flat-port wrapper of a block whose ports are interfaces"""

import argparse
import re
import sys
from pathlib import Path

SIGNAL = re.compile(
    r"^\s*(?P<type>[A-Za-z_]\w*(?:\s+signed)?)\s*(?P<packed>(?:\[[^\]]+\]\s*)*)"
    r"(?P<name>[A-Za-z_]\w*)\s*(?P<unpacked>\[[^\]]+\])?\s*;")
MODPORT = re.compile(r"modport\s+(\w+)\s*\((.*?)\);", re.S)
LOCALPARAM = re.compile(r"localparam\s+(?:int\s+unsigned\s+|int\s+)?(\w+)\s*=\s*([^;]+);")
PARAMETER = re.compile(r"parameter\s+(?:int\s+unsigned\s+|int\s+)?(\w+)\s*=")
MODULE = re.compile(r"^\s*module\s+(\w+)", re.M)
INTERFACE = re.compile(r"^\s*interface\s+(\w+)", re.M)
INTERFACE_PORT = re.compile(r"^(msk_\w+_if)\.(\w+)\s+(\w+)$")
PLAIN_PORT = re.compile(
    r"^(?:(?P<direction>input|output)\s+)?(?P<type>(?:[A-Za-z_]\w*(?:\s+signed)?\s+)?)"
    r"(?P<packed>(?:\[[^\]]+\]\s*)*)(?P<name>[A-Za-z_]\w*)\s*(?P<unpacked>(?:\[[^\]]+\]\s*)*)$")
KEYWORDS = {"input", "output", "inout", "logic", "signed", "wire"}


def strip_comments(text):
    text = re.sub(r"/\*.*?\*/", "", text, flags=re.S)
    return re.sub(r"//[^\n]*", "", text)


def closing(text, start):
    # Index of the parenthesis that closes the one at start
    depth = 0
    for index in range(start, len(text)):
        if text[index] == "(":
            depth += 1
        elif text[index] == ")":
            depth -= 1
            if depth == 0:
                return index
    raise ValueError("unbalanced parentheses")


def split_top_level(text):
    # Split at commas outside brackets and parentheses
    items, depth, current = [], 0, ""
    for char in text:
        if char in "([{":
            depth += 1
        elif char in ")]}":
            depth -= 1
        if char == "," and depth == 0:
            items.append(current.strip())
            current = ""
        else:
            current += char
    if current.strip():
        items.append(current.strip())
    return items


class Sources:
    def __init__(self, rtl_dir):
        self.modules = {}
        self.interfaces = {}
        for path in sorted(rtl_dir.rglob("*.sv")):
            if "checkers" in path.parts:
                continue
            text = strip_comments(path.read_text())
            for name in MODULE.findall(text):
                self.modules[name] = path
            for name in INTERFACE.findall(text):
                self.interfaces[name] = path

    def module(self, name):
        if name not in self.modules:
            sys.exit(f"flat_wrapper: no module {name} under the RTL folder")
        text = strip_comments(self.modules[name].read_text())
        start = re.search(rf"^\s*module\s+{name}\b", text, re.M).end()
        end = re.search(r"^\s*endmodule\b", text[start:], re.M).start() + start
        return text[start:end]


def parse_header(module_text):
    # Parameters, then ports, of an ANSI module header
    position = 0
    parameters = []
    localparams = []
    hash_mark = re.match(r"\s*(?:import[^;]*;\s*)*#\s*\(", module_text)
    if hash_mark:
        open_at = hash_mark.end() - 1
        close_at = closing(module_text, open_at)
        parameters = PARAMETER.findall(module_text[open_at:close_at])
        localparams = [" ".join(item.split()) for item in split_top_level(module_text[open_at + 1:close_at])
                       if item.startswith("localparam")]
        position = close_at + 1
    open_at = module_text.index("(", position)
    close_at = closing(module_text, open_at)
    ports = split_top_level(module_text[open_at + 1:close_at])
    return parameters, localparams, ports, module_text[close_at + 1:]


def read_interface(path):
    text = strip_comments(path.read_text())
    body = text[text.index(";") + 1:] if re.search(r"interface\s+\w+\s*#", text) is None \
        else text[closing(text, text.index("(", text.index("#"))) + 1:]
    localparams = {name: value.strip() for name, value in LOCALPARAM.findall(text)}
    parameters = PARAMETER.findall(text[:len(text) - len(body)])
    signals = {}
    for line in body.splitlines():
        match = SIGNAL.match(line)
        if match and match.group("type") not in ("import", "modport", "localparam", "parameter"):
            signals[match.group("name")] = match
    modports = {}
    for name, members in MODPORT.findall(text):
        modports[name] = re.findall(r"(input|output)\s+(\w+)", members)
    return signals, modports, localparams, parameters


def expand(text, localparams):
    for name, value in localparams.items():
        text = re.sub(rf"\b{name}\b", f"({value})", text)
    return text


def instantiations(body, sources):
    # Start of each instantiation of a known module in a module body
    starts = []
    for match in re.finditer(r"\b([A-Za-z_]\w*)\s*(?:#\s*\(|[A-Za-z_]\w*\s*(?:\[[^\]]*\]\s*)?\()", body):
        if match.group(1) in sources.modules:
            starts.append((match.start(), match.group(1)))
    return starts


def signals_read(module, port, sources, seen=None):
    """Signals of an interface port that the module or its submodules name"""
    seen = seen if seen is not None else set()
    if (module, port) in seen:
        return set()
    seen.add((module, port))
    _, _, _, body = parse_header(sources.module(module))
    names = set(re.findall(rf"\b{port}\s*\.\s*(\w+)", body))
    starts = instantiations(body, sources)
    for connection in re.finditer(rf"\.(\w+)\s*\(\s*{port}\s*(?:\.\s*\w+\s*)?\)", body):
        owners = [name for start, name in starts if start < connection.start()]
        if not owners:
            return None
        child_names = signals_read(owners[-1], connection.group(1), sources, seen)
        if child_names is None:
            return None
        names |= child_names
    return names


def declaration(direction, signal_type, packed, name):
    return " ".join(part for part in ("   ", direction, signal_type, packed, name) if part)


def build(args, sources):
    parameters = dict(p.split("=", 1) for p in args.parameters)
    module_text = sources.module(args.module)
    block_parameters, block_localparams, port_items, _ = parse_header(module_text)
    imports = re.findall(r"\bimport\s+(\w+)::\*\s*;", module_text[:module_text.index("(")]) or ["msk_pkg"]

    ports, body, connections = [], [], []
    used_names = set()
    tied = []
    direction, port_type = "input", "logic"
    for item in port_items:
        item = " ".join(item.split())
        bundle = INTERFACE_PORT.match(item)
        if bundle:
            interface, modport, instance = bundle.groups()
            connections.append(f".{instance}({instance})")
            body.extend(wrap_interface(interface, modport, instance, parameters, args.module,
                                       sources, ports, used_names, tied))
            continue
        match = PLAIN_PORT.match(item)
        if not match:
            sys.exit(f"flat_wrapper: port {item!r} of {args.module} not understood")
        if match.group("direction"):
            direction = match.group("direction")
            port_type = match.group("type").strip() or "logic"
        elif match.group("type").strip():
            port_type = match.group("type").strip()
        name = match.group("name")
        packed = " ".join(match.group("packed").split())
        unpacked = " ".join(match.group("unpacked").split())
        ports.append(declaration(direction, port_type, packed, name) + unpacked)
        used_names.add(name)
        connections.append(f".{name}({name})")

    parameter_lines = ",\n".join([f"    parameter int unsigned {n} = {v}" for n, v in parameters.items()]
                                 + [f"    {line}" for line in block_localparams])
    overrides = ", ".join(f".{n}({n})" for n in parameters if n in block_parameters)
    instance_line = f"  {args.module} #({overrides}) u_unit (" if overrides else f"  {args.module} u_unit ("
    command = " ".join(["syn/layout/flat_wrapper.py"] + [a for a in args.argv if a != "--check"])
    lines = [
        f"// {args.module} with flat ports, for layout",
        f"// Generated by: {command}",
    ]
    if tied:
        lines.append(f"// Tied to 0: {len(tied)} interface inputs that the block never reads")
    lines += [
        "",
        f"module {args.module}_flat",
        *[f"  import {package}::*;" for package in imports],
        f"#(\n{parameter_lines}\n) (" if parameters else "(",
        ",\n".join(ports),
        ");",
        "",
        *body,
        instance_line,
        "      " + ",\n      ".join(connections),
        "  );",
        "endmodule",
        "",
    ]
    return "\n".join(lines)


def wrap_interface(interface, modport, instance, parameters, module, sources, ports, used_names, tied):
    if interface not in sources.interfaces:
        sys.exit(f"flat_wrapper: no interface {interface} under the RTL folder")
    signals, modports, localparams, interface_parameters = read_interface(sources.interfaces[interface])
    if modport not in modports:
        sys.exit(f"flat_wrapper: {interface} has no modport {modport}")
    read = signals_read(module, instance, sources)
    overrides = ", ".join(f".{n}({n})" for n in parameters if n in interface_parameters)
    lines = [f"  {interface} #({overrides}) {instance} ();" if overrides
             else f"  {interface} {instance} ();"]
    for direction, signal in modports[modport]:
        match = signals[signal]

        # Leave out an output that the block never drives, and tie off an
        # input that it never reads, so that neither needs a pin
        if direction == "output" and read is not None and signal not in read:
            continue
        if direction == "input" and read is not None and signal not in read:
            zero = "'{default: '0}" if match.group("unpacked") else "'0"
            lines.append(f"  assign {instance}.{signal} = {zero};")
            tied.append(f"{instance}.{signal}")
            continue
        port = f"{instance}_{signal}"
        if port in used_names:
            sys.exit(f"flat_wrapper: port name {port} is taken twice")
        used_names.add(port)
        packed = expand(" ".join(match.group("packed").split()), localparams)
        unpacked = match.group("unpacked")
        if unpacked:
            count = expand(unpacked.strip("[]").strip(), localparams)
            ports.append(declaration(direction, match.group("type"), f"[{count}-1:0] {packed}".strip(), port))
            loop = f"for (genvar index = 0; index < {count}; index++) begin : g_{port}"
            if direction == "input":
                lines.append(f"  {loop}\n    assign {instance}.{signal}[index] = {port}[index];\n  end")
            else:
                lines.append(f"  {loop}\n    assign {port}[index] = {instance}.{signal}[index];\n  end")
        else:
            ports.append(declaration(direction, match.group("type"), packed, port))
            if direction == "input":
                lines.append(f"  assign {instance}.{signal} = {port};")
            else:
                lines.append(f"  assign {port} = {instance}.{signal};")
    lines.append("")
    return lines


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--module", required=True)
    parser.add_argument("--parameters", nargs="+", default=[])
    parser.add_argument("--rtl", type=Path, default=Path("rtl"))
    parser.add_argument("--output", required=True, type=Path)
    parser.add_argument("--check", action="store_true",
                        help="fail if the output differs from a fresh wrapper instead of writing it")
    args = parser.parse_args()
    args.argv = sys.argv[1:]

    text = build(args, Sources(args.rtl))
    if args.check:
        if not args.output.is_file() or args.output.read_text() != text:
            print(f"flat_wrapper: {args.output} is stale, regenerate it with the command in its header")
            sys.exit(1)
        print(f"flat_wrapper: {args.output} is up to date")
        return
    args.output.write_text(text)
    print(f"flat_wrapper: wrote {args.output}")


if __name__ == "__main__":
    main()
