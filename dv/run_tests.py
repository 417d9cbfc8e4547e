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

With --model-cache the command is first called once per distinct build with
ALM_BUILD_ONLY=1, and every run finds its model in that folder through
ALM_MODEL_CACHE, so runs of one build share one model. A run starts as soon as
its own model is built. --build-only stops after those builds. The wall and CPU
time of every run are written to times.tsv in the build folder, and their
totals end the listing. Test vectors that later runs would compute again are
kept in build/vectors (ALM_VECTOR_CACHE), whatever the build folder.

Runs with the longest time limit start first. Among equal limits the unit
runs go first, since most top-level folders keep a common limit whatever
their length, and then the top-level runs at the largest P. A build takes two
of the -j cores.
"""

import argparse
import heapq
import itertools
import os
import queue
import re
import shlex
import signal
import subprocess
import sys
import threading
import time
import xml.etree.ElementTree as ElementTree
from dataclasses import dataclass, field
from pathlib import Path

ROOT = Path(__file__).resolve().parent.parent
TESTS = ROOT / "dv" / "tests"
KEYS = {"TOP", "FILELISTS", "DEFINES", "PARAMS", "MODULE", "TIMEOUT_S", "SEEDS", "KNOWN_ISSUE",
        "SUITE", "START"}
# START = unknown asks the simulator command to start every variable unknown
# instead of at random two-state values, so that unknown values propagate
STARTS = {"random", "unknown"}
DEFAULT_TIMEOUT_S = 600
BUILD_TIMEOUT_S = 1800
BUILD_CORES = 2
VECTOR_CACHE = ROOT / "build" / "vectors"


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
    cpu: float = 0.0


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
    if config.get("START", "random") not in STARTS:
        raise ConfigError(f"{path}: START must be one of {', '.join(sorted(STARTS))}")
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


def folder_seeds(config):
    return [int(s) for s in config.get("SEEDS", "1").replace(",", " ").split()]


def expand(folder, config, only=None):
    """One Test per seed; only, if given, picks some of the folder's seeds."""
    seeds = folder_seeds(config)
    tests = []
    for seed in seeds:
        run_name = folder.name if len(seeds) == 1 else f"{folder.name}.{seed}"
        if only is None or seed in only:
            tests.append(Test(folder.name, folder, config, seed, run_name))
    return tests


def parse_seed_choice(texts):
    """FOLDER=S[,S...] words -> {folder: set of seeds}."""
    chosen = {}
    for text in texts:
        name, equals, seeds = text.partition("=")
        try:
            chosen[name] = {int(seed) for seed in seeds.split(",") if seed}
        except ValueError:
            raise ConfigError(f"cannot read seeds '{text}'") from None
        if not equals or not chosen[name]:
            raise ConfigError(f"cannot read seeds '{text}'")
    return chosen


def time_limit(test):
    return float(test.config.get("TIMEOUT_S", DEFAULT_TIMEOUT_S))


def design_size(test):
    """P of a top-level build (384 unless defined), 0 for a unit."""
    if test.config["TOP"] != "alm_top":
        return 0
    found = re.search(r"\bALM_P=(\d+)", test.config.get("DEFINES", ""))
    return int(found.group(1)) if found else 384


def longest_first(tests):
    return sorted(tests, key=lambda t: (-time_limit(t), design_size(t) > 0, -design_size(t), t.run_name))


# Scheduling


class Cores:
    """Starts queued work in rank order while its cores are free.

    Work that does not fit waits at the head of the queue, so a build is never
    passed over by runs that fill each core as it frees.
    """

    def __init__(self, count):
        self.count = max(1, count)
        self.free = self.count
        self.queue = []
        self.order = itertools.count()
        self.added = 0
        self.finished = queue.Queue()
        self.lock = threading.Lock()

    def add(self, rank, cores, action, tag):
        with self.lock:
            heapq.heappush(self.queue, (rank, next(self.order), min(cores, self.count), action, tag))
            self.added += 1
            self._start()

    def _start(self):
        while self.queue and self.queue[0][2] <= self.free:
            _, _, cores, action, tag = heapq.heappop(self.queue)
            self.free -= cores
            threading.Thread(target=self._run, args=(cores, action, tag), daemon=True).start()

    def _run(self, cores, action, tag):
        try:
            result = action()
        except BaseException as error:  # noqa: BLE001
            result = error
        with self.lock:
            self.free += cores
            self._start()
        self.finished.put((tag, result))

    def results(self):
        """Yield (tag, result) as work finishes, including work added meanwhile."""
        taken = 0
        while True:
            with self.lock:
                if taken == self.added:
                    return
            tag, result = self.finished.get()
            taken += 1
            if isinstance(result, BaseException):
                raise result
            yield tag, result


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
            if child.tag in ("failure", "error") and child.get("type") == "RegressionTerminated":
                verdict = "stopped"
            elif child.tag in ("failure", "error"):
                verdict = "fail"
            elif child.tag == "skipped" and verdict == "pass":
                verdict = "skip"
        cases.append((case.get("name", "?"), verdict))
    if not cases:
        return False, "results file holds no test case", cases
    failed = [name for name, verdict in cases if verdict == "fail"]
    skipped = [name for name, verdict in cases if verdict == "skip"]
    stopped = [name for name, verdict in cases if verdict == "stopped"]
    if failed:
        detail = f"{len(failed)}/{len(cases)} cases failed: {', '.join(failed)}"
        if stopped:
            detail += f" ({len(stopped)} not run after the failure limit)"
        return False, detail, cases
    if stopped:
        return False, f"{len(stopped)}/{len(cases)} cases stopped with no failure before them", cases
    if skipped:
        return False, f"{len(skipped)}/{len(cases)} cases skipped: {', '.join(skipped)}", cases
    return True, f"{len(cases)} cases", cases


# Running


def wait_timed(process, timeout):
    """Wait for a child; return (exit code, CPU seconds of it and its children) or None on time-out."""
    deadline = time.monotonic() + timeout
    while True:
        pid, status, usage = os.wait4(process.pid, os.WNOHANG)
        if pid:
            process.returncode = os.waitstatus_to_exitcode(status)
            return process.returncode, usage.ru_utime + usage.ru_stime
        if time.monotonic() > deadline:
            return None
        time.sleep(0.1)


def test_env(test, rtl_root):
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
        ALM_START=config.get("START", "random"),
    )
    env.setdefault("ALM_VECTOR_CACHE", str(VECTOR_CACHE))
    return env


def run_one(test, command, build_root, rtl_root=None, extra_env=None):
    folder = build_root / test.run_name
    folder.mkdir(parents=True, exist_ok=True)
    results = folder / "results.xml"
    if results.exists():
        results.unlink()
    env = test_env(test, rtl_root)
    env.update(extra_env or {})
    timeout = float(test.config.get("TIMEOUT_S", DEFAULT_TIMEOUT_S))
    start = time.monotonic()
    with open(folder / "sim.log", "w") as log:
        process = subprocess.Popen(
            command, cwd=folder, env=env, stdout=log, stderr=subprocess.STDOUT,
            start_new_session=True,
        )
        finished = wait_timed(process, timeout)
        if finished is None:
            os.killpg(process.pid, signal.SIGKILL)
            finished = wait_timed(process, 60) or (-9, 0.0)
            return Result(test, False, f"time-out after {timeout:.0f} s", time.monotonic() - start,
                          cpu=finished[1])
    code, cpu = finished
    seconds = time.monotonic() - start
    ok, detail, cases = read_results(results)
    if code != 0:
        return Result(test, False, f"simulator exit {code}; {detail}", seconds, cases, cpu)
    return Result(test, ok, detail, seconds, cases, cpu)


def build_key(test):
    return tuple(test.config.get(k, "") for k in ("TOP", "FILELISTS", "DEFINES", "PARAMS"))


def build_order(tests):
    """The first run of each distinct build, largest top first, then by the longest run."""
    firsts = {}
    for test in tests:
        firsts.setdefault(build_key(test), test)
    limit = {}
    for test in tests:
        limit[build_key(test)] = max(limit.get(build_key(test), 0), time_limit(test))
    return sorted(firsts.values(), key=lambda t: (-design_size(t), -limit[build_key(t)], t.name))


def build_one(test, command, build_root, cache, rtl_root=None):
    """Build one model in the cache; return (error or None, CPU seconds)."""
    folder = build_root / "builds" / test.name
    folder.mkdir(parents=True, exist_ok=True)
    env = test_env(test, rtl_root)
    env.update(ALM_MODEL_CACHE=str(cache), ALM_BUILD_ONLY="1", ALM_BUILD_JOBS=str(BUILD_CORES))
    start = time.monotonic()
    with open(folder / "build.log", "w") as log:
        process = subprocess.Popen(command, cwd=folder, env=env, stdout=log,
                                   stderr=subprocess.STDOUT, start_new_session=True)
        finished = wait_timed(process, BUILD_TIMEOUT_S)
        if finished is None:
            os.killpg(process.pid, signal.SIGKILL)
            finished = wait_timed(process, 60) or (-9, 0.0)
            error = f"build time-out after {BUILD_TIMEOUT_S} s"
        else:
            error = None if finished[0] == 0 else f"build failed ({finished[0]})"
    seconds = time.monotonic() - start
    status = "built" if error is None else "BUILD FAIL"
    print(f"{status:11s} {test.name:32s} {seconds:7.1f} s {finished[1]:7.1f} s cpu  "
          f"log: {folder / 'build.log'}", flush=True)
    return error, finished[1]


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
    parser.add_argument("--model-cache", type=Path,
                        help="build each distinct model once in this folder, before the runs that use it")
    parser.add_argument("--build-only", action="store_true",
                        help="with --model-cache, build the models and run no test")
    parser.add_argument("--seeds", action="append", default=[], metavar="FOLDER=S[,S]",
                        help="run only these seeds of the folder")
    args = parser.parse_args()
    rtl_root = args.rtl_root.resolve() if args.rtl_root else None

    try:
        folders = discover(args.tests)
        configs = {f: read_config(f / "test.cfg", rtl_root) for f in folders}
        chosen = parse_seed_choice(args.seeds)
        for folder in folders:
            unknown = chosen.get(folder.name, set()) - set(folder_seeds(configs[folder]))
            if unknown:
                raise ConfigError(f"{folder.name} has no seed {', '.join(map(str, sorted(unknown)))}")
    except ConfigError as error:
        print(f"error: {error}")
        print("0 passed, 1 failed")
        return 1

    if not args.tests:
        folders = [f for f in folders if configs[f].get("SUITE", "test") == args.suite]
    tests = [t for f in folders for t in expand(f, configs[f], chosen.get(f.name))]
    if args.list:
        for test in tests:
            note = f"  (known issue: {test.config['KNOWN_ISSUE']})" if "KNOWN_ISSUE" in test.config else ""
            print(f"{test.run_name:32s} {test.config['TOP']}{note}")
        return 0
    if args.build_only and not args.model_cache:
        print("error: --build-only needs --model-cache")
        print("0 passed, 1 failed")
        return 1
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
    start = time.monotonic()
    cpu_total = 0.0
    extra_env = {}
    cores = Cores(args.jobs)
    runs = longest_first(tests)
    rank = {test.run_name: number for number, test in enumerate(runs)}
    waiting = {}
    if args.model_cache:
        cache = args.model_cache.resolve()
        cache.mkdir(parents=True, exist_ok=True)
        extra_env["ALM_MODEL_CACHE"] = str(cache)
        for number, first in enumerate(build_order(tests)):
            cores.add((0, number), BUILD_CORES,
                      lambda first=first: build_one(first, command, build_root, cache, rtl_root),
                      ("build", build_key(first)))
        for test in runs:
            waiting.setdefault(build_key(test), []).append(test)
    else:
        for test in runs:
            cores.add((1, rank[test.run_name]), 1,
                      lambda test=test: run_one(test, command, build_root, rtl_root, extra_env),
                      ("run", test))

    timings = {}
    builds = broken = 0
    for (kind, item), outcome in cores.results():
        if kind == "build":
            error, cpu = outcome
            cpu_total += cpu
            builds += 1
            broken += error is not None
            if args.build_only:
                continue
            for test in waiting.pop(item):
                if error:
                    result = Result(test, False, f"not run: {error}", 0.0)
                    cores.add((1, rank[test.run_name]), 0, lambda result=result: result, ("run", test))
                else:
                    cores.add((1, rank[test.run_name]), 1,
                              lambda test=test: run_one(test, command, build_root, rtl_root, extra_env),
                              ("run", test))
            continue
        result = outcome
        cpu_total += result.cpu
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
        timings[result.test.run_name] = (f"{result.test.run_name}\t{status}\t{result.seconds:.1f}\t"
                                         f"{result.cpu:.1f}")
        if status == "FAIL":
            print(f"{'':11s} log: {build_root / result.test.run_name / 'sim.log'}")

    if args.build_only:
        print(f"time: {time.monotonic() - start:.0f} s wall, {cpu_total:.0f} s cpu, {args.jobs} jobs, "
              f"{builds} builds")
        print(f"{builds - broken} passed, {broken} failed")
        return 1 if broken else 0
    timings = ["run\tstatus\twall_s\tcpu_s"] + [timings[name] for name in sorted(timings)]

    build_root.mkdir(parents=True, exist_ok=True)
    (build_root / "times.tsv").write_text("\n".join(timings) + "\n")
    print(f"time: {time.monotonic() - start:.0f} s wall, {cpu_total:.0f} s cpu, {args.jobs} jobs "
          f"(each run in {build_root / 'times.tsv'})")
    if known_failed or known_passed:
        print(f"known issues: {known_failed} failing as listed, {known_passed} now passing")
    print(f"{passed} passed, {failed} failed")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
