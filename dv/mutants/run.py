#!/usr/bin/env python3
# =============================================================================
# run.py : plant each mutant in a copy of rtl/ and run its test
# =============================================================================
"""Run the mutant table against the tests.

Each row is planted in its own copy of rtl/ under build/mutants/<id>/ and its
test is run there through dv/run_tests.py. The unmutated copy runs beside
them, and a test that fails there judges no mutant. A mutant is killed when a
test case fails, an assertion fails or the cycle watchdog fires. A build error,
a wall-clock time-out or a run that leaves no results is not a kill. A mutant's
run stops at its first failing case, and a survivor runs every case.

The unmutated runs start first, longest time limit first, and then the
mutants in order of their seconds in the last results table, with the test's
time limit standing in for a row that the table lacks. A row that the last
table records as killed by a case in the second half of its test runs that
case alone first, and counts as killed if the case fails there while the
same case alone passes on the unmutated copy. Otherwise the whole test runs.
With --base-from, an unmutated run is taken from an earlier run of the test
suite in that folder instead, if every seed of the test passed there and its
results are newer than every file under rtl/, dv/ and tools/.

A survivor listed as equivalent in dispositions.tsv passes only if eqy proves
the mutated module equal to the original in the same run, at the parameters
of the row's test, or if SymbiYosys proves the row's own harness in sby/. A survivor listed as waived (at most two), or a survivor,
time-out or empty run listed as known, is reported as KNOWN and does not fail
the run.
"""

import argparse
import os
import re
import shutil
import subprocess
import sys
import threading
import time
from concurrent.futures import ThreadPoolExecutor, as_completed
from pathlib import Path

ROOT = Path(__file__).resolve().parent.parent.parent
HERE = Path(__file__).resolve().parent
RUNNER = ROOT / "dv" / "run_tests.py"
sys.path.insert(0, str(ROOT / "dv"))
from run_tests import ConfigError, expand, read_config, read_results  # noqa: E402
COLUMNS = ("id", "file", "line", "old", "new", "unit", "class", "test")
RUN_LINE = re.compile(r"^(PASS|FAIL|KNOWN ISSUE|KNOWN PASS)\s+(\S+)\s+([\d.]+) s  (.*)$")
STARTED = "cocotb.regression"
DEFAULT_TIMEOUT_S = 600


# -----------------------------------------------------------------------------
# Tables
# -----------------------------------------------------------------------------

def read_table(path):
    rows = []
    for number, line in enumerate(path.read_text().splitlines(), 1):
        if line.startswith("#") or not line.strip():
            continue
        fields = line.split("\t")
        if fields[0] == "id":
            continue
        if len(fields) != len(COLUMNS):
            raise SystemExit(f"error: {path}:{number}: {len(fields)} fields, {len(COLUMNS)} wanted")
        rows.append(dict(zip(COLUMNS, fields)))
    return rows


def read_dispositions(path):
    """id -> (kind, reason) for equivalent, waived and known survivors."""
    found = {}
    if not path.is_file():
        return found
    for line in path.read_text().splitlines():
        if line.startswith("#") or not line.strip():
            continue
        fields = line.split("\t")
        if len(fields) != 3 or fields[1] not in ("equivalent", "waived", "known"):
            raise SystemExit(f"error: {path}: cannot read '{line}'")
        found[fields[0]] = (fields[1], fields[2])
    waived = [i for i, (kind, _) in found.items() if kind == "waived"]
    if len(waived) > 2:
        raise SystemExit(f"error: {path}: {len(waived)} waivers, at most 2 are allowed")
    return found


def read_units(path):
    return [line.split("#", 1)[0].strip() for line in path.read_text().splitlines()
            if line.split("#", 1)[0].strip()]


def read_seconds(path):
    """id -> seconds of each row in an earlier results table."""
    found = {}
    if not path.is_file():
        return found
    for line in path.read_text().splitlines():
        fields = line.split("\t")
        if line.startswith("#") or len(fields) < 5 or not fields[4].isdigit():
            continue
        found[fields[0]] = int(fields[4])
    return found


KILLER = re.compile(r"^1/(\d+) cases failed: (\w+) \((\d+) not run after the failure limit\)")
KILLER_ALONE = re.compile(r"^(\w+) failed alone as case (\d+) of (\d+)")


def read_killers(path):
    """id -> (case, position, cases) of each row last killed in the second half of its test.

    An earlier killing case saves too little to pay for its run alone on the
    unmutated copy.
    """
    found = {}
    if not path.is_file():
        return found
    for line in path.read_text().splitlines():
        fields = line.split("\t")
        if line.startswith("#") or len(fields) < 6 or fields[3] != "killed":
            continue
        match = KILLER.match(fields[5])
        if match:
            case, total = match.group(2), int(match.group(1))
            position = total - int(match.group(3))
        else:
            match = KILLER_ALONE.match(fields[5])
            if not match:
                continue
            case, position, total = match.group(1), int(match.group(2)), int(match.group(3))
        if 2 * position > total:
            found[fields[0]] = (case, position, total)
    return found


def time_limit(test):
    config = ROOT / "dv" / "tests" / test / "test.cfg"
    text = config.read_text() if config.is_file() else ""
    found = re.search(r"^\s*TIMEOUT_S\s*=\s*(\d+)", text, re.M)
    return int(found.group(1)) if found else DEFAULT_TIMEOUT_S


# -----------------------------------------------------------------------------
# Running
# -----------------------------------------------------------------------------

def copy_rtl(folder):
    if folder.exists():
        shutil.rmtree(folder)
    shutil.copytree(ROOT / "rtl", folder / "rtl")


def plant(row, folder):
    """Apply the row's change to the copy; False if the old text is not on its line."""
    path = folder / row["file"]
    lines = path.read_text().split("\n")
    index = int(row["line"]) - 1
    if index >= len(lines) or lines[index].strip() != row["old"]:
        return False
    indent = lines[index][:len(lines[index]) - len(lines[index].lstrip())]
    lines[index] = indent + row["new"]
    path.write_text("\n".join(lines))
    return True


def run_test(test, rtl, folder, sim, assert_failure=None, first_failure=False, case=None):
    """Run one test folder against the copy rtl; return (verdict, detail, seconds).

    A run stopped by the wall clock or ended without results still counts as
    failed if the simulator's log shows a failed assertion before that. With
    first_failure the run ends at the first failing case, and with case only
    that case runs.
    """
    folder.mkdir(parents=True, exist_ok=True)
    build = folder / "tests"
    env = dict(os.environ)
    env.pop("COCOTB_TESTCASE", None)
    if first_failure:
        env["COCOTB_MAX_FAILURES"] = "1"
    if case:
        env["COCOTB_TEST_FILTER"] = rf"\.{case}$"
    start = time.monotonic()
    process = subprocess.run(
        [sys.executable, str(RUNNER), "--sim", sim, "--build", str(build), "-j", "1",
         "--rtl-root", str(rtl), test],
        capture_output=True, text=True, env=env)
    seconds = time.monotonic() - start
    (folder / "run.log").write_text(process.stdout + process.stderr)

    runs = [RUN_LINE.match(line) for line in process.stdout.splitlines()]
    runs = [match for match in runs if match]
    if not runs:
        tail = (process.stdout.strip().splitlines() or ["no output"])[0]
        return "no result", f"runner printed no result ({tail})", seconds

    verdicts = []
    for match in runs:
        status, run_name, detail = match.group(1), match.group(2), match.group(4)
        if status in ("PASS", "KNOWN PASS"):
            verdicts.append(("pass", detail))
            continue
        log = build / run_name / "sim.log"
        results = build / run_name / "results.xml"
        text = log.read_text(errors="replace") if log.is_file() else ""
        asserted = bool(assert_failure) and STARTED in text and assert_failure in text
        if results.is_file() and not detail.startswith("time-out"):
            verdicts.append(("fail", detail))
        elif asserted:
            verdicts.append(("fail", f"failed assertion in the simulator log ({detail})"))
        elif detail.startswith("time-out"):
            verdicts.append(("time-out", detail))
        elif STARTED in text:
            verdicts.append(("no result", detail))
        else:
            verdicts.append(("build error", detail))

    for verdict in ("fail", "build error", "time-out", "no result"):
        details = [d for v, d in verdicts if v == verdict]
        if details:
            return verdict, details[0], seconds
    return "pass", verdicts[0][1], seconds


def baseline(test, sim, build, assert_failure):
    """Run one test on the unmutated copy; return (ok, detail)."""
    folder = build / "base"
    if not (ROOT / "dv" / "tests" / test / "test.cfg").is_file():
        return False, "no such test"
    verdict, detail, _ = run_test(test, folder / "rtl", folder / test, sim, assert_failure)
    return verdict == "pass", f"{verdict}: {detail}"


_lone_cases = {}
_lone_lock = threading.Lock()


def lone_case_passes(test, case, sim, build, assert_failure):
    """True if the case alone passes on the unmutated copy; each case runs once."""
    with _lone_lock:
        entry = _lone_cases.setdefault((test, case), [threading.Lock(), None])
    with entry[0]:
        if entry[1] is None:
            folder = build / "base" / f"{test}.{case}"
            verdict, _, _ = run_test(test, build / "base" / "rtl", folder, sim, assert_failure,
                                     case=case)
            entry[1] = verdict == "pass"
        return entry[1]


def newest_source():
    """Latest modification time of the files a test run depends on.

    Python's byte-code caches are written by the runs themselves and are left out.
    """
    newest = 0.0
    for top in ("rtl", "dv", "tools"):
        for path in (ROOT / top).rglob("*"):
            if path.is_file() and "__pycache__" not in path.parts:
                newest = max(newest, path.stat().st_mtime)
    return newest


def earlier_base(test, folder, newest):
    """(ok, detail) of the test's runs in an earlier suite run, or None to run it again.

    Every seed must have passed there, as the run's times.tsv records it, and
    its results must be newer than every source file.
    """
    config_path = ROOT / "dv" / "tests" / test / "test.cfg"
    times = folder / "times.tsv"
    if not config_path.is_file() or not times.is_file():
        return None
    try:
        runs = expand(config_path.parent, read_config(config_path))
    except ConfigError:
        return None
    status = {}
    for line in times.read_text().splitlines()[1:]:
        fields = line.split("\t")
        if len(fields) >= 2:
            status[fields[0]] = fields[1]
    cases = 0
    for run in runs:
        results = folder / run.run_name / "results.xml"
        if status.get(run.run_name) != "PASS" or not results.is_file():
            return None
        if min(results.stat().st_mtime, times.stat().st_mtime) <= newest:
            return None
        ok, _, found = read_results(results)
        if not ok:
            return None
        cases += len(found)
    return True, f"pass: {cases} cases in {len(runs)} runs of {folder}"


def prove_in_harness(row, folder, harness):
    """Prove a harness's assertions on the mutated copy with SymbiYosys; (proved, detail).

    The harness states the environment under which the mutant matches the
    original, such as a protocol that eqy cannot take. Every assertion in the
    harness text must reach the model.
    """
    top = re.search(r"^\s*module\s+(\w+)", harness.read_text(), re.M).group(1)
    rtl = folder.resolve() / "rtl"
    lists = [rtl / "alm_common.f", rtl / f"alm_{row['unit']}.f"]
    proof = folder.resolve() / "proof"
    if proof.exists():
        shutil.rmtree(proof)
    proof.mkdir(parents=True)
    words = " ".join(f"-F {path}" for path in lists)
    (proof / "mutant.sby").write_text(
        "[options]\nmode prove\ndepth 6\n\n[engines]\nsmtbmc bitwuzla\n\n[script]\n"
        f"read_slang {words} {harness} --top {top}\nprep -top {top}\n")
    process = subprocess.run(["sby", "-f", "-d", "run", "mutant.sby"], cwd=proof,
                             capture_output=True, text=True)
    (proof / "sby.log").write_text(process.stdout + process.stderr)
    expected = len(re.findall(r"\bassert\s+property\b", harness.read_text()))
    model = proof / "run" / "model" / "design.il"
    found = model.read_text().count('FLAVOR "assert"') if model.is_file() else 0
    if found != expected:
        return False, f"{found} of {expected} assertions of {harness.name} reached the model"
    if process.returncode == 0 and "DONE (PASS" in process.stdout:
        return True, f"SymbiYosys proved {top} by k-induction ({found} assertions, depth 6)"
    return False, f"SymbiYosys did not prove {top} (exit {process.returncode})"


def prove_equivalent(row, folder, jobs=1):
    """Prove the mutated design equal to the original with eqy; (proved, detail).

    The module of the mutated line is compared alone at the parameters of the
    row's test. A module with interface ports cannot stand alone, so it is
    compared inside eqy/<module>_flat.sv, which gives it flat ports, or else
    inside the test's own wrapper, without the checkers. A row with a harness
    sby/<module>_<id>_formal.sv is proved in that harness instead.
    """
    harnesses = sorted((HERE / "sby").glob(f"*_{row['id']}_formal.sv"))
    if harnesses:
        return prove_in_harness(row, folder, harnesses[0])
    source = (ROOT / row["file"]).read_text()
    match = re.search(r"^\s*module\s+(\w+)", source, re.M)
    if not match:
        return False, "no module in the mutated file"
    top = match.group(1)
    config = (ROOT / "dv" / "tests" / row["test"] / "test.cfg").read_text()
    test_top = re.search(r"^\s*TOP\s*=\s*(\w+)", config, re.M).group(1)
    found = re.search(r"^\s*PARAMS\s*=(.*)$", config, re.M)
    params = found.group(1).split() if found and top == test_top else []
    header = source[match.start():source.find(");", match.start())]
    harness = HERE / "eqy" / f"{top}_flat.sv"
    extra = []
    if harness.is_file():
        top = harness.stem
        extra = [harness]
        lists = ["rtl/alm_common.f", "rtl/alm_sim.f", f"rtl/alm_{row['unit']}.f"]
    elif re.search(r"^\s*\w+_if\.\w+\s", header, re.M):
        top = test_top
        lists = [f for f in re.search(r"^\s*FILELISTS\s*=(.*)$", config, re.M).group(1).split()
                 if not f.endswith("_sva.f")]
    else:
        lists = ["rtl/alm_common.f", "rtl/alm_sim.f"]
        unit_list = f"rtl/alm_{row['unit']}.f"
        if unit_list not in lists and (ROOT / unit_list).is_file():
            lists.append(unit_list)

    def read(rtl):
        paths = [rtl / name[len("rtl/"):] if name.startswith("rtl/") else ROOT / name
                 for name in lists]
        words = " ".join(f"-F {path}" for path in paths)
        words += "".join(f" {path}" for path in extra)
        words += "".join(f" -G {p}" for p in params)
        return f"read_slang {words} --top {top}\nprep -top {top}\n"

    folder = folder.resolve()
    proof = folder / "proof"
    proof.mkdir(parents=True, exist_ok=True)
    (proof / "mutant.eqy").write_text(
        f"[gold]\n{read(ROOT / 'rtl')}\n[gate]\n{read(folder / 'rtl')}\n"
        "[strategy sat]\nuse sat\ndepth 5\n")
    process = subprocess.run(["eqy", "-f", "-j", str(max(1, jobs)), "mutant.eqy"], cwd=proof,
                             capture_output=True, text=True)
    (proof / "eqy.log").write_text(process.stdout + process.stderr)
    if process.returncode == 0 and "DONE (PASS" in process.stdout:
        partitions = process.stdout.count("Successfully proved equivalence of partition")
        return True, f"eqy proved {top} equal to the original ({partitions} partitions, sat, depth 5)"
    return False, f"eqy did not prove {top} equal (exit {process.returncode})"


def run_mutant(row, sim, build, assert_failure, disposition, killer=None):
    """Plant and run one row; a survivor listed as equivalent is proved at once."""
    folder = build / row["id"]
    copy_rtl(folder)
    if not plant(row, folder):
        return "line gone", f"{row['file']}:{row['line']} no longer holds the old text", 0.0
    if killer:
        case, position, total = killer
        verdict, detail, seconds = run_test(row["test"], folder / "rtl", folder / "alone", sim,
                                            assert_failure, case=case)
        if verdict == "fail" and lone_case_passes(row["test"], case, sim, build, assert_failure):
            return "killed", f"{case} failed alone as case {position} of {total}: {detail}", seconds
    verdict, detail, seconds = run_test(row["test"], folder / "rtl", folder, sim, assert_failure,
                                        first_failure=True)
    result = {"fail": "killed", "pass": "survived"}.get(verdict, verdict)
    if result == "survived" and disposition and disposition[0] == "equivalent":
        proved, proof = prove_equivalent(row, folder)
        result = "equivalent" if proved else "survived"
        detail = f"{proof}: {disposition[1]}"
    return result, detail, seconds


# -----------------------------------------------------------------------------
# Main
# -----------------------------------------------------------------------------

def main():
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    parser.add_argument("ids", nargs="*", help="rows to run (default: those of the units chosen)")
    parser.add_argument("--table", type=Path, default=HERE / "mutants.tsv")
    parser.add_argument("--units", nargs="*", default=None, help="units to run")
    parser.add_argument("--units-file", type=Path, help="file of units to run, one a line")
    parser.add_argument("--dispositions", type=Path, default=HERE / "dispositions.tsv")
    parser.add_argument("--sim", default=os.environ.get("ALM_SIM_CMD", ""),
                        help="command that runs one test (default: $ALM_SIM_CMD)")
    parser.add_argument("--assert-failure", metavar="TEXT",
                        help="text by which the simulator's log marks a failed assertion")
    parser.add_argument("--build", type=Path, default=ROOT / "build" / "mutants")
    parser.add_argument("--results", type=Path, help="results table to write")
    parser.add_argument("--times", type=Path, default=HERE / "results.tsv",
                        help="earlier results table whose seconds order the runs")
    parser.add_argument("-j", "--jobs", type=int, default=max(1, (os.cpu_count() or 2) // 2))
    parser.add_argument("--base-from", type=Path, metavar="FOLDER",
                        help="take the unmutated runs from this build folder of the test suite "
                             "where they passed after the last change of the sources")
    args = parser.parse_args()

    if not args.sim:
        print("error: no simulator command (set ALM_SIM_CMD or pass --sim)")
        print("0 passed, 1 failed")
        return 1
    if not args.table.is_file():
        print(f"error: no mutant table {args.table}")
        print("0 passed, 1 failed")
        return 1

    rows = read_table(args.table)
    dispositions = read_dispositions(args.dispositions)
    units = args.units
    if args.units_file:
        units = (units or []) + read_units(args.units_file)
    if args.ids:
        unknown = set(args.ids) - {row["id"] for row in rows}
        if unknown:
            print(f"error: no such rows: {', '.join(sorted(unknown))}")
            print("0 passed, 1 failed")
            return 1
        rows = [row for row in rows if row["id"] in args.ids]
    elif units is not None:
        rows = [row for row in rows if row["unit"] in units]
    if not rows:
        print("no mutant selected")
        print("0 passed, 0 failed")
        return 0

    args.build.mkdir(parents=True, exist_ok=True)
    copy_rtl(args.build / "base")
    tests = sorted({row["test"] for row in rows})
    recorded = read_seconds(args.times)
    killers = read_killers(args.times)

    base = {}
    if args.base_from:
        newest = newest_source()
        for test in tests:
            found = earlier_base(test, args.base_from.resolve(), newest)
            if found:
                base[test] = found
                print(f"{'BASE':11s} {test:24s} unmutated {found[1]}", flush=True)

    # The seconds of a killed mutant say little about its unmutated test, so
    # the unmutated runs go first whatever the table says.
    work = sorted(((time_limit(test), "base", test) for test in tests if test not in base),
                  key=lambda item: -item[0])
    work += sorted(((recorded.get(row["id"], time_limit(row["test"])), "mutant", row) for row in rows),
                   key=lambda item: -item[0])

    outcomes = {}
    passed = failed = known = 0
    records = {}

    def report(row):
        nonlocal passed, failed, known
        result, detail, seconds = outcomes[row["id"]]
        ok, base_detail = base[row["test"]]
        disposition = dispositions.get(row["id"])
        if not ok and result != "line gone":
            result, detail = "not run", f"test {row['test']} fails unmutated ({base_detail})"
        if result in ("killed", "equivalent"):
            status = "PASS"
            passed += 1
        elif disposition and (result == "survived" and disposition[0] == "waived"
                              or result in ("survived", "time-out", "no result")
                              and disposition[0] == "known"):
            status = "KNOWN"
            known += 1
            detail = f"{disposition[0]}: {disposition[1]}"
        else:
            status = "FAIL"
            failed += 1
        place = f"{row['file']}:{row['line']}"
        print(f"{status:11s} {row['id']:4s} {result:11s} {row['unit']:6s} {row['class']:8s} "
              f"{seconds:7.1f} s  {place}  {detail}", flush=True)
        records[row["id"]] = (row["id"], row["unit"], row["test"], result, f"{seconds:.0f}", detail)

    with ThreadPoolExecutor(max_workers=max(1, args.jobs)) as pool:
        futures = {}
        for _, kind, item in work:
            if kind == "base":
                future = pool.submit(baseline, item, args.sim, args.build, args.assert_failure)
            else:
                future = pool.submit(run_mutant, item, args.sim, args.build, args.assert_failure,
                                     dispositions.get(item["id"]), killers.get(item["id"]))
            futures[future] = (kind, item)
        waiting = []
        for future in as_completed(futures):
            kind, item = futures[future]
            if kind == "base":
                base[item] = future.result()
                ok, detail = base[item]
                print(f"{'BASE' if ok else 'FAIL':11s} {item:24s} unmutated {detail}", flush=True)
            else:
                outcomes[item["id"]] = future.result()
                waiting.append(item)
            for row in [row for row in waiting if row["test"] in base]:
                waiting.remove(row)
                report(row)
    records = [records[row["id"]] for row in rows]

    if args.results:
        args.results.parent.mkdir(parents=True, exist_ok=True)
        with args.results.open("w") as table:
            table.write("# Results of dv/mutants/run.py on the mutant table\n")
            table.write("id\tunit\ttest\tresult\tseconds\tdetail\n")
            for record in records:
                table.write("\t".join(record) + "\n")

    if known:
        print(f"known issues: {known} mutants not killed, waived or listed in {args.dispositions.name}")
    print(f"{passed} passed, {failed} failed")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
