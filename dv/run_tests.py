#!/usr/bin/env python3
import argparse
import hashlib
import heapq
import os
import re
import shutil
import signal
import subprocess
import sys
import threading
import time
import zlib

# The run-once code is compiled without optimization. With coverage its
# coverage set-up is one function of some 20,000 lines, which GCC took over
# 20 minutes to compile at -O1 and takes seconds at -O0.
VERILATOR_FLAGS = [
    "--binary", "--timing", "--assert", "-Wno-fatal",
    "--x-assign", "unique", "--x-initial", "unique",
    "-O2",
    "-MAKEFLAGS", "OPT_FAST=-O1", "-MAKEFLAGS", "OPT_SLOW=-O0",
    "-MAKEFLAGS", "OPT_GLOBAL=-O1",
]
COVERAGE_FLAGS = ["--coverage-line", "--coverage-user", "dv/coverage/testbench.vlt"]
FAIL_PATTERN = re.compile(r"TEST FAILED|%Error|Assertion failed")


def read_rows(path):
    rows = []
    with open(path) as handle:
        for number, line in enumerate(handle, 1):
            words = line.split("#", 1)[0].split()
            if words:
                rows.append((number, words))
    return rows


def run(cmd, log_path, timeout, cwd, env=None):
    """Run cmd with its output in log_path. Return the exit code or 'timeout'."""
    with open(log_path, "w") as log:
        log.write("$ " + " ".join(cmd) + "\n")
        log.flush()
        proc = subprocess.Popen(cmd, stdout=log, stderr=subprocess.STDOUT,
                                cwd=cwd, env=env, start_new_session=True)
        try:
            return proc.wait(timeout=timeout)
        except subprocess.TimeoutExpired:
            os.killpg(proc.pid, signal.SIGKILL)
            proc.wait()
            return "timeout"


def cache_env(cache_dir):
    """Environment that sends the C++ compiles of a build through ccache."""
    env = dict(os.environ)
    if cache_dir:
        env.update(OBJCACHE="ccache", CCACHE_DIR=cache_dir,
                   CCACHE_BASEDIR=os.getcwd(), CCACHE_NOHASHDIR="1")
    return env


def build(filelist, top, build_dir, timeout, env, coverage, jobs):
    tag = top + "_" + hashlib.sha1(filelist.encode()).hexdigest()[:8]
    flags = VERILATOR_FLAGS + ["-j", str(jobs)]
    if coverage:
        tag += "_cov"
        flags += COVERAGE_FLAGS
    obj_dir = os.path.join(build_dir, "obj_" + tag)
    log_path = os.path.join(build_dir, "logs", "build_" + tag + ".log")
    if not os.path.isfile(filelist):
        return None, "BUILD-ERROR", "missing " + filelist
    cmd = ["verilator"] + flags + [
        "-f", filelist, "--top-module", top, "-Mdir", obj_dir, "-o", "sim"]
    code = run(cmd, log_path, timeout, os.getcwd(), env)
    binary = os.path.join(obj_dir, "sim")
    if code == "timeout":
        return None, "BUILD-ERROR", "build timeout, see " + log_path
    if code != 0 or not os.path.isfile(binary):
        return None, "BUILD-ERROR", "see " + log_path
    return binary, "OK", ""


def run_test(name, binary, plusargs, build_dir, timeout, coverage, seed):
    if not seed:
        seed = zlib.crc32(name.encode()) % 2147483646 + 1
    log_path = os.path.join(build_dir, "logs", name + ".log")
    cmd = [os.path.abspath(binary), "+verilator+rand+reset+2",
           "+verilator+seed+%d" % seed] + plusargs
    if coverage:
        data = os.path.join(build_dir, "coverage", name + ".dat")
        if os.path.exists(data):
            os.remove(data)
        cmd.append("+verilator+coverage+file+" + data)
    start = time.time()
    code = run(cmd, log_path, timeout, os.getcwd())
    elapsed = time.time() - start
    with open(log_path, errors="replace") as log:
        lines = log.read().splitlines()[1:]
    failed = [line for line in lines if FAIL_PATTERN.search(line)]
    if code == "timeout":
        return "TIMEOUT", elapsed, "over %d s, see %s" % (timeout, log_path)
    if code != 0:
        return "FAIL", elapsed, "exit code %d, see %s" % (code, log_path)
    if failed:
        return "FAIL", elapsed, failed[0].strip()[:80]
    if not any("TEST PASSED" in line for line in lines):
        return "FAIL", elapsed, "no TEST PASSED line, see " + log_path
    return "PASS", elapsed, ""


def main():
    parser = argparse.ArgumentParser(
        description="Build and run the self-checking tests with Verilator.")
    parser.add_argument("--list", default="dv/tests.list")
    parser.add_argument("--known", default="dv/known_issues.list")
    parser.add_argument("--tests", default="",
                        help="comma-separated test names (default: all)")
    parser.add_argument("--build-dir", default="build")
    parser.add_argument("--jobs", type=int, default=2)
    parser.add_argument("--timeout", type=int, default=600,
                        help="wall-clock limit of each test run, seconds, "
                        "unless its row gives timeout=N")
    parser.add_argument("--build-timeout", type=int, default=2400,
                        help="wall-clock limit of each testbench build, seconds")
    parser.add_argument("--cache-dir", default="",
                        help="ccache folder shared by the builds "
                        "(default: <build-dir>/ccache)")
    parser.add_argument("--no-cache", action="store_true",
                        help="compile without ccache")
    parser.add_argument("--seed", type=int, default=0,
                        help="seed of every run (default: one drawn from "
                        "each test's name)")
    parser.add_argument("--coverage", action="store_true",
                        help="build with line and covergroup coverage and "
                        "write <build-dir>/coverage/<test>.dat per test")
    parser.add_argument("--in-order", action="store_true",
                        help="start the builds in the order of their first "
                        "test in the list (default: most tests first)")
    args = parser.parse_args()
    if not args.cache_dir:
        args.cache_dir = os.path.join(args.build_dir, "ccache")
    for option in ("list", "known", "build_dir", "cache_dir"):
        setattr(args, option, os.path.abspath(getattr(args, option)))
    os.chdir(os.path.dirname(os.path.dirname(os.path.abspath(__file__))))
    start = time.time()

    tests = {}
    timeouts = {}
    seeds = {}
    for number, words in read_rows(args.list):
        if len(words) < 3:
            sys.exit("%s:%d: expected <name> <filelist> <top> [plusargs]"
                     % (args.list, number))
        if words[0] in tests:
            sys.exit("%s:%d: duplicate test %s" % (args.list, number, words[0]))
        limit = [word for word in words[3:] if word.startswith("timeout=")]
        given = [word for word in words[3:] if word.startswith("seed=")]
        plusargs = [word for word in words[3:]
                    if not word.startswith(("timeout=", "seed="))]
        if given:
            seeds[words[0]] = int(given[-1].split("=", 1)[1])
        tests[words[0]] = (words[1], words[2], plusargs)
        if limit:
            timeouts[words[0]] = int(limit[-1].split("=", 1)[1])
    known = {}
    if os.path.exists(args.known):
        for _, words in read_rows(args.known):
            known[words[0]] = " ".join(words[1:])

    names = list(tests)
    if args.tests:
        names = [name for name in args.tests.split(",") if name]
        unknown = [name for name in names if name not in tests]
        if unknown:
            sys.exit("unknown test(s): " + ", ".join(unknown))
    if not names:
        sys.exit("no tests selected from " + args.list)

    os.makedirs(os.path.join(args.build_dir, "logs"), exist_ok=True)
    if args.coverage:
        os.makedirs(os.path.join(args.build_dir, "coverage"), exist_ok=True)
    if args.no_cache:
        args.cache_dir = ""
    elif not shutil.which("ccache"):
        sys.exit("ccache not found: install it or pass --no-cache")
    env = cache_env(args.cache_dir)
    pairs = sorted({tests[name][:2] for name in names})
    users = {pair: [name for name in names if tests[name][:2] == pair]
             for pair in pairs}

    # Order of work: the runs with their own time limit (the longest ones),
    # then the builds with the most tests, then the other runs. A run is
    # queued when its build is done, so no slot waits for unrelated builds.
    def rank(name):
        if name in timeouts:
            return (0, -timeouts[name], names.index(name))
        return (2, 0, names.index(name))

    def build_rank(index, pair):
        if args.in_order:
            return (1, 0, min(names.index(name) for name in users[pair]))
        return (1, -len(users[pair]), index)

    # Each build compiles with half of the jobs. The top-level builds outlast
    # the unit builds and tests, and their C++ compile would otherwise leave
    # most cores idle at the end.
    build_jobs = max(2, args.jobs // 2)
    queue = [(build_rank(index, pair), "build", pair)
             for index, pair in enumerate(pairs)]
    heapq.heapify(queue)
    lock = threading.Condition()
    waiting = [len(pairs)]
    results = {}

    def done_build(pair, outcome):
        binary, status, reason = outcome
        with lock:
            for name in users[pair]:
                if binary is None:
                    results[name] = (status, 0.0, reason)
                else:
                    heapq.heappush(queue, (rank(name), "test", (name, binary)))
            waiting[0] -= 1
            lock.notify_all()

    def worker():
        while True:
            with lock:
                while not queue and waiting[0]:
                    lock.wait()
                if not queue:
                    return
                _, kind, item = heapq.heappop(queue)
            if kind == "build":
                try:
                    outcome = build(item[0], item[1], args.build_dir,
                                    args.build_timeout, env, args.coverage,
                                    build_jobs)
                except Exception as error:
                    outcome = (None, "BUILD-ERROR", repr(error))
                done_build(item, outcome)
            else:
                name, binary = item
                try:
                    outcome = run_test(name, binary, tests[name][2],
                                       args.build_dir,
                                       timeouts.get(name, args.timeout),
                                       args.coverage,
                                       args.seed or seeds.get(name, 0))
                except Exception as error:
                    outcome = ("FAIL", 0.0, repr(error))
                with lock:
                    results[name] = outcome

    threads = [threading.Thread(target=worker) for _ in range(args.jobs)]
    for thread in threads:
        thread.start()
    for thread in threads:
        thread.join()

    failures = 0
    rows = []
    for name in names:
        status, elapsed, reason = results[name]
        if name in known:
            if status == "PASS":
                status, reason = "PASS", "known issue passes now: " + known[name]
            else:
                status, reason = "KNOWN-FAIL", status + ": " + known[name]
        elif status != "PASS":
            failures += 1
        rows.append((name, status, elapsed, reason))

    with open(os.path.join(args.build_dir, "results.tsv"), "w") as table:
        for name, status, elapsed, reason in rows:
            table.write("%s\t%s\t%.1f\t%s\n" % (name, results[name][0],
                                                elapsed, reason))

    width = max(len(name) for name in names)
    print("\n%-*s  %-11s %8s  %s" % (width, "test", "result", "time", "note"))
    for name, status, elapsed, reason in rows:
        print("%-*s  %-11s %7.1fs  %s" % (width, name, status, elapsed, reason))
    print("\n%d run, %d failed, %d known issue(s), wall time %.1f s"
          % (len(rows), failures, sum(row[0] in known for row in rows),
             time.time() - start))
    sys.exit(1 if failures else 0)


if __name__ == "__main__":
    main()
