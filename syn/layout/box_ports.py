#!/usr/bin/env python3
"""Layout of a module whose submodules are laid out on their own.

  box_ports.py cut NETLIST PIECE MAP BOX_MODULE...   writes PIECE.v and MAP
  box_ports.py wrap ROUTED MAP OUT

cut takes a flat netlist in which the named submodules are black-box
instances, takes the instances out and turns the nets between them and the
rest into ports of a module named PIECE, each named after the first pin of a
box that it meets (u_sad_cur_i). Nets between two boxes, or between a box and
a port of the module, have nothing to lay out and stay in the map. wrap puts
the boxes back around a netlist of PIECE, so that it can be proved against the
RTL with the same submodules as boxes.
"""
import json
import re
import sys
from pathlib import Path

IDENT = r"(?:\\\S+\s|[A-Za-z_][A-Za-z0-9_$]*(?:\s*\[\d+\])?)"
BUFFER = re.compile(r"BUFx\d+\w*_ASAP7")
TOKEN = re.compile(r"\\\S+\s|[A-Za-z_][A-Za-z0-9_$]*(?:\[\d+\])?|\d+'[bh][0-9a-fA-F]+")


def clean(name):
    return re.sub(r"\s+", "", name) if not name.startswith("\\") else name.rstrip() + " "


def split_statements(body):
    statements = []
    start = 0
    depth = 0
    for index, char in enumerate(body):
        if char == "(":
            depth += 1
        elif char == ")":
            depth -= 1
        elif char == ";" and depth == 0:
            statements.append(body[start:index + 1])
            start = index + 1
    tail = body[start:]
    return statements, tail


def parse_header(text):
    match = re.search(r"module\s+(\S+)\s*\((.*?)\);", text, re.S)
    if not match:
        raise SystemExit("box_ports.py: no module header")
    return match


def declared_widths(statements):
    widths = {}
    directions = {}
    for statement in statements:
        match = re.match(r"\s*(input|output|inout|wire)\s*(?:\[(\d+):(\d+)\])?\s*(.*?);\s*$", statement, re.S)
        if not match:
            continue
        kind, high, low, names = match.groups()
        for name in re.findall(r"\\\S+\s|[A-Za-z_][A-Za-z0-9_$]*", names + " "):
            name = clean(name)
            if high is not None:
                widths[name] = (int(high), int(low))
            if kind != "wire":
                directions[name] = kind
    return widths, directions


def expand(expression, widths):
    # Bits of a connection, most significant first
    expression = expression.strip()
    if expression.startswith("{"):
        parts = [part for part in re.split(r",(?![^\[]*\])", expression.strip("{} \n")) if part.strip()]
        bits = []
        for part in parts:
            bits += expand(part, widths)
        return bits
    if not expression:
        return []
    literal = re.fullmatch(r"(\d+)'([bh])([0-9a-fA-F_]+)", expression)
    if literal:
        size, base, digits = literal.groups()
        value = int(digits.replace("_", ""), 2 if base == "b" else 16)
        return [f"1'b{(value >> bit) & 1}" for bit in reversed(range(int(size)))]
    name = clean(expression)
    if name in widths and not re.search(r"\[\d+\]\s*$", name):
        high, low = widths[name]
        step = -1 if high >= low else 1
        return [f"{name}[{bit}]" for bit in range(high, low + step, step)]
    return [name]


def parse_instance(statement):
    match = re.match(r"\s*(\S+)\s+(\S+)\s*\((.*)\)\s*;\s*$", statement, re.S)
    if not match:
        return None
    module, name, body = match.groups()
    pins = re.findall(r"\.(\w+)\s*\((.*?)\)\s*(?:,|$)", body.strip(), re.S)
    return module, name, pins


def cut(netlist, piece, map_path, boxes):
    text = Path(netlist).read_text()
    header = parse_header(text)
    top = header.group(1)
    port_order = [clean(name) for name in re.findall(IDENT, header.group(2) + " ")]
    body = text[header.end():text.rindex("endmodule")]
    statements, _ = split_statements(body)
    widths, directions = declared_widths(statements)

    def port_bits(name):
        if name in widths:
            high, low = widths[name]
            step = -1 if high >= low else 1
            return [f"{name}[{bit}]" for bit in range(high, low + step, step)]
        return [name]

    inputs = {bit for name in port_order if directions.get(name) == "input" for bit in port_bits(name)}
    outputs = {bit for name in port_order if directions.get(name) == "output" for bit in port_bits(name)}

    # Boxes and the bits of their pins
    kept = []
    instances = []
    for statement in statements:
        parsed = parse_instance(statement) if not re.match(r"\s*(input|output|inout|wire|assign)\b", statement) else None
        if parsed and parsed[0] in boxes:
            module, name, pins = parsed
            instances.append({"module": module, "name": name,
                              "pins": [[pin, expand(connection, widths)] for pin, connection in pins]})
        else:
            kept.append(statement)
    if len(instances) != len(boxes):
        raise SystemExit(f"box_ports.py: found {len(instances)} of the {len(boxes)} boxes in {netlist}")

    # Nets that the rest of the netlist uses
    used = set()
    for statement in kept:
        if re.match(r"\s*(input|output|inout|wire)\b", statement):
            continue
        if re.match(r"\s*assign\b", statement):
            raise SystemExit("box_ports.py: assign statements are not handled")
        parsed = parse_instance(statement)
        if not parsed:
            continue
        for _, connection in parsed[2]:
            used.update(expand(connection, widths))

    driven_by_box = set()
    for instance in instances:
        for pin, bits in instance["pins"]:
            if pin.endswith("_o"):
                driven_by_box.update(bits)

    # Buffers that synthesis put between an input and a box leave the box's
    # wiring, so that the box takes the input itself and the piece gets no
    # feedthrough port
    buffered = {}
    for statement in kept:
        parsed = parse_instance(statement)
        if parsed and BUFFER.match(parsed[0]):
            pins = dict(parsed[2])
            if set(pins) == {"A", "Y"}:
                buffered[clean(pins["Y"])] = clean(pins["A"])

    def source(bit):
        seen = bit
        while seen in buffered:
            seen = buffered[seen]
        return seen if seen in inputs else bit

    # New ports, one per net, named by the first box pin that meets the net
    new_ports = {}
    port_of = {}
    for instance in instances:
        for pin, bits in instance["pins"]:
            output = pin.endswith("_o")
            for bit in bits:
                if bit in port_of or bit.startswith("1'b"):
                    continue
                if output:
                    if bit in outputs:
                        raise SystemExit(f"box_ports.py: {bit} of {top} comes straight from a box")
                    if bit not in used:
                        continue
                    direction = "input"
                else:
                    if source(bit) in inputs or bit in outputs or bit in driven_by_box:
                        continue
                    if bit not in used:
                        raise SystemExit(f"box_ports.py: nothing drives {bit}")
                    direction = "output"
                port = f"{instance['name']}_{pin}"
                entry = new_ports.setdefault(port, {"direction": direction, "nets": []})
                if entry["direction"] != direction:
                    raise SystemExit(f"box_ports.py: {port} would have two directions")
                port_of[bit] = f"{port}[{len(entry['nets'])}]"
                entry["nets"].append(bit)

    # Ports of the module that only boxes use go
    dropped = [name for name in port_order if name not in ("clk_i",)
               and directions.get(name) == "input" and not any(bit in used for bit in port_bits(name))]
    kept_ports = [name for name in port_order if name not in dropped]

    def rename(match):
        token = match.group(0)
        key = clean(token)
        if key in port_of:
            return port_of[key] + (" " if token.endswith((" ", "\n")) else "")
        return token

    lines = [f"/* Cut from {Path(netlist).name} by box_ports.py; the boxes are laid out on their own */"]
    names = kept_ports + list(new_ports)
    lines.append(f"module {piece}({', '.join(names)});")
    for name in kept_ports:
        width = widths.get(name)
        span = f" [{width[0]}:{width[1]}]" if width else ""
        lines.append(f"  {directions[name]}{span} {name};")
    for name, entry in new_ports.items():
        lines.append(f"  {entry['direction']} [{len(entry['nets']) - 1}:0] {name};")
    for statement in kept:
        if re.match(r"\s*(input|output|inout)\b", statement):
            continue
        if re.match(r"\s*wire\b", statement):
            lines.append(statement.strip("\n"))
            continue
        lines.append(TOKEN.sub(rename, statement).strip("\n"))
    lines.append("endmodule")
    Path(f"{piece}.v" if not piece.endswith(".v") else piece)
    out = Path(map_path).with_name(f"{piece}.v")
    out.write_text("\n".join(lines) + "\n")

    # Map for wrap
    wiring = {bit: port_of.get(bit, source(bit)) for instance in instances
              for _, bits in instance["pins"] for bit in bits}
    Path(map_path).write_text(json.dumps({
        "top": top, "piece": piece, "header": header.group(0),
        "ports": {name: {"direction": directions[name], "width": widths.get(name)} for name in port_order},
        "piece_ports": kept_ports, "new_ports": new_ports, "instances": instances, "wiring": wiring,
    }, indent=1))
    print(f"{piece}: {len(new_ports)} ports from box pins ({sum(len(e['nets']) for e in new_ports.values())} bits), "
          f"dropped {len(dropped)} ports that nothing else reads: {' '.join(dropped) or '-'}")


def wrap(routed, map_path, out):
    layout = json.loads(Path(map_path).read_text())
    piece = layout["piece"]
    text = Path(routed).read_text()
    if not re.search(rf"^module {re.escape(piece)}\s*\(", text, re.M):
        raise SystemExit(f"box_ports.py: no module {piece} in {routed}")
    lines = [text.rstrip("\n"), "", f"/* {layout['top']} around {piece} with its boxes, by box_ports.py */"]
    lines.append(layout["header"])
    for name, port in layout["ports"].items():
        span = f" [{port['width'][0]}:{port['width'][1]}]" if port["width"] else ""
        lines.append(f"  {port['direction']}{span} {name};")
    internal = set()
    for name, entry in layout["new_ports"].items():
        lines.append(f"  wire [{len(entry['nets']) - 1}:0] {name};")
    port_bits = set()
    for name, port in layout["ports"].items():
        if port["width"]:
            high, low = port["width"]
            step = -1 if high >= low else 1
            port_bits.update(f"{name}[{bit}]" for bit in range(high, low + step, step))
        else:
            port_bits.add(name)
    for net in layout["wiring"].values():
        if net not in port_bits and not net.startswith("1'b") and not re.match(r"u_\w+\[\d+\]$", net):
            internal.add(net)
    for net in sorted(internal):
        lines.append(f"  wire {net if net.startswith(chr(92)) else net};")
    connections = [f".{name}({name})" for name in layout["piece_ports"] + list(layout["new_ports"])]
    lines.append(f"  {piece} u_{piece} ({', '.join(connections)});")
    for instance in layout["instances"]:
        pins = []
        for pin, bits in instance["pins"]:
            wired = [layout["wiring"][bit] for bit in bits]
            pins.append(f".{pin}({{ {', '.join(wired)} }})")
        lines.append(f"  {instance['module']} {instance['name']} ({', '.join(pins)});")
    lines.append("endmodule")
    Path(out).write_text("\n".join(lines) + "\n")


def main(argv):
    if len(argv) >= 5 and argv[1] == "cut":
        cut(argv[2], argv[3], argv[4], set(argv[5:]))
    elif len(argv) == 5 and argv[1] == "wrap":
        wrap(argv[2], argv[3], argv[4])
    else:
        print(__doc__.strip(), file=sys.stderr)
        return 2
    return 0


if __name__ == "__main__":
    sys.exit(main(sys.argv))
