#!/usr/bin/env python3
"""Traces an X on a net of the gate-level netlist back to where it started (doc/verification.rst)."""

import argparse
import gzip
import hashlib
import json
import os
import re
import subprocess
import sys
from collections import defaultdict
from pathlib import Path

GLS_DIR = Path(__file__).resolve().parent
REPO_ROOT = GLS_DIR.parents[2]
FLOW_HOME = Path(os.environ.get("FLOW_HOME", "/opt/orfs/flow"))
ASAP7 = FLOW_HOME / "platforms" / "asap7"

TOP = "cw_demod"
TEST_MODULE = "gls_tests"
TEST_NAME = "short_frame_from_x"
SEED = 101

def liberty_files():
    libraries = sorted((ASAP7 / "lib" / "NLDM").glob("asap7sc7p5t_*_RVT_TT_nldm_2*.lib*"))
    return libraries + [ASAP7 / "lib" / "NLDM" / "fakeram7_256x32.lib", ASAP7 / "lib" / "NLDM" / "fakeram7_64x256.lib"]


# Flattening

def flatten(netlist, work):
    flat = work / "flat.v"
    graph = work / "flat.json"
    if flat.is_file() and graph.is_file() and flat.stat().st_mtime > Path(netlist).stat().st_mtime:
        return flat, graph
    reads = "; ".join(f"read_liberty -lib {library}" for library in liberty_files())
    script = (f"{reads}; read_verilog {netlist}; hierarchy -top {TOP}; setattr -mod -unset keep_hierarchy; flatten; "
              f"opt_clean; write_verilog -noattr -norename {flat}; write_json {graph}")
    subprocess.run(["yosys", "-q", "-p", script], check=True, env={**os.environ, "TMPDIR": "/tmp"})
    return flat, graph


# Simulation with a dump

DUMP_MODULE = """module cw_gls_dump;
  reg [63:0] start;
  initial begin
    if ($value$plusargs("dump_start=%d", start)) begin
      $dumpfile("{vcd}");
      #(start);
      $dumpvars(1, {top});
    end
  end
{forces}endmodule
"""

# A diagnostic run can drive a net to a value across one clock edge (--force NET=VALUE@NS), to load a flop
# with the value that its D input has for every value of its X bits and look past that X for the next one
FORCE_BLOCK = """  initial begin
    #{before:.3f} force {top}.{net} = 1'b{value};
    #0.2 release {top}.{net};
  end
"""


def escaped(name):
    return name if re.fullmatch(r"[A-Za-z_][A-Za-z0-9_$]*", name) else "\\" + name + " "


def simulate(flat, work, dump_start, forces=()):
    tag = hashlib.sha1(" ".join([str(dump_start), *forces]).encode()).hexdigest()[:8]
    vcd = work / f"flat_{tag}.vcd"
    if vcd.is_file() and vcd.stat().st_mtime > flat.stat().st_mtime:
        return vcd
    sys.path[:0] = [str(GLS_DIR), str(GLS_DIR.parent / "top"), str(GLS_DIR.parent), str(REPO_ROOT / "dv" / "model")]
    os.environ["PYTHONPATH"] = os.pathsep.join([str(REPO_ROOT / "dv" / "model"), os.environ.get("PYTHONPATH", "")])
    from cocotb_tools import runner as cocotb_runner

    class DumpingIcarus(cocotb_runner.Icarus):
        # The runner turns dumps off unless it writes its own, which would take every cell's insides
        def _test_command(self):
            return [[arg for arg in command if arg != "-none"] + ["-vcd"] for command in super()._test_command()]

    blocks = ""
    for force in forces:
        net, rest = force.rsplit("=", 1)
        value, edge = rest.split("@")
        blocks += FORCE_BLOCK.format(before=float(edge) - 0.1, top=TOP, net=escaped(net), value=int(value))
    sim_dir = work / f"sim_{tag}"
    sim_dir.mkdir(parents=True, exist_ok=True)
    dump = sim_dir / "cw_gls_dump.v"
    dump.write_text(DUMP_MODULE.format(vcd=vcd, top=TOP, forces=blocks))
    cells = sorted((ASAP7 / "verilog" / "stdcell").glob("*RVT*.v")) + [ASAP7 / "verilog" / "stdcell" / "empty.v"]
    simulator = DumpingIcarus()
    simulator.build(hdl_toplevel=TOP, sources=[flat, *cells, GLS_DIR / "fakeram7_models.v", dump],
                    build_args=["-s", "cw_gls_dump"], timescale=("1ns", "1ps"), build_dir=sim_dir, cwd=REPO_ROOT)
    try:
        simulator.test(hdl_toplevel=TOP, hdl_toplevel_lang="verilog", test_module=TEST_MODULE,
                       test_filter=rf"\.{TEST_NAME}$", seed=SEED, plusargs=[f"+dump_start={dump_start}"],
                       extra_env={"CW_TEST_SEED": str(SEED)}, build_dir=sim_dir, test_dir=sim_dir / "run")
    except SystemExit:
        # The test fails at the X that is to be traced
        pass
    return vcd


# VCD: the times at which each bit's X state changes, and every change of the few nets asked for in full

UNKNOWN_BITS = str.maketrans("01xXzZ", "001111")


def unknown_mask(value):
    if "x" not in value and "z" not in value and "X" not in value and "Z" not in value:
        return 0
    return int(value.translate(UNKNOWN_BITS), 2)


def read_vcd(path, full_codes=()):
    codes = {}
    widths = {}
    scope = []
    xchanges = defaultdict(list)
    changes = defaultdict(list)
    last_mask = {}
    full_codes = set(full_codes)
    time = 0
    unit = None
    with open(path) as vcd:
        for line in vcd:
            if line.startswith("$enddefinitions"):
                break
            words = line.split()
            if not words:
                continue
            if unit == "":
                unit = words[0]
            if words[0] == "$timescale":
                unit = words[1] if len(words) > 1 else ""
            elif words[0] == "$scope":
                scope.append(words[2])
            elif words[0] == "$upscope":
                scope.pop()
            elif words[0] == "$var" and len(scope) == 1:
                width, code, name = int(words[2]), words[3], words[4]
                codes.setdefault(name, (code, width))
                widths[code] = width
        for line in vcd:
            first = line[0]
            if first == "#":
                time = int(line[1:])
                continue
            if first in "bB":
                value, code = line[1:].split()
            elif first in "01xXzZ":
                value, code = first, line[1:].strip()
            else:
                continue
            width = widths.get(code)
            if width is None:
                continue
            if len(value) < width:
                value = value.rjust(width, value[0] if value[0] in "xXzZ" else "0")
            mask = unknown_mask(value)
            if last_mask.get(code, -1) != mask:
                last_mask[code] = mask
                xchanges[code].append((time, mask))
            if code in full_codes:
                changes[code].append((time, value))
    if unit != "1ps":
        raise ValueError(f"{path}: time unit {unit}, the trace reads 1ps")
    return codes, xchanges, changes


# Netlist graph

class Graph:
    def __init__(self, path):
        module = json.loads(Path(path).read_text())["modules"][TOP]
        self.cells = module["cells"]
        self.driver = {}
        for name, cell in self.cells.items():
            for port, direction in cell["port_directions"].items():
                if direction == "output":
                    for index, bit in enumerate(cell["connections"][port]):
                        self.driver[bit] = (name, port, index)
        self.names = {}
        for name, net in module["netnames"].items():
            for index, bit in enumerate(net["bits"]):
                if isinstance(bit, int):
                    self.names.setdefault(bit, []).append((name, index, len(net["bits"])))
        self.ports = module["ports"]
        self.nets = module["netnames"]


def liberty_functions():
    functions = {}
    cell = None
    pin = None
    for library in liberty_files():
        opener = gzip.open if library.suffix == ".gz" else open
        with opener(library, "rt") as text:
            for line in text:
                match = re.match(r"\s*cell\s*\(\s*\"?(\w+)", line)
                if match:
                    cell = match.group(1)
                    continue
                match = re.match(r"\s*pin\s*\(\s*\"?(\w+)", line)
                if match:
                    pin = match.group(1)
                    continue
                match = re.match(r"\s*function\s*:\s*\"([^\"]+)\"", line)
                if match and cell:
                    functions[(cell, pin)] = match.group(1)
    return functions


class Tracer:
    def __init__(self, graph, codes, xchanges):
        self.graph = graph
        self.codes = codes
        self.xchanges = xchanges
        self.functions = liberty_functions()
        self.bit_code = {}
        for bit, names in graph.names.items():
            for name, index, width in names:
                code = codes.get(vcd_name(name))
                if code:
                    self.bit_code[bit] = (code[0], index, name, index)
                    break
        self.seen = set()
        self.sources = []
        self.lines = []
        self.checks = []
        self.hold_checks = []
        self.dump_start = 0
        self.clock_changes = {}

    def name(self, bit):
        names = self.graph.names.get(bit)
        if not names:
            return f"bit {bit}"
        name, index, width = min(names, key=lambda entry: (entry[0].startswith("$"), len(entry[0])))
        return f"{name}[{index}]" if width > 1 else name

    def unknown_since(self, bit, time):
        """When the X state that bit has at time began (None when bit is known at time)."""
        entry = self.bit_code.get(bit)
        if entry is None:
            return None
        code, position, _, _ = entry
        start = None
        for change_time, mask in self.xchanges.get(code, []):
            if change_time > time:
                break
            unknown = (mask >> position) & 1
            if unknown and start is None:
                start = change_time
            elif not unknown:
                start = None
        return start

    def unknown_before(self, bit, time):
        """When the X state that bit has just before time began."""
        return self.unknown_since(bit, time - 1)

    def trace(self, bit, time, depth=0, limit=400):
        start = self.unknown_since(bit, time)
        if start is None or len(self.seen) > limit:
            return
        if (bit, start) in self.seen:
            self.lines.append(f"{'  ' * min(depth, 40)}{self.name(bit)} (traced above)")
            return
        self.seen.add((bit, start))
        indent = "  " * min(depth, 40)
        driver = self.graph.driver.get(bit)
        if driver is None:
            self.lines.append(f"{indent}{self.name(bit)} X from {start / 1000:.3f} ns, no driver (input)")
            self.sources.append((self.name(bit), start, "input"))
            return
        cell_name, port, _ = driver
        cell = self.graph.cells[cell_name]
        kind = cell["type"]
        connections = cell["connections"]
        inputs = {pin: connections[pin] for pin, direction in cell["port_directions"].items() if direction == "input"}
        if kind.startswith(("DFF", "SDF")):
            self._flop(bit, start, depth, indent, cell_name, kind, inputs, time)
        elif kind.startswith(("fakeram",)):
            unknown = [pin for pin, bits in inputs.items()
                       if any(self.unknown_before(b, start) is not None for b in bits)]
            self.lines.append(f"{indent}{self.name(bit)} X from {start / 1000:.3f} ns: RAM {cell_name} output, "
                              f"X inputs {unknown}")
            self.sources.append((self.name(bit), start, f"RAM {cell_name}"))
        else:
            self._combinational(bit, time, depth, indent, cell_name, kind, port, inputs)

    def _flop(self, bit, start, depth, indent, cell_name, kind, inputs, time):
        data = inputs.get("D", [None])[0]
        clock = inputs.get("CLK", [None])[0]
        resets = {pin: bits[0] for pin, bits in inputs.items() if pin in ("RESETN", "SETN")}
        reset_unknown = [pin for pin, b in resets.items() if self.unknown_since(b, time) is not None]
        label = f"{indent}{self.name(bit)} X from {start / 1000:.3f} ns, {kind} {cell_name}"
        edge = self.last_rising_edge(clock, time)
        if reset_unknown:
            self.lines.append(f"{label}: {reset_unknown} X")
            for pin in reset_unknown:
                self.trace(resets[pin], time, depth + 1)
        elif self.unknown_since(clock, time) is not None:
            self.lines.append(f"{label}: clock X")
            self.trace(clock, time, depth + 1)
        elif edge is None:
            self.lines.append(f"{label}: X from the start of the dump, no clock edge since")
            self.sources.append((self.name(bit), start, kind))
        elif self.unknown_before(data, edge) is not None:
            # Back to the last edge that loaded an X from elsewhere than the flop's own hold path
            load = edge
            while load is not None and self.x_flops_behind(data, load - 1) <= {bit}:
                load = self.last_rising_edge(clock, load - 1)
            if load is None:
                self.lines.append(f"{label}: X from the start of the dump, held since")
                self.hold_checks.append((len(self.lines) - 1, bit, data, clock, time))
                self.sources.append((self.name(bit), start, kind))
            else:
                self.lines.append(f"{label}: loaded X at the clock edge at {load / 1000:.3f} ns")
                self.checks.append((len(self.lines) - 1, data, load - 1))
                self.trace(data, load - 1, depth + 1)
        else:
            self.lines.append(f"{label}: D known at the clock edge at {edge / 1000:.3f} ns")
            self.sources.append((self.name(bit), start, kind))

    def x_flops_behind(self, bit, time, limit=200):
        """Flop outputs and inputs with X at time in the combinational cone of bit."""
        found = set()
        stack = [bit]
        visited = set()
        while stack and len(visited) < limit:
            current = stack.pop()
            if current in visited or self.unknown_since(current, time) is None:
                continue
            visited.add(current)
            driver = self.graph.driver.get(current)
            if driver is None:
                found.add(("input", current))
                continue
            cell = self.graph.cells[driver[0]]
            if cell["type"].startswith(("DFF", "SDF", "fakeram")):
                found.add(current)
                continue
            for pin, direction in cell["port_directions"].items():
                if direction == "input":
                    stack.extend(cell["connections"][pin])
        return found

    def last_rising_edge(self, bit, time):
        entry = self.bit_code.get(bit)
        if entry is None:
            return None
        code, position, _, _ = entry
        edge = None
        previous = None
        for change_time, word in self.clock_changes.get(code, []):
            if change_time > time:
                break
            value = word[-1 - position]
            if previous == "0" and value == "1" and change_time > self.dump_start:
                edge = change_time
            previous = value
        return edge

    def clock_bits(self):
        bits = set()
        for cell in self.graph.cells.values():
            bits.update(cell["connections"].get("CLK", []))
        return bits

    def _combinational(self, bit, time, depth, indent, cell_name, kind, port, inputs):
        # A cell output is X at time because of the inputs that are X at that time, whenever they went X
        start = time
        unknown = {}
        known = {}
        for pin, bits in inputs.items():
            since = self.unknown_since(bits[0], time)
            if since is not None:
                unknown[pin] = bits[0]
            else:
                known[pin] = bits[0]
        since = self.unknown_since(bit, time) / 1000
        self.lines.append(f"{indent}{self.name(bit)} X at {time / 1000:.3f} ns (since {since:.3f}), "
                          f"{kind} {cell_name}, X inputs {list(unknown)}")
        for pin, input_bit in unknown.items():
            self.trace(input_bit, start, depth + 1)

    def cone(self, bit, limit=4000):
        """Combinational cells behind bit, outputs before inputs, and the bits where the cone ends (flop and
        RAM outputs, inputs, and cells without a Liberty function such as the clock gates)."""
        cells = {}
        leaves = set()
        stack = [bit]
        while stack:
            current = stack.pop()
            if current in cells or current in leaves or not isinstance(current, int):
                continue
            driver = self.graph.driver.get(current)
            if driver is None:
                leaves.add(current)
                continue
            cell_name, port, _ = driver
            cell = self.graph.cells[cell_name]
            if (cell["type"], port) not in self.functions or cell["type"].startswith(("DFF", "SDF")):
                leaves.add(current)
                continue
            if len(cells) >= limit:
                return None, None
            cells[current] = (cell, port)
            for pin, direction in cell["port_directions"].items():
                if direction == "input":
                    stack.extend(cell["connections"][pin])
        return cells, leaves

    def codes_to_check(self):
        codes = set()
        for _, data, _ in self.checks + [(line, data, time) for line, _, data, _, time in self.hold_checks]:
            _, leaves = self.cone(data)
            for leaf in leaves or ():
                if leaf in self.bit_code:
                    codes.add(self.bit_code[leaf][0])
        return codes

    def check_pessimism(self, changes, trials=4096):
        """At each X load of a flop, evaluates the D input's whole cone from the Liberty functions for every
        value of the X bits where the cone ends. A D input that comes out the same for all of them was X only
        in the simulator."""
        compiled = {}
        for line, data, time in self.checks:
            cells, leaves = self.cone(data)
            if cells is None:
                self.lines[line] += "  (cone too large to check)"
                continue
            values = {}
            unknown = []
            for leaf in leaves:
                value = self.value_at(changes, leaf, time) if leaf in self.bit_code else None
                if value is None:
                    unknown.append(leaf)
                else:
                    values[leaf] = value
            if len(unknown) > 12:
                self.lines[line] += f"  ({len(unknown)} X bits behind D, too many to check)"
                continue
            outcomes = set()
            for code in range(min(1 << len(unknown), trials)):
                assignment = dict(values)
                for position, leaf in enumerate(unknown):
                    assignment[leaf] = (code >> position) & 1
                outcomes.add(self.evaluate_cone(data, cells, assignment, compiled))
            names = ", ".join(self.name(leaf) for leaf in unknown)
            if len(outcomes) == 1:
                self.lines[line] += f"  PESSIMISM: D is {outcomes.pop()} for every value of {names}"
            else:
                self.lines[line] += f"  (D depends on {names})"

    def check_holds(self, changes):
        """A flop that kept its X from the start of the dump may have been loaded at an edge where its D
        input, which also sees the flop's own X, is the same for either value of it."""
        compiled = {}
        for line, bit, data, clock, time in self.hold_checks:
            cells, leaves = self.cone(data)
            if cells is None:
                continue
            edges = []
            edge = self.last_rising_edge(clock, time)
            while edge is not None and len(edges) < 2000:
                edges.append(edge)
                edge = self.last_rising_edge(clock, edge - 1)
            for edge in reversed(edges):
                values = {leaf: self.value_at(changes, leaf, edge - 1) for leaf in leaves if leaf in self.bit_code}
                unknown = [leaf for leaf in leaves if values.get(leaf) is None]
                if unknown != [bit]:
                    continue
                outcomes = set()
                for own in (0, 1):
                    assignment = {leaf: value for leaf, value in values.items() if value is not None}
                    assignment[bit] = own
                    outcomes.add(self.evaluate_cone(data, cells, assignment, compiled))
                if len(outcomes) == 1:
                    self.lines[line] += (f"  PESSIMISM: at the edge at {edge / 1000:.3f} ns D is {outcomes.pop()} "
                                         f"for either value of the flop's own X")
                    break

    def evaluate_cone(self, bit, cells, assignment, compiled):
        memo = dict(assignment)

        def value(current):
            if current in memo:
                return memo[current]
            if current == "0" or current == "1":
                return int(current)
            cell, port = cells[current]
            key = (cell["type"], port)
            if key not in compiled:
                expression = self.functions[key].replace("!", " not ").replace("*", " and ").replace("+", " or ")
                expression = expression.strip()
                compiled[key] = compile(expression, key[0], "eval")
            inputs = {pin: value(bits[0]) for pin, bits in cell["connections"].items()
                      if cell["port_directions"][pin] == "input"}
            result = int(bool(eval(compiled[key], {}, inputs)))
            memo[current] = result
            return result

        return value(bit)

    def value_at(self, changes, bit, time):
        code, position, _, _ = self.bit_code[bit]
        value = None
        for change_time, word in changes.get(code, []):
            if change_time > time:
                break
            value = word
        if value is None:
            return None
        character = value[-1 - position]
        return int(character) if character in "01" else None


def vcd_name(name):
    # Yosys writes Verilog names of other characters escaped, and Icarus keeps the backslash in the VCD
    return name if re.fullmatch(r"[A-Za-z_][A-Za-z0-9_$]*", name) else "\\" + name


def main():
    sys.setrecursionlimit(100000)
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--netlist", required=True)
    parser.add_argument("--work", required=True)
    parser.add_argument("--net", default="s_axis_tready")
    parser.add_argument("--bit", type=int, default=0)
    parser.add_argument("--dump-start", type=int, default=0, help="ns")
    parser.add_argument("--at", type=int, help="trace from this time (ns) instead of the first X of --net")
    parser.add_argument("--limit", type=int, default=400)
    parser.add_argument("--force", action="append", default=[], metavar="NET=VALUE@NS",
                        help="diagnostic only: drive NET to VALUE across the clock edge at NS")
    args = parser.parse_args()
    work = Path(args.work).resolve()
    work.mkdir(parents=True, exist_ok=True)

    flat, graph_file = flatten(Path(args.netlist).resolve(), work)
    vcd = simulate(flat, work, args.dump_start, args.force)
    if not vcd.is_file():
        print(f"no dump in {vcd}: the test ended before --dump-start, see {work}")
        return 1
    graph = Graph(graph_file)
    codes, xchanges, _ = read_vcd(vcd)
    tracer = Tracer(graph, codes, xchanges)
    tracer.dump_start = args.dump_start * 1000
    clock_codes = {tracer.bit_code[bit][0] for bit in tracer.clock_bits() if bit in tracer.bit_code}
    _, _, tracer.clock_changes = read_vcd(vcd, clock_codes)

    net = graph.ports.get(args.net) or graph.nets.get(args.net)
    if net is None:
        print(f"no port or net {args.net} in the flattened netlist")
        return 1
    bit = net["bits"][args.bit]
    time = None if args.at is None else args.at * 1000
    if time is None:
        code, position, _, _ = tracer.bit_code[bit]
        for change_time, mask in xchanges[code]:
            if (mask >> position) & 1 and change_time > (args.dump_start + 20) * 1000:
                time = change_time
                break
    if time is None:
        print(f"{args.net} is never X after the reset edges")
        return 1
    tracer.trace(bit, time, limit=args.limit)
    _, _, changes = read_vcd(vcd, tracer.codes_to_check())
    tracer.check_pessimism(changes)
    tracer.check_holds(changes)
    print("\n".join(tracer.lines))
    print("\nsources:")
    for name, start, kind in tracer.sources:
        print(f"  {name} ({kind}) X from {start / 1000:.3f} ns")
    return 0


if __name__ == "__main__":
    sys.exit(main())
