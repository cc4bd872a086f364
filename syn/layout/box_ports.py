#!/usr/bin/env python3
"""Black-box pins as unit ports, and back."""

import argparse
import json
import re
import sys

BUFFER = ("BUFx2_ASAP7_75t_R", "A", "Y")
PLAIN = re.compile(r"[A-Za-z_][A-Za-z0-9_$]*$")


class BoxError(Exception):
    pass


def escape(name):
    return name if PLAIN.match(name) else f"\\{name} "


def port_name(instance, pin):
    return re.sub(r"[^A-Za-z0-9_]+", "_", instance).strip("_") + "__" + pin


def read_boxes(path):
    boxes = {}
    module = None
    for line in open(path):
        match = re.match(r"\s*module\s+(\S+?)\s*\(", line)
        if match:
            module = boxes.setdefault(match.group(1), {})
            continue
        match = re.match(r"\s*(input|output|inout)\s+(?:\[(\d+):(\d+)\]\s+)?(\S+)\s*;", line)
        if match and module is not None:
            direction, high, low, pin = match.groups()
            if direction == "inout":
                raise BoxError(f"{path}: inout pin {pin}")
            if high is not None and int(low) != 0:
                raise BoxError(f"{path}: pin {pin} does not start at bit 0")
            width = int(high) + 1 if high is not None else 1
            module[pin] = (direction, width)
    return boxes


def bit_text(names, bit):
    if bit in ("0", "1"):
        return f"1'b{bit}"
    if isinstance(bit, str):
        raise BoxError(f"constant {bit!r} on a cell pin")
    return names[bit]


def bus_bit(name, width, index):
    return name if width == 1 else f"{name}[{index}]"


def open_boxes(args):
    design = json.load(open(args.json))
    top = design["modules"][args.top]
    boxes = read_boxes(args.boxes)
    ports = top["ports"]
    cells = {}
    boxed = []
    for name, cell in top["cells"].items():
        if cell["type"] in boxes:
            boxed.append((name, cell))
        else:
            cells[name] = cell
    if not boxed:
        raise BoxError(f"no black box of {args.boxes} in {args.json}")
    boxed.sort()

    # Name the nets that ports drive
    # Top inputs and box outputs drive these nets, so a wire from them to a
    # box input or a top output carries no logic. Such wires stay out of the
    # layout, where they would be paths from port to port, and go into the
    # map instead.
    names = {}
    declared = []
    for port, info in ports.items():
        bits = info["bits"]
        if info.get("offset", 0) or info.get("upto", 0):
            raise BoxError(f"port {port} does not run down to bit 0")
        declared.append((port, info["direction"], len(bits)))
        if info["direction"] == "input":
            for index, bit in enumerate(bits):
                names.setdefault(bit, bus_bit(port, len(bits), index))
    added = []
    records = {}
    for instance, cell in boxed:
        for pin, (direction, width) in boxes[cell["type"]].items():
            bits = cell["connections"].get(pin, ["x"] * width)
            if len(bits) != width:
                raise BoxError(f"{instance}.{pin}: {len(bits)} bits, the box has {width}")
            if direction != "output":
                continue
            port = port_name(instance, pin)
            added.append((port, "input", width))
            records[(instance, pin)] = [pin, port, [None] * width]
            for index, bit in enumerate(bits):
                if not isinstance(bit, int) or bit in names:
                    raise BoxError(f"{instance}.{pin}[{index}] drives a driven net")
                names[bit] = bus_bit(port, width, index)
    driven = set(names)
    extra = []
    outputs = []

    def source(bit, where):
        if bit in ("0", "1"):
            return f"1'b{bit}"
        if bit in driven:
            return names[bit]
        if isinstance(bit, str):
            raise BoxError(f"{where} is tied to {bit!r}")
        return None

    def take(bit, port_bit):
        if bit not in names:
            names[bit] = port_bit
        else:
            extra.append((BUFFER[0], f"box_buffer_{len(extra)}",
                          {BUFFER[1]: names[bit], BUFFER[2]: port_bit}))

    # Drive the top outputs that logic drives, list the others
    for port, info in ports.items():
        if info["direction"] != "output":
            continue
        bits = info["bits"]
        for index, bit in enumerate(bits):
            port_bit = bus_bit(port, len(bits), index)
            wire = source(bit, port_bit)
            if wire is None:
                take(bit, port_bit)
            else:
                outputs.append([port_bit, wire])

    # Give every box input that logic drives a port of the layout
    for instance, cell in boxed:
        for pin, (direction, width) in boxes[cell["type"]].items():
            if direction != "input":
                continue
            bits = cell["connections"].get(pin, ["x"] * width)
            wires = [source(bit, f"{instance}.{pin}[{index}]") for index, bit in enumerate(bits)]
            if all(wire is not None for wire in wires):
                records[(instance, pin)] = [pin, None, wires]
                continue
            port = port_name(instance, pin)
            added.append((port, "output", width))
            records[(instance, pin)] = [pin, port, wires]
            for index, bit in enumerate(bits):
                if wires[index] is None:
                    take(bit, bus_bit(port, width, index))
    taken = set(ports)
    for port, _, _ in added:
        if port in taken:
            raise BoxError(f"port name {port} is taken")
        taken.add(port)

    # Name the remaining nets
    for cell in cells.values():
        for bits in cell["connections"].values():
            for bit in bits:
                if isinstance(bit, int) and bit not in names:
                    names[bit] = f"box_net_{bit}"

    # Write the netlist
    every_port = declared + added
    with open(args.output, "w") as out:
        out.write(f"module {escape(args.top)} (")
        out.write(",\n    ".join(escape(name) for name, _, _ in every_port))
        out.write(");\n")
        for name, direction, width in every_port:
            bus = f" [{width - 1}:0]" if width > 1 else ""
            out.write(f"  {direction}{bus} {escape(name)};\n")
        for name in sorted({name for name in names.values() if name.startswith("box_net_")}):
            out.write(f"  wire {name};\n")
        for name, cell in cells.items():
            pins = []
            for pin, bits in cell["connections"].items():
                texts = [bit_text(names, bit) for bit in reversed(bits)]
                text = texts[0] if len(texts) == 1 else "{" + ", ".join(texts) + "}"
                pins.append(f".{pin}({text})")
            out.write(f"  {cell['type']} {escape(name)} ({', '.join(pins)});\n")
        for master, name, pins in extra:
            text = ", ".join(f".{pin}({net})" for pin, net in pins.items())
            out.write(f"  {master} {name} ({text});\n")
        out.write("endmodule\n")

    # Write the map for the equivalence check
    box_list = []
    for instance, cell in boxed:
        pins = [records[(instance, pin)] for pin in boxes[cell["type"]]]
        box_list.append({"instance": instance, "module": cell["type"], "pins": pins})
    mapping = {"top": args.top, "ports": [name for name, _, _ in added], "boxes": box_list,
               "outputs": outputs}
    json.dump(mapping, open(args.map, "w"), indent=1)
    wires = len(outputs) + sum(wire is not None for box in box_list for _, _, wires in box["pins"]
                               for wire in wires)
    print(f"box_ports: {len(boxed)} boxes, {len(added)} ports of "
          f"{sum(width for _, _, width in added)} bits added, {wires} wires from ports left "
          f"to the map, {len(extra)} buffers, {len(cells)} cells kept")


def close_boxes(args):
    mapping = json.load(open(args.map))
    text = open(args.netlist).read()
    ports = set(mapping["ports"])

    # Take the box ports off the header
    header = re.search(r"module\s+(\\\S+\s|\S+)\s*\((.*?)\);", text, re.S)
    if not header or header.group(1).strip().lstrip("\\") != mapping["top"]:
        raise BoxError(f"{args.netlist}: no module {mapping['top']}")
    listed = [name.strip() for name in header.group(2).split(",")]
    missing = ports - set(listed)
    if missing:
        raise BoxError(f"{args.netlist}: box ports missing, such as {sorted(missing)[0]}")
    kept = [name for name in listed if name not in ports]
    text = text[:header.start(2)] + ", ".join(kept) + text[header.end(2):]

    # Turn their declarations into wires
    found = set()

    def to_wire(match):
        if match.group(3) in ports:
            found.add(match.group(3))
            return f"{match.group(1)}wire{match.group(2)}{match.group(3)};"
        return match.group(0)

    text = re.sub(r"^(\s*)(?:input|output)(\s+(?:\[\d+:\d+\]\s+)?)(\S+);", to_wire, text, flags=re.M)
    if found != ports:
        raise BoxError(f"{args.netlist}: {len(ports - found)} box ports not declared")

    # Put the boxes and the wires from ports back
    lines = [f"  assign {target} = {wire};\n" for target, wire in mapping["outputs"]]
    for box in mapping["boxes"]:
        pins = []
        for pin, port, wires in box["pins"]:
            if port is None:
                texts = list(reversed(wires))
                pins.append(f".{pin}({texts[0] if len(texts) == 1 else '{' + ', '.join(texts) + '}'})")
                continue
            pins.append(f".{pin}({port})")
            for index, wire in enumerate(wires):
                if wire is not None:
                    target = port if len(wires) == 1 else f"{port}[{index}]"
                    lines.append(f"  assign {target} = {wire};\n")
        lines.append(f"  {box['module']} {escape(box['instance'])} ({', '.join(pins)});\n")
    end = text.rindex("endmodule")
    text = text[:end] + "".join(lines) + text[end:]
    open(args.output, "w").write(text)
    wires = len(mapping["outputs"]) + sum(wire is not None for box in mapping["boxes"]
                                          for _, _, wires in box["pins"] for wire in wires)
    print(f"box_ports: {len(mapping['boxes'])} boxes put back on {len(ports)} ports "
          f"and {wires} wires from ports")


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    commands = parser.add_subparsers(dest="command", required=True)
    opener = commands.add_parser("open", help="replace the boxes of a netlist by ports")
    opener.add_argument("--json", required=True, help="netlist of synthesis in JSON")
    opener.add_argument("--boxes", required=True, help="Verilog declarations of the boxes")
    opener.add_argument("--top", required=True)
    opener.add_argument("--map", required=True, help="map of the boxes to write")
    opener.add_argument("-o", "--output", required=True)
    closer = commands.add_parser("close", help="put the boxes of a map back into a netlist")
    closer.add_argument("--netlist", required=True)
    closer.add_argument("--map", required=True)
    closer.add_argument("-o", "--output", required=True)
    args = parser.parse_args()
    try:
        open_boxes(args) if args.command == "open" else close_boxes(args)
    except (BoxError, KeyError, OSError, json.JSONDecodeError) as error:
        print(f"box_ports: {error}", file=sys.stderr)
        sys.exit(1)


if __name__ == "__main__":
    main()
