#!/usr/bin/env python3
"""Regression runner for the unit and top-level tests."""

import argparse
import os
import re
import shlex
import signal
import subprocess
import sys
import threading
import time
from concurrent.futures import ThreadPoolExecutor, as_completed

ROOT = os.path.dirname(os.path.dirname(os.path.abspath(__file__)))
SUMMARY = re.compile(r"^\s*(?:\w+:\s*)?(\d+) passed, (\d+) failed\b", re.M)
LOG_HEAD_BYTES = 16 << 20
LOG_TAIL_BYTES = 64 << 10

# Lines of a missed customer target, and the testbench's own close when only targets were missed
MISS_KINDS = ("throughput", "latency", "progress", "gap")
MISS_ANY = re.compile(r"^MISS\b.*$|^misses\b.*$", re.M)
MISS_LINE = re.compile(r"^MISS (\w+): \S")
MISS_TOTALS = re.compile(r"^misses:((?: \w+ \d+)+| none)\s*$")
MISSES_ONLY = "misses only"
MISSES_ONLY_ERROR = "customer targets missed, no check failed"


def read_table(path):
    rows = []
    with open(path) as handle:
        for line in handle:
            line = line.split("#", 1)[0].strip()
            if line:
                rows.append(line)
    return rows


def load_tests(path):
    tests = []
    for row in read_table(path):
        fields = shlex.split(row)
        if len(fields) < 5:
            sys.exit(f"regress: bad test line: {row}")
        name, build, top, seed, lists = fields[:5]
        tests.append({
            "name": name,
            "build": build,
            "top": top,
            "seed": seed,
            "lists": lists.split(","),
            "args": fields[5:],
        })
    return tests


def load_reasons(path):
    """Lines of a test name and a reason."""
    reasons = {}
    for row in read_table(path):
        name, _, reason = row.partition(" ")
        reasons[name] = reason.strip()
    return reasons


def load_known(path):
    """The known-failure list: a test, the target kinds it may miss and the reason."""
    if not os.path.exists(path):
        sys.exit(f"regress: known-failure list {path} is missing")
    known = {}
    for row in read_table(path):
        fields = row.split(None, 2)
        kinds = fields[1].split(",") if len(fields) > 1 else []
        if len(fields) < 3 or not all(k in MISS_KINDS for k in kinds):
            sys.exit(f"regress: bad known-failure line, need test, kinds of {'/'.join(MISS_KINDS)} "
                     f"separated by commas, and a reason: {row}")
        if fields[0] in known:
            sys.exit(f"regress: {fields[0]} is listed twice in {path}")
        known[fields[0]] = {"kinds": set(kinds), "reason": fields[2]}
    return known


def sim_errors():
    """The simulator's error lines as a pattern, and the exit code it gives on $error."""
    pattern = os.environ.get("SIM_ERROR_LINE", "")
    code = os.environ.get("SIM_ERROR_EXIT", "")
    if not pattern or not code.isdigit():
        sys.exit("regress: no simulator error line (SIM_ERROR_LINE) or exit code on an error "
                 "(SIM_ERROR_EXIT) given")
    return pattern, int(code)


class LogScan:
    """What the known-failure rule reads in a test's output: the summary, the misses and the
    error lines. It is fed whole lines, so that a log cut to its head and tail is still read
    in full."""

    def __init__(self, error_pattern):
        self.error_line = re.compile(rf"^(?=.*?(?:{error_pattern})).*$", re.M)
        self.summary = None
        self.totals = None
        self.miss_kinds = set()
        self.unparsed = []
        self.misses_only = False
        self.own_errors = 0
        self.other_errors = 0
        self.first_error = ""

    def feed(self, text):
        found = SUMMARY.findall(text)
        self.summary = found[-1] if found else self.summary
        for line in MISS_ANY.findall(text):
            line = line.rstrip()
            match = MISS_LINE.match(line)
            totals = MISS_TOTALS.match(line)
            if match and match.group(1) in MISS_KINDS:
                self.miss_kinds.add(match.group(1))
            elif totals:
                words = totals.group(1).split()
                self.totals = {} if words == ["none"] else {
                    words[i]: int(words[i + 1]) for i in range(0, len(words), 2)}
                self.unparsed += [f"unknown kind in: {line}" for kind in self.totals
                                  if kind not in MISS_KINDS][:1]
            elif line == MISSES_ONLY:
                self.misses_only = True
            else:
                self.unparsed.append(line)
        for match in self.error_line.finditer(text):
            line = match.group(0)
            if MISSES_ONLY_ERROR in line:
                self.own_errors += 1
            else:
                self.other_errors += 1
                self.first_error = self.first_error or line.strip()[:200]


def classify(scan, code, listed, error_exit, need_totals=False):
    """PASS, KNOWN or FAIL and the reason. A listed test is KNOWN only when nothing failed and
    every miss is of a kind listed for it. listed is the set of kinds, or None."""
    misses = scan.totals or {}
    text = ", ".join(f"{kind} {count}" for kind, count in sorted(misses.items()))
    if code is None:
        return "FAIL", "wall-clock limit reached"
    if scan.summary is None:
        return "FAIL", f"no summary line, exit code {code}"
    passed, failed = (int(x) for x in scan.summary)
    if failed:
        return "FAIL", f"{passed} passed, {failed} failed" + (f", missed {text}" if text else "")
    if passed == 0:
        return "FAIL", "no check ran"
    if scan.unparsed:
        return "FAIL", f"miss line not understood: {scan.unparsed[0][:200]}"
    if scan.totals is None and (need_totals or scan.miss_kinds or scan.misses_only):
        return "FAIL", "no misses line"
    if not scan.miss_kinds <= set(misses):
        return "FAIL", f"MISS lines of {', '.join(sorted(scan.miss_kinds - set(misses)))} " \
                       f"left out of the misses line"
    if scan.other_errors:
        return "FAIL", f"{scan.other_errors} error line{'s' if scan.other_errors > 1 else ''} " \
                       f"besides the misses, the first: {scan.first_error}"
    if not misses:
        if code != 0 or scan.own_errors or scan.misses_only:
            return "FAIL", f"exit code {code} with no failure and no miss"
        return "PASS", f"{passed} passed"
    if not scan.misses_only or scan.own_errors != 1 or code != error_exit:
        return "FAIL", f"missed {text} without the close of misses only, exit code {code}"
    if listed is None:
        return "FAIL", f"missed {text}, not a listed known failure"
    unlisted = sorted(set(misses) - listed)
    if unlisted:
        return "FAIL", f"missed {text}, {', '.join(unlisted)} not listed for it"
    return "KNOWN", f"{passed} passed, missed {text}"


def expand_lists(test):
    words = []
    build = test["build"]
    for item in test["lists"]:
        if item == "@design":
            words += ["-f", f"rtl/gx_{build}.f", "-f", "rtl/ram/models.f"]
        elif item == "@checkers":
            words += ["-f", "dv/checkers/checkers.f"]
        elif item == "@build":
            words += ["-f", f"rtl/build_{build}.f"]
        else:
            words += ["-f", item]
    return words


def expand_args(test):
    words = []
    for arg in test["args"]:
        # A random start state of every flop and memory below the named module
        if arg.startswith("@random_state:"):
            template = os.environ.get("SIM_RANDOM_STATE", "")
            if not template:
                sys.exit("regress: no random start state option (SIM_RANDOM_STATE) given")
            words += shlex.split(template.format(seed=test["seed"], dut=arg.split(":", 1)[1]))
        else:
            words.append(arg)
    return words


def stop(process, expired):
    expired.set()
    try:
        os.killpg(process.pid, signal.SIGKILL)
    except ProcessLookupError:
        pass


def run_one(test, template, root, build_dir, timeout, listed=None, errors=None):
    """Run one test and classify it. listed holds the kinds of its known-failure line, if any."""
    error_pattern, error_exit = errors or sim_errors()
    log_path = os.path.join(build_dir, f"{test['name']}.log")
    command = template.format(
        files=" ".join(shlex.quote(w) for w in expand_lists(test)),
        top=test["top"],
        seed=test["seed"],
        args=" ".join(shlex.quote(a) for a in expand_args(test)),
    )
    start = time.time()
    # Run in a session of its own so that a time-out ends the whole process group
    process = subprocess.Popen(command, shell=True, cwd=root, stdout=subprocess.PIPE,
                               stderr=subprocess.STDOUT, start_new_session=True)
    expired = threading.Event()
    timer = threading.Timer(timeout, stop, (process, expired))
    timer.start()

    # Keep the head and the tail of a long log, because a failing check can print millions of
    # lines, and read the output in large blocks of whole lines
    scan = LogScan(error_pattern)
    tail = pending = b""
    written = dropped = 0
    with open(log_path, "wb") as handle:
        handle.write(f"# {command}\n".encode())
        while True:
            block = process.stdout.read1(1 << 20)
            text = pending + block
            cut = len(text) if not block else text.rfind(b"\n") + 1
            lines, pending = text[:cut], text[cut:]
            scan.feed(lines.decode(errors="replace"))
            if written < LOG_HEAD_BYTES:
                handle.write(lines)
                written += len(lines)
            else:
                dropped += len(lines)
                tail = (tail + lines)[-LOG_TAIL_BYTES:]
            if not block:
                break
        code = process.wait()
        timer.cancel()
        if dropped:
            tail = tail[tail.find(b"\n") + 1:] if len(tail) == LOG_TAIL_BYTES else tail
            handle.write(f"regress: {dropped - len(tail)} bytes left out of this log\n".encode())
            handle.write(tail)
        if expired.is_set():
            code = None
            handle.write(f"regress: wall-clock limit of {timeout} s reached\n".encode())
    elapsed = time.time() - start
    verdict, why = classify(scan, code, listed, error_exit, need_totals=test["top"] == "tb")
    if code is None:
        why = f"wall-clock limit of {timeout} s reached"
    return test["name"], verdict, why, elapsed, log_path


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--list", default="dv/tests.list")
    parser.add_argument("--known", default="dv/known_failures.list")
    parser.add_argument("--template", default=os.environ.get("SIM_TEMPLATE", ""))
    parser.add_argument("--build-dir", default="build/regress")
    parser.add_argument("--jobs", type=int, default=os.cpu_count() or 2)
    parser.add_argument("--timeout", type=int, default=1200)
    parser.add_argument("--only", default="", help="regular expression on test names")
    parser.add_argument("--first", default="", help="regular expression on the names of tests "
                        "to start first, the longest ones")
    parser.add_argument("--root", default=ROOT, help="tree to run the tests in")
    args = parser.parse_args()

    if not args.template:
        sys.exit("regress: no simulator command (SIM_TEMPLATE) given")
    root = os.path.abspath(args.root)
    tests = load_tests(os.path.join(root, args.list))
    known = load_known(os.path.join(root, args.known))
    errors = sim_errors()
    stale = sorted(set(known) - {t["name"] for t in tests})
    if stale:
        sys.exit(f"regress: {args.known} names tests that are not in {args.list}: {' '.join(stale)}")
    if args.only:
        tests = [t for t in tests if re.search(args.only, t["name"])]
    if not tests:
        sys.exit("regress: no test selected")
    if args.first:
        tests.sort(key=lambda t: not re.search(args.first, t["name"]))
    build_dir = os.path.join(root, args.build_dir)
    os.makedirs(build_dir, exist_ok=True)

    print(f"regress: {len(tests)} tests, {args.jobs} at a time", flush=True)
    results = []
    with ThreadPoolExecutor(max_workers=args.jobs) as pool:
        futures = [pool.submit(run_one, t, args.template, root, build_dir, args.timeout,
                               known[t["name"]]["kinds"] if t["name"] in known else None, errors)
                   for t in tests]
        for future in as_completed(futures):
            name, verdict, why, elapsed, log_path = future.result()
            print(f"{verdict:5} {name:32} {elapsed:7.1f} s  {why}", flush=True)
            results.append((name, verdict, why, log_path))

    passed = sum(1 for r in results if r[1] == "PASS")
    failed = [r for r in results if r[1] == "FAIL"]
    expected = [r for r in results if r[1] == "KNOWN"]
    for name, _, _, log_path in failed:
        print(f"regress: failed {name}, log {os.path.relpath(log_path, root)}")
    for name, _, _, _ in expected:
        print(f"regress: known issue {name} ({', '.join(sorted(known[name]['kinds']))}): "
              f"{known[name]['reason']}")
    for name in sorted(set(known) & {r[0] for r in results if r[1] == "PASS"}):
        print(f"regress: {name} is listed as a known issue but passed")
    print(f"regress: {len(expected)} known issues")
    print(f"{passed} passed, {len(failed)} failed")
    sys.exit(1 if failed else 0)


if __name__ == "__main__":
    main()
