#!/usr/bin/env python3
"""Link the shell netlist of the top and the netlists of its units into one."""

import re
import sys
from pathlib import Path

MODULE_LINE = re.compile(r"^module\s+(\\\S+|[A-Za-z_][\w$]*)")
PORT_LINE = re.compile(r"^\s*(input|output|inout)\s+(\[\d+:\d+\]\s+)?(\\\S+|[A-Za-z_][\w$]*)\s*;")


def fail(message):
    print(f"link_netlist: {message}")
    sys.exit(1)


def modules(path):
    # the port declarations of every module, in order
    ports = {}
    name = None
    with path.open() as netlist:
        for line in netlist:
            match = MODULE_LINE.match(line)
            if match:
                name = match.group(1).lstrip("\\")
                if name in ports:
                    fail(f"module {name} twice in {path}")
                ports[name] = []
                continue
            match = PORT_LINE.match(line)
            if match and name is not None:
                direction, width, port = match.groups()
                ports[name].append((direction, (width or "").strip(), port.lstrip("\\")))
    return ports


def copy_modules(source, output, skip):
    # every module of source except the one named skip
    copying = True
    with source.open() as netlist:
        for line in netlist:
            match = MODULE_LINE.match(line)
            if match:
                copying = match.group(1).lstrip("\\") != skip
            if copying:
                output.write(line)
            if line.startswith("endmodule"):
                copying = True


def main():
    if len(sys.argv) < 6:
        fail("usage: link_netlist.py TOP OUTPUT SHELL_NETLIST BLACKBOXES PART_NETLIST...")
    top = sys.argv[1]
    output_path, shell, boxes = (Path(arg) for arg in sys.argv[2:5])
    parts = [Path(arg) for arg in sys.argv[5:]]
    for path in [shell, boxes] + parts:
        if not path.is_file() or path.stat().st_size == 0:
            fail(f"missing netlist {path}")

    shell_modules = modules(shell)
    if top not in shell_modules:
        fail(f"no module {top} in {shell}")

    # each part holds its unit's modules under an empty copy of the top
    defined = {name: shell for name in shell_modules}
    part_ports = {}
    for part in parts:
        part_modules = modules(part)
        if top not in part_modules:
            fail(f"no module {top} in {part}")
        if part_modules[top] != shell_modules[top]:
            fail(f"the ports of {top} differ between {shell} and {part}")
        for name, ports in part_modules.items():
            if name == top:
                continue
            if name in defined:
                fail(f"module {name} is in both {defined[name]} and {part}")
            defined[name] = part
            part_ports[name] = ports

    # every black box of the shell by exactly one module of the same ports
    box_ports = modules(boxes)
    for name, ports in box_ports.items():
        if name not in part_ports:
            fail(f"no netlist for the black box {name}")
        if part_ports[name] != ports:
            fail(f"the ports of {name} in {defined[name]} differ from its black box")

    with output_path.open("w") as output:
        copy_modules(shell, output, None)
        for part in parts:
            copy_modules(part, output, top)
    print(f"link_netlist: {output_path}, {len(box_ports)} black boxes linked, "
          f"{len(defined)} modules from {len(parts) + 1} netlists")


if __name__ == "__main__":
    main()
