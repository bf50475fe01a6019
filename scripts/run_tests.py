#!/usr/bin/env python3
"""Run every test listed in dv/**/tests.list and summarize the results.

A tests.list line is: NAME COMMAND... [known]
The sweep lists (dv/**/sweep.list, same format) hold the runs kept outside CI.
--lists picks the lists to read, by name or by path, and --seeds runs each
selected test once per seed in a range, named NAME_sSEED.
The command runs from the repository root through bash. A test passes when it
exits with status 0, prints a line starting with PASS and prints no line
starting with FAIL. A trailing word "known" marks a listed known issue, whose
failure is reported but does not fail the run.

Top-level tests (dv/tests/run_top.sh BUILD CACHES ... and dv/l2tb/run_l2tb.sh
BUILD L2S ...) share one testbench build per configuration. Those builds are
started first and side by side, and each test starts as soon as its build is
ready, longest first. Lines starting with COVER in the top-level logs are summed
per configuration and printed.
"""

import argparse
import collections
import json
import os
import pathlib
import re
import signal
import subprocess
import sys
import threading
import time

ROOT = pathlib.Path(__file__).resolve().parent.parent
PASS_LINE = re.compile(r"^PASS\b", re.MULTILINE)
FAIL_LINE = re.compile(r"^FAIL\b", re.MULTILINE)
COVER_LINE = re.compile(r"^COVER (\S+) (\d+)$", re.MULTILINE)
TOP_COMMAND = re.compile(r"^(dv/tests/run_top\.sh|dv/l2tb/run_l2tb\.sh)\s+(\S+)\s+(\S+)\s")
PLUSARG = re.compile(r"\+(\w+)=(\d+)")


def run_group(command, env, log, timeout, cwd=ROOT):
    """Run a command in its own process group; kill the whole group on time-out.

    Returns the exit status (None after a time-out) and the CPU seconds (user and
    system) of the command and every descendant it waited for."""
    process = subprocess.Popen(["bash", "-c", command], cwd=cwd, env=env,
                               stdin=subprocess.DEVNULL, stdout=log,
                               stderr=subprocess.STDOUT, start_new_session=True)
    expired = threading.Event()

    def kill():
        expired.set()
        try:
            os.killpg(process.pid, signal.SIGKILL)
        except ProcessLookupError:
            pass

    timer = threading.Timer(timeout, kill)
    timer.start()
    _, status, usage = os.wait4(process.pid, 0)
    timer.cancel()
    process.returncode = os.waitstatus_to_exitcode(status)
    cpu = usage.ru_utime + usage.ru_stime
    return (None if expired.is_set() else process.returncode), cpu


SEED_FIELDS = (
    re.compile(r"^((?:dv/tests/run_top\.sh|dv/l2tb/run_l2tb\.sh)\s+\S+\s+\S+\s+\S+\s+)\d+"),
    re.compile(r"(-GSeed=)\d+"),
    re.compile(r"(\+verilator\+seed\+)\d+"),
    re.compile(r"(\+ace_seed=)\d+"),
)
UNIT_BUILD_NAME = re.compile(r"(scripts/verilate\.sh\s+)(\S+)")


def list_files(selection):
    """The list files named by --lists: a list name (tests, sweep) or a path."""
    files = []
    for item in selection.split(","):
        item = item.strip()
        if not item:
            continue
        path = ROOT / item
        if path.is_file():
            files.append(path)
        elif re.fullmatch(r"\w+", item):
            found = sorted(ROOT.glob(f"dv/**/{item}.list"))
            if not found:
                sys.exit(f"error: no dv/**/{item}.list files")
            files.extend(found)
        else:
            sys.exit(f"error: {item} is neither a list name nor a list file")
    return files


def with_seed(command, seed):
    """The command with every seed field set to seed, or None when it has none."""
    if not any(pattern.search(command) for pattern in SEED_FIELDS):
        return None
    changed = command
    for pattern in SEED_FIELDS:
        changed = pattern.sub(lambda match: f"{match.group(1)}{seed}", changed)
    # A unit testbench built with another -GSeed gets its own build folder
    return UNIT_BUILD_NAME.sub(lambda match: f"{match.group(1)}{match.group(2)}_s{seed}", changed)


def parse_seeds(text):
    seeds = []
    for part in text.split(","):
        first, _, last = part.partition(":")
        if not first.isdigit() or (last and not last.isdigit()):
            sys.exit(f"error: --seeds takes FIRST:LAST or a comma-separated list, not {text}")
        seeds.extend(range(int(first), int(last or first) + 1))
    return seeds


def read_lists(filter_re, selection="tests", seeds=None):
    tests = []
    names = {}
    wanted = set(list_files(selection))
    # Names are unique over every list, so a test keeps its name when it moves between lists
    every_list = sorted(set(ROOT.glob("dv/**/tests.list")) | set(ROOT.glob("dv/**/sweep.list"))
                        | wanted)
    for list_file in every_list:
        for number, raw in enumerate(list_file.read_text().splitlines(), 1):
            line = raw.strip()
            if not line or line.startswith("#"):
                continue
            fields = line.split()
            known = fields[-1] == "known"
            if known:
                fields = fields[:-1]
            where = f"{list_file.relative_to(ROOT)}:{number}"
            if len(fields) < 2:
                sys.exit(f"error: {where}: expected a name and a command")
            name = fields[0]
            if name in names:
                sys.exit(f"error: {where}: test {name} also defined at {names[name]}")
            names[name] = where
            if list_file not in wanted:
                continue
            if filter_re and not re.search(filter_re, name):
                continue
            command = " ".join(fields[1:])
            runs = [(name, command)]
            if seeds:
                if with_seed(command, 0) is None:
                    sys.exit(f"error: {where}: test {name} has no seed field to replace")
                runs = [(f"{name}_s{seed}", with_seed(command, seed)) for seed in seeds]
            for run_name, run_command in runs:
                match = TOP_COMMAND.match(run_command)
                tests.append({"name": run_name, "command": run_command, "known": known,
                              "build": (f"{'l2' if 'l2tb' in match.group(1) else ''}"
                                        f"b{match.group(2)}_n{match.group(3)}") if match else None,
                              "build_args": match.groups() if match else None})
    return tests


# The first run on a clean tree has no history, so a top-level test is sized by its
# operation count; later runs use the durations measured last time.
def estimate(test, history):
    if test["name"] in history:
        return history[test["name"]]
    if test["build"] is None:
        return 20.0
    args = dict(PLUSARG.findall(test["command"]))
    ops = int(args.get("ops", 0))
    cores = int(args.get("cores", test["build_args"][2]))
    return 30.0 + ops * cores / 150.0


def run_one(item, out_dir, timeout):
    log_path = out_dir / f"{item['name']}.log"
    env = dict(os.environ)
    env["DZ_BUILD_DIR"] = str(out_dir / "sim")
    env["DZ_TEST_NAME"] = item["name"]
    env.update(item.get("env", {}))
    start = time.monotonic()
    reason = ""
    with open(log_path, "w") as log:
        log.write(f"# {item['command']}\n")
        log.flush()
        code, cpu = run_group(item["command"], env, log, timeout)
        if code is None:
            reason = f"timed out after {timeout} s"
    text = log_path.read_text(errors="replace")
    if code is not None and code != 0:
        reason = f"exit status {code}"
    elif code == 0 and FAIL_LINE.search(text):
        reason = "printed FAIL"
    elif code == 0 and not PASS_LINE.search(text):
        reason = "no PASS line"
    return reason, time.monotonic() - start, cpu, log_path, text


class Scheduler:
    """Hands out work to a fixed number of workers: builds first, then the longest test
    whose build is ready. A testbench build compiles with DZ_VERILATOR_JOBS processes of up
    to a gigabyte each, so no more builds run at once than fill the workers that way."""

    def __init__(self, tests, builds, history, jobs):
        self.lock = threading.Condition()
        self.builds = builds
        self.waiting = sorted(tests, key=lambda t: -estimate(t, history))
        self.build_queue = sorted(builds.values(), key=lambda b: -b["order"])
        self.done_builds = set()
        self.running_builds = 0
        self.max_builds = max(1, jobs // max(1, int(os.environ.get("DZ_VERILATOR_JOBS", "2"))))

    def next(self):
        with self.lock:
            while True:
                if self.build_queue and self.running_builds < self.max_builds:
                    self.running_builds += 1
                    return self.build_queue.pop(0)
                for index, test in enumerate(self.waiting):
                    if test["build"] is None or test["build"] in self.done_builds:
                        return self.waiting.pop(index)
                if not self.waiting and not self.build_queue:
                    return None
                self.lock.wait()

    def finished(self, item):
        with self.lock:
            if item.get("is_build"):
                self.done_builds.add(item["key"])
                self.running_builds -= 1
            self.lock.notify_all()


def read_unreached():
    """The cover points that a build may miss, from dv/cover_unreached.tsv."""
    listed = {}
    path = ROOT / "dv/cover_unreached.tsv"
    for number, raw in enumerate(path.read_text().splitlines(), 1):
        if not raw.strip() or raw.startswith("#"):
            continue
        fields = raw.split("\t")
        if len(fields) != 4 or fields[2] not in ("unreachable", "known") or not fields[3].strip():
            sys.exit(f"error: dv/cover_unreached.tsv:{number}: expected BUILDS, POINT, "
                     f"unreachable or known, and a reason, separated by tabs")
        for build in fields[0].split(","):
            listed[(build.strip(), fields[1].strip())] = fields[2]
    return listed


def check_covers(covers):
    """Every point must be hit at every build unless dv/cover_unreached.tsv lists it there."""
    per_build = collections.defaultdict(collections.Counter)
    for key, points in covers.items():
        build = key.split("_n")[0]
        for point, count in points.items():
            per_build[build][point] += count
    listed = read_unreached()
    lines = []
    for build in sorted(per_build):
        for point, count in sorted(per_build[build].items()):
            status = listed.get((build, point))
            if count == 0 and status is None:
                lines.append(f"FAIL  cover {build} {point}: no run of the build hit it, "
                             f"and dv/cover_unreached.tsv does not list it")
            elif count == 0:
                lines.append(f"KNOWN cover {build} {point}: not hit, listed as {status}")
            elif status == "unreachable":
                lines.append(f"FAIL  cover {build} {point}: hit {count} times, "
                             f"but dv/cover_unreached.tsv lists it as unreachable")
            elif status == "known":
                lines.append(f"NOTE  cover {build} {point}: listed as known, now hit {count} times")
    for build, point in sorted(listed):
        if build in per_build and point not in per_build[build]:
            lines.append(f"FAIL  cover {build} {point}: listed in dv/cover_unreached.tsv, "
                         f"but no run of the build prints it")
    return lines


def main():
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    parser.add_argument("-j", "--jobs", type=int,
                        default=min(os.cpu_count() or 1, 4),
                        help="tests run in parallel (default: CPUs, at most 4)")
    parser.add_argument("-k", "--filter", help="run only tests whose name matches this regex")
    parser.add_argument("-o", "--out", default="build/tests", help="log and build folder")
    parser.add_argument("-t", "--timeout", type=int, default=1800, help="seconds per test")
    parser.add_argument("--lists", default="tests",
                        help="comma-separated list names (tests, sweep) or list files")
    parser.add_argument("--seeds", help="run each test once per seed, FIRST:LAST or A,B,C")
    parser.add_argument("--list", action="store_true", help="print the tests and exit")
    args = parser.parse_args()

    tests = read_lists(args.filter, args.lists, parse_seeds(args.seeds) if args.seeds else None)
    if args.list:
        for test in tests:
            print(f"{test['name']}{' (known)' if test['known'] else ''}: {test['command']}")
        return 0
    if not tests:
        print("error: no tests found", file=sys.stderr)
        print("0 passed, 1 failed")
        return 1

    out_dir = (ROOT / args.out).resolve()
    out_dir.mkdir(parents=True, exist_ok=True)
    jobs = max(1, min(args.jobs, os.cpu_count() or 1))
    history_path = out_dir / "durations.json"
    try:
        history = json.loads(history_path.read_text())
    except (OSError, ValueError):
        history = {}

    builds = {}
    for test in tests:
        if test["build"] is None:
            continue
        key = test["build"]
        if key not in builds:
            script, build, caches = test["build_args"]
            builds[key] = {"name": f"build_{key}", "key": key, "is_build": True, "work": 0.0,
                           "command": f"{script} {build} {caches} build 0",
                           "env": {"DZ_BUILD_ONLY": "1"}}
        builds[key]["work"] += estimate(test, history)
        builds[key]["all_known"] = builds[key].get("all_known", True) and test["known"]

    # A build is ordered by its own time from the last run, else by the work of its tests. A build
    # whose tests are all listed known issues most likely runs into the build budget, so on a
    # clean tree it goes first.
    for build in builds.values():
        own = history.get(build["name"])
        if own is None and build["all_known"]:
            own = 60.0 * float(os.environ.get("DZ_BUILD_MINUTES", "20"))
        build["order"] = (own or 0.0) + build["work"]

    # A testbench build has its own CPU budget and a wall-clock guard of four times that,
    # which a loaded machine can need, so the runner's limit for it lies beyond that guard
    budget = max(int(os.environ.get("DZ_BUILD_MINUTES", "20")),
                 int(os.environ.get("DZ_L2_BUILD_MINUTES", "20")))
    build_timeout = max(args.timeout, 240 * budget + 120)
    scheduler = Scheduler(tests, builds, history, jobs)
    counts = collections.Counter()
    covers = collections.defaultdict(collections.Counter)
    print_lock = threading.Lock()
    start = time.monotonic()
    cpu_times = {}
    cpu_kind = collections.Counter()

    def kind(item):
        if item.get("is_build"):
            return "top-level testbench builds"
        if item["build"] is not None:
            return "top-level test runs"
        return "unit tests, build and run"

    def worker():
        while True:
            item = scheduler.next()
            if item is None:
                return
            reason, seconds, cpu, log_path, text = run_one(
                item, out_dir, build_timeout if item.get("is_build") else args.timeout)
            log_name = os.path.relpath(log_path, ROOT)
            with print_lock:
                cpu_times[item["name"]] = round(cpu, 1)
                cpu_kind[kind(item)] += cpu
                if item.get("is_build"):
                    history[item["name"]] = round(seconds, 1)
                    # A failed build is reported through the tests that need it
                    status = "failed, its tests fail" if reason else "ready"
                    print(f"BUILD {item['key']} {status} ({seconds:.1f} s, {cpu:.0f} s CPU), "
                          f"log {log_name}",
                          flush=True)
                else:
                    history[item["name"]] = round(seconds, 1)
                    if item["build"] is not None:
                        for point, count in COVER_LINE.findall(text):
                            covers[item["build"]][point] += int(count)
                    if not reason:
                        counts["passed"] += 1
                        note = " (listed as known, now passes)" if item["known"] else ""
                        print(f"PASS  {item['name']} ({seconds:.1f} s, {cpu:.0f} s CPU){note}",
                              flush=True)
                    elif item["known"]:
                        counts["known"] += 1
                        print(f"KNOWN {item['name']}: {reason}, log {log_name}", flush=True)
                    else:
                        counts["failed"] += 1
                        print(f"FAIL  {item['name']}: {reason}, log {log_name}", flush=True)
            scheduler.finished(item)

    threads = [threading.Thread(target=worker) for _ in range(jobs)]
    for thread in threads:
        thread.start()
    for thread in threads:
        thread.join()

    history_path.write_text(json.dumps(history, indent=1, sort_keys=True) + "\n")
    (out_dir / "cpu.json").write_text(json.dumps(cpu_times, indent=1, sort_keys=True) + "\n")

    # Cover points summed over the runs of each testbench configuration
    for key in sorted(covers):
        points = covers[key]
        missed = sorted(p for p, n in points.items() if n == 0)
        print(f"cover {key}: {len(points) - len(missed)} of {len(points)} points hit")
        for point in sorted(points):
            print(f"  {'hit ' if points[point] else 'MISS'} {point} {points[point]}")
    (out_dir / "covers.json").write_text(json.dumps(covers, indent=1, sort_keys=True) + "\n")

    # Only a run of the whole CI list judges the cover points of each build
    if args.lists == "tests" and not args.filter and not args.seeds:
        for line in check_covers(covers):
            if line.startswith("FAIL"):
                counts["failed"] += 1
            print(line, flush=True)

    for name in sorted(cpu_kind):
        print(f"CPU time of {name}: {cpu_kind[name] / 60:.1f} min")
    print(f"wall clock {time.monotonic() - start:.0f} s with -j {jobs}, "
          f"CPU time {sum(cpu_kind.values()) / 60:.1f} min")
    # The closing line stays in the plain "N passed, N failed" form; listed known issues go above it
    if counts["known"]:
        print(f"{counts['known']} listed known issues failed as expected")
    print(f"{counts['passed']} passed, {counts['failed']} failed")
    return 1 if counts["failed"] else 0


if __name__ == "__main__":
    sys.exit(main())
