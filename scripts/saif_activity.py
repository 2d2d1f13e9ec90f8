#!/usr/bin/env python3
"""Toggle density and duty of every bit in a Verilator SAIF, one line each: dotted RTL name, density, duty."""

import argparse
import re
import sys

INSTANCE = re.compile(r"\s*\(INSTANCE (\S+)")
NET = re.compile(r"\s*\((\S+) \(T0 \d+\) \(T1 (\d+)\).* \(TC (\d+)\)")


def unescape(name):
    return re.sub(r"\\(.)", r"\1", name)


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("saif")
    parser.add_argument("--scope", default="cw_demod", help="dotted instance path of the design top")
    parser.add_argument("--clock", default="clk", help="clock port of the design top")
    arguments = parser.parse_args()

    # Verilator writes one group per line
    path = []
    groups = []
    nets = {}
    with open(arguments.saif) as saif:
        for line in saif:
            instance = INSTANCE.match(line)
            if instance:
                path.append(unescape(instance.group(1)))
                groups.append("INSTANCE")
            elif line.strip() == "(NET":
                groups.append("NET")
            elif line.strip() == ")":
                if groups and groups.pop() == "INSTANCE":
                    path.pop()
            else:
                net = NET.match(line)
                if net:
                    nets[".".join(path + [unescape(net.group(1))])] = (int(net.group(2)), int(net.group(3)))

    # The clock gives the window, which starts at the dump and not at time zero
    prefix = arguments.scope + "."
    clock = nets.get(prefix + arguments.clock)
    if clock is None or clock[1] == 0:
        sys.exit(f"no toggles on {prefix}{arguments.clock}")
    cycles = clock[1] / 2
    window = 2 * clock[0]
    for name, (high, toggles) in nets.items():
        if name.startswith(prefix):
            print(f"{name[len(prefix):]} {toggles / cycles:.6g} {min(high / window, 1.0):.4g}")
    print(f"window of {cycles:.0f} cycles, {len(nets)} bits", file=sys.stderr)


if __name__ == "__main__":
    main()
