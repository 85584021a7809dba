#!/usr/bin/env python3
"""Line, branch and cover point coverage of the RTL under Verilator."""

import argparse
import filecmp
import math
import os
import re
import shlex
import shutil
import subprocess
import sys
import threading
import time
from concurrent.futures import ThreadPoolExecutor

ROOT = os.path.dirname(os.path.dirname(os.path.dirname(os.path.abspath(__file__))))
sys.path.insert(0, os.path.join(ROOT, "dv"))
import regress  # noqa: E402  (test list and file list handling)

SUMMARY = re.compile(r"^\s*(?:\w+:\s*)?(\d+) passed, (\d+) failed\b", re.M)
SIM_ERROR = re.compile(r"%Error\b")
ERROR_LIMIT = 1000000
GOAL_PERCENT = 90.0
COVER_FILE = "dv/tb/gx_coverage.svh"
LOCK = threading.Lock()
START = time.time()


def say(text):
    with LOCK:
        print(f"[{time.time() - START:6.0f} s] {text}", flush=True)


class StepFailure(Exception):
    pass


# Test selection

def load_left_out(path):
    """Tests left out of the coverage run: name, then the reason."""
    left_out = {}
    for row in regress.read_table(path):
        name, _, reason = row.partition(" ")
        if not reason.strip():
            raise StepFailure(f"{os.path.relpath(path, ROOT)}: {name} is left out without a reason")
        left_out[name] = reason.strip()
    return left_out


def select_tests(args):
    tests = regress.load_tests(os.path.join(ROOT, args.list))
    left_out = load_left_out(os.path.join(ROOT, args.left_out))
    known = regress.load_known(os.path.join(ROOT, args.known))
    names = {t["name"] for t in tests}
    for name in left_out:
        if name not in names:
            raise StepFailure(f"{args.left_out} names {name}, which {args.list} does not list")
    chosen = [t for t in tests if t["name"] not in left_out and t["build"] in args.builds]
    if args.only:
        chosen = [t for t in chosen if re.search(args.only, t["name"])]
    if not chosen:
        raise StepFailure("no test selected")
    return chosen, left_out, known


# Verilator builds, one per build, top and file lists

def model_key(test):
    return (test["build"], test["top"], tuple(test["lists"]))


def model_dir(build_dir, key):
    build, top, lists = key
    tag = "_".join(os.path.basename(item).split(".")[0].lstrip("@") for item in lists)
    return os.path.join(build_dir, build, "obj", f"{top}_{tag}")


def build_model(key, args):
    build, top, lists = key
    obj_dir = model_dir(args.build_dir, key)
    os.makedirs(obj_dir, exist_ok=True)
    log_path = obj_dir + ".log"
    command = [
        "verilator", "--binary", "--timing", "--coverage-line", "--coverage-user", "--assert",
        "-O2", "-CFLAGS", "-O2", "-Wno-fatal", "-Wno-lint", "-Wno-style",
        "--output-split-cfuncs", "2000",
        "--top-module", top, "-Mdir", obj_dir, "-o", "V" + top, "-j", str(args.build_jobs),
    ] + regress.expand_lists({"build": build, "lists": list(lists)})
    say(f"build {build} {top}: started")
    began = time.time()
    with open(log_path, "w") as log:
        log.write("# " + " ".join(shlex.quote(w) for w in command) + "\n")
        log.flush()
        result = subprocess.run(command, cwd=ROOT, stdout=log, stderr=subprocess.STDOUT)
    binary = os.path.join(obj_dir, "V" + top)
    if result.returncode != 0 or not os.path.exists(binary):
        raise StepFailure(f"build {build} {top} failed (exit {result.returncode}), "
                          f"log {os.path.relpath(log_path, ROOT)}")
    say(f"build {build} {top}: done in {time.time() - began:.0f} s")
    return binary


# Test runs, each writing its own coverage file

def run_test(test, binary, args, known):
    run_dir = os.path.join(args.build_dir, test["build"], "runs")
    os.makedirs(run_dir, exist_ok=True)
    log_path = os.path.join(run_dir, test["name"] + ".log")
    data_path = os.path.join(run_dir, test["name"] + ".dat")
    if os.path.exists(data_path):
        os.remove(data_path)
    # Let $error count without stopping, so that a failing test still reaches $finish and writes
    # its coverage file. Every %Error line is counted below instead.
    command = [binary, f"+verilator+seed+{test['seed']}", f"+verilator+error+limit+{ERROR_LIMIT}",
               f"+verilator+coverage+file+{data_path}"] + test["args"]
    began = time.time()
    try:
        result = subprocess.run(command, cwd=ROOT, capture_output=True, text=True,
                                timeout=args.timeout)
        output = result.stdout + result.stderr
        code = result.returncode
    except subprocess.TimeoutExpired as expired:
        output = expired.stdout.decode(errors="replace") if expired.stdout else ""
        output += f"\ncoverage: time limit of {args.timeout} s reached\n"
        code = -1
    with open(log_path, "w") as log:
        log.write("# " + " ".join(shlex.quote(w) for w in command) + "\n" + output)
    found = SUMMARY.findall(output)
    errors = len(SIM_ERROR.findall(output))
    if code != 0:
        why = f"exit code {code}"
    elif not found:
        why = "no summary line"
    elif int(found[-1][1]) > 0:
        why = f"{found[-1][0]} passed, {found[-1][1]} failed"
    elif int(found[-1][0]) == 0:
        why = "no check ran"
    elif errors:
        why = f"{errors} error messages from the simulation"
    elif not os.path.exists(data_path):
        why = "no coverage data written"
    else:
        why = ""
    verdict = "PASS" if not why else ("KNOWN" if test["name"] in known else "FAIL")
    say(f"{verdict:5} {test['name']:28} {time.time() - began:6.0f} s  {why or found[-1][0] + ' passed'}")
    return test, verdict, why, data_path if os.path.exists(data_path) else None, log_path


def build_and_run(args, tests, known):
    groups = {}
    for test in tests:
        groups.setdefault(model_key(test), []).append(test)

    # Build the largest models first so that their tests start early
    order = sorted(groups, key=lambda k: (k[1] != "tb", k))
    results = []
    failures = []
    with ThreadPoolExecutor(max_workers=args.jobs) as runners:
        run_futures = []

        def build_then_queue(key):
            try:
                binary = build_model(key, args)
            except StepFailure as failure:
                failures.append(str(failure))
                say(f"FAIL  {failure}")
                return
            for test in groups[key]:
                run_futures.append(runners.submit(run_test, test, binary, args, known))

        with ThreadPoolExecutor(max_workers=args.parallel_builds) as builders:
            list(builders.map(build_then_queue, order))
        while run_futures:
            results.append(run_futures.pop(0).result())
    return results, failures


# Coverage data

def parse_point(line):
    match = re.match(r"C '(.*)' (\d+)\s*$", line)
    if not match:
        return None
    fields = {}
    for item in match.group(1).split("\x01"):
        if item:
            key, _, value = item.partition("\x02")
            fields[key] = value
    return fields, int(match.group(2))


def expand_lines(spec, fallback):
    lines = set()
    for part in (spec or "").split(","):
        if "-" in part:
            low, high = part.split("-", 1)
            lines.update(range(int(low), int(high) + 1))
        elif part.strip():
            lines.add(int(part))
    return lines or {fallback}


def read_points(path):
    """Merge the points of every instance by source position."""
    points = {}
    with open(path, errors="replace") as handle:
        for number, line in enumerate(handle, 1):
            if line.startswith("#") or not line.strip():
                continue
            parsed = parse_point(line)
            if parsed is None:
                raise StepFailure(f"{path}:{number}: coverage line not understood")
            fields, count = parsed
            kind = fields.get("t", "")
            if kind == "covergroup":
                if not fields.get("f", "").endswith(COVER_FILE):
                    continue
                group = fields.get("page", "").split("/")[-1].replace("__vlAnonCG_", "")
                key = (kind, group, fields.get("h", "").split(".", 1)[-1])
            else:
                key = (kind, fields.get("f", ""), int(fields.get("l", "0")),
                       fields.get("n", ""), fields.get("o", ""), fields.get("S", ""))
            points[key] = points.get(key, 0) + count
    return points


def counted_file(path):
    return path.startswith("rtl/") and not path.startswith("rtl/ram/models/")


def load_exclusions(path):
    rows = []
    for row in regress.read_table(path):
        parts = [p.strip() for p in row.split("|")]
        if len(parts) != 3 or not all(parts):
            raise StepFailure(f"{os.path.relpath(path, ROOT)}: need file | text | reason: {row}")
        rows.append({"file": parts[0], "text": parts[1], "reason": parts[2], "lines": set()})
    return rows


def locate_exclusions(exclusions):
    """Map each exclusion's text to its lines: a function, a begin-end block or one line."""
    for row in exclusions:
        source = os.path.join(ROOT, row["file"])
        if not os.path.exists(source):
            raise StepFailure(f"exclusion names a missing file {row['file']}")
        with open(source) as handle:
            text = handle.read().split("\n")
        for index, line in enumerate(text):
            if row["text"] not in line:
                continue
            first = index + 1
            last = first
            if re.match(r"\s*function\b", line):
                for scan in range(index, len(text)):
                    if re.match(r"\s*endfunction\b", text[scan]):
                        last = scan + 1
                        break
            elif line.rstrip().endswith("begin"):
                depth = 0
                for scan in range(index, len(text)):
                    depth += len(re.findall(r"\bbegin\b", text[scan]))
                    depth -= len(re.findall(r"\bend\b", text[scan]))
                    if depth == 0:
                        last = scan + 1
                        break
            row["lines"].update(range(first, last + 1))
        if not row["lines"]:
            raise StepFailure(f"exclusion text not found in {row['file']}: {row['text']}")


def summarize(points, exclusions):
    files = {}
    groups = {}
    used = [False] * len(exclusions)

    def excluded_lines(path, line):
        lines = set()
        for index, row in enumerate(exclusions):
            if row["file"] == path and line in row["lines"]:
                used[index] = True
                lines |= row["lines"]
        return lines

    for key, count in points.items():
        kind = key[0]
        if kind == "covergroup":
            groups.setdefault(key[1], {})[key[2]] = count
            continue
        if kind not in ("line", "branch"):
            continue
        _, path, line, _, comment, spec = key
        if not counted_file(path):
            continue
        entry = files.setdefault(path, {"lines": {}, "branches": [], "excluded": set()})
        covered = expand_lines(spec, line)
        dropped = excluded_lines(path, line)
        if dropped:
            entry["excluded"] |= dropped
            continue
        for number in covered:
            entry["lines"][number] = max(entry["lines"].get(number, 0), count)
        if kind == "branch":
            entry["branches"].append((line, comment, count))

    # Drop excluded lines that an enclosing block also names
    for entry in files.values():
        for number in entry["excluded"]:
            entry["lines"].pop(number, None)
    stale = [exclusions[i] for i, u in enumerate(used) if not u]
    return files, groups, stale


def ranges(numbers):
    numbers = sorted(numbers)
    out = []
    for number in numbers:
        if out and number == out[-1][1] + 1:
            out[-1][1] = number
        else:
            out.append([number, number])
    return ",".join(str(a) if a == b else f"{a}-{b}" for a, b in out)


def snapshot_sources(args):
    """Copy the RTL as it was built, so that the report quotes the measured lines."""
    target = os.path.join(args.build_dir, "sources")
    if os.path.exists(target):
        shutil.rmtree(target)
    shutil.copytree(os.path.join(ROOT, "rtl"), os.path.join(target, "rtl"))
    return target


def changed_sources(snapshot):
    changed = []
    for folder, _, names in os.walk(os.path.join(snapshot, "rtl")):
        for name in names:
            copy = os.path.join(folder, name)
            live = os.path.join(ROOT, os.path.relpath(copy, snapshot))
            if not os.path.exists(live) or not filecmp.cmp(copy, live, shallow=False):
                changed.append(os.path.relpath(copy, snapshot))
    return sorted(changed)


def source_line(snapshot, path, number):
    try:
        with open(os.path.join(snapshot, path)) as handle:
            lines = handle.read().split("\n")
        return lines[number - 1].strip() if 0 < number <= len(lines) else ""
    except OSError:
        return ""


def percent(hit, total):
    """Rounded down, so that a missed point never shows as 100%."""
    return math.floor(1000.0 * hit / total) / 10.0 if total else 100.0


def report_build(build, files, groups, report_path, snapshot):
    lines_hit = lines_total = branches_hit = branches_total = 0
    text = [f"{build} build", f"{'file':32} {'lines':>17} {'branches':>17}  uncovered lines"]
    for path in sorted(files):
        entry = files[path]
        line_hit = sum(1 for c in entry["lines"].values() if c > 0)
        branch_hit = sum(1 for b in entry["branches"] if b[2] > 0)
        line_count = len(entry["lines"])
        branch_count = len(entry["branches"])
        missed = [n for n, c in entry["lines"].items() if c == 0]
        missed += [b[0] for b in entry["branches"] if b[2] == 0]
        text.append(f"{path:32} {line_hit:5}/{line_count:<5} {percent(line_hit, line_count):5.1f}%"
                    f" {branch_hit:5}/{branch_count:<5} {percent(branch_hit, branch_count):5.1f}%"
                    f"  {ranges(set(missed))}")
        lines_hit += line_hit
        lines_total += line_count
        branches_hit += branch_hit
        branches_total += branch_count
    units = {}
    for path, entry in files.items():
        unit = os.path.basename(path)[:-2].replace("gx_", "", 1).split("_")[0]
        sums = units.setdefault(unit, [0, 0, 0, 0])
        sums[0] += sum(1 for c in entry["lines"].values() if c > 0)
        sums[1] += len(entry["lines"])
        sums[2] += sum(1 for b in entry["branches"] if b[2] > 0)
        sums[3] += len(entry["branches"])
    for unit in sorted(units):
        a, b, c, d = units[unit]
        text.append(f"{'unit ' + unit:32} {a:5}/{b:<5} {percent(a, b):5.1f}% {c:5}/{d:<5} {percent(c, d):5.1f}%")
    text.append(f"{'total':32} {lines_hit:5}/{lines_total:<5} {percent(lines_hit, lines_total):5.1f}%"
                f" {branches_hit:5}/{branches_total:<5} {percent(branches_hit, branches_total):5.1f}%")
    text.append("")
    text.append("cover points")
    detail = ["", "uncovered lines and branches"]
    for path in sorted(files):
        entry = files[path]
        for number in sorted(n for n, c in entry["lines"].items() if c == 0):
            detail.append(f"  {path}:{number} line: {source_line(snapshot, path, number)}")
        for number, comment, count in sorted(entry["branches"]):
            if count == 0:
                detail.append(f"  {path}:{number} {comment}: {source_line(snapshot, path, number)}")
    for name in sorted(groups):
        bins = groups[name]
        holes = sorted(b for b, c in bins.items() if c == 0)
        text.append(f"  {name:14} {len(bins) - len(holes):3}/{len(bins):<3} bins hit"
                    + (f", holes: {' '.join(holes)}" if holes else ""))
    with open(report_path, "w") as handle:
        handle.write("\n".join(text + detail) + "\n")
    with LOCK:
        print("\n".join(text), flush=True)
    return (percent(lines_hit, lines_total) if lines_total else 0.0,
            percent(branches_hit, branches_total) if branches_total else 0.0,
            lines_total, branches_total)


def merge_build(build, data_files, args):
    out_dir = os.path.join(args.build_dir, build)
    merged = os.path.join(out_dir, "merged.dat")
    command = ["verilator_coverage", "--write", merged] + data_files
    result = subprocess.run(command, cwd=ROOT, capture_output=True, text=True)
    if result.returncode != 0 or not os.path.exists(merged):
        raise StepFailure(f"merge of the {build} build failed: {result.stderr.strip()}")
    annotated = os.path.join(out_dir, "annotated")
    result = subprocess.run(["verilator_coverage", "--annotate", annotated, "--annotate-min", "1",
                             merged], cwd=ROOT, capture_output=True, text=True)
    if result.returncode != 0:
        raise StepFailure(f"annotation of the {build} build failed: {result.stderr.strip()}")
    return merged


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--list", default="dv/tests.list")
    parser.add_argument("--left-out", default="dv/coverage/tests.list")
    parser.add_argument("--known", default="dv/known_failures.list")
    parser.add_argument("--exclusions", default="dv/coverage/exclusions.txt")
    parser.add_argument("--build-dir", default="build/coverage")
    parser.add_argument("--builds", default="large,small")
    parser.add_argument("--jobs", type=int, default=os.cpu_count() or 2,
                        help="test runs at a time")
    parser.add_argument("--parallel-builds", type=int, default=4)
    parser.add_argument("--build-jobs", type=int, default=4,
                        help="compiler processes per Verilator build")
    parser.add_argument("--timeout", type=int, default=1800)
    parser.add_argument("--only", default="", help="regular expression on test names")
    parser.add_argument("--merge-only", action="store_true",
                        help="report on the coverage files of an earlier run")
    args = parser.parse_args()
    args.builds = [b for b in args.builds.split(",") if b]
    args.build_dir = os.path.join(ROOT, args.build_dir)

    passed = failed = 0
    failures = []
    snapshot = None
    try:
        tests, left_out, known = select_tests(args)
        exclusions = load_exclusions(os.path.join(ROOT, args.exclusions))
        locate_exclusions(exclusions)
        for name, reason in sorted(left_out.items()):
            say(f"left out {name}: {reason}")
        say(f"{len(tests)} tests in the {', '.join(args.builds)} builds, {args.jobs} runs at a time")

        if args.merge_only:
            snapshot = os.path.join(args.build_dir, "sources")
            if not os.path.isdir(snapshot):
                raise StepFailure("no source copy of an earlier run")
            results = []
            for test in tests:
                data = os.path.join(args.build_dir, test["build"], "runs", test["name"] + ".dat")
                if not os.path.exists(data):
                    failures.append(f"no coverage file for {test['name']}")
                results.append((test, "PASS", "", data if os.path.exists(data) else None, ""))
        else:
            snapshot = snapshot_sources(args)
            results, build_failures = build_and_run(args, tests, known)
            failures += build_failures
        for test, verdict, why, data, log_path in results:
            if verdict == "FAIL":
                failures.append(f"{test['name']} failed ({why}), log {os.path.relpath(log_path, ROOT)}")
            elif verdict == "KNOWN":
                counted = "its coverage counted" if data else "no coverage file"
                say(f"known issue {test['name']} ({why}, {counted}): {known[test['name']]}")
            elif test["name"] in known and not args.merge_only:
                say(f"{test['name']} is listed as a known issue but passed")

        for build in args.builds:
            data_files = [r[3] for r in results if r[0]["build"] == build and r[3]]
            if not data_files:
                failures.append(f"no coverage data for the {build} build")
                continue
            say(f"merge {len(data_files)} coverage files of the {build} build")
            merged = merge_build(build, data_files, args)
            files, groups, stale = summarize(read_points(merged), exclusions)
            for row in stale:
                failures.append(f"exclusion matches no coverage point in the {build} build: "
                                f"{row['file']} {row['text']}")
            line_pct, branch_pct, line_total, branch_total = report_build(
                build, files, groups, os.path.join(args.build_dir, build, "report.txt"), snapshot)
            if line_total == 0 or branch_total == 0:
                failures.append(f"no RTL line or branch point in the {build} build")
            goals = [(f"{build} lines {line_pct:.1f}% of {line_total}", line_pct >= GOAL_PERCENT),
                     (f"{build} branches {branch_pct:.1f}% of {branch_total}",
                      branch_pct >= GOAL_PERCENT)]
            if not groups:
                failures.append(f"no cover point data in the {build} build")
            for name in sorted(groups):
                holes = sum(1 for c in groups[name].values() if c == 0)
                goals.append((f"{build} cover points {name}, {holes} holes", holes == 0))
            for text, met in goals:
                say(f"{'met ' if met else 'MISSED'} {text}")
                passed += met
                failed += not met
    except StepFailure as failure:
        failures.append(str(failure))
    except (OSError, ValueError, subprocess.SubprocessError) as error:
        failures.append(f"coverage step could not run: {error}")

    if snapshot:
        for path in changed_sources(snapshot):
            print(f"coverage: warning, {path} changed during the run, so its figures may be stale")
    for text in failures:
        print(f"coverage: {text}", flush=True)
    failed += len(failures)
    print(f"coverage: wall time {time.time() - START:.0f} s")
    print(f"{passed} passed, {failed} failed")
    sys.exit(1 if failed else 0)


if __name__ == "__main__":
    main()
