#!/usr/bin/env python3
"""Wrap a flat gate netlist of an agent for the RTL's testbenches.

The netlist's top is renamed, and a wrapper under the RTL's module name takes
its place. The wrapper holds the sizes that the netlist was built at as
parameters, refuses any other value, and flags an unknown control output at
every clock edge once reset is released.
"""

import argparse
import os
import re
import sys
from pathlib import Path

# Outputs that steer a handshake or an interrupt. Any other 1-bit output is a
# qualifier (rlast, pslverr), checked only while its channel's valid is high.
CONTROL_NAME = re.compile(r"(valid|ready|credit|irq)")
STROBE_NAME = re.compile(r"(valid|pready)$")


def strobe_of(name, outputs):
    """The valid of the channel that a qualifier belongs to, by longest shared prefix."""
    best, best_length = None, 0
    for other in outputs:
        if not STROBE_NAME.search(other):
            continue
        length = len(os.path.commonprefix([name, other]))
        if length > best_length:
            best, best_length = other, length
    return best


def read_ports(text, top):
    header = re.search(r"^module\s+%s\s*\((.*?)\);" % re.escape(top), text, re.MULTILINE | re.DOTALL)
    if not header:
        raise SystemExit("no module %s in the netlist" % top)
    order = [name.strip() for name in header.group(1).split(",")]
    body = text[header.end():]
    directions = {}
    for match in re.finditer(r"^\s*(input|output)\s+(\[\d+:\d+\]\s+)?(\w+)\s*;", body, re.MULTILINE):
        direction, width, name = match.groups()
        if name in directions:
            break
        directions[name] = (direction, (width or "").strip())
    missing = [name for name in order if name not in directions]
    if missing:
        raise SystemExit("no direction for ports %s" % ", ".join(missing))
    return [(name,) + directions[name] for name in order]


def main():
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    parser.add_argument("netlist", type=Path)
    parser.add_argument("top")
    parser.add_argument("out", type=Path, help="folder for the renamed netlist and the wrapper")
    parser.add_argument("sizes", nargs="*", help="NAME=VALUE parameters of the netlist")
    arguments = parser.parse_args()

    top = arguments.top
    inner = top + "_gates"
    text = arguments.netlist.read_text()
    ports = read_ports(text, top)
    sizes = [size.split("=", 1) for size in arguments.sizes]

    renamed, count = re.subn(r"^module\s+%s\s*\(" % re.escape(top), "module %s(" % inner, text, flags=re.MULTILINE)
    if count != 1:
        raise SystemExit("expected one module %s, found %d" % (top, count))
    arguments.out.mkdir(parents=True, exist_ok=True)
    (arguments.out / "netlist.v").write_text(renamed)

    outputs = [name for name, direction, _ in ports if direction == "output"]
    control = []
    for name, direction, width in ports:
        if direction != "output":
            continue
        if CONTROL_NAME.search(name):
            control.append((name, None))
        elif not width:
            strobe = strobe_of(name, outputs)
            if strobe is None:
                raise SystemExit("no valid found for the qualifier %s" % name)
            control.append((name, strobe))
    if "rst_n" not in [name for name, _, _ in ports] or not control:
        raise SystemExit("the netlist has no rst_n or no control output")

    lines = ["// Gate netlist of %s at %s, written by dv/gates/wrap.py"
             % (top, " ".join("%s=%s" % (name, value) for name, value in sizes) or "default sizes"),
             "module %s #(" % top]
    lines += ["    parameter %s = %s%s" % (name, value, "," if index + 1 < len(sizes) else "")
              for index, (name, value) in enumerate(sizes)]
    lines += [") ("]
    lines += ["    %s wire %s%s%s" % (direction, width + " " if width else "", name,
                                     "," if index + 1 < len(ports) else "")
              for index, (name, direction, width) in enumerate(ports)]
    lines += [");", ""]

    lines += ["  // Sizes of the netlist"]
    for name, value in sizes:
        lines += ["  if (%s != %s) begin : g_size_%s" % (name, value, name.lower()),
                  "    $error(\"%s: the netlist is built with %s = %s\");" % (top, name, value),
                  "  end"]
    lines += [""]

    lines += ["  %s u_gates (" % inner]
    lines += ["      .%s(%s)%s" % (name, name, "," if index + 1 < len(ports) else "")
              for index, (name, _, _) in enumerate(ports)]
    lines += ["  );", ""]

    lines += ["  // Control outputs known after reset",
              "  always @(posedge clk) begin",
              "    if (rst_n === 1'b1) begin"]
    for name, strobe in control:
        known = "$isunknown(%s)" % name if strobe is None else "%s === 1'b1 && $isunknown(%s)" % (strobe, name)
        lines += ["      if (%s) begin" % known,
                  "        $error(\"%s: control output %s is unknown after reset\");" % (top, name),
                  "      end"]
    lines += ["    end", "  end", "", "endmodule", ""]
    (arguments.out / "wrapper.sv").write_text("\n".join(lines))
    print("%s: %d ports, %d control outputs checked" % (top, len(ports), len(control)))


if __name__ == "__main__":
    sys.exit(main())
