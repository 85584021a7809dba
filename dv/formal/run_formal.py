#!/usr/bin/env python3
"""Run the formal proofs of dv/formal in parallel and summarize the results."""

import argparse
import glob
import json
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


def list_proofs():
    # Every task of every .sby file here is one proof, named <file>_<task>
    proofs = []
    for path in sorted(glob.glob(os.path.join(HERE, "*.sby"))):
        unit = os.path.splitext(os.path.basename(path))[0]
        sections = read_sections(path)
        for task in sections.get("tasks", []) or [""]:
            task = task.split()[0] if task else ""
            options = sections.get("options", [])
            proofs.append({
                "name": f"{unit}_{task}" if task else unit,
                "sby": os.path.basename(path),
                "task": task,
                "mode": task_option(options, task, "mode") or "?",
                "depth": task_option(options, task, "depth") or "20",
                "skip": task_option(options, task, "skip"),
                "engine": ", ".join(task_lines(sections.get("engines", []), task)) or "?",
            })
    return proofs


def load_known(path):
    # One proof name a line with its reason; these fail without failing the run
    known = {}
    if os.path.exists(path):
        with open(path) as handle:
            for line in handle:
                line = line.split("#", 1)[0].strip()
                if line:
                    name, _, reason = line.partition(" ")
                    known[name] = reason.strip()
    return known


def load_times(path):
    # One proof name a line with its measured run time in seconds
    times = {}
    if os.path.exists(path):
        with open(path) as handle:
            for number, line in enumerate(handle, 1):
                line = line.split("#", 1)[0].strip()
                if not line:
                    continue
                words = line.split()
                if len(words) != 2 or not re.fullmatch(r"\d+(\.\d*)?", words[1]):
                    raise ValueError(f"{os.path.basename(path)}:{number}: cannot read '{line}'")
                times[words[0]] = float(words[1])
    return times


def describe(proof):
    if proof["mode"] in ("bmc", "cover"):
        checked = f" from step {proof['skip']}" if proof["skip"] else ""
        return f"{proof['mode']} depth {proof['depth']}{checked}"
    if proof["mode"] == "prove":
        return "prove, unbounded"
    return proof["mode"]


def count_checks(work, mode):
    # Count the assertions (or covers) that reached the solver, from the model it was given
    kind = "cover" if mode == "cover" else "assert"
    count = 0
    for path in glob.glob(os.path.join(work, "model", "*.ywa")):
        with open(path) as handle:
            count = max(count, len(json.load(handle).get(kind + "s", [])))
    for path in glob.glob(os.path.join(work, "model", "*.smt2")):
        with open(path) as handle:
            count = max(count, sum(line.startswith(f"; yosys-smt2-{kind} ") for line in handle))
    return count


def run_one(proof, build_dir, timeout):
    report(f"formal: start {proof['name']} ({describe(proof)}, {proof['engine']})")
    work = os.path.join(build_dir, proof["name"])
    command = ["sby", "-f", proof["sby"], "-d", work] + ([proof["task"]] if proof["task"] else [])
    log_path = os.path.join(build_dir, proof["name"] + ".log")
    start = time.time()
    verdict = "ERROR"
    with open(log_path, "w") as log:
        child = subprocess.Popen(command, cwd=HERE, stdout=log, stderr=subprocess.STDOUT,
                                 start_new_session=True)
        try:
            child.wait(timeout=timeout)
        except subprocess.TimeoutExpired:
            # Stop the solver processes of this proof only
            os.killpg(child.pid, signal.SIGTERM)
            child.wait()
            verdict = "TIMEOUT"
    if verdict != "TIMEOUT" and os.path.exists(os.path.join(work, "status")):
        with open(os.path.join(work, "status")) as handle:
            match = VERDICT.match(handle.read().strip())
        if match:
            verdict = match.group(1)
    # A proof left with nothing to check passes vacuously, so it fails here
    if verdict == "PASS" and count_checks(work, proof["mode"]) == 0:
        verdict = "EMPTY"
    return verdict, time.time() - start, log_path


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("names", nargs="*", help="proofs to run by name (default: all)")
    parser.add_argument("--only", default="", help="regular expression on proof names")
    parser.add_argument("--jobs", type=int, default=os.cpu_count() or 1)
    parser.add_argument("--timeout", type=int, default=1800,
                        help="seconds per proof, or twice its measured time if that is longer")
    parser.add_argument("--build", default=os.path.join(ROOT, "build", "formal"))
    parser.add_argument("--list", action="store_true", help="list the proofs and stop")
    args = parser.parse_args()

    proofs = list_proofs()
    unknown = sorted(set(args.names) - {proof["name"] for proof in proofs})
    if unknown:
        print(f"formal: no proof named {', '.join(unknown)}")
        print("0 passed, 1 failed")
        return 1
    proofs = [proof for proof in proofs if (not args.names or proof["name"] in args.names)
              and re.search(args.only, proof["name"])]

    # Start the longest proofs first, so that the run ends about when its longest proof does.
    # A proof without a measured time goes first, because it may be long.
    try:
        times = load_times(os.path.join(HERE, "proof_times.list"))
    except ValueError as error:
        print(f"formal: {error}")
        print("0 passed, 1 failed")
        return 1
    proofs.sort(key=lambda proof: -times.get(proof["name"], float("inf")))

    if args.list:
        for proof in proofs:
            print(f"{proof['name']:<20} {describe(proof):<28} {proof['sby']}")
        return 0
    if not proofs:
        print("formal: no proof matched")
        print("0 passed, 1 failed")
        return 1

    build = os.path.abspath(args.build)
    os.makedirs(build, exist_ok=True)
    # Give a long proof twice its measured time, because a loaded machine stretches it
    limits = {proof["name"]: max(args.timeout, round(2 * times.get(proof["name"], 0)))
              for proof in proofs}
    print(f"formal: {len(proofs)} proof(s), {args.jobs} at a time, {args.timeout} s limit each "
          f"or twice the measured time, at most {max(limits.values())} s", flush=True)

    known = load_known(os.path.join(HERE, "known_failures.list"))
    passed = failed = known_seen = 0
    with ThreadPoolExecutor(max_workers=max(1, args.jobs)) as pool:
        futures = {pool.submit(run_one, proof, build, limits[proof["name"]]): proof
                   for proof in proofs}
        for future in as_completed(futures):
            proof = futures[future]
            try:
                verdict, seconds, log_path = future.result()
            except OSError as error:
                report(f"formal: {proof['name']} could not run: {error}")
                verdict, seconds, log_path = "ERROR", 0.0, os.path.join(build, proof["name"])
            # Count only a full pass, so an undecided, broken or stopped proof fails
            good = verdict == "PASS"
            listed = not good and proof["name"] in known
            passed += good
            failed += not good and not listed
            known_seen += listed
            line = f"{verdict:<8} {proof['name']:<20} {describe(proof):<28} {seconds:7.1f} s"
            if not good:
                line += f"  log {os.path.relpath(log_path, ROOT)}"
            if listed:
                line += f"  known issue: {known[proof['name']]}"
            if good and proof["name"] in known:
                line += "  (listed as a known issue, and passed)"
            report(line)

    print(f"formal: {known_seen} known issue(s)")
    print(f"{passed} passed, {failed} failed")
    return 0 if failed == 0 else 1


if __name__ == "__main__":
    sys.exit(main())
