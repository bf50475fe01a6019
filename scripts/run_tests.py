#!/usr/bin/env python3
"""Run every test listed in dv/**/tests.list and summarize the results.

A tests.list line is: NAME COMMAND... [known]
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
    """Run a command in its own process group; kill the whole group on time-out."""
    process = subprocess.Popen(["bash", "-c", command], cwd=cwd, env=env,
                               stdin=subprocess.DEVNULL, stdout=log,
                               stderr=subprocess.STDOUT, start_new_session=True)
    try:
        return process.wait(timeout=timeout)
    except subprocess.TimeoutExpired:
        os.killpg(process.pid, signal.SIGKILL)
        process.wait()
        return None


def read_lists(filter_re):
    tests = []
    names = {}
    for list_file in sorted(ROOT.glob("dv/**/tests.list")):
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
            if filter_re and not re.search(filter_re, name):
                continue
            command = " ".join(fields[1:])
            match = TOP_COMMAND.match(command)
            tests.append({"name": name, "command": command, "known": known,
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
        code = run_group(item["command"], env, log, timeout)
        if code is None:
            reason = f"timed out after {timeout} s"
    text = log_path.read_text(errors="replace")
    if code is not None and code != 0:
        reason = f"exit status {code}"
    elif code == 0 and FAIL_LINE.search(text):
        reason = "printed FAIL"
    elif code == 0 and not PASS_LINE.search(text):
        reason = "no PASS line"
    return reason, time.monotonic() - start, log_path, text


class Scheduler:
    """Hands out work to a fixed number of workers: builds first, then the longest test
    whose build is ready."""

    def __init__(self, tests, builds, history):
        self.lock = threading.Condition()
        self.builds = builds
        self.waiting = sorted(tests, key=lambda t: -estimate(t, history))
        self.build_queue = sorted(builds.values(), key=lambda b: -b["order"])
        self.done_builds = set()

    def next(self):
        with self.lock:
            while True:
                if self.build_queue:
                    return self.build_queue.pop(0)
                for index, test in enumerate(self.waiting):
                    if test["build"] is None or test["build"] in self.done_builds:
                        return self.waiting.pop(index)
                if not self.waiting:
                    return None
                self.lock.wait()

    def finished(self, item):
        with self.lock:
            if item.get("is_build"):
                self.done_builds.add(item["key"])
            self.lock.notify_all()


def main():
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    parser.add_argument("-j", "--jobs", type=int,
                        default=min(os.cpu_count() or 1, 4),
                        help="tests run in parallel (default: CPUs, at most 4)")
    parser.add_argument("-k", "--filter", help="run only tests whose name matches this regex")
    parser.add_argument("-o", "--out", default="build/tests", help="log and build folder")
    parser.add_argument("-t", "--timeout", type=int, default=1800, help="seconds per test")
    parser.add_argument("--list", action="store_true", help="print the tests and exit")
    args = parser.parse_args()

    tests = read_lists(args.filter)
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
            own = 60.0 * float(os.environ.get("DZ_BUILD_MINUTES", "12"))
        build["order"] = (own or 0.0) + build["work"]

    scheduler = Scheduler(tests, builds, history)
    counts = collections.Counter()
    covers = collections.defaultdict(collections.Counter)
    print_lock = threading.Lock()
    start = time.monotonic()

    def worker():
        while True:
            item = scheduler.next()
            if item is None:
                return
            reason, seconds, log_path, text = run_one(item, out_dir, args.timeout)
            log_name = os.path.relpath(log_path, ROOT)
            with print_lock:
                if item.get("is_build"):
                    history[item["name"]] = round(seconds, 1)
                    # A failed build is reported through the tests that need it
                    status = "failed, its tests fail" if reason else "ready"
                    print(f"BUILD {item['key']} {status} ({seconds:.1f} s), log {log_name}",
                          flush=True)
                else:
                    history[item["name"]] = round(seconds, 1)
                    if item["build"] is not None:
                        for point, count in COVER_LINE.findall(text):
                            covers[item["build"]][point] += int(count)
                    if not reason:
                        counts["passed"] += 1
                        note = " (listed as known, now passes)" if item["known"] else ""
                        print(f"PASS  {item['name']} ({seconds:.1f} s){note}", flush=True)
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

    # Cover points summed over the runs of each testbench configuration
    for key in sorted(covers):
        points = covers[key]
        missed = sorted(p for p, n in points.items() if n == 0)
        print(f"cover {key}: {len(points) - len(missed)} of {len(points)} points hit")
        for point in sorted(points):
            print(f"  {'hit ' if points[point] else 'MISS'} {point} {points[point]}")

    print(f"wall clock {time.monotonic() - start:.0f} s with -j {jobs}")
    # The closing line stays in the plain "N passed, N failed" form; listed known issues go above it
    if counts["known"]:
        print(f"{counts['known']} listed known issues failed as expected")
    print(f"{counts['passed']} passed, {counts['failed']} failed")
    return 1 if counts["failed"] else 0


if __name__ == "__main__":
    sys.exit(main())
