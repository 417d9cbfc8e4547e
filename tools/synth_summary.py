#!/usr/bin/env python3
# =============================================================================
# synth_summary.py : area, slack and worst paths from gatesyn reports
# =============================================================================
"""Summarize a gatesyn run of alm_top by top-level instance.

Reads results.rpt, units.rpt, endpoints.rpt, data_endpoints.rpt,
reset_endpoints.rpt, worst_paths.rpt, reset_paths.rpt, paths_<unit>.rpt,
memories.rpt, port_paths.rpt, port_timing.rpt and the run's log from the
synthesis folder. An instance in a generate loop is a unit of its own under its
netlist name (g_core[0].u_ldpc).

Data paths start at a register, a macro or an input other than the reset, and
give the headline slack. Reset paths start at the reset input, whose net is
buffered only in layout, and are listed apart without being judged. Every
endpoint of the whole design must show the lower of its data and reset slacks,
so a path that falls in neither class is an error.

Exits non-zero if a report is missing or a line cannot be read, if a listed
unit has no cell in the netlist, if any data path misses the clock, if an array
over 4,096 bits was built from registers outside the RAM wrappers, and if any
path runs from an input port to an output port without a register.
"""

import argparse
import re
import sys
from collections import defaultdict
from pathlib import Path

MACRO_LIMIT_BITS = 4096

RESULT_LINE = re.compile(r"^(cells|registers|area|worst slack|total negative slack) (\S+)$")
ENDPOINT_LINE = re.compile(r"^Endpoint (\S+), slack (-?[\d.]+), from (\S+)$")
PATH_END = re.compile(r"^Endpoint (\S+), slack (-?[\d.]+)$")
PATH_START = re.compile(r"^Startpoint (\S+),")
PATH_CELL = re.compile(r"^\s+[\d.]+\s+[\d.]+ [v^]\s+\d+\s+[\d.]+\s+[\d.]+\s+\S+ -> \S+ \((\S+)\)")
ESTIMATE = re.compile(r"\[FLOW-040\] .*the clock of ([\d.]+) ps is (met with|missed by) ([\d.]+) ps")
MEMORY_LINE = re.compile(r"^\S+ (\S+): (\d+) x (\d+) = (\d+) bits")
UNIT_LINE = re.compile(r"^unit (\S+) cells (\d+) registers (\d+) area ([\d.]+)$")
UNIT_TOTAL = re.compile(r"^units (\d+)$")
INNER_LINE = re.compile(r"^inner (\S+) cells (\d+) registers (\d+) area ([\d.]+)$")
INNER_TOTAL = re.compile(r"^inner units (\d+)$")
PORT_PATH = re.compile(r"^path (\S+) -> (\S+)$")
PORT_TOTAL = re.compile(r"^inputs (\d+) paths (\d+)$")
PORT_TIMED = re.compile(r"^Endpoint (\S+), slack (-?[\d.]+), from (\S+)$")
NO_PATH = "no path is found"

# Reports give four decimals, so a split slack may differ from the whole by rounding
SLACK_TOLERANCE = 0.001


class ReportError(Exception):
    pass


def read_lines(path):
    if not path.is_file():
        raise ReportError(f"missing report {path}")
    return [line for line in path.read_text().splitlines() if line and not line.startswith("#")]


def unit_of(name):
    return name.split("/", 1)[0] if "/" in name else "(ports)"


def report_name(unit):
    """Report file of a unit, as synth.tcl names it (g_core[0].u_ldpc gives g_core_0_.u_ldpc)."""
    return f"paths_{unit.replace('[', '_').replace(']', '_').replace('/', '.')}.rpt"


# -----------------------------------------------------------------------------
# Readers
# -----------------------------------------------------------------------------

def read_results(folder):
    results = {}
    for line in read_lines(folder / "results.rpt"):
        match = RESULT_LINE.match(line)
        if match:
            results[match.group(1)] = match.group(2)
    missing = {"cells", "registers", "area", "worst slack"} - results.keys()
    if missing:
        raise ReportError(f"results.rpt lacks {', '.join(sorted(missing))}")
    return results


def read_units(folder):
    """Return cells, registers and area of each top-level instance."""
    units = {}
    total = None
    for line in read_lines(folder / "units.rpt"):
        if total is not None:
            raise ReportError(f"units.rpt: line after the total '{line}'")
        match = UNIT_LINE.match(line)
        if match:
            units[match.group(1)] = (int(match.group(2)), int(match.group(3)), float(match.group(4)))
            continue
        match = UNIT_TOTAL.match(line)
        if not match:
            raise ReportError(f"units.rpt: cannot read '{line}'")
        total = int(match.group(1))
    if total is None or total != len(units) or not units:
        raise ReportError(f"units.rpt: {len(units)} units listed, total says {total}")
    return units


def read_inner_units(folder, names):
    """Return cells, registers and area of each inner instance, in the order listed."""
    units = {}
    total = None
    for line in read_lines(folder / "inner_units.rpt"):
        if total is not None:
            raise ReportError(f"inner_units.rpt: line after the total '{line}'")
        match = INNER_LINE.match(line)
        if match:
            units[match.group(1)] = (int(match.group(2)), int(match.group(3)), float(match.group(4)))
            continue
        match = INNER_TOTAL.match(line)
        if not match:
            raise ReportError(f"inner_units.rpt: cannot read '{line}'")
        total = int(match.group(1))
    if total is None or total != len(units) or set(units) != set(names):
        raise ReportError(f"inner_units.rpt: {len(units)} units listed, total says {total}, "
                          f"{len(names)} asked for")
    return units


def read_endpoints(path, empty_ok=False):
    """Return the slack and start of each endpoint's worst path in a report."""
    endpoints = {}
    lines = read_lines(path)
    if empty_ok and len(lines) == 1 and lines[0].strip() == NO_PATH:
        return endpoints
    for line in lines:
        match = ENDPOINT_LINE.match(line)
        if not match:
            raise ReportError(f"{path.name}: cannot read '{line}'")
        endpoint = match.group(1)
        if endpoint in endpoints:
            raise ReportError(f"{path.name}: endpoint {endpoint} given twice")
        endpoints[endpoint] = (float(match.group(2)), match.group(3))
    if not endpoints and not empty_ok:
        raise ReportError(f"{path.name} holds no endpoint")
    return endpoints


def check_split(every, data, reset):
    """Each endpoint's slack over all paths must be the lower of its two classes."""
    for endpoint, (slack, start) in every.items():
        parts = [data[endpoint][0]] if endpoint in data else []
        parts += [reset[endpoint][0]] if endpoint in reset else []
        if not parts:
            raise ReportError(f"endpoint {endpoint} is neither in the data nor in the reset paths")
        if abs(min(parts) - slack) > SLACK_TOLERANCE:
            raise ReportError(f"endpoint {endpoint}: slack {slack} over all paths (from {start}), "
                              f"but {min(parts)} by class")
    extra = (set(data) | set(reset)) - set(every)
    if extra:
        raise ReportError(f"{len(extra)} endpoints of the data or reset paths are missing from "
                          f"endpoints.rpt, such as {sorted(extra)[0]}")


def check_worst(name, path, endpoints):
    """The first path of a full report must be the worst of its endpoint report."""
    slack, start = min(endpoints.values())
    if path[2] is None or abs(path[2] - slack) > SLACK_TOLERANCE:
        raise ReportError(f"{name}: worst path slack {path[2]}, its endpoints give {slack} (from {start})")


def by_unit(endpoints, unit_of_endpoint):
    """Return count, failing endpoints and worst (slack, start, end) by unit."""
    units = defaultdict(lambda: {"count": 0, "failing": 0, "worst": None})
    for endpoint, (slack, start) in endpoints.items():
        unit = units[unit_of_endpoint(endpoint)]
        unit["count"] += 1
        unit["failing"] += slack < 0
        if unit["worst"] is None or slack < unit["worst"][0]:
            unit["worst"] = (slack, start, endpoint)
    return units


def read_worst_path(path):
    """Return (start, end, slack, levels) of the first path in a report."""
    start = end = slack = None
    levels = 0
    for line in read_lines(path):
        match = PATH_END.match(line)
        if match:
            if end is not None:
                break
            end, slack = match.group(1), float(match.group(2))
            continue
        match = PATH_START.match(line)
        if match:
            start = match.group(1)
            continue
        if PATH_CELL.match(line):
            levels += 1
    if end is None or start is None:
        raise ReportError(f"{path.name} holds no path")
    return start, end, slack, levels


def read_estimate(folder):
    log = folder / "synth.log"
    if not log.is_file():
        raise ReportError(f"missing log {log}")
    for line in log.read_text().splitlines():
        match = ESTIMATE.search(line)
        if match:
            spare = float(match.group(3))
            return float(match.group(1)), spare if match.group(2) == "met with" else -spare
    raise ReportError("the log gives no slack estimate (FLOW-040)")


def read_large_memories(folder):
    large = []
    for line in read_lines(folder / "memories.rpt"):
        match = MEMORY_LINE.match(line)
        if not match:
            raise ReportError(f"memories.rpt: cannot read '{line}'")
        if int(match.group(4)) > MACRO_LIMIT_BITS:
            large.append((match.group(1), int(match.group(2)), int(match.group(3))))
    return large


def read_port_paths(folder):
    """Return the (input, output) pairs joined by logic alone, traced and timed.

    The traced report ends with the number of inputs and paths, so a report
    cut short is an error. The timed report gives one line for each output
    reached, or gatesyn's line for none.
    """
    paths = set()
    total = None
    for line in read_lines(folder / "port_paths.rpt"):
        if total is not None:
            raise ReportError(f"port_paths.rpt: line after the total '{line}'")
        match = PORT_PATH.match(line)
        if match:
            paths.add((match.group(1), match.group(2)))
            continue
        match = PORT_TOTAL.match(line)
        if not match:
            raise ReportError(f"port_paths.rpt: cannot read '{line}'")
        total = (int(match.group(1)), int(match.group(2)))
    if total is None:
        raise ReportError("port_paths.rpt has no total line")
    inputs, count = total
    if inputs == 0 or count != len(paths):
        raise ReportError(f"port_paths.rpt: {len(paths)} paths listed, total says {count} "
                          f"over {inputs} inputs")

    timed = set()
    lines = read_lines(folder / "port_timing.rpt")
    if not lines:
        raise ReportError("port_timing.rpt is empty")
    for line in lines:
        match = PORT_TIMED.match(line)
        if match:
            timed.add((match.group(3), match.group(1)))
        elif line.strip() != NO_PATH or len(lines) != 1:
            raise ReportError(f"port_timing.rpt: cannot read '{line}'")
    return inputs, paths, timed


# -----------------------------------------------------------------------------
# Summary
# -----------------------------------------------------------------------------

def main():
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    parser.add_argument("folder", type=Path, help="synthesis output folder")
    parser.add_argument("units", nargs="+", help="top-level instance names")
    parser.add_argument("--inner", nargs="*", default=[],
                        help="inner instances by path (u_rr/u_harq_mgr/u_writeback)")
    args = parser.parse_args()

    try:
        results = read_results(args.folder)
        period, estimate = read_estimate(args.folder)
        every = read_endpoints(args.folder / "endpoints.rpt")
        data = read_endpoints(args.folder / "data_endpoints.rpt")
        reset = read_endpoints(args.folder / "reset_endpoints.rpt", empty_ok=True)
        check_split(every, data, reset)
        worst_data = read_worst_path(args.folder / "worst_paths.rpt")
        check_worst("worst_paths.rpt", worst_data, data)
        worst_reset = None
        if reset:
            worst_reset = read_worst_path(args.folder / "reset_paths.rpt")
            check_worst("reset_paths.rpt", worst_reset, reset)
        if abs(min(every.values())[0] - float(results["worst slack"])) > SLACK_TOLERANCE:
            raise ReportError(f"results.rpt gives a worst slack of {results['worst slack']}, "
                              f"endpoints.rpt {min(every.values())[0]}")
        endpoints = by_unit(every, unit_of)
        data_units = by_unit(data, unit_of)
        reset_units = by_unit(reset, unit_of)
        sizes = read_units(args.folder)
        for index, figure in enumerate(("cells", "registers")):
            total = sum(size[index] for size in sizes.values())
            if total != int(results[figure]):
                raise ReportError(f"units.rpt: {total} {figure} by unit, results.rpt gives {results[figure]}")
        large = read_large_memories(args.folder)
        inputs, port_paths, port_timed = read_port_paths(args.folder)
        paths = {}
        for unit in args.units:
            if unit in data_units:
                paths[unit] = read_worst_path(args.folder / report_name(unit))
        inner_sizes = read_inner_units(args.folder, args.inner)
        inner_data = {unit: {end: figures for end, figures in data.items() if end.startswith(unit + "/")}
                      for unit in args.inner}
        inner_paths = {}
        for unit in args.inner:
            if inner_data[unit]:
                inner_paths[unit] = read_worst_path(args.folder / report_name(unit))
                check_worst(report_name(unit), inner_paths[unit], inner_data[unit])
    except ReportError as error:
        print(f"error: {error}")
        print("FAIL synthesis summary")
        return 1

    data_failing = [slack for slack, _ in data.values() if slack < 0]
    reset_failing = [slack for slack, _ in reset.values() if slack < 0]

    print(f"clock period              {period:10.1f} ps")
    print(f"cells                     {int(results['cells']):10d}")
    print(f"registers                 {int(results['registers']):10d}")
    print(f"area                      {float(results['area']):10.1f} um2")
    print(f"worst data setup slack    {worst_data[2]:10.1f} ps  {worst_data[0]} -> {worst_data[1]} "
          f"({worst_data[3]} levels)")
    print(f"data endpoints            {len(data):10d}, {len(data_failing)} failing")
    print(f"data total negative slack {sum(data_failing):10.1f} ps")
    print(f"slack by layout estimate  {estimate:10.1f} ps")
    print()
    print("Reset paths, from the reset input on a net that is buffered only in layout, not judged")
    if worst_reset is None:
        print("worst reset setup slack            -     no reset path is timed")
    else:
        print(f"worst reset setup slack   {worst_reset[2]:10.1f} ps  {worst_reset[0]} -> {worst_reset[1]} "
              f"({worst_reset[3]} levels)")
    print(f"reset endpoints           {len(reset):10d}, {len(reset_failing)} failing")
    print(f"worst slack of all paths  {float(results['worst slack']):10.1f} ps")
    print()

    rows = list(args.units) + sorted((set(endpoints) | set(sizes)) - set(args.units))
    width = max(16, *(len(unit) for unit in rows))
    print(f"{'unit':{width}s} {'cells':>8s} {'registers':>9s} {'area um2':>10s} {'endpoints':>9s} "
          f"{'failing':>7s} {'slack ps':>9s} {'levels':>6s} {'reset ps':>9s}  worst data path")
    for unit in rows:
        if unit in sizes:
            cells, registers, area = sizes[unit]
            size = f"{cells:8d} {registers:9d} {area:10.1f}"
        else:
            size = f"{'-':>8s} {'-':>9s} {'-':>10s}"
        reset_slack = f"{reset_units[unit]['worst'][0]:9.1f}" if unit in reset_units else f"{'-':>9s}"
        if unit not in data_units:
            note = "no cell" if unit not in sizes else "no timed data endpoint"
            count = endpoints[unit]["count"] if unit in endpoints else "-"
            print(f"{unit:{width}s} {size} {count!s:>9s} {'-':>7s} {'-':>9s} {'-':>6s} {reset_slack}  {note}")
            continue
        figures = data_units[unit]
        slack, start, end = figures["worst"]
        levels = paths[unit][3] if unit in paths else "-"
        print(f"{unit:{width}s} {size} {endpoints[unit]['count']:9d} {figures['failing']:7d} {slack:9.1f} "
              f"{levels!s:>6s} {reset_slack}  {start} -> {end}")

    if args.inner:
        print()
        print("Inner instances, each with the logic before its registers and macros")
        width = max(16, *(len(unit) for unit in args.inner))
        print(f"{'inner unit':{width}s} {'cells':>8s} {'registers':>9s} {'area um2':>10s} {'endpoints':>9s} "
              f"{'failing':>7s} {'slack ps':>9s} {'levels':>6s} {'reset ps':>9s}  worst data path")
    for unit in args.inner:
        cells, registers, area = inner_sizes[unit]
        size = f"{cells:8d} {registers:9d} {area:10.1f}"
        inside = inner_data[unit]
        reset_inside = [slack for end, (slack, _) in reset.items() if end.startswith(unit + "/")]
        count = sum(1 for end in every if end.startswith(unit + "/"))
        reset_slack = f"{min(reset_inside):9.1f}" if reset_inside else f"{'-':>9s}"
        if not inside:
            note = "no cell" if cells == 0 else "no timed data endpoint"
            print(f"{unit:{width}s} {size} {count:9d} {'-':>7s} {'-':>9s} {'-':>6s} {reset_slack}  {note}")
            continue
        end, (slack, start) = min(inside.items(), key=lambda item: item[1][0])
        failing_inside = sum(1 for figures in inside.values() if figures[0] < 0)
        levels = inner_paths[unit][3]
        print(f"{unit:{width}s} {size} {count:9d} {failing_inside:7d} {slack:9.1f} {levels:6d} {reset_slack}  "
              f"{start} -> {end}")

    failing = len(data_failing)
    absent = [unit for unit in args.units if unit not in sizes]
    absent += [unit for unit in args.inner if inner_sizes[unit][0] == 0]
    print()
    if absent:
        print(f"FAIL units: {len(absent)} listed units have no cell in the netlist: {' '.join(absent)}")
    if large:
        print(f"FAIL memories: {len(large)} arrays over {MACRO_LIMIT_BITS} bits built from registers")
        for name, words, width in large:
            print(f"  {name}: {words} x {width}")
    else:
        print(f"PASS memories: no array over {MACRO_LIMIT_BITS} bits outside the RAM wrappers")
    if failing:
        print(f"FAIL timing: {failing} data endpoints miss the clock")
    else:
        print("PASS timing: every data path meets the clock")
    if reset_failing:
        print(f"NOTE reset paths: {len(reset_failing)} endpoints miss the clock before the reset net is "
              f"buffered, not judged here")
    through = port_paths | port_timed
    if through:
        print(f"FAIL port paths: {len(through)} paths from an input port to an output port "
              f"without a register")
        for start, end in sorted(through):
            print(f"  {start} -> {end}")
    else:
        print(f"PASS port paths: none from the {inputs} input bits to an output port")
    return 1 if large or failing or through or absent else 0


if __name__ == "__main__":
    sys.exit(main())
