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


def load_known(path):
    known = {}
    if os.path.exists(path):
        for row in read_table(path):
            name, _, reason = row.partition(" ")
            known[name] = reason.strip()
    return known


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


def run_one(test, template, root, build_dir, timeout):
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
    summary = None
    tail = pending = b""
    written = dropped = 0
    with open(log_path, "wb") as handle:
        handle.write(f"# {command}\n".encode())
        while True:
            block = process.stdout.read1(1 << 20)
            text = pending + block
            cut = len(text) if not block else text.rfind(b"\n") + 1
            lines, pending = text[:cut], text[cut:]
            found = SUMMARY.findall(lines.decode(errors="replace"))
            summary = found[-1] if found else summary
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
    if code is None:
        verdict, why = "FAIL", f"wall-clock limit of {timeout} s reached"
    elif code != 0:
        verdict, why = "FAIL", f"exit code {code}"
    elif summary is None:
        verdict, why = "FAIL", "no summary line"
    else:
        passed, failed = (int(x) for x in summary)
        if failed:
            verdict, why = "FAIL", f"{passed} passed, {failed} failed"
        elif passed == 0:
            verdict, why = "FAIL", "no check ran"
        else:
            verdict, why = "PASS", f"{passed} passed"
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
    if args.only:
        tests = [t for t in tests if re.search(args.only, t["name"])]
    if not tests:
        sys.exit("regress: no test selected")
    if args.first:
        tests.sort(key=lambda t: not re.search(args.first, t["name"]))
    known = load_known(os.path.join(root, args.known))
    build_dir = os.path.join(root, args.build_dir)
    os.makedirs(build_dir, exist_ok=True)

    print(f"regress: {len(tests)} tests, {args.jobs} at a time", flush=True)
    results = []
    with ThreadPoolExecutor(max_workers=args.jobs) as pool:
        futures = [pool.submit(run_one, t, args.template, root, build_dir, args.timeout) for t in tests]
        for future in as_completed(futures):
            name, verdict, why, elapsed, log_path = future.result()
            if verdict == "FAIL" and name in known:
                verdict = "KNOWN"
            print(f"{verdict:5} {name:32} {elapsed:7.1f} s  {why}", flush=True)
            results.append((name, verdict, why, log_path))

    passed = sum(1 for r in results if r[1] == "PASS")
    failed = [r for r in results if r[1] == "FAIL"]
    expected = [r for r in results if r[1] == "KNOWN"]
    for name, _, _, log_path in failed:
        print(f"regress: failed {name}, log {os.path.relpath(log_path, root)}")
    for name, _, _, _ in expected:
        print(f"regress: known issue {name}: {known[name]}")
    for name in sorted(set(known) & {r[0] for r in results if r[1] == "PASS"}):
        print(f"regress: {name} is listed as a known issue but passed")
    print(f"regress: {len(expected)} known issues")
    print(f"{passed} passed, {len(failed)} failed")
    sys.exit(1 if failed else 0)


if __name__ == "__main__":
    main()
