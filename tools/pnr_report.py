#!/usr/bin/env python3
# =============================================================================
# pnr_report.py : verdict of the unit layouts and gate-level runs
# =============================================================================

"""Read the logs and reports of make pnr and print one line per build.

A build passes only if every figure is found and read: synthesis, layout and
equivalence exited 0, eqcheck's verdict is EQUIVALENT, every signal net is
routed and its wires reach all its pins, the router left no DRC violation,
every driver with loads has extracted parasitics, the timing check of the
constraints warns of nothing, and setup and hold slack are not negative at
either corner. A gate-level run passes if synthesis and every test exited 0
and each results.xml holds every case that the test lists and no failure.
"""

import argparse
import json
import re
import sys
import xml.etree.ElementTree as ElementTree
from pathlib import Path

CORNERS = ("WC", "BC")
SLACKS = [(kind, corner) for kind in ("setup_slack", "hold_slack") for corner in CORNERS]
COUNTS = ["routed_nets", "unrouted_nets", "routed_design", "unannotated_drivers", "constraint_warnings"]
NUMBER = re.compile(r"-?\d+(\.\d+)?")


class Missing(Exception):
    pass


def status(folder, step):
    path = folder / f"{step}.status"
    if not path.is_file():
        raise Missing(f"no {step}.status")
    text = path.read_text().strip()
    if not text.isdigit():
        raise Missing(f"unreadable {step}.status: {text!r}")
    return int(text)


def cell_count(folder):
    path = folder / "synth" / "cells.rpt"
    if not path.is_file():
        raise Missing("no synth/cells.rpt")
    for line in path.read_text().splitlines():
        match = re.fullmatch(r"\s*(\d+)\s+([\d.]+)\s+cells", line)
        if match:
            return int(match.group(1)), float(match.group(2))
    raise Missing("no cell count in synth/cells.rpt")


def signoff(path):
    if not path.is_file():
        raise Missing(f"no {path.name}")
    figures = {}
    for line in path.read_text().splitlines():
        words = line.split()
        if len(words) == 3 and words[0] in ("setup_slack", "hold_slack") and words[1] in CORNERS:
            if words[2] == "none":
                raise Missing(f"no {words[0]} path at {words[1]}")
            if not NUMBER.fullmatch(words[2]):
                raise Missing(f"unparsed line in {path.name}: {line!r}")
            figures[(words[0], words[1])] = words[2]
        elif len(words) == 2 and words[0] in COUNTS and words[1].isdigit():
            figures[words[0]] = int(words[1])
        else:
            raise Missing(f"unparsed line in {path.name}: {line!r}")
    absent = [str(key) for key in SLACKS + COUNTS if key not in figures]
    if absent:
        raise Missing(f"{path.name} lacks {', '.join(absent)}")
    return figures


def drc_count(path):
    if not path.is_file():
        raise Missing(f"no {path.name}")
    metrics = json.loads(path.read_text())
    if "detailedroute__route__drc_errors" not in metrics:
        raise Missing(f"no DRC count in {path.name}")
    return int(metrics["detailedroute__route__drc_errors"])


def equivalence(folder):
    code = status(folder, "equiv")
    log = folder / "equiv.log"
    if not log.is_file():
        raise Missing("no equiv.log")
    verdicts = re.findall(r"Verdict: (\w+)", log.read_text())
    if len(verdicts) != 1:
        raise Missing(f"{len(verdicts)} verdict lines in equiv.log")
    return code == 0 and verdicts[0] == "EQUIVALENT", f"{verdicts[0].lower()} (exit {code})"


def unit_build(folder, unit, p):
    if status(folder, "synth") != 0:
        return False, "synthesis failed"
    cells, area = cell_count(folder)
    nickname = f"{unit}_p{p}"
    reports = folder / "flow" / "reports" / "asap7" / nickname / "base"
    logs = folder / "flow" / "logs" / "asap7" / nickname / "base"
    if status(folder, "layout") != 0:
        text = f"{cells:6d} cells {area:9.1f} um2  layout failed"
        if (logs / "5_2_route.json").is_file():
            text += f"  DRC {drc_count(logs / '5_2_route.json')}"
        if (folder / "equiv.status").is_file():
            text += f"  equivalence {equivalence(folder)[1]}"
        return False, text
    figures = signoff(reports / "6_signoff.rpt")
    drc = drc_count(logs / "5_2_route.json")
    equal, verdict = equivalence(folder)

    # Slacks are read as printed, so that -0.00 counts as the miss it is
    negative = any(figures[key].startswith("-") for key in SLACKS)
    passed = (equal and drc == 0 and not negative and figures["unrouted_nets"] == 0
              and figures["routed_design"] == 1 and figures["unannotated_drivers"] == 0
              and figures["constraint_warnings"] == 0)
    slack = {key: float(figures[key]) for key in SLACKS}
    text = (f"{cells:6d} cells {area:9.1f} um2  "
            f"setup WC {slack[('setup_slack', 'WC')]:8.2f} BC {slack[('setup_slack', 'BC')]:8.2f}  "
            f"hold WC {slack[('hold_slack', 'WC')]:7.2f} BC {slack[('hold_slack', 'BC')]:7.2f} ps  "
            f"unrouted {figures['unrouted_nets']} of {figures['routed_nets'] + figures['unrouted_nets']}"
            f"{'' if figures['routed_design'] == 1 else ' with opens'}  "
            f"unannotated {figures['unannotated_drivers']}  "
            f"constraint warnings {figures['constraint_warnings']}  "
            f"DRC {drc}  equivalence {verdict}")
    return passed, text


def gate_run(folder, tests):
    if status(folder, "synth") != 0:
        return False, "synthesis failed"
    parts = []
    passed = True
    for test in tests:
        code = status(folder, test)
        results = folder / test / "results.xml"
        if not results.is_file():
            raise Missing(f"no {test}/results.xml")
        listed = folder / f"{test}.cases"
        if not listed.is_file():
            raise Missing(f"no {test}.cases")
        names = set(listed.read_text().split())
        cases = list(ElementTree.parse(results).getroot().iter("testcase"))
        if not cases or not names:
            raise Missing(f"no test case in {test}/results.xml or {test}.cases")
        bad = [case.get("name") for case in cases
               if any(case.find(tag) is not None for tag in ("failure", "error", "skipped"))]
        absent = names - {case.get("name") for case in cases}
        passed = passed and code == 0 and not bad and not absent
        parts.append(f"{test} {len(cases) - len(bad)}/{len(cases)} passed (exit {code})"
                     + (f", {len(absent)} listed cases not run" if absent else ""))
    return passed, "  ".join(parts)


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("build")
    parser.add_argument("--units", nargs="*", default=[], help="builds as unit:P")
    parser.add_argument("--gate", help="gate-level build folder")
    parser.add_argument("--gate-tests", nargs="*", default=["top_regs", "gate_reset", "gate_sb", "gate_tp"])
    args = parser.parse_args()

    build = Path(args.build)
    jobs = []
    for entry in args.units:
        unit, p = entry.split(":")
        jobs.append((f"{unit} P={p}", lambda u=unit, p=p: unit_build(build / f"{u}_p{p}", u, p)))
    if args.gate:
        jobs.append((f"gate {Path(args.gate).name}", lambda: gate_run(build / args.gate, args.gate_tests)))

    failed = 0
    for name, job in jobs:
        try:
            passed, text = job()
        except (Missing, OSError, ValueError, json.JSONDecodeError, ElementTree.ParseError) as error:
            passed, text = False, f"unreadable: {error}"
        failed += not passed
        print(f"{'PASS' if passed else 'FAIL'} {name:20s} {text}")
    print(f"pnr: {len(jobs) - failed} passed, {failed} failed")
    return 1 if failed or not jobs else 0


if __name__ == "__main__":
    sys.exit(main())
