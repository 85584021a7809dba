#!/usr/bin/env python3
"""Line, branch and cover point coverage under Verilator"""

import argparse
import math
import os
import re
import shlex
import shutil
import signal
import subprocess
import sys
import threading
import time

ROOT = os.path.dirname(os.path.dirname(os.path.dirname(os.path.abspath(__file__))))
sys.path.insert(0, os.path.join(ROOT, "dv"))
import regress  # noqa: E402

GOAL_PERCENT = 90.0
ERROR_LIMIT = 1000000
COVER_FILE = "dv/tb/gx_coverage.svh"
TOP_BENCH = "tb"
# Verilator's error lines, and its exit code when the error limit lets $error run on to $finish
SIM_ERROR = r"%Error\b"
SIM_ERROR_EXIT = 0
POINT = re.compile(r"C '(.*)' (\d+)\s*$")
START = time.time()
LOCK = threading.Lock()
CPU_USED = {"builds": 0.0, "runs": 0.0}
RUNNING = set()
RUNNING_LOCK = threading.Lock()


def say(text):
    with LOCK:
        print(f"[{time.time() - START:5.0f} s] {text}", flush=True)


class Failure(Exception):
    pass


def run_logged(command, log_path, timeout=None):
    """Run a command into a log, and return its exit code (None past the timeout) and the CPU
    seconds that it and its children used."""
    with open(log_path, "w") as log:
        log.write("# " + " ".join(shlex.quote(w) for w in command) + "\n")
        log.flush()
        process = subprocess.Popen(command, cwd=ROOT, stdout=log, stderr=subprocess.STDOUT,
                                   start_new_session=True)
        with RUNNING_LOCK:
            RUNNING.add(process)
        expired = threading.Event()
        timer = threading.Timer(timeout, stop, (process, expired)) if timeout else None
        if timer:
            timer.start()
        _, status, usage = os.wait4(process.pid, 0)
        process.returncode = os.waitstatus_to_exitcode(status)
        with RUNNING_LOCK:
            RUNNING.discard(process)
        if timer:
            timer.cancel()
    cpu = usage.ru_utime + usage.ru_stime
    return (None if expired.is_set() else process.returncode), cpu


def stop(process, expired):
    expired.set()
    try:
        os.killpg(process.pid, signal.SIGKILL)
    except ProcessLookupError:
        pass


# Models and runs

def build_model(key, args, jobs):
    build, top, lists = key
    tag = "_".join(os.path.basename(item).split(".")[0].lstrip("@") for item in lists)
    obj_dir = os.path.join(args.build_dir, build, "obj", f"{top}_{tag}")
    os.makedirs(obj_dir, exist_ok=True)
    # Compile unit testbenches unoptimized, because their runs take seconds and an optimized
    # compile costs several times the CPU time. The top-level models optimize only the code
    # that runs every cycle, and leave the constructors and coverage tables at -O0.
    speed = "-O2" if top == TOP_BENCH else "-O0"
    command = ["verilator", "--binary", "--timing", "--coverage-line", "--coverage-user",
               "--assert", "-O2", "-MAKEFLAGS", f"OPT_FAST={speed}",
               "-MAKEFLAGS", f"OPT_GLOBAL={speed}", "-MAKEFLAGS", "OPT_SLOW=-O0",
               "-Wno-fatal", "-Wno-lint", "-Wno-style",
               "--output-split-cfuncs", "2000", "--top-module", top, "-Mdir", obj_dir,
               "-o", "V" + top, "-j", str(jobs)]
    command += regress.expand_lists({"build": build, "lists": list(lists)})
    say(f"build {build} {top}: started, {jobs} compile jobs")
    began = time.time()
    code, cpu = run_logged(command, obj_dir + ".log")
    binary = os.path.join(obj_dir, "V" + top)
    CPU_USED["builds"] += cpu
    if code != 0 or not os.path.exists(binary):
        raise Failure(f"build {build} {top} failed (exit {code}), log "
                      f"{os.path.relpath(obj_dir, ROOT)}.log")
    say(f"build {build} {top}: done in {time.time() - began:.0f} s, {cpu:.0f} s of CPU")
    return binary


def run_test(test, binary, args, known):
    """Run one test, keep its coverage file, and judge it as the regression runner does."""
    run_dir = os.path.join(args.build_dir, test["build"], "runs")
    os.makedirs(run_dir, exist_ok=True)
    log_path = os.path.join(run_dir, test["name"] + ".log")
    data = os.path.join(run_dir, test["name"] + ".dat")
    if os.path.exists(data):
        os.remove(data)

    # Let $error count on to $finish so that a failing test still writes its coverage file
    command = [binary, f"+verilator+seed+{test['seed']}", f"+verilator+error+limit+{ERROR_LIMIT}",
               f"+verilator+coverage+file+{data}"] + test["args"]
    say(f"start {test['name']}")
    began = time.time()
    code, cpu = run_logged(command, log_path, args.timeout)
    CPU_USED["runs"] += cpu
    with open(log_path, errors="replace") as handle:
        output = handle.read()
    verdict, why = judge(test, output, code, known, args.timeout)
    if verdict != "FAIL" and not os.path.exists(data):
        verdict, why = "FAIL", "no coverage data written"
    say(f"{verdict:5} {test['name']:28} {time.time() - began:6.0f} s {cpu:6.0f} s CPU  {why}")
    return test, verdict, why, data if os.path.exists(data) else None, log_path


def judge(test, output, code, known, timeout):
    """PASS, KNOWN or FAIL by the regression runner's known-failure rule, on Verilator's log."""
    scan = regress.LogScan(SIM_ERROR)
    scan.feed(output)
    listed = known[test["name"]]["kinds"] if test["name"] in known else None
    verdict, why = regress.classify(scan, code, listed, SIM_ERROR_EXIT,
                                    need_totals=test["top"] == TOP_BENCH)
    if code is None:
        why = f"wall-clock limit of {timeout} s reached"
    return verdict, why


def build_and_run(tests, args, known):
    """Build every model and run every test, args.jobs tasks at a time.

    Builds and runs share one queue, and a free worker takes the first task in it that may
    start. A run may start once its model is built. The queue holds, in this order: the
    top-level models, the runs named by --first in the order of its alternatives, the runs
    of the unit testbenches, their models, and the other top-level runs in list order.
    """
    groups = {}
    for test in tests:
        groups.setdefault((test["build"], test["top"], tuple(test["lists"])), []).append(test)
    alternatives = [a for a in args.first.split("|") if a] if args.first else []

    def lead(test):
        return next((n for n, a in enumerate(alternatives) if re.search(a, test["name"])), None)

    def leads(key):
        return any(lead(t) is not None for t in groups[key])

    # Put the models of the tests named by --first ahead of the other top-level models
    pending = []
    models = sorted(groups, key=lambda k: (k[1] != TOP_BENCH, not leads(k), k))
    for number, key in enumerate(models):
        pending.append({"rank": (0 if key[1] == TOP_BENCH else 3, number), "key": key, "test": None})
    for number, test in enumerate(tests):
        key = (test["build"], test["top"], tuple(test["lists"]))
        if key[1] != TOP_BENCH:
            order = (2, number)
        elif lead(test) is not None:
            order = (1, lead(test), number)
        else:
            order = (4, number)
        pending.append({"rank": order, "key": key, "test": test})
    pending.sort(key=lambda task: task["rank"])

    binaries, failed_models = {}, set()
    results, failures = [], []
    wake = threading.Condition()

    def next_task():
        """The first task that may start, or None when nothing is left."""
        with wake:
            while True:
                for task in pending:
                    key = task["key"]
                    if task["test"] is None or key in binaries or key in failed_models:
                        pending.remove(task)
                        return task
                if not pending:
                    return None
                wake.wait()

    def build(key):
        # Give the top-level models every compile job, because their tests wait for them
        jobs = args.jobs if key[1] == TOP_BENCH else args.build_jobs
        binary = None
        try:
            binary = build_model(key, args, jobs)
        except Exception as error:  # noqa: BLE001, a model that does not build fails its tests
            failures.append(str(error))
            say(f"FAIL  {error}")
        finally:
            with wake:
                if binary:
                    binaries[key] = binary
                else:
                    failed_models.add(key)
                wake.notify_all()

    def worker():
        while True:
            task = next_task()
            if task is None:
                return
            if task["test"] is None:
                build(task["key"])
            elif task["key"] in binaries:
                try:
                    results.append(run_test(task["test"], binaries[task["key"]], args, known))
                except Exception as error:  # noqa: BLE001, reported as a test that did not run
                    failures.append(f"{task['test']['name']}: {error}")

    threads = [threading.Thread(target=worker) for _ in range(args.jobs)]
    for thread in threads:
        thread.start()
    for thread in threads:
        thread.join()
    return results, failures


def earlier_results(tests, args):
    """The coverage files of an earlier run. A test without one fails, and the verdicts stay
    those that the earlier run printed."""
    results, failures = [], []
    for test in tests:
        run_dir = os.path.join(args.build_dir, test["build"], "runs")
        data = os.path.join(run_dir, test["name"] + ".dat")
        if os.path.exists(data):
            results.append((test, "EARLIER", "", data, os.path.join(run_dir, test["name"] + ".log")))
        else:
            failures.append(f"{test['name']} has no coverage file from an earlier run")
    say(f"report only: {len(results)} coverage files from an earlier run, {len(failures)} missing")
    return results, failures


# Coverage data

def read_points(path):
    """Counts of the merged file by source position, and of each cover bin."""
    points = {}
    with open(path, errors="replace") as handle:
        for number, line in enumerate(handle, 1):
            if line.startswith("#") or not line.strip():
                continue
            match = POINT.match(line)
            if not match:
                raise Failure(f"{path}:{number}: coverage line not understood")
            fields = dict(item.partition("\x02")[::2] for item in match.group(1).split("\x01") if item)
            kind = fields.get("t", "")
            if kind == "covergroup" and fields.get("f", "").endswith(COVER_FILE):
                group = fields.get("page", "").split("/")[-1].replace("__vlAnonCG_", "")
                key = (kind, group, fields.get("h", "").split(".", 1)[-1])
            elif kind in ("line", "branch"):
                key = (kind, fields.get("f", ""), int(fields.get("l", "0")), fields.get("n", ""),
                       fields.get("o", ""), fields.get("S", ""))
            else:
                continue
            points[key] = points.get(key, 0) + int(match.group(2))
    return points


def load_exclusions(path):
    """Exclusions as file, text and reason, each with the lines it spans in the RTL."""
    rows = []
    for row in regress.read_table(path):
        parts = [p.strip() for p in row.split("|")]
        if len(parts) != 3 or not all(parts):
            raise Failure(f"{os.path.relpath(path, ROOT)}: need file | text | reason: {row}")
        source = os.path.join(ROOT, parts[0])
        if not os.path.exists(source):
            raise Failure(f"exclusion names a missing file {parts[0]}")
        with open(source) as handle:
            text = handle.read().split("\n")
        lines = set()
        for index, line in enumerate(text):
            if parts[1] not in line:
                continue
            last = index
            if re.match(r"\s*function\b", line):
                last = next((i for i in range(index, len(text))
                             if re.match(r"\s*endfunction\b", text[i])), index)
            elif line.rstrip().endswith("begin"):
                depth = 0
                for scan in range(index, len(text)):
                    depth += len(re.findall(r"\bbegin\b", text[scan]))
                    depth -= len(re.findall(r"\bend\b", text[scan]))
                    if depth == 0:
                        last = scan
                        break
            lines.update(range(index + 1, last + 2))
        if not lines:
            raise Failure(f"exclusion text not found in {parts[0]}: {parts[1]}")
        rows.append({"file": parts[0], "text": parts[1], "lines": lines, "used": False})
    return rows


def measure(points, exclusions):
    """Lines and branches of each RTL file outside the exclusions, and the bins of each group."""
    files, groups = {}, {}
    for key, count in points.items():
        if key[0] == "covergroup":
            groups.setdefault(key[1], {})[key[2]] = count
            continue
        kind, path, line, _, comment, spec = key
        if not path.startswith("rtl/") or path.startswith("rtl/ram/models/"):
            continue
        entry = files.setdefault(path, {"lines": {}, "branches": [], "excluded": set()})
        hits = [row for row in exclusions if row["file"] == path and line in row["lines"]]
        for row in hits:
            row["used"] = True
            entry["excluded"] |= row["lines"]
        if hits:
            continue
        covered = set()
        for part in (spec or str(line)).split(","):
            low, _, high = part.partition("-")
            covered.update(range(int(low), int(high or low) + 1))
        for number in covered:
            entry["lines"][number] = max(entry["lines"].get(number, 0), count)
        if kind == "branch":
            entry["branches"].append((line, comment, count))
    for entry in files.values():
        for number in entry["excluded"]:
            entry["lines"].pop(number, None)
    return files, groups


def percent(hit, total):
    """Rounded down, so that a missed point never shows as 100%."""
    return math.floor(1000.0 * hit / total) / 10.0 if total else 0.0


def report(build, files, groups, path):
    """Print and write the figures of one build, and return its goals."""
    text = [f"{build} build", f"{'file':32} {'lines':>17} {'branches':>17}"]
    detail = ["", "uncovered lines and branches"]
    totals = [0, 0, 0, 0]
    for name in sorted(files):
        entry = files[name]
        if not entry["lines"] and not entry["branches"]:
            continue
        sums = [sum(1 for c in entry["lines"].values() if c), len(entry["lines"]),
                sum(1 for b in entry["branches"] if b[2]), len(entry["branches"])]
        totals = [a + b for a, b in zip(totals, sums)]
        text.append(f"{name:32} {sums[0]:5}/{sums[1]:<5} {percent(sums[0], sums[1]):5.1f}% "
                    f"{sums[2]:5}/{sums[3]:<5} {percent(sums[2], sums[3]):5.1f}%")
        with open(os.path.join(ROOT, name)) as handle:
            source = handle.read().split("\n")
        missed = [(n, "line") for n, c in entry["lines"].items() if not c]
        missed += [(n, comment) for n, comment, c in entry["branches"] if not c]
        detail += [f"  {name}:{n} {what}: {source[n - 1].strip() if n <= len(source) else ''}"
                   for n, what in sorted(missed)]
    lines_pct, branch_pct = percent(totals[0], totals[1]), percent(totals[2], totals[3])
    text.append(f"{'total':32} {totals[0]:5}/{totals[1]:<5} {lines_pct:5.1f}% "
                f"{totals[2]:5}/{totals[3]:<5} {branch_pct:5.1f}%")
    text += ["", "cover points"]
    goals = [(f"{build} lines {lines_pct:.1f}% of {totals[1]}", lines_pct >= GOAL_PERCENT),
             (f"{build} branches {branch_pct:.1f}% of {totals[3]}", branch_pct >= GOAL_PERCENT)]
    for name in sorted(groups):
        holes = sorted(b for b, c in groups[name].items() if not c)
        text.append(f"  {name:14} {len(groups[name]) - len(holes):3}/{len(groups[name]):<3} bins hit"
                    + (f", holes: {' '.join(holes)}" if holes else ""))
        goals.append((f"{build} cover points {name}, {len(holes)} holes", not holes))
    with open(path, "w") as handle:
        handle.write("\n".join(text + detail) + "\n")
    with LOCK:
        print("\n".join(text), flush=True)
    return goals


def merge(build, data_files, args):
    out_dir = os.path.join(args.build_dir, build)
    merged = os.path.join(out_dir, "merged.dat")
    for command in (["verilator_coverage", "--write", merged] + data_files,
                    ["verilator_coverage", "--annotate", os.path.join(out_dir, "annotated"),
                     "--annotate-min", "1", merged]):
        result = subprocess.run(command, cwd=ROOT, capture_output=True, text=True)
        if result.returncode != 0 or not os.path.exists(merged):
            raise Failure(f"{command[1]} of the {build} build failed: {result.stderr.strip()}")
    return merged


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--build-dir", default=os.path.join(ROOT, "build", "coverage"))
    parser.add_argument("--builds", default="large,small")
    parser.add_argument("--jobs", type=int, default=os.cpu_count() or 2,
                        help="builds and runs at a time")
    parser.add_argument("--build-jobs", type=int, default=0,
                        help="compiler processes of each unit testbench build, by default half "
                        "--jobs (a top-level build gets --jobs)")
    parser.add_argument("--timeout", type=int, default=3600, help="seconds per test run")
    parser.add_argument("--only", default="", help="regular expression on test names")
    parser.add_argument("--report-only", action="store_true",
                        help="merge and report the coverage files that an earlier run left in "
                        "the build folder, without building or running")
    parser.add_argument("--first", default="", help="regular expression on the names of tests "
                        "to start first, the longest ones")
    args = parser.parse_args()
    builds = [b for b in args.builds.split(",") if b]
    args.build_jobs = args.build_jobs or max(1, args.jobs // 2)

    # Share the compiled Verilator runtime between the models when ccache is there
    if shutil.which("ccache"):
        os.environ.setdefault("OBJCACHE", "ccache")
        os.environ.setdefault("CCACHE_DIR", os.path.join(args.build_dir, "ccache"))

    goals, failures = [], []
    try:
        # Take every test of the list except those left out with a reason
        tests = regress.load_tests(os.path.join(ROOT, "dv", "tests.list"))
        known = regress.load_known(os.path.join(ROOT, "dv", "known_failures.list"))
        left_out = regress.load_reasons(os.path.join(ROOT, "dv", "coverage", "tests.list"))
        for name, reason in sorted(left_out.items()):
            if name not in {t["name"] for t in tests} or not reason:
                raise Failure(f"dv/coverage/tests.list: {name} is not a listed test or has no reason")
            say(f"left out {name}: {reason}")
        tests = [t for t in tests if t["name"] not in left_out and t["build"] in builds
                 and re.search(args.only, t["name"])]
        if not tests:
            raise Failure("no test selected")
        exclusions = load_exclusions(os.path.join(ROOT, "dv", "coverage", "exclusions.txt"))
        say(f"{len(tests)} tests in the {', '.join(builds)} builds, {args.jobs} builds or runs "
            f"at a time")

        if args.report_only:
            results, failures = earlier_results(tests, args)
        else:
            results, failures = build_and_run(tests, args, known)
        for test, verdict, why, data, log_path in results:
            if verdict == "FAIL":
                failures.append(f"{test['name']} failed ({why}), log {os.path.relpath(log_path, ROOT)}")
            elif verdict == "KNOWN":
                say(f"known issue {test['name']} ({why}), its coverage counted: "
                    f"{known[test['name']]['reason']}")
        ran = {r[0]["name"] for r in results}
        if not args.report_only:
            failures += [f"{t['name']} did not run" for t in tests if t["name"] not in ran]

        # Merge each build and weigh it against the goals
        for build in builds:
            data_files = [r[3] for r in results if r[0]["build"] == build and r[3]]
            if not data_files:
                failures.append(f"no coverage data for the {build} build")
                continue
            say(f"merge {len(data_files)} coverage files of the {build} build")
            for row in exclusions:
                row["used"] = False
            files, groups = measure(read_points(merge(build, data_files, args)), exclusions)
            failures += [f"exclusion matches no coverage point in the {build} build: "
                         f"{row['file']} {row['text']}" for row in exclusions if not row["used"]]
            if not files or not groups:
                failures.append(f"no RTL line or no cover point in the {build} build")
            goals += report(build, files, groups, os.path.join(args.build_dir, build, "report.txt"))
    except (Failure, OSError, ValueError, subprocess.SubprocessError) as error:
        failures.append(str(error))

    if not args.report_only:
        say(f"builds took {CPU_USED['builds']:.0f} s and runs {CPU_USED['runs']:.0f} s of CPU, "
            f"{time.time() - START:.0f} s in all")
    for text, met in goals:
        say(f"{'met   ' if met else 'MISSED'} {text}")
    for text in failures:
        say(f"coverage: {text}")
    passed = sum(1 for _, met in goals if met)
    print(f"{passed} passed, {len(goals) - passed + len(failures)} failed", flush=True)
    sys.exit(1 if failures or passed < len(goals) else 0)


def stop_all(signum, frame):
    """End every build and run in flight, because each runs in a session of its own."""
    for process in list(RUNNING):
        try:
            os.killpg(process.pid, signal.SIGKILL)
        except ProcessLookupError:
            pass
    os._exit(128 + signum)


if __name__ == "__main__":
    signal.signal(signal.SIGTERM, stop_all)
    signal.signal(signal.SIGINT, stop_all)
    main()
