#!/usr/bin/env python3
"""Run every formal proof in dv/formal and summarize the results."""

import argparse
import configparser
import glob
import os
import re
import signal
import subprocess
import sys
import threading
import time
from concurrent.futures import ThreadPoolExecutor, as_completed

HERE = os.path.dirname(os.path.abspath(__file__))
ROOT = os.path.dirname(os.path.dirname(HERE))
VERDICT = re.compile(r"^(PASS|FAIL|UNKNOWN|ERROR|TIMEOUT)\b")
PRINT_LOCK = threading.Lock()


def report(line):
    with PRINT_LOCK:
        print(line, flush=True)


def read_sections(path):
    sections = {}
    current = None
    with open(path) as handle:
        for line in handle:
            line = line.rstrip("\n")
            match = re.match(r"^\[(\w+)\]\s*$", line)
            if match:
                current = match.group(1)
                sections[current] = []
            elif current is not None and line.strip():
                sections[current].append(line.strip())
    return sections


def task_lines(lines, task):
    # Keep the lines for every task, those for this task and those for every task but another
    kept = []
    for line in lines:
        prefix, colon, rest = line.partition(":")
        names = prefix.split()
        if colon and names and all(re.fullmatch(r"~?\w+", name) for name in names) \
                and rest.startswith(" "):
            if task in names or any(n.startswith("~") and n[1:] != task for n in names):
                kept.append(rest.strip())
        else:
            kept.append(line)
    return kept


def task_option(lines, task, key):
    value = None
    for line in task_lines(lines, task):
        words = line.split(None, 1)
        if words and words[0] == key:
            value = words[1] if len(words) > 1 else ""
    return value


def list_proofs(pattern):
    proofs = []
    for path in sorted(glob.glob(os.path.join(HERE, "*.sby"))):
        unit = os.path.splitext(os.path.basename(path))[0]
        sections = read_sections(path)
        tasks = sections.get("tasks", []) or [""]
        for task in tasks:
            task = task.split()[0] if task else ""
            name = f"{unit}_{task}" if task else unit
            if pattern and not re.search(pattern, name):
                continue
            options = sections.get("options", [])
            engines = sections.get("engines", [])
            proofs.append({
                "name": name,
                "sby": os.path.basename(path),
                "task": task,
                "mode": task_option(options, task, "mode") or "?",
                "depth": task_option(options, task, "depth") or "20",
                "engine": ", ".join(task_lines(engines, task)) or "?",
            })
    return proofs


def run_one(proof, build_dir, timeout):
    report(f"formal: start {proof['name']} ({describe(proof)}, {proof['engine']})")
    work = os.path.join(build_dir, proof["name"])
    command = ["sby", "-f", proof["sby"], "-d", work]
    if proof["task"]:
        command.append(proof["task"])
    log_path = os.path.join(build_dir, proof["name"] + ".log")
    start = time.time()
    with open(log_path, "w") as log:
        child = subprocess.Popen(command, cwd=HERE, stdout=log, stderr=subprocess.STDOUT,
                                 start_new_session=True)
        try:
            child.wait(timeout=timeout)
            verdict = None
        except subprocess.TimeoutExpired:
            # Stop the solver processes of this proof only
            os.killpg(child.pid, signal.SIGTERM)
            child.wait()
            verdict = "TIMEOUT"
    seconds = time.time() - start
    if verdict is None:
        verdict = "ERROR"
        status_path = os.path.join(work, "status")
        if os.path.exists(status_path):
            with open(status_path) as handle:
                match = VERDICT.match(handle.read().strip())
            if match:
                verdict = match.group(1)
    return verdict, seconds, log_path


def describe(proof):
    if proof["mode"] == "bmc":
        return f"bmc depth {proof['depth']}"
    if proof["mode"] == "cover":
        return f"cover depth {proof['depth']}"
    if proof["mode"] == "prove":
        return "prove, unbounded"
    return proof["mode"]


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--only", default="", help="regular expression on proof names")
    parser.add_argument("--jobs", type=int, default=4)
    parser.add_argument("--timeout", type=int, default=1800, help="seconds per proof")
    parser.add_argument("--build", default=os.path.join(ROOT, "build", "formal"))
    args = parser.parse_args()

    args.build = os.path.abspath(args.build)
    os.makedirs(args.build, exist_ok=True)
    proofs = list_proofs(args.only)
    if not proofs:
        print("formal: no proof matched")
        print("0 passed, 1 failed")
        return 1

    print(f"formal: {len(proofs)} proof(s), {args.jobs} at a time, {args.timeout} s limit each",
          flush=True)

    passed = 0
    failed = 0
    with ThreadPoolExecutor(max_workers=args.jobs) as pool:
        futures = {pool.submit(run_one, proof, args.build, args.timeout): proof
                   for proof in proofs}
        for future in as_completed(futures):
            proof = futures[future]
            try:
                verdict, seconds, log_path = future.result()
            except OSError as error:
                report(f"formal: {proof['name']} could not run: {error}")
                verdict, seconds, log_path = "ERROR", 0.0, os.path.join(args.build, proof["name"])
            # Count only a full pass; anything undecided or broken is a failure
            good = verdict == "PASS"
            passed += good
            failed += not good
            line = f"{verdict:<8} {proof['name']:<16} {describe(proof):<18} {seconds:7.1f} s"
            if not good:
                line += f"  log {os.path.relpath(log_path, ROOT)}"
            report(line)

    print(f"{passed} passed, {failed} failed")
    return 0 if failed == 0 else 1


if __name__ == "__main__":
    sys.exit(main())
