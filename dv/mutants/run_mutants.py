#!/usr/bin/env python3
"""Planted-fault run"""

import argparse
import os
import re
import shutil
import signal
import subprocess
import sys
import threading
import time
from concurrent.futures import ThreadPoolExecutor, as_completed

HERE = os.path.dirname(os.path.abspath(__file__))
ROOT = os.path.dirname(os.path.dirname(HERE))
sys.path.insert(0, HERE)
sys.path.insert(0, os.path.dirname(HERE))
import draw_mutants as table  # noqa: E402
import regress  # noqa: E402

MAX_WAIVERS = 2
SCALE = 20
FLOOR_SECONDS = 300
PROOF_DEPTH = 5
BUILDS = ("GX_BUILD_LARGE", "GX_BUILD_SMALL")
PASSED = ("killed",)
NEITHER = ("waived", "equivalent") + table.RETIRED
LOCK = threading.Lock()


def say(text):
    with LOCK:
        print(text, flush=True)


def read_rows(path, fields, what):
    """Tab-separated lines of a side list, each with an id of the table and a reason."""
    rows = []
    if not os.path.exists(path):
        sys.exit(f"mutants: {what} {os.path.relpath(path)} is missing")
    with open(path) as handle:
        for number, line in enumerate(handle, start=1):
            if line.strip() and not line.startswith("#"):
                parts = line.rstrip("\n").split("\t")
                if len(parts) != fields or not parts[-1].strip():
                    sys.exit(f"mutants: {os.path.relpath(path)}:{number}: expected {fields} "
                             f"tab-separated fields ending in a reason")
                rows.append(parts)
    return rows


# Copies

def make_copy(path):
    """A tree with its own rtl/ and every other top-level entry linked to the repository."""
    shutil.rmtree(path, ignore_errors=True)
    os.makedirs(path)
    shutil.copytree(os.path.join(ROOT, "rtl"), os.path.join(path, "rtl"))
    for name in os.listdir(ROOT):
        if name not in ("rtl", "build", ".git"):
            os.symlink(os.path.join(ROOT, name), os.path.join(path, name))


def apply_fault(copy, row):
    path = os.path.join(copy, row["file"])
    with open(path) as handle:
        lines = handle.read().split("\n")
    lines[int(row["line"]) - 1] = row["new"]
    with open(path, "w") as handle:
        handle.write("\n".join(lines))


def build_error(copy, test):
    """The first error of compiling the test's sources without running them, or ''."""
    command = ["slang", "--quiet", "--timescale", "1ns/1ps", "--top", test["top"]]
    result = subprocess.run(command + regress.expand_lists(test), cwd=copy, capture_output=True,
                            text=True)
    if result.returncode == 0:
        return ""
    errors = [line for line in (result.stdout + result.stderr).split("\n") if "error" in line]
    return errors[0].strip() if errors else f"exit code {result.returncode}"


def run_test(copy, test, limit, listed=None):
    os.makedirs(os.path.join(copy, "build"), exist_ok=True)
    _, verdict, why, elapsed, log = regress.run_one(
        test, os.environ["SIM_TEMPLATE"], copy, os.path.join(copy, "build"), limit, listed)
    return verdict, why, elapsed, os.path.relpath(log, ROOT)


# Equivalence proof

def prove(copy, row, nets, limit, jobs):
    """Prove the mutated module equal to the original in both builds with eqy."""
    with open(os.path.join(ROOT, row["file"])) as handle:
        module = re.search(r"^\s*module\s+(\w+)", handle.read(), re.M).group(1)
    for define in BUILDS:
        job = []
        for side, tree in (("gold", ROOT), ("gate", copy)):
            others = [os.path.join(tree, "rtl", folder, name)
                      for folder in ("", "ram") for name in sorted(os.listdir(os.path.join(
                          tree, "rtl", folder))) if name.endswith(".v")
                      and os.path.join(folder, name) != os.path.relpath(row["file"], "rtl")]
            flags = f"-D{define} -I{os.path.join(tree, 'rtl', 'include')}"
            job += [f"[{side}]", f"read_verilog -lib {flags} " + " ".join(others),
                    f"read_verilog {flags} {os.path.join(tree, row['file'])}",
                    f"prep -top {module}", ""]
        if nets:
            job += [f"[match {module}]"] + [f"{side}-nomatch {net}" for side in ("gold", "gate")
                                            for net in nets] + [""]
        # Try Yosys' own solver on each partition first, because it proves most of them
        # at a third of the cost of a SymbiYosys run, and leave the rest to SymbiYosys
        job += ["[strategy sat]", "use sat", f"depth {PROOF_DEPTH}", ""]
        job += ["[strategy sby]", "use sby", f"depth {PROOF_DEPTH}", "engine smtbmc bitwuzla"]
        folder = os.path.join(copy, "proof_" + define.lower())
        os.makedirs(folder, exist_ok=True)
        with open(os.path.join(folder, "equivalence.eqy"), "w") as handle:
            handle.write("\n".join(job) + "\n")
        log = os.path.join(folder, "equivalence.log")
        with open(log, "w") as output:
            process = subprocess.Popen(["eqy", "--force", "--jobs", str(jobs), "equivalence.eqy"],
                                       cwd=folder, stdout=output, stderr=subprocess.STDOUT,
                                       start_new_session=True)
            try:
                code = process.wait(timeout=limit)
            except subprocess.TimeoutExpired:
                os.killpg(process.pid, signal.SIGKILL)
                process.wait()
                return False, f"{define} proof undecided after {limit} s, log {os.path.relpath(log)}"
        if code != 0:
            return False, f"{define} proof failed (exit code {code}), log {os.path.relpath(log)}"
    return True, f"proved equal in both builds, nets left unmatched: {' '.join(nets) or 'none'}"


# One row

def run_row(row, test, limit, build_dir, nets, proof_limit, jobs, listed=None):
    copy = os.path.join(build_dir, row["id"])
    make_copy(copy)
    apply_fault(copy, row)
    error = build_error(copy, test)
    if error:
        return "does not build", 0.0, error

    # A known failure that excuses the fault leaves it a survivor
    verdict, why, elapsed, log = run_test(copy, test, limit, listed)
    if verdict == "FAIL":
        outcome = "timed out" if why.startswith("wall-clock") else "killed"
        return outcome, elapsed, f"{why}, log {log}"
    if nets is None:
        return "survived", elapsed, why
    if shutil.which("eqy") is None:
        return "survived", elapsed, "eqy, which proves equivalence, is not on PATH"
    began = time.time()
    proved, detail = prove(copy, row, nets, proof_limit, jobs)
    return ("equivalent" if proved else "survived"), elapsed + time.time() - began, detail


def report(row, result):
    outcome, seconds, detail = result
    say(f"{outcome:14} {row['id']} {row['unit']:4} {row['class']:7} {row['operator']:16} "
        f"{row['test']:16} {seconds:7.1f} s  {detail}")


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--table", default=os.path.join(HERE, "mutants.tsv"))
    parser.add_argument("--units", default=os.path.join(HERE, "units.list"))
    parser.add_argument("--waivers", default=os.path.join(HERE, "waivers.tsv"))
    parser.add_argument("--equivalent", default=os.path.join(HERE, "equivalent.tsv"))
    parser.add_argument("--rule-table", default=os.path.join(HERE, "rule_faults.tsv"),
                        help="faults run with the known-failure list in force")
    parser.add_argument("--known", default=os.path.join(ROOT, "dv", "known_failures.list"))
    parser.add_argument("--build-dir", default=os.path.join(ROOT, "build", "mutants"))
    parser.add_argument("--jobs", type=int, default=os.cpu_count() or 2)
    parser.add_argument("--timeout", type=int, default=1200, help="seconds per test run, at most")
    parser.add_argument("--proof-timeout", type=int, default=1800, help="seconds per proof")
    parser.add_argument("--only", default="", help="regular expression on mutant ids")
    parser.add_argument("--record", action="store_true",
                        help="write every result into the result column of the table")
    args = parser.parse_args()

    if shutil.which("slang") is None:
        sys.exit("mutants: slang, which checks that a mutant builds, is not on PATH")
    if not os.environ.get("SIM_TEMPLATE"):
        sys.exit("mutants: no simulator command (SIM_TEMPLATE) given")
    header, rows = table.read_table(args.table)
    if not rows:
        sys.exit(f"mutants: {os.path.relpath(args.table)} has no rows, draw them first")
    ids = {r["id"] for r in rows}
    units = table.read_units(args.units)
    waivers = {i: reason for i, reason in read_rows(args.waivers, 2, "waiver list")}
    proofs = {i: ([] if nets.strip() == "-" else nets.split())
              for i, nets, _ in read_rows(args.equivalent, 3, "equivalence list")}
    retired = {r["id"] for r in rows if r["result"] in table.RETIRED}
    for mutant in list(waivers) + list(proofs):
        if mutant not in ids:
            sys.exit(f"mutants: {mutant} is waived or listed for a proof but is not in the table")
        if mutant in retired:
            say(f"mutants: {mutant} is retired, so its waiver or proof line can go")
    if len(set(waivers) - retired) > MAX_WAIVERS:
        sys.exit(f"mutants: {len(set(waivers) - retired)} waivers of live rows, "
                 f"at most {MAX_WAIVERS} are allowed")
    tests = {t["name"]: t for t in regress.load_tests(os.path.join(ROOT, "dv", "tests.list"))}
    known = regress.load_known(args.known)
    rule_header, rule_rows = table.read_table(args.rule_table)
    if not rule_rows:
        sys.exit(f"mutants: {os.path.relpath(args.rule_table)} is missing or has no rows")
    if ids & {r["id"] for r in rule_rows}:
        sys.exit(f"mutants: {os.path.relpath(args.rule_table)} reuses ids of the drawn table")
    build_dir = os.path.abspath(args.build_dir)
    os.makedirs(build_dir, exist_ok=True)

    # Pick the rows to run
    selected = [r for r in rows if re.search(args.only, r["id"])]
    for row in selected:
        if row["unit"] not in units:
            say(f"not enabled    {row['id']} {row['unit']} is not in the unit list")
        elif row["result"] in table.RETIRED:
            say(f"retired        {row['id']} {row['file']}:{row['line']}  {row['result']}")
    active = [r for r in selected if r["unit"] in units and r["result"] not in table.RETIRED]
    say(f"mutants: {len(rows)} rows, {len(active)} to run, {args.jobs} at a time")
    results = {r["id"]: ("cannot run", 0.0, f"test {r['test']} is not in dv/tests.list")
               for r in active if r["test"] not in tests}

    # Rule faults run against a listed test, so that only the known-failure rule can save them
    # A rule row whose line is gone stays in its table as retired, and a later row replaces it
    rules = [r for r in rule_rows if re.search(args.only, r["id"]) and r["result"] not in table.RETIRED]
    if not any(r["result"] not in table.RETIRED for r in rule_rows):
        sys.exit(f"mutants: {os.path.relpath(args.rule_table)} has no live row")
    rule_ids = {r["id"] for r in rules}
    for row in rules:
        if row["test"] not in tests or row["test"] not in known:
            results[row["id"]] = ("cannot run", 0.0, f"test {row['test']} is not in dv/tests.list "
                                  f"and dv/known_failures.list both")
    say(f"mutants: {len(rules)} rule faults against listed tests")

    # Check and run every named test once without a fault
    def baseline(name, listed):
        copy = os.path.join(build_dir, ("rule_base_" if listed is not None else "base_") + name)
        make_copy(copy)
        error = build_error(copy, tests[name])
        if error:
            return name, listed, f"does not compile without a fault: {error}", 0.0, ""
        verdict, why, elapsed, log = run_test(copy, tests[name], args.timeout, listed)
        if verdict == "FAIL":
            return name, listed, f"fails without a fault ({why}), log {log}", elapsed, ""
        return name, listed, "", elapsed, "passed" if verdict == "PASS" else f"known failure, {why}"

    base, rule_base = {}, {}
    with ThreadPoolExecutor(max_workers=args.jobs) as pool:
        names = sorted({r["test"] for r in active if r["id"] not in results})
        rule_names = sorted({r["test"] for r in rules if r["id"] not in results})
        futures = [pool.submit(baseline, n, None) for n in names]
        futures += [pool.submit(baseline, n, known[n]["kinds"]) for n in rule_names]
        for future in as_completed(futures):
            name, listed, problem, elapsed, outcome = future.result()
            limit = min(args.timeout, max(FLOOR_SECONDS, int(SCALE * elapsed)))
            (rule_base if listed is not None else base)[name] = (problem, limit)
            say(f"baseline       {name:24} {elapsed:7.1f} s  {problem or outcome}"
                f"{', with its known-failure line' if listed is not None else ''}")

    # Run the mutants
    def job(row):
        if table.current_text(ROOT, row) != row["old"]:
            return row, ("line gone", 0.0, f"{row['file']}:{row['line']} no longer holds the old text")
        problem, limit = base[row["test"]]
        if problem:
            return row, ("cannot run", 0.0, f"test {row['test']} {problem}")
        try:
            result = run_row(row, tests[row["test"]], limit, build_dir, proofs.get(row["id"]),
                             args.proof_timeout, args.jobs)
        except (OSError, subprocess.SubprocessError) as error:
            result = ("cannot run", 0.0, f"runner error: {error}")
        if result[0] == "survived" and row["id"] in waivers:
            result = ("waived", result[1], waivers[row["id"]])
        return row, result

    def rule_job(row):
        if table.current_text(ROOT, row) != row["old"]:
            return row, ("line gone", 0.0, f"{row['file']}:{row['line']} no longer holds the old "
                         f"text, so the rule fault must be written again")
        problem, limit = rule_base[row["test"]]
        if problem:
            return row, ("cannot run", 0.0, f"test {row['test']} {problem}")
        try:
            result = run_row(row, tests[row["test"]], limit, build_dir, None, args.proof_timeout,
                             args.jobs, known[row["test"]]["kinds"])
        except (OSError, subprocess.SubprocessError) as error:
            result = ("cannot run", 0.0, f"runner error: {error}")
        return row, result

    with ThreadPoolExecutor(max_workers=args.jobs) as pool:
        # Start the rows with a proof first, because the proof is the longest part
        order = sorted(active, key=lambda r: r["id"] not in proofs)
        futures = [pool.submit(job, r) for r in order if r["id"] not in results]
        futures += [pool.submit(rule_job, r) for r in rules if r["id"] not in results]
        for future in as_completed(futures):
            row, result = future.result()
            results[row["id"]] = result
            report(row, result)

    # Mark retired rows in the table, and every result when asked
    for row in rows:
        outcome = results.get(row["id"], (row["result"],))[0]
        if outcome in table.RETIRED or (args.record and row["id"] in results):
            row["result"] = outcome
    table.write_table(args.table, header, rows)
    if args.record:
        for row in rules:
            row["result"] = results[row["id"]][0]
        table.write_table(args.rule_table, rule_header, rule_rows)
    done = [r for r in rows if r["id"] in results] + rules
    with open(os.path.join(build_dir, "results.tsv"), "w") as handle:
        handle.write("id\tunit\tclass\toperator\ttest\tresult\tseconds\tdetail\n")
        for row in done:
            outcome, seconds, detail = results[row["id"]]
            handle.write("\t".join([row["id"], row["unit"], row["class"], row["operator"],
                                    row["test"], outcome, f"{seconds:.1f}", detail]) + "\n")

    # Summarize
    say("mutants: results by id")
    for row in done:
        report(row, results[row["id"]])
    counts = {}
    for outcome, _, _ in results.values():
        counts[outcome] = counts.get(outcome, 0) + 1
    say("mutants: " + ", ".join(f"{n} {o}" for o, n in sorted(counts.items())))
    failures = [f"{r['id']} {results[r['id']][0]}: {results[r['id']][2]}" for r in done
                if results[r["id"]][0] not in PASSED + (() if r["id"] in rule_ids else NEITHER)]
    for mutant, reason in sorted(waivers.items()):
        if mutant in results and results[mutant][0] != "waived":
            say(f"mutants: waiver of {mutant} is not used, the mutant is {results[mutant][0]}")
    live = [r for r in rows if r["result"] not in table.RETIRED]
    if len(live) < table.TOTAL:
        owed = sorted({r["unit"] for r in rows if r["result"] in table.RETIRED})
        failures.append(f"the table holds {len(live)} live rows of {table.TOTAL}, so draw "
                        f"replacements with make mutants-draw UNIT='{' '.join(owed)}'")
    for text in failures:
        say(f"mutants: {text}")
    say(f"mutants: tables {os.path.relpath(args.table)} and {os.path.relpath(args.rule_table)}, results "
        f"{os.path.relpath(os.path.join(build_dir, 'results.tsv'))}")
    print(f"{counts.get('killed', 0)} passed, {len(failures)} failed", flush=True)
    sys.exit(1 if failures else 0)


if __name__ == "__main__":
    main()
