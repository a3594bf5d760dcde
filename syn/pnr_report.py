#!/usr/bin/env python3
"""Figures of a make pnr run."""

import argparse
import re
import sys
from collections import Counter
from pathlib import Path

STEPS = ["synthesis", "netlist", "floorplan", "place", "cts", "route", "finish",
         "equivalence_rtl", "equivalence_layout", "gates"]
CORNER_CHECKS = [("WC", "setup"), ("WC", "hold"), ("BC", "setup"), ("BC", "hold")]

# ASAP7 cells on clock and clear paths, as the Liberty files of make pnr name them
CELL_SUFFIX = r"_ASAP7_75t_[A-Z]+"
BUFFER_CELL = re.compile(r"(?:BUFx|HB\d)\w+" + CELL_SUFFIX)
INVERTER_CELL = re.compile(r"(?:INVx|CKINVDCx)\w+" + CELL_SUFFIX)
TIE_CELL = re.compile(r"TIE(HI|LO)x\w+" + CELL_SUFFIX)
TIE_OUTPUTS = {"HI": ("H", 1), "LO": ("L", 0)}
FLOP_CELL = re.compile(r"(DFFH|DFFL|DFFASRH|SDFH|SDFL)\w*" + CELL_SUFFIX)
FALLING_FLOPS = {"DFFL", "SDFL"}
# Only DFFASRHQN has asynchronous pins (preset "!RESETN", clear "!SETN"), both active low
ASYNC_PINS = {"DFFASRH": ("RESETN", "SETN")}
CONTROL_PINS = {"CLK", "RESETN", "SETN"}
MACRO_CLOCK_PINS = ("clk", "rclk", "wclk")
OUTPUT_PINS = {"Y", "Q", "QN", "CON", "SN", "H", "L", "GCLK", "rd_out", "rdata_out"}
CLOCK_PORT = "clk_i"
CLEAR_PORT = "por_rst_ni"
CLEAR_FLOPS = ["u_rst_ctrl.por_sync_q", "u_rst_ctrl.warm_second_q"]
TRACE_LIMIT = 10000

INSTANCE = re.compile(r"([A-Za-z_][\w$]*)\s+(\\\S+|[A-Za-z_][\w$]*)\s*\((.*)\)\s*;")
NET = r"\\\S+(?:\s*\[\d+\])?|[A-Za-z_][\w$]*(?:\s*\[\d+\])?|\d*'[bB][01]+|\{[^{}]*\}"
CONNECTION = re.compile(r"\s*\.(\w+)\s*\(\s*(" + NET + r")?\s*\)\s*(?:,|$)")
CONSTANT = re.compile(r"\d*'[bB]([01]+)")
DECLARATION = re.compile(r"(input|output|inout)\s+(?:\[\d+:\d+\]\s*)?(.+);")
ASSIGN = re.compile(r"assign\s+(" + NET + r")\s*=\s*(" + NET + r")\s*;")


class Report:
    def __init__(self):
        self.misses = []

    def figure(self, label, value, ok, detail=""):
        verdict = "met" if ok else "MISS"
        note = f" ({detail})" if detail else ""
        print(f"pnr: {label:38} {value}{note} [{verdict}]")
        if not ok:
            self.misses.append(f"{label}: {value}{note}")

    def fail(self, label, reason):
        print(f"pnr: {label:38} unreadable: {reason} [MISS]")
        self.misses.append(f"{label}: {reason}")


def read_text(report, label, path):
    if not path.is_file():
        report.fail(label, f"{path} is missing")
        return None
    return path.read_text(errors="replace")


def sections(report, label, text):
    found = {}
    name = None
    for line in text.splitlines():
        if line.startswith("== "):
            name = line[3:].strip()
            if name in found:
                report.fail(label, f"section '{name}' stands twice")
            found[name] = []
        elif line.strip() and name is None:
            report.fail(label, f"line '{line.strip()}' stands before the first section")
        elif line.strip():
            found[name].append(line.strip())
    return found


def section_values(report, label, found, name, keys):
    """Read 'key value' lines of one section, one for each key."""
    if name not in found:
        report.fail(label, f"section '{name}' is missing")
        return None
    values = {}
    for line in found[name]:
        for key in sorted(keys, key=len, reverse=True):
            match = re.fullmatch(re.escape(key) + r" (\S+)(?: .*)?", line)
            if match:
                values[key] = match.group(1)
                break
        else:
            report.fail(label, f"line '{line}' of section '{name}' is not understood")
            return None
    missing = [key for key in keys if key not in values]
    if missing:
        report.fail(label, f"section '{name}' has no line {', '.join(missing)}")
        return None
    return values


def as_number(report, label, text, kind=float):
    try:
        return kind(text)
    except ValueError:
        report.fail(label, f"'{text}' is not a number")
        return None


def check_steps(report, pnr_dir):
    for step in STEPS:
        path = pnr_dir / "steps" / step
        if not path.is_file():
            report.figure(f"step {step}", "not run", False)
            continue
        words = path.read_text().split()
        if len(words) != 2 or not words[0].lstrip("-").isdigit() or not words[1].isdigit():
            report.fail(f"step {step}", f"'{' '.join(words)}' in {path} is not understood")
            continue
        status, seconds = int(words[0]), int(words[1])
        report.figure(f"step {step}", f"status {status}", status == 0, f"{seconds} s")


def count_netlist(report, path, macro_re):
    """Count the cell instances of a flat netlist; every other line has to be a declaration."""
    text = read_text(report, "synthesized cells", path)
    if text is None:
        return None
    cells = 0
    macros = 0
    modules = 0
    in_header = False
    for line in text.splitlines():
        line = line.strip()
        if in_header:
            in_header = not line.endswith(");")
            continue
        if not line or line == ");" or re.fullmatch(r"/\*.*\*/", line):
            continue
        if line.startswith("module "):
            modules += 1
            in_header = not line.endswith(");")
            continue
        if re.fullmatch(r"(input|output|inout|wire|assign)\b.*;|endmodule|\.\w+\(.*\),?", line):
            continue
        match = re.fullmatch(r"([A-Za-z_][\w$]*)\s+(\\\S+|[A-Za-z_][\w$]*)\s*\(", line)
        if not match:
            report.fail("synthesized cells", f"line '{line[:80]}' of {path} is not understood")
            return None
        if macro_re.fullmatch(match.group(1)):
            macros += 1
        else:
            cells += 1
    if modules != 1:
        report.fail("synthesized cells", f"{path} holds {modules} modules, not one flat module")
        return None
    report.figure("synthesized cells", cells, cells > 0, "layout build, RAM macros excluded")
    report.figure("synthesized macros", macros, macros > 0)
    return macros


def check_signoff(report, path, synthesized_macros):
    text = read_text(report, "sign-off report", path)
    if text is None:
        return
    found = sections(report, "sign-off report", text)

    routing = section_values(report, "routing", found, "routing",
                             ["signal nets", "unrouted nets"])
    if routing:
        nets = as_number(report, "signal nets", routing["signal nets"], int)
        unrouted = as_number(report, "unrouted nets", routing["unrouted nets"], int)
        if nets is not None and unrouted is not None:
            report.figure("routed nets", f"{nets - unrouted} of {nets}", unrouted == 0 and nets > 0)

    keys = [f"{corner} {check}" for corner, check in CORNER_CHECKS]
    timing = section_values(report, "timing", found, "timing", keys)
    if timing:
        for key in keys:
            slack = as_number(report, f"{key} worst slack", timing[key])
            if slack is not None:
                report.figure(f"{key} worst slack", f"{slack:.1f} ps", slack >= 0)

    keys = ["logic cells", "macros", "macros placed", "macro halo", "logic cells in macro halos"]
    cells = section_values(report, "cells", found, "cells", keys)
    if cells:
        logic = as_number(report, "routed logic cells", cells["logic cells"], int)
        macros = as_number(report, "routed macros", cells["macros"], int)
        placed = as_number(report, "macros placed", cells["macros placed"], int)
        halo = as_number(report, "macro halo", cells["macro halo"])
        in_halo = as_number(report, "cells in halos", cells["logic cells in macro halos"], int)
        if None not in (logic, macros, placed, halo, in_halo):
            report.figure("routed logic cells", logic, logic > 0, "fill and tap cells excluded")
            report.figure("routed macros", f"{placed} placed of {macros}",
                          placed == macros and macros > 0 and macros == synthesized_macros,
                          f"{synthesized_macros if synthesized_macros is not None else 'unknown'}"
                          " synthesized")
            report.figure("logic cells in macro halos", in_halo, in_halo == 0 and halo > 0,
                          f"halo {halo:g} um")


def check_drc(report, path):
    text = read_text(report, "router DRC", path)
    if text is None:
        return
    violations = 0
    for line in text.splitlines():
        if line.startswith("violation type:"):
            violations += 1
        elif line.strip() and not line.startswith(("\t", " ")):
            report.fail("router DRC", f"line '{line.strip()}' is not understood")
            return
    if text.strip() and violations == 0:
        report.fail("router DRC", "the report holds text but no violation line")
        return
    report.figure("router DRC violations", violations, violations == 0)


def check_port_delays(report, path):
    """Every data port has a minimum and a maximum delay, counted from the flop clock pin."""
    text = read_text(report, "port delays", path)
    if text is None:
        return
    delays = {}
    references = set()
    for line in text.splitlines():
        if not line.startswith(("set_input_delay", "set_output_delay")):
            continue
        port = re.search(r"\[get_ports (?:\{([^}]+)\}|([^\s\]]+))\]", line)
        bound = re.search(r" -(min|max)\b", line)
        if not port or not bound:
            report.fail("port delays", f"line '{line.strip()}' is not understood")
            return
        reference = re.search(r"-reference_pin \[get_pins (?:\{([^}]+)\}|([^\s\]]+))\]", line)
        references.add((reference.group(1) or reference.group(2)) if reference else "the clock port")
        name = port.group(1) or port.group(2)
        delays.setdefault((line.split()[0], name), set()).add(bound.group(1))
    both = sum(1 for bounds in delays.values() if bounds == {"min", "max"})
    report.figure("ports with min and max delay", f"{both} of {len(delays)}",
                  both == len(delays) and both > 0)
    reference = ", ".join(sorted(references)) or "none"
    report.figure("port delays counted from", reference,
                  len(references) == 1 and "the clock port" not in references)


def check_driving_cells(report, path):
    """Every input with a port delay is driven by a cell, named once for all corners."""
    text = read_text(report, "input drive", path)
    if text is None:
        return
    inputs = set()
    driven = {}
    for line in text.splitlines():
        if not line.startswith(("set_input_delay", "set_driving_cell")):
            continue
        port = re.search(r"\[get_ports (?:\{([^}]+)\}|([^\s\]]+))\]", line)
        if not port:
            report.fail("input drive", f"line '{line.strip()}' is not understood")
            return
        name = port.group(1) or port.group(2)
        if line.startswith("set_input_delay"):
            inputs.add(name)
            continue
        cell = re.search(r" -lib_cell (\S+)", line)
        if not cell:
            report.fail("input drive", f"line '{line.strip()}' is not understood")
            return
        driven[name] = cell.group(1)
    covered = sum(1 for name in inputs if name in driven)
    cells = ", ".join(sorted(set(driven.values()))) or "none"
    report.figure("inputs with a driving cell", f"{covered} of {len(inputs)}",
                  covered == len(inputs) and covered > 0, cells)


class NetlistError(Exception):
    pass


def net_name(text):
    """One spelling for a net, with an escaped name kept apart from its bit select."""
    if text.startswith("\\"):
        return " ".join(text.split())
    return "".join(text.split())


def netlist_statements(path):
    """Yield the statements of a flat netlist with their last line, comments left out."""
    parts = []
    number = 0
    with open(path, errors="replace") as stream:
        for number, line in enumerate(stream, 1):
            text = line.strip()
            if not parts:
                comment = text.startswith("//") or (text.startswith("/*") and text.endswith("*/"))
                if not text or comment:
                    continue
                if text == "endmodule":
                    yield number, text
                    continue
            parts.append(text)
            if text.endswith(";"):
                yield number, " ".join(parts)
                parts = []
    if parts:
        raise NetlistError(f"{path} ends inside a statement at line {number}")


def connections(number, body):
    found = {}
    end = 0
    for match in CONNECTION.finditer(body):
        if match.start() != end:
            break
        end = match.end()
        if match.group(2):
            found[match.group(1)] = match.group(2)
    if end != len(body) and body[end:].strip():
        raise NetlistError(f"the connections at line {number} are not understood")
    return found


class ControlNets:
    """Drivers of the nets that can lead to a clock or clear pin, and the pins themselves."""

    def __init__(self, macro_re):
        self.macro_re = macro_re
        self.inputs = set()
        self.through = {}
        self.sources = {}
        self.clock_pins = Counter()
        self.clear_pins = Counter()
        self.examples = {}
        self.flops = 0
        self.async_flops = 0
        self.macros = 0
        self.modules = 0
        self.ends = 0

    def read(self, path):
        for number, statement in netlist_statements(path):
            if statement.startswith("wire "):
                continue
            if statement == "endmodule":
                self.ends += 1
                continue
            if statement.startswith("module "):
                self.modules += 1
                continue
            if statement.startswith(("input ", "output ", "inout ")):
                self.declare(number, statement)
                continue
            if statement.startswith("assign "):
                match = ASSIGN.fullmatch(statement)
                if not match:
                    raise NetlistError(f"the assignment at line {number} is not understood")
                self.through[net_name(match.group(1))] = (net_name(match.group(2)), False)
                continue
            match = INSTANCE.fullmatch(statement)
            if not match:
                raise NetlistError(f"the statement at line {number} is not understood")
            found = connections(number, match.group(3))
            self.instance(number, match.group(1), match.group(2), found)
        if self.modules != 1 or self.ends != 1:
            raise NetlistError(f"{path} holds {self.modules} module headers and {self.ends}"
                               " endmodule lines, not one flat module")

    def declare(self, number, statement):
        match = DECLARATION.fullmatch(statement)
        if not match:
            raise NetlistError(f"the declaration at line {number} is not understood")
        if match.group(1) == "input":
            self.inputs.update(name.strip() for name in match.group(2).split(","))

    def pins(self, number, cell, found, names):
        missing = [name for name in names if name not in found]
        if missing:
            raise NetlistError(f"the {cell} at line {number} has no pin {', '.join(missing)}")
        return [net_name(found[name]) for name in names]

    def sink(self, pins, key, instance):
        pins[key] += 1
        self.examples.setdefault(key, instance)

    def instance(self, number, cell, name, found):
        if BUFFER_CELL.fullmatch(cell) or INVERTER_CELL.fullmatch(cell):
            source, target = self.pins(number, cell, found, ["A", "Y"])
            self.through[target] = (source, INVERTER_CELL.fullmatch(cell) is not None)
            return
        tie = TIE_CELL.fullmatch(cell)
        if tie:
            pin, value = TIE_OUTPUTS[tie.group(1)]
            self.sources[self.pins(number, cell, found, [pin])[0]] = ("tie", cell, value)
            return
        flop = FLOP_CELL.fullmatch(cell)
        if flop:
            self.flops += 1
            (clock,) = self.pins(number, cell, found, ["CLK"])
            self.sink(self.clock_pins, (clock, flop.group(1) in FALLING_FLOPS), name)
            if flop.group(1) in ASYNC_PINS:
                self.async_flops += 1
                for net in self.pins(number, cell, found, ASYNC_PINS[flop.group(1)]):
                    self.sink(self.clear_pins, net, name)
            elif CONTROL_PINS.intersection(found) - {"CLK"}:
                raise NetlistError(f"the {cell} at line {number} has clear pins"
                                   " that the check does not know")
            register = re.sub(r"\$_\w+_$", "", name.lstrip("\\"))
            for pin in ("Q", "QN"):
                if pin in found:
                    self.sources[net_name(found[pin])] = ("flop", register, None)
            return
        if self.macro_re.fullmatch(cell):
            self.macros += 1
            clocks = [pin for pin in MACRO_CLOCK_PINS if pin in found]
            if not clocks:
                raise NetlistError(f"the {cell} at line {number} has no clock pin")
            for net in self.pins(number, cell, found, clocks):
                self.sink(self.clock_pins, (net, False), name)
            return
        if CONTROL_PINS.intersection(found):
            raise NetlistError(f"the {cell} at line {number} has clock or clear pins"
                               " that the check does not know")

    def trace(self, net):
        """Follow a net back through buffers and inverters to its driver."""
        inverted = False
        for _ in range(TRACE_LIMIT):
            if net in self.through:
                net, inverting = self.through[net]
                inverted ^= inverting
                continue
            if net in self.sources:
                return self.sources[net], net, inverted
            constant = CONSTANT.fullmatch(net)
            if constant:
                return ("tie", "constant", int(constant.group(1)[-1])), net, inverted
            if net in self.inputs or net.split("[")[0] in self.inputs:
                return ("port", net, None), net, inverted
            return None, net, inverted
        return ("loop", net, None), net, inverted


def gate_drivers(path, nets):
    """Name the cells that drive nets that are not buffered from a source."""
    drivers = {}
    for number, statement in netlist_statements(path):
        if statement.startswith(("module ", "input ", "output ", "inout ", "wire ", "assign ")):
            continue
        match = INSTANCE.fullmatch(statement)
        if not match:
            continue
        for pin, net in connections(number, match.group(3)).items():
            if pin not in OUTPUT_PINS:
                continue
            for member in net.strip("{}").split(","):
                if net_name(member) in nets:
                    drivers[net_name(member)] = f"{match.group(1)} {match.group(2)} pin {pin}"
    return drivers


def check_controls(report, tag, path, macro_re):
    """Every clock and clear pin comes from its own source through buffers and inverters only."""
    label = f"{tag} clock and clear paths"
    if not path.is_file():
        report.fail(label, f"{path} is missing")
        return
    nets = ControlNets(macro_re)
    try:
        nets.read(path)
    except (NetlistError, OSError, UnicodeError) as error:
        report.fail(label, str(error))
        return

    clock_sources = Counter()
    clear_sources = Counter()
    others = Counter()
    first = {}
    unknown = {}

    def other(kind, what, count, key):
        others[(kind, what)] += count
        first.setdefault((kind, what), nets.examples[key])

    # Trace the clock pins
    for key, count in nets.clock_pins.items():
        source, end, inverted = nets.trace(key[0])
        if source == ("port", CLOCK_PORT, None) and inverted == key[1]:
            clock_sources[CLOCK_PORT] += count
        elif source == ("port", CLOCK_PORT, None):
            other("clock", f"on the falling edge of {CLOCK_PORT}", count, key)
        else:
            unknown.setdefault(end, []).append(("clock", key, count, source))

    # Trace the clear and preset pins
    for net, count in nets.clear_pins.items():
        source, end, inverted = nets.trace(net)
        if source is None:
            unknown.setdefault(end, []).append(("clear", net, count, source))
        elif source[0] == "tie" and source[2] ^ inverted:
            clear_sources["tie"] += count
        elif source[0] == "tie":
            other("clear", f"held active by {source[1]}", count, net)
        elif source == ("port", CLEAR_PORT, None):
            clear_sources[CLEAR_PORT] += count
        elif source[0] == "flop" and source[1] in CLEAR_FLOPS:
            clear_sources[source[1]] += count
        else:
            unknown.setdefault(end, []).append(("clear", net, count, source))

    # Name the gates behind the rest in a second pass
    drivers = gate_drivers(path, set(unknown)) if unknown else {}
    for end, entries in unknown.items():
        for kind, key, count, source in entries:
            if source is None:
                other(kind, f"from {drivers.get(end, 'an undriven net')}", count, key)
            else:
                other(kind, f"from {source[0]} {source[1]}", count, key)

    report.figure(f"{tag} flip-flops", nets.flops, nets.flops > 0,
                  f"{nets.async_flops} with clear and preset pins, {nets.macros} RAM macros")
    clocks = sum(count for count in nets.clock_pins.values())
    report.figure(f"{tag} clock pins from {CLOCK_PORT}", f"{clock_sources[CLOCK_PORT]} of {clocks}",
                  clock_sources[CLOCK_PORT] == clocks and clocks > 0)
    for source in [CLEAR_PORT] + CLEAR_FLOPS:
        report.figure(f"{tag} clears from {source.split('.')[-1]}", clear_sources[source], True)
    report.figure(f"{tag} clears from tie cells", clear_sources["tie"], True)
    stray = sum(others.values())
    worst = "; ".join(f"{count} {kind} pin{'s' if count > 1 else ''} {what},"
                      f" first at {first[kind, what]}"
                      for (kind, what), count in others.most_common(3))
    report.figure(f"{tag} other clock and clear pins", stray, stray == 0, worst)


def read_verdict(report, label, path):
    text = read_text(report, label, path)
    if text is None:
        return None
    match = re.fullmatch(r"equivalence (.+)\n?", text)
    if not match:
        report.fail(label, f"'{text.strip()}' is not understood")
        return None
    return match.group(1)


def check_equivalence(report, equivalence_dir):
    """The routed netlist equals the RTL if it equals the synthesized netlist, and that the RTL."""
    verdicts = []
    for label, name in [("RTL to synthesized", "rtl"), ("synthesized to routed", "layout")]:
        verdict = read_verdict(report, f"equivalence, {label}", equivalence_dir / name / "verdict.txt")
        if verdict is not None:
            report.figure(f"equivalence, {label}", verdict, verdict == "proven")
        verdicts.append(verdict)
    job = equivalence_dir / "rtl" / "job.yaml"
    if job.is_file() and re.search(r"^control_rule: off$", job.read_text(), re.M):
        print("pnr: equivalence, RTL to synthesized: the rule on pulses at clocks and clears was off,"
              " so the proof does not cover them (doc/layout.rst)")
    if None not in verdicts:
        proven = all(verdict == "proven" for verdict in verdicts)
        report.figure("equivalence, routed to RTL", "proven" if proven else "not proven", proven)


def check_gates(report, results_path, tests_path):
    tests = []
    tests_text = read_text(report, "gate-level tests", tests_path)
    results_text = read_text(report, "gate-level results", results_path)
    if tests_text is None or results_text is None:
        return
    for line in tests_text.splitlines():
        words = line.split("#", 1)[0].split()
        if words:
            tests.append(words[0])
    if not tests:
        report.fail("gate-level tests", f"{tests_path} lists no test")
        return
    verdicts = {}
    summary = None
    for line in results_text.splitlines():
        match = re.fullmatch(r"\[\d+/\d+\] (\w+)\s+(\S+) ([\d.]+) s(.*)", line)
        if match:
            verdicts[match.group(2)] = (match.group(1), match.group(3),
                                        match.group(4).strip().lstrip(",").strip())
        elif line.startswith("["):
            report.fail("gate-level results", f"line '{line.strip()}' is not understood")
        elif re.fullmatch(r"\d+ passed, \d+ failed", line.strip()):
            summary = line.strip()
    if summary is None:
        report.fail("gate-level results", f"{results_path} has no line of passed and failed tests")
    elif not summary.endswith(" 0 failed"):
        report.fail("gate-level results", f"the test runner ends with '{summary}'")
    for test in tests:
        if test not in verdicts:
            report.figure(f"gate-level {test}", "no result", False)
            continue
        verdict, seconds, detail = verdicts[test]
        report.figure(f"gate-level {test}", verdict, verdict == "PASS",
                      f"{seconds} s" + (f", {detail}" if detail else ""))


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--dir", type=Path, required=True, help="build folder of make pnr")
    parser.add_argument("--reports", type=Path, required=True, help="reports of the flow")
    parser.add_argument("--results", type=Path, required=True, help="results of the flow")
    parser.add_argument("--netlist", type=Path, required=True, help="synthesized netlist")
    parser.add_argument("--macros", required=True, help="regular expression of macro names")
    parser.add_argument("--gate-tests", type=Path, required=True)
    args = parser.parse_args()

    report = Report()
    check_steps(report, args.dir)
    macros = count_netlist(report, args.netlist, re.compile(args.macros))
    check_signoff(report, args.reports / "6_signoff.rpt", macros)
    check_drc(report, args.reports / "5_route_drc.rpt")
    check_port_delays(report, args.results / "6_final.sdc")
    check_driving_cells(report, args.results / "6_final.sdc")
    check_equivalence(report, args.dir / "equivalence")
    check_controls(report, "synthesized", args.netlist, re.compile(args.macros))
    check_controls(report, "routed", args.results / "6_final.v", re.compile(args.macros))
    check_gates(report, args.dir / "gates" / "results.txt", args.gate_tests)

    if report.misses:
        print(f"pnr: {len(report.misses)} misses:")
        for miss in report.misses:
            print(f"pnr:   {miss}")
        print("pnr: FAILED")
        return 1
    print("pnr: every figure met")
    return 0


if __name__ == "__main__":
    sys.exit(main())
