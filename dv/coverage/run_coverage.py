#!/usr/bin/env python3
"""Line, branch and cover point coverage under Verilator"""

import argparse
import math
import os
import re
import resource
import shlex
import shutil
import subprocess
import sys
import threading
import time
from concurrent.futures import ThreadPoolExecutor, as_completed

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


def say(text):
    with LOCK:
        print(f"[{time.time() - START:5.0f} s] {text}", flush=True)


class Failure(Exception):
    pass


def run_logged(command, log_path, timeout=None):
    with open(log_path, "w") as log:
        log.write("# " + " ".join(shlex.quote(w) for w in command) + "\n")
        log.flush()
        return subprocess.run(command, cwd=ROOT, stdout=log, stderr=subprocess.STDOUT,
                              timeout=timeout).returncode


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
    code = run_logged(command, obj_dir + ".log")
    binary = os.path.join(obj_dir, "V" + top)
    if code != 0 or not os.path.exists(binary):
        raise Failure(f"build {build} {top} failed (exit {code}), log "
                      f"{os.path.relpath(obj_dir, ROOT)}.log")
    say(f"build {build} {top}: done in {time.time() - began:.0f} s")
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
    began = time.time()
    try:
        code = run_logged(command, log_path, args.timeout)
    except subprocess.TimeoutExpired:
        code = None
    with open(log_path, errors="replace") as handle:
        output = handle.read()
    verdict, why = judge(test, output, code, known, args.timeout)
    if verdict != "FAIL" and not os.path.exists(data):
        verdict, why = "FAIL", "no coverage data written"
    say(f"{verdict:5} {test['name']:28} {time.time() - began:6.0f} s  {why}")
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
    """Build every model, the top-level ones first, and start each test once its model is built.

    The model of the first test is built alone with every compile job, because that test is
    the longest and its build and run set the length of the whole run.
    """
    groups = {}
    for test in tests:
        groups.setdefault((test["build"], test["top"], tuple(test["lists"])), []).append(test)
    failures = []
    runs = []
    with ThreadPoolExecutor(max_workers=args.jobs) as runners:
        def build_then_queue(key, jobs):
            try:
                binary = build_model(key, args, jobs)
            except (Failure, OSError) as error:
                failures.append(str(error))
                say(f"FAIL  {error}")
                return
            runs.extend(runners.submit(run_test, t, binary, args, known) for t in groups[key])

        order = sorted(groups, key=lambda k: (k[1] != TOP_BENCH, k))
        if args.first:
            lead = [k for k in order if any(re.search(args.first, t["name"]) for t in groups[k])]
            order = lead[:1] + [k for k in order if k not in lead[:1]]
            if lead:
                # Report the CPU time of this build, which runs alone in this process
                before = resource.getrusage(resource.RUSAGE_CHILDREN)
                build_then_queue(order.pop(0), args.jobs)
                after = resource.getrusage(resource.RUSAGE_CHILDREN)
                say(f"first build used {after.ru_utime - before.ru_utime:.0f} s of user CPU "
                    f"and {after.ru_stime - before.ru_stime:.0f} s of system CPU")
        with ThreadPoolExecutor(max_workers=args.parallel_builds) as builders:
            # Give the other top-level model as many compile jobs, because its tests wait for it
            list(builders.map(lambda key: build_then_queue(
                key, args.jobs if key[1] == TOP_BENCH else args.build_jobs), order))
        results = [future.result() for future in as_completed(runs)]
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
    parser.add_argument("--jobs", type=int, default=os.cpu_count() or 2, help="runs at a time")
    parser.add_argument("--parallel-builds", type=int, default=2)
    parser.add_argument("--build-jobs", type=int, default=0,
                        help="compiler processes of each Verilator build, by default half --jobs")
    parser.add_argument("--timeout", type=int, default=3600, help="seconds per test run")
    parser.add_argument("--only", default="", help="regular expression on test names")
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
        if args.first:
            tests.sort(key=lambda t: not re.search(args.first, t["name"]))
        exclusions = load_exclusions(os.path.join(ROOT, "dv", "coverage", "exclusions.txt"))
        say(f"{len(tests)} tests in the {', '.join(builds)} builds, {args.jobs} runs at a time")

        results, failures = build_and_run(tests, args, known)
        for test, verdict, why, data, log_path in results:
            if verdict == "FAIL":
                failures.append(f"{test['name']} failed ({why}), log {os.path.relpath(log_path, ROOT)}")
            elif verdict == "KNOWN":
                say(f"known issue {test['name']} ({why}), its coverage counted: "
                    f"{known[test['name']]['reason']}")
        ran = {r[0]["name"] for r in results}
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

    for text, met in goals:
        say(f"{'met   ' if met else 'MISSED'} {text}")
    for text in failures:
        say(f"coverage: {text}")
    passed = sum(1 for _, met in goals if met)
    print(f"{passed} passed, {len(goals) - passed + len(failures)} failed", flush=True)
    sys.exit(1 if failures or passed < len(goals) else 0)


if __name__ == "__main__":
    main()
