#!/usr/bin/env python3
# =============================================================================
# coverage.py : line and branch coverage of the shipped RTL
# =============================================================================
"""Run the cocotb tests under Verilator with coverage and report the RTL's share.

Every test folder of the test suite runs except those named in
dv/coverage_skips.txt, each with its reason, and a folder of another suite must
be named there too. A folder named in dv/coverage_seeds.txt runs only the seeds
given there, each folder with its reason. Only passing runs are merged. Line and branch figures are taken
from the merged Verilator data for the shipped RTL files, after the exclusions
in dv/coverage_waivers.txt, and the target is 90 % of each in total. Every
cover point of the checkers and of dv/cover is reported by name and must be
hit, except those listed in dv/coverage_missed.txt as known issues.
"""

import argparse
import os
import re
import subprocess
import sys
import time
from collections import defaultdict
from concurrent.futures import ThreadPoolExecutor
from pathlib import Path

ROOT = Path(__file__).resolve().parent.parent
sys.path.insert(0, str(ROOT / "dv"))
from run_tests import ConfigError, expand, folder_seeds, read_config, read_results  # noqa: E402

RUNNER = ROOT / "dv" / "run_tests.py"
SIM = ROOT / "dv" / "cocotb_verilator.sh"
SKIPS = ROOT / "dv" / "coverage_skips.txt"
SEEDS = ROOT / "dv" / "coverage_seeds.txt"
WAIVERS = ROOT / "dv" / "coverage_waivers.txt"
MISSED = ROOT / "dv" / "coverage_missed.txt"
TARGET_PERCENT = 90.0

RUN_LINE = re.compile(r"^(PASS|FAIL|KNOWN ISSUE|KNOWN PASS)\s+(\S+)\s+([\d.]+) s  (.*)$")
BRANCH_COMMENTS = {"if", "else", "cond_then", "cond_else", "case", "elsif"}
PROCEDURAL = re.compile(r"\b(always|always_ff|always_comb|always_latch|initial|final|function|task)\b")


def strip_comments(text):
    text = re.sub(r"/\*.*?\*/", "", text, flags=re.S)
    return re.sub(r"//[^\n]*", "", text)


# -----------------------------------------------------------------------------
# Shipped files
# -----------------------------------------------------------------------------

def shipped(path):
    """True for synthesized RTL: checkers, bind files and macro models are left out."""
    relative = path.relative_to(ROOT / "rtl")
    if relative.parts[0] == "macros":
        return False
    return not (path.stem.endswith("_sva") or path.stem.endswith("_bind"))


def shipped_files():
    return sorted(p.relative_to(ROOT).as_posix()
                  for p in (ROOT / "rtl").rglob("*.sv") if shipped(p))


# -----------------------------------------------------------------------------
# Skip and waiver lists
# -----------------------------------------------------------------------------

class ListError(Exception):
    pass


def list_rows(path, count, missing):
    """(line number, fields) of every row, split into at most count fields.

    Comments and blank lines are passed over, and a row of fewer fields fails
    with missing.
    """
    for number, line in enumerate(path.read_text().splitlines(), 1):
        text = line.split("#", 1)[0].strip()
        if not text:
            continue
        fields = text.split(None, count - 1)
        if len(fields) < count:
            raise ListError(f"{path.name}:{number}: {missing}")
        yield number, fields


def read_skips(path):
    return {name: reason
            for _, (name, reason) in list_rows(path, 2, "a skipped test needs a reason")}


def read_seed_choice(path):
    """folder -> (seeds, reason) for the folders that run only some seeds."""
    chosen = {}
    for number, fields in list_rows(path, 3, "a folder needs its seeds and a reason"):
        try:
            seeds = {int(seed) for seed in fields[1].split(",") if seed}
        except ValueError:
            raise ListError(f"{path.name}:{number}: cannot read seeds '{fields[1]}'") from None
        if not seeds:
            raise ListError(f"{path.name}:{number}: no seed given")
        chosen[fields[0]] = (seeds, fields[2])
    return chosen


def read_waivers(path):
    """Rows of (file, first, last, pattern, reason); a pattern is matched on the source line."""
    waivers = []
    for number, fields in list_rows(path, 3, "an exclusion needs a file, lines and a reason"):
        name, where, reason = fields
        if not (ROOT / name).is_file():
            raise ListError(f"{path.name}:{number}: no file {name}")
        if where.startswith("/") and where.endswith("/") and len(where) > 2:
            waivers.append((name, None, None, re.compile(where[1:-1]), reason))
            continue
        match = re.fullmatch(r"(\d+)(?:-(\d+))?", where)
        if not match:
            raise ListError(f"{path.name}:{number}: cannot read lines '{where}'")
        first = int(match.group(1))
        last = int(match.group(2) or first)
        waivers.append((name, first, last, None, reason))
    return waivers


def waiver_for(waivers, name, line, source):
    for file_name, first, last, pattern, reason in waivers:
        if file_name != name:
            continue
        if pattern is not None:
            if 0 < line <= len(source) and pattern.search(source[line - 1]):
                return reason
        elif first <= line <= last:
            return reason
    return None


# -----------------------------------------------------------------------------
# Coverage data
# -----------------------------------------------------------------------------

def read_points(path):
    """Yield (fields, count) for each point of a Verilator coverage file."""
    for raw in path.read_text(errors="replace").splitlines():
        if not raw.startswith("C '"):
            continue
        key, _, count = raw[3:].rpartition("' ")
        fields = {}
        for part in key.split("\x01"):
            name, sep, value = part.partition("\x02")
            if sep:
                fields[name] = value
        yield fields, int(count)


def statement_lines(fields):
    lines = set()
    for span in fields.get("S", "").split(","):
        if not span:
            continue
        first, _, last = span.partition("-")
        lines.update(range(int(first), int(last or first) + 1))
    if not lines and "l" in fields:
        lines.add(int(fields["l"]))
    return lines


def summarize(merged):
    """Per file: line counts, branch counts and user cover points, summed over instances."""
    lines = defaultdict(lambda: defaultdict(int))
    branches = defaultdict(lambda: defaultdict(int))
    covers = defaultdict(int)
    for fields, count in read_points(merged):
        path = Path(fields.get("f", ""))
        try:
            name = path.resolve().relative_to(ROOT).as_posix()
        except ValueError:
            continue
        kind = fields.get("t")
        comment = fields.get("o", "")
        if kind == "user":
            covers[(name, int(fields.get("l", 0)), comment)] += count
            continue
        if kind not in ("line", "branch"):
            continue
        for line in statement_lines(fields):
            lines[name][line] = max(lines[name][line], count)
        if kind == "branch" or comment in BRANCH_COMMENTS:
            branches[name][(int(fields["l"]), int(fields.get("n", 0)), comment)] += count
    return lines, branches, covers


# -----------------------------------------------------------------------------
# Cover points
# -----------------------------------------------------------------------------

COVER = re.compile(r"\b(\w+)\s*:\s*cover\s+property\b")


def declared_covers():
    """Cover points named in the checkers and dv/cover, as module-file.label."""
    files = [p for p in (ROOT / "rtl").rglob("*_sva.sv")] + list((ROOT / "dv" / "cover").glob("*.sv"))
    names = {}
    for path in sorted(files):
        for label in COVER.findall(strip_comments(path.read_text())):
            names[f"{path.stem}.{label}"] = path.relative_to(ROOT).as_posix()
    return names


def cover_report(covers, known_misses):
    """Rows of (name, count or None, known reason) for every declared cover point."""
    counts = defaultdict(int)
    seen = set()
    for (name, _line, label), count in covers.items():
        key = f"{Path(name).stem}.{label}"
        counts[key] += count
        seen.add(key)
    rows = []
    for key in sorted(declared_covers()):
        rows.append((key, counts[key] if key in seen else None, known_misses.get(key)))
    return rows


# -----------------------------------------------------------------------------
# Report
# -----------------------------------------------------------------------------

def percent(hit, total):
    return 100.0 * hit / total if total else 100.0


def build_report(files, lines, branches, covers, waivers):
    table = []
    detail = []
    waived = []
    missing = []
    empty = []
    total = dict(lh=0, lt=0, bh=0, bt=0)
    for name in files:
        if name not in lines and name not in branches:
            if PROCEDURAL.search(strip_comments((ROOT / name).read_text())):
                missing.append(name)
            else:
                empty.append(name)
            continue
        source = (ROOT / name).read_text().splitlines()
        line_hit = line_total = branch_hit = branch_total = 0
        misses = []
        for line, count in sorted(lines[name].items()):
            reason = waiver_for(waivers, name, line, source)
            if reason:
                waived.append((name, line, "line", count, reason))
                continue
            line_total += 1
            if count:
                line_hit += 1
            else:
                misses.append((line, "line", ""))
        for (line, column, comment), count in sorted(branches[name].items()):
            reason = waiver_for(waivers, name, line, source)
            if reason:
                waived.append((name, line, f"branch {comment}", count, reason))
                continue
            branch_total += 1
            if count:
                branch_hit += 1
            else:
                misses.append((line, "branch", comment))
        table.append((name, line_hit, line_total, branch_hit, branch_total))
        total["lh"] += line_hit
        total["lt"] += line_total
        total["bh"] += branch_hit
        total["bt"] += branch_total
        if misses:
            detail.append(f"{name}")
            for line, kind, comment in sorted(misses):
                text = source[line - 1].strip() if 0 < line <= len(source) else ""
                label = kind if not comment else f"{kind} {comment}"
                detail.append(f"  {line:5d}  {label:16s} {text[:90]}")
    return table, total, detail, waived, missing, empty


def format_table(table, total):
    rows = [f"{'file':44s} {'lines':>13s} {'line %':>7s} {'branches':>13s} {'branch %':>8s}"]
    for name, line_hit, line_total, branch_hit, branch_total in table:
        rows.append(f"{name:44s} {line_hit:6d}/{line_total:<6d} {percent(line_hit, line_total):6.1f}% "
                    f"{branch_hit:6d}/{branch_total:<6d} {percent(branch_hit, branch_total):7.1f}%")
    rows.append(f"{'total':44s} {total['lh']:6d}/{total['lt']:<6d} {percent(total['lh'], total['lt']):6.1f}% "
                f"{total['bh']:6d}/{total['bt']:<6d} {percent(total['bh'], total['bt']):7.1f}%")
    return rows


# -----------------------------------------------------------------------------
# Main
# -----------------------------------------------------------------------------

def runner_command(names, build, cache, jobs, seeds):
    choice = [f"--seeds={name}={','.join(map(str, sorted(seeds[name][0])))}"
              for name in names if name in seeds]
    return [sys.executable, str(RUNNER), "--sim", str(SIM), "--build", str(build),
            "--model-cache", str(cache), "-j", str(jobs), *choice, *names]


def run_tests(names, build, cache, jobs, seeds):
    """Run the tests through the runner, one shared model per build; return run -> status."""
    env = dict(os.environ, ALM_COVERAGE="1")
    command = runner_command(names, build, cache, jobs, seeds)
    results = {}
    with subprocess.Popen(command, env=env, stdout=subprocess.PIPE, stderr=subprocess.STDOUT,
                          text=True) as process:
        for line in process.stdout:
            if re.match(r"^\d+ passed, \d+ failed$", line):
                line = f"runs: {line}"
            print(line, end="", flush=True)
            match = RUN_LINE.match(line)
            if match:
                results[match.group(2)] = match.group(1)
    return results


def main():
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    parser.add_argument("tests", nargs="*", help="test folders to run (default: the test suite)")
    parser.add_argument("--build", type=Path, default=ROOT / "build" / "coverage")
    parser.add_argument("-j", "--jobs", type=int, default=os.cpu_count() or 1)
    parser.add_argument("--report-only", action="store_true",
                        help="merge and report the runs already in the build folder")
    parser.add_argument("--build-only", action="store_true",
                        help="build the coverage models of the selected tests and run none")
    args = parser.parse_args()
    start = time.monotonic()
    build = args.build.resolve()
    build.mkdir(parents=True, exist_ok=True)
    tests_build = build / "tests"
    passed = failed = 0

    try:
        skips = read_skips(SKIPS)
        seeds = read_seed_choice(SEEDS)
        waivers = read_waivers(WAIVERS)
        known_misses = read_skips(MISSED)
    except ListError as error:
        print(f"error: {error}")
        print("0 passed, 1 failed")
        return 1
    stale = sorted(set(known_misses) - set(declared_covers()))
    if stale:
        print(f"error: {MISSED.name} names cover points that do not exist: {', '.join(stale)}")
        print("0 passed, 1 failed")
        return 1

    # Test selection
    folders = sorted(p.parent.name for p in (ROOT / "dv" / "tests").glob("*/test.cfg"))
    unknown = sorted(set(skips) - set(folders))
    if unknown:
        print(f"error: skipped tests that do not exist: {', '.join(unknown)}")
        print("0 passed, 1 failed")
        return 1
    try:
        configs = {name: read_config(ROOT / "dv" / "tests" / name / "test.cfg") for name in folders}
    except ConfigError as error:
        print(f"error: {error}")
        print("0 passed, 1 failed")
        return 1
    suites = {name: configs[name].get("SUITE", "test") for name in folders}
    names = [name for name in folders if name not in skips and suites[name] == "test"]
    wrong = sorted(name for name in seeds if name not in folders or name in skips
                   or not seeds[name][0] <= set(folder_seeds(configs[name])))
    if wrong:
        print(f"error: {SEEDS.name} names a folder that does not exist, is skipped or lacks "
              f"the seeds given: {', '.join(wrong)}")
        print("0 passed, 1 failed")
        return 1
    print("not run under Verilator:")
    for name in sorted(skips):
        print(f"  {name:24s} {skips[name]}")
    print("run under Verilator with some of their seeds:")
    for name in sorted(seeds):
        given = ", ".join(map(str, sorted(seeds[name][0])))
        print(f"  {name:24s} seeds {given} of {len(folder_seeds(configs[name]))}: {seeds[name][1]}")
    if args.tests:
        unknown = sorted(set(args.tests) - set(folders))
        if unknown:
            print(f"error: no such test: {', '.join(unknown)}")
            print("0 passed, 1 failed")
            return 1
        names = [name for name in args.tests if name not in skips]
    for name in folders:
        if not args.tests and name not in names and name not in skips:
            print(f"FAIL        {name:32s} suite {suites[name]} is not run and the test is not listed "
                  f"in {SKIPS.name}")
            failed += 1

    # Models alone
    if args.build_only:
        command = runner_command(names, tests_build, build / "models", args.jobs, seeds) + ["--build-only"]
        built = subprocess.run(command, env=dict(os.environ, ALM_COVERAGE="1"))
        return 1 if failed else built.returncode

    # Runs
    if args.report_only:
        results = {}
        expected = {test.run_name for name in names
                    for test in expand(ROOT / "dv" / "tests" / name, configs[name],
                                       seeds.get(name, (None,))[0])}
        for folder in sorted(tests_build.iterdir()):
            if folder.name in expected:
                ok = read_results(folder / "results.xml")[0]
                results[folder.name] = "PASS" if ok else "FAIL"
                print(f"{results[folder.name]:11s} {folder.name:32s} (earlier run)")
    else:
        results = run_tests(names, tests_build, build / "models", args.jobs, seeds)
    ran = {run.split(".")[0] for run in results}
    for name in names:
        if name not in ran:
            print(f"FAIL        {name:32s} no result from the runner")
            failed += 1
    data = []
    known = 0
    for run, status in sorted(results.items()):
        dat = tests_build / run / "coverage.dat"
        if status == "KNOWN ISSUE":
            known += 1
        elif status == "FAIL":
            failed += 1
        elif not dat.is_file():
            print(f"FAIL        {run:32s} passed but left no coverage.dat")
            failed += 1
        else:
            passed += 1
            data.append(dat)
    if not data:
        print("error: no coverage data to merge")
        print(f"{passed} passed, {failed + 1} failed")
        return 1

    # Merge and annotate
    merged = build / "merged.dat"
    annotated = build / "annotated"
    for command in (["verilator_coverage", "--write", str(merged), *map(str, data)],
                    ["verilator_coverage", "--annotate", str(annotated), "--annotate-all",
                     "--annotate-min", "1", str(merged)],
                    ["verilator_coverage", "--write-info", str(build / "coverage.info"), str(merged)]):
        step = subprocess.run(command, capture_output=True, text=True)
        if step.returncode != 0:
            print(step.stdout + step.stderr)
            print(f"error: {command[0]} {command[1]} failed")
            print(f"{passed} passed, {failed + 1} failed")
            return 1

    # Figures
    lines, branches, covers = summarize(merged)
    table, total, detail, waived, missing, empty = build_report(shipped_files(), lines, branches,
                                                         covers, waivers)
    rows = format_table(table, total)
    report = [f"Line and branch coverage of the shipped RTL, merged from {len(data)} passing runs", ""]
    report += rows
    report += ["", "Counted: rtl/**/*.sv without *_sva.sv, *_bind.sv and rtl/macros/.",
               "A line is hit when a line or branch point whose statements include it was hit.",
               "Branches are the if, else, else-if, case item and ?: arm points.",
               "Continuous assignments carry no points in Verilator and are not counted.",
               "Points are summed over instances and runs.", ""]
    if missing:
        report += ["Shipped files with procedural code but no coverage data (no passing run builds them):"]
        report += [f"  {name}" for name in missing] + [""]
    if empty:
        report += ["Shipped files without procedural code, so with no points to count:"]
        report += [f"  {name}" for name in empty] + [""]
    report += ["Excluded:"] + ([f"  {name}:{line} {kind} (count {count}): {reason}"
                                for name, line, kind, count, reason in waived] or ["  none"])
    cover_rows = cover_report(covers, known_misses)
    report += ["", "Cover points (hits summed over instances and runs):"]
    for key, count, reason in cover_rows:
        state = "no data" if count is None else ("missed" if count == 0 else f"{count}")
        note = f"  [known issue: {reason}]" if reason else ""
        report.append(f"  {key:52s} {state}{note}")
    report += ["", "Missed lines and branches:"] + (detail or ["  none"])
    (build / "report.txt").write_text("\n".join(report) + "\n")

    print()
    print("\n".join(rows))
    if missing:
        print(f"shipped files with no coverage data: {', '.join(missing)}")
    print(f"excluded points: {len(waived)} (see {WAIVERS.name})")
    for name, line, kind, count, reason in waived:
        if count:
            print(f"note: excluded {name}:{line} {kind} was hit {count} times, so its reason needs a look")
    print(f"report: {build / 'report.txt'}, annotated sources: {annotated}")

    # Targets
    line_percent = percent(total["lh"], total["lt"])
    branch_percent = percent(total["bh"], total["bt"])
    checks = [("line", line_percent), ("branch", branch_percent)]
    counted = {"line": total["lt"], "branch": total["bt"]}
    for kind, value in checks:
        if not counted[kind]:
            print(f"FAIL        no {kind} points of the shipped RTL were found in the data")
            failed += 1
        elif value >= TARGET_PERCENT:
            print(f"PASS        total {kind} coverage {value:.1f}% (target {TARGET_PERCENT:.0f}%)")
            passed += 1
        else:
            print(f"FAIL        total {kind} coverage {value:.1f}% misses the {TARGET_PERCENT:.0f}% target")
            failed += 1
    if missing:
        print(f"FAIL        {len(missing)} shipped files have no coverage data")
        failed += 1
    hit = [key for key, count, _ in cover_rows if count]
    print(f"cover points: {len(hit)} of {len(cover_rows)} hit")
    for key, count, reason in cover_rows:
        if count and reason:
            print(f"KNOWN PASS  cover point {key} is hit, so its known-issue line can go")
        elif not count and reason:
            print(f"KNOWN ISSUE cover point {key} {'missed' if count == 0 else 'has no data'}: {reason}")
        elif count == 0:
            print(f"FAIL        cover point {key} missed")
            failed += 1
        elif count is None:
            print(f"FAIL        cover point {key} has no data (no passing run builds it)")
            failed += 1
    if cover_rows and all(count or reason for _, count, reason in cover_rows):
        print(f"PASS        every cover point hit or listed in {MISSED.name}")
        passed += 1
    if known:
        print(f"known issues: {known} runs failed as listed and were not merged")
    print(f"run time {time.monotonic() - start:.0f} s")
    print(f"{passed} passed, {failed} failed")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
