#!/usr/bin/env python3
"""Run every mutant of the table against its unit test"""

import argparse
import concurrent.futures
import os
import re
import shutil
import subprocess
import sys
import time
from pathlib import Path

COLUMNS = ["id", "file", "line", "class", "old", "new", "test"]
RESULT_COLUMNS = ["id", "file", "line", "class", "test", "outcome", "seconds", "evidence"]
RESULT_HEADER = ("# Outcome of each deliberate test bug of dv/mutants.tsv against its unit test. "
                 "killed is a failed check, assertion or cycle watchdog.")
MAX_WAIVERS = 2

REPORT = "- V e r i l a t i o n   R e p o r t"

# Lines of a failed run that show which check stopped it
EVIDENCE = re.compile(r"%Error|%Fatal|Assertion|[Ww]atchdog|mismatch|\berror\b|\bFAIL\b")


def read_table(path):
    rows = []
    for line in path.read_text().splitlines():
        if line.startswith("#") or not line.strip():
            continue
        fields = line.split("\t")
        if fields[0] == "id":
            continue
        if len(fields) != len(COLUMNS):
            sys.exit(f"mutants: {path}: {len(fields)} columns in row {fields[0]}")
        rows.append(dict(zip(COLUMNS, fields)))
    return rows


def read_survivors(path):
    """Return {id: (status, reason)} for the survivors that are proved equivalent or waived."""
    survivors = {}
    if path.exists():
        for line in path.read_text().splitlines():
            if line.startswith("#") or not line.strip():
                continue
            fields = line.split("\t")
            if fields[0] == "id":
                continue
            if len(fields) != 3 or fields[1] not in ("equivalent", "waived") or not fields[2]:
                sys.exit(f"mutants: {path}: {fields[0]} needs a status, equivalent or waived, "
                         "and a reason")
            survivors[fields[0]] = (fields[1], fields[2])
    waived = [name for name, (status, _) in survivors.items() if status == "waived"]
    if len(waived) > MAX_WAIVERS:
        sys.exit(f"mutants: {len(waived)} waivers, at most {MAX_WAIVERS} are allowed")
    return survivors


def make_copy(root, folder):
    if folder.exists():
        shutil.rmtree(folder)
    folder.mkdir(parents=True)
    for part in ("rtl", "dv"):
        shutil.copytree(root / part, folder / part)


def apply_mutant(folder, row):
    """Plant the fault in the copy. Return a note, or None when the line is gone."""
    path = folder / row["file"]
    if not path.exists():
        return None
    lines = path.read_text().splitlines(keepends=True)
    number = int(row["line"])

    # Find the old text, ignoring realignment, at its line or else nearest to it
    old = " ".join(row["old"].split())
    matches = [index for index, text in enumerate(lines) if " ".join(text.split()) == old]
    if not matches:
        return None
    index = min(matches, key=lambda match: abs(match - (number - 1)))
    note = "" if index == number - 1 else f"line moved to {index + 1}"
    text = lines[index]
    indent = text[:len(text) - len(text.lstrip())]
    lines[index] = indent + row["new"] + "\n"
    path.write_text("".join(lines))
    return note


def run_test(folder, test, time_limit, build_jobs):
    """Run one unit test in a copy. Return (outcome, evidence, seconds)."""
    result = folder / f"result.{test}"
    env = dict(os.environ, TEST_TIME_LIMIT=str(time_limit), BUILD_JOBS=str(build_jobs))
    start = time.monotonic()
    runner = subprocess.run(["dv/run_unit.sh", test, "verilator", result.name], cwd=folder,
                            env=env, stdout=subprocess.PIPE, stderr=subprocess.STDOUT, text=True,
                            check=False)
    seconds = round(time.monotonic() - start)
    log_path = folder / "build/units" / test / "verilator.log"
    log = log_path.read_text(errors="replace") if log_path.exists() else ""

    # Keep the log, drop the model
    shutil.rmtree(folder / "build/units" / test / "obj", ignore_errors=True)

    outcome = result.read_text().strip() if result.exists() else "FAIL"
    if outcome == "PASS":
        return "survived", "", seconds
    reason = runner.stdout.splitlines()[0] if runner.stdout else ""
    if "build failed" in reason:
        return "does not build", first_error(log), seconds
    if "run exited with 124" in reason:
        return "timeout", f"no end within {time_limit} s", seconds
    if "run exited" not in reason and "no PASS" not in reason:
        return "not judged", reason.strip()[:160], seconds
    evidence = first_evidence(log.split(REPORT, 1)[-1])
    if evidence:
        return "killed", evidence, seconds
    return "crashed", "failed with no check in the log", seconds


def first_error(log):
    for line in log.splitlines():
        if "%Error" in line:
            return line.strip()[:160]
    return "no model was built"


def first_evidence(log):
    for line in log.splitlines():
        if EVIDENCE.search(line) and not line.startswith("- "):
            return line.strip().replace("\t", " ")[:160]
    return ""


def main():
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    parser.add_argument("ids", nargs="*")
    parser.add_argument("--table", default="dv/mutants.tsv")
    parser.add_argument("--results", default="dv/mutants_results.tsv")
    parser.add_argument("--survivors", default="dv/mutants_survivors.tsv")
    parser.add_argument("--work", default="build/mutants")
    parser.add_argument("--jobs", type=int, default=max(1, (os.cpu_count() or 2) // 2))
    parser.add_argument("--build-jobs", type=int, default=2)
    parser.add_argument("--time-limit", type=int, default=900)
    args = parser.parse_args()

    root = Path.cwd()
    work = (root / args.work).resolve()
    rows = read_table(Path(args.table))
    survivors = read_survivors(Path(args.survivors))
    if args.ids:
        rows = [row for row in rows if row["id"] in args.ids]
    if not rows:
        sys.exit("mutants: no rows to run")
    unknown = set(survivors) - {row["id"] for row in read_table(Path(args.table))}
    if unknown:
        sys.exit(f"mutants: {args.survivors} names rows that are not in the table: "
                 f"{' '.join(sorted(unknown))}")
    tests = sorted({row["test"] for row in rows})
    print(f"mutants: {len(rows)} mutants against {len(tests)} unit tests, {args.jobs} at a time")

    # Copy the design once for the unmutated tests and once for each mutant
    base = work / "base"
    make_copy(root, base)
    notes = {}
    for row in rows:
        folder = work / row["id"]
        make_copy(root, folder)
        notes[row["id"]] = apply_mutant(folder, row)

    # Run the unmutated tests and the mutants in one pool
    baseline = {}
    outcomes = {}
    started = time.monotonic()
    with concurrent.futures.ThreadPoolExecutor(max_workers=args.jobs) as pool:
        futures = {}
        for test in tests:
            futures[pool.submit(run_test, base, test, args.time_limit, args.build_jobs)] = ("base",
                                                                                            test)
        for row in rows:
            if notes[row["id"]] is None:
                outcomes[row["id"]] = ("line gone", "the old text is not in the file", 0)
                print(f"mutants: {row['id']} line gone")
                continue
            futures[pool.submit(run_test, work / row["id"], row["test"], args.time_limit,
                                args.build_jobs)] = ("mutant", row["id"])
        for future in concurrent.futures.as_completed(futures):
            kind, name = futures[future]
            outcome, evidence, seconds = future.result()
            if kind == "base":
                baseline[name] = outcome == "survived"
                state = "passes" if baseline[name] else f"FAILS ({outcome}: {evidence})"
                print(f"mutants: unmutated {name} {state} in {seconds} s")
            else:
                outcomes[name] = (outcome, evidence, seconds)
                print(f"mutants: {name} {outcome} in {seconds} s {evidence}")

    # Judge each mutant against a passing unmutated test only
    for row in rows:
        if outcomes[row["id"]][0] != "line gone" and not baseline[row["test"]]:
            outcomes[row["id"]] = ("not judged", f"unmutated {row['test']} fails", 0)

    # Write the results
    results = Path(args.results)
    with results.open("w") as out:
        out.write(RESULT_HEADER + "\n")
        out.write("\t".join(RESULT_COLUMNS) + "\n")
        for row in rows:
            outcome, evidence, seconds = outcomes[row["id"]]
            note = notes[row["id"]]
            if note:
                evidence = f"{note}; {evidence}" if evidence else note
            if outcome == "survived" and row["id"] in survivors:
                outcome = f"survived, {survivors[row['id']][0]}"
            out.write("\t".join([row["id"], row["file"], row["line"], row["class"], row["test"],
                                 outcome, str(seconds), evidence]) + "\n")

    # Summarize
    killed = [row["id"] for row in rows if outcomes[row["id"]][0] == "killed"]
    accepted = [row["id"] for row in rows
                if outcomes[row["id"]][0] == "survived" and row["id"] in survivors]
    leave = [row["id"] for row in rows
             if outcomes[row["id"]][0] in ("does not build", "line gone")]
    failed = [row["id"] for row in rows if row["id"] not in killed + accepted]
    minutes = (time.monotonic() - started) / 60
    print(f"mutants: results in {results}, {minutes:.1f} minutes")
    for name in accepted:
        status, reason = survivors[name]
        print(f"mutants: {name} survives, {status}: {reason}")
    for name in leave:
        print(f"mutants: {name} {outcomes[name][0]}, so its row leaves the table")
    for name in failed:
        if name not in leave:
            print(f"mutants: {name} {outcomes[name][0]}")
    if not all(baseline.values()):
        print("mutants: some unmutated tests fail")
    print(f"{len(killed)} passed, {len(failed)} failed")
    return 0 if not failed and all(baseline.values()) else 1


if __name__ == "__main__":
    sys.exit(main())
