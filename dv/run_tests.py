#!/usr/bin/env python3
# =============================================================================
# run_tests.py : discover and run the cocotb test folders
# =============================================================================
"""Run every dv/tests/<name>/test.cfg through a simulator command.

The command that runs one test comes from --sim or the environment variable
ALM_SIM_CMD. It is started in build/tests/<name>[.seed]/ with the test's
settings in ALM_* environment variables and must leave cocotb's results.xml
there. A test passes only if that file exists, parses, holds at least one test
case and no failure or error, and the command exited 0 within its time limit.
"""

import argparse
import os
import shlex
import signal
import subprocess
import sys
import time
import xml.etree.ElementTree as ElementTree
from concurrent.futures import ThreadPoolExecutor
from dataclasses import dataclass, field
from pathlib import Path

ROOT = Path(__file__).resolve().parent.parent
TESTS = ROOT / "dv" / "tests"
KEYS = {"TOP", "FILELISTS", "DEFINES", "PARAMS", "MODULE", "TIMEOUT_S", "SEEDS", "KNOWN_ISSUE",
        "SUITE"}
DEFAULT_TIMEOUT_S = 600


class ConfigError(Exception):
    pass


@dataclass
class Test:
    name: str
    folder: Path
    config: dict
    seed: int
    run_name: str


@dataclass
class Result:
    test: Test
    passed: bool
    detail: str
    seconds: float
    cases: list = field(default_factory=list)


# Configuration


def locate(filelist, rtl_root):
    """Path of a file list from ROOT; lists under rtl/ come from rtl_root if given."""
    if rtl_root is None or not filelist.startswith("rtl/"):
        return filelist
    return os.path.relpath(rtl_root / filelist[len("rtl/"):], ROOT)


def read_config(path, rtl_root=None):
    config = {}
    for number, line in enumerate(path.read_text().splitlines(), 1):
        text = line.split("#", 1)[0].strip()
        if not text:
            continue
        key, equals, value = text.partition("=")
        key = key.strip()
        if not equals or key not in KEYS:
            raise ConfigError(f"{path}:{number}: cannot read '{line.strip()}'")
        config[key] = value.strip()
    for key in ("TOP", "FILELISTS"):
        if not config.get(key):
            raise ConfigError(f"{path}: {key} is missing")
    for filelist in config["FILELISTS"].split():
        if not (ROOT / locate(filelist, rtl_root)).is_file():
            raise ConfigError(f"{path}: file list {locate(filelist, rtl_root)} does not exist")
    return config


def discover(selected):
    folders = sorted(p.parent for p in TESTS.glob("*/test.cfg"))
    if selected:
        wanted = set(selected)
        missing = wanted - {f.name for f in folders}
        if missing:
            raise ConfigError(f"no such test: {', '.join(sorted(missing))}")
        folders = [f for f in folders if f.name in wanted]
    return folders


def expand(folder, config):
    seeds = [int(s) for s in config.get("SEEDS", "1").replace(",", " ").split()]
    tests = []
    for seed in seeds:
        run_name = folder.name if len(seeds) == 1 else f"{folder.name}.{seed}"
        tests.append(Test(folder.name, folder, config, seed, run_name))
    return tests


# Results


def read_results(path):
    """Return (ok, detail, cases) from a cocotb results.xml."""
    if not path.is_file():
        return False, "no results file", []
    try:
        tree = ElementTree.parse(path)
    except ElementTree.ParseError as error:
        return False, f"results file unreadable ({error})", []
    cases = []
    for case in tree.iter("testcase"):
        verdict = "pass"
        for child in case:
            if child.tag in ("failure", "error"):
                verdict = "fail"
            elif child.tag == "skipped" and verdict == "pass":
                verdict = "skip"
        cases.append((case.get("name", "?"), verdict))
    if not cases:
        return False, "results file holds no test case", cases
    failed = [name for name, verdict in cases if verdict == "fail"]
    skipped = [name for name, verdict in cases if verdict == "skip"]
    if failed:
        return False, f"{len(failed)}/{len(cases)} cases failed: {', '.join(failed)}", cases
    if skipped:
        return False, f"{len(skipped)}/{len(cases)} cases skipped: {', '.join(skipped)}", cases
    return True, f"{len(cases)} cases", cases


# Running


def run_one(test, command, build_root, rtl_root=None):
    folder = build_root / test.run_name
    folder.mkdir(parents=True, exist_ok=True)
    results = folder / "results.xml"
    if results.exists():
        results.unlink()
    config = test.config
    env = dict(os.environ)
    env.update(
        ALM_ROOT=str(ROOT),
        ALM_TEST_DIR=str(test.folder),
        ALM_TEST_NAME=test.name,
        ALM_TOP=config["TOP"],
        ALM_MODULE=config.get("MODULE") or f"test_{test.name}",
        ALM_FILELISTS=" ".join(locate(f, rtl_root) for f in config["FILELISTS"].split()),
        ALM_DEFINES=config.get("DEFINES", ""),
        ALM_PARAMS=config.get("PARAMS", ""),
        ALM_SEED=str(test.seed),
    )
    timeout = float(config.get("TIMEOUT_S", DEFAULT_TIMEOUT_S))
    start = time.monotonic()
    with open(folder / "sim.log", "w") as log:
        process = subprocess.Popen(
            command, cwd=folder, env=env, stdout=log, stderr=subprocess.STDOUT,
            start_new_session=True,
        )
        try:
            code = process.wait(timeout=timeout)
        except subprocess.TimeoutExpired:
            os.killpg(process.pid, signal.SIGKILL)
            process.wait()
            return Result(test, False, f"time-out after {timeout:.0f} s", time.monotonic() - start)
    seconds = time.monotonic() - start
    ok, detail, cases = read_results(results)
    if code != 0:
        return Result(test, False, f"simulator exit {code}; {detail}", seconds, cases)
    return Result(test, ok, detail, seconds, cases)


def main():
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    parser.add_argument("tests", nargs="*", help="test folders to run (default: all)")
    parser.add_argument("--sim", default=os.environ.get("ALM_SIM_CMD", ""),
                        help="command that runs one test (default: $ALM_SIM_CMD)")
    parser.add_argument("--build", default=str(ROOT / "build" / "tests"), help="build folder")
    parser.add_argument("-j", "--jobs", type=int, default=os.cpu_count() or 1)
    parser.add_argument("--list", action="store_true", help="list the tests and exit")
    parser.add_argument("--suite", default="test",
                        help="run the folders whose SUITE is this (default: test); "
                             "folders named on the command line run whatever their suite")
    parser.add_argument("--rtl-root", type=Path,
                        help="take the file lists under rtl/ from this copy of rtl/")
    args = parser.parse_args()
    rtl_root = args.rtl_root.resolve() if args.rtl_root else None

    try:
        folders = discover(args.tests)
        configs = {f: read_config(f / "test.cfg", rtl_root) for f in folders}
    except ConfigError as error:
        print(f"error: {error}")
        print("0 passed, 1 failed")
        return 1

    if not args.tests:
        folders = [f for f in folders if configs[f].get("SUITE", "test") == args.suite]
    tests = [t for f in folders for t in expand(f, configs[f])]
    if args.list:
        for test in tests:
            note = f"  (known issue: {test.config['KNOWN_ISSUE']})" if "KNOWN_ISSUE" in test.config else ""
            print(f"{test.run_name:32s} {test.config['TOP']}{note}")
        return 0
    if not args.sim:
        print("error: no simulator command (set ALM_SIM_CMD or pass --sim)")
        print("0 passed, 1 failed")
        return 1
    if not tests:
        print("error: no tests found")
        print("0 passed, 1 failed")
        return 1

    command = shlex.split(args.sim)
    build_root = Path(args.build)
    passed = failed = known_failed = known_passed = 0
    with ThreadPoolExecutor(max_workers=max(1, args.jobs)) as pool:
        futures = [pool.submit(run_one, t, command, build_root, rtl_root) for t in tests]
        for future in futures:
            result = future.result()
            known = result.test.config.get("KNOWN_ISSUE")
            if result.passed and known:
                status = "KNOWN PASS"
                known_passed += 1
                passed += 1
            elif result.passed:
                status = "PASS"
                passed += 1
            elif known:
                status = "KNOWN ISSUE"
                known_failed += 1
            else:
                status = "FAIL"
                failed += 1
            note = ""
            if status == "KNOWN PASS":
                note = f"  [known issue now passes: {known}]"
            elif known:
                note = f"  [known issue: {known}]"
            print(f"{status:11s} {result.test.run_name:32s} {result.seconds:7.1f} s  {result.detail}{note}",
                  flush=True)
            if status == "FAIL":
                print(f"{'':11s} log: {build_root / result.test.run_name / 'sim.log'}")

    if known_failed or known_passed:
        print(f"known issues: {known_failed} failing as listed, {known_passed} now passing")
    print(f"{passed} passed, {failed} failed")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
