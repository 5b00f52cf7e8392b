#!/usr/bin/env python3
"""Run the mutants of the table against their unit tests, one step at a time"""

import argparse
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
    note = mutate_lines(lines, row)
    if note is not None:
        path.write_text("".join(lines))
    return note


def mutate_lines(lines, row):
    """Replace the old text of a row in a list of lines. Return a note, or None."""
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

    # The guard only catches a hang, and the cycle watchdog of the testbench
    # decides every normal run, so a run stopped by the guard is no kill
    if "run exited with 124" in reason:
        return "not judged", f"hang guard, no end within {time_limit} s", seconds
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


def write_outcome(path, outcome, seconds, evidence):
    path.parent.mkdir(parents=True, exist_ok=True)
    path.write_text("\t".join([outcome, str(seconds), evidence]) + "\n")


def read_outcome(path):
    """Return (outcome, seconds, evidence), or None when the run left no outcome."""
    if not path.exists():
        return None
    fields = path.read_text().rstrip("\n").split("\t")
    if len(fields) != 3 or not fields[1].isdigit():
        return None
    return fields[0], int(fields[1]), fields[2]


def unit_inputs(root, test):
    """Digest of everything that the Verilator run of seed 1 of a unit test reads."""
    runner = subprocess.run(["dv/run_unit.sh", "--inputs", test], cwd=root, capture_output=True,
                            text=True, check=False)
    digest = runner.stdout.strip()
    if runner.returncode != 0 or not digest:
        sys.exit(f"mutants: cannot take the input digest of {test}: {runner.stderr.strip()}")
    return digest


def run_mutant(args, root, work):
    """Plant one fault in its own copy of the design and run its unit test."""
    rows = [row for row in read_table(Path(args.table)) if row["id"] == args.name]
    if not rows:
        sys.exit(f"mutants: {args.name} is not in {args.table}")
    row = rows[0]
    outcome_path = work / f"mutant.{row['id']}.outcome"
    outcome_path.unlink(missing_ok=True)
    folder = work / row["id"]
    make_copy(root, folder)
    note = apply_mutant(folder, row)
    if note is None:
        write_outcome(outcome_path, "line gone", 0, "the old text is not in the file")
        print(f"mutants: {row['id']} line gone", flush=True)
        return 0
    outcome, evidence, seconds = run_test(folder, row["test"], args.time_limit, args.build_jobs)
    if note:
        evidence = f"{note}; {evidence}" if evidence else note
    write_outcome(outcome_path, outcome, seconds, evidence)
    print(f"mutants: {row['id']} {outcome} in {seconds} s {evidence}", flush=True)
    return 0


def plant_for_proof(args, root):
    """Write the mutated file beside the original, its module renamed, for an equivalence proof."""
    rows = [row for row in read_table(Path(args.table)) if row["id"] == args.name]
    if not rows:
        sys.exit(f"mutants: {args.name} is not in {args.table}")
    row = rows[0]
    source = root / row["file"]
    lines = source.read_text().splitlines(keepends=True)
    note = mutate_lines(lines, row)
    if note is None:
        sys.exit(f"mutants: the old text of {row['id']} is not in {row['file']}")
    module = source.stem
    suffix = row["id"].lower()
    text, count = re.subn(rf"^module\s+{module}\b", f"module {module}_{suffix}", "".join(lines),
                          flags=re.MULTILINE)
    if count != 1:
        sys.exit(f"mutants: {row['file']} does not declare module {module} once")
    out = Path(args.out)
    out.mkdir(parents=True, exist_ok=True)
    target = out / f"{module}_{suffix}.sv"
    target.write_text(text)
    where = f", {note}" if note else ""
    print(f"mutants: {row['id']} planted in {target} as module {module}_{suffix}{where}", flush=True)
    return 0


def run_baseline(args, root, work):
    """Judge the unmutated test, from the result of make test when its inputs match."""
    outcome_path = work / f"base.{args.name}.outcome"
    outcome_path.unlink(missing_ok=True)
    if args.reuse:
        result = Path(args.reuse)
        stamp = Path(f"{args.reuse}.inputs")
        if result.exists() and stamp.exists():
            if stamp.read_text().strip() == unit_inputs(root, args.name):
                passed = result.read_text().strip() == "PASS"
                outcome = "survived" if passed else "FAIL"
                write_outcome(outcome_path, outcome, 0, f"result of make test ({result})")
                state = "passes" if passed else "FAILS"
                print(f"mutants: unmutated {args.name} {state} in make test, not run again",
                      flush=True)
                return 0
            print(f"mutants: {result} is from other inputs, running unmutated {args.name}",
                  flush=True)
    folder = work / f"base.{args.name}"
    make_copy(root, folder)
    outcome, evidence, seconds = run_test(folder, args.name, args.time_limit, args.build_jobs)
    write_outcome(outcome_path, outcome, seconds, evidence)
    state = "passes" if outcome == "survived" else f"FAILS ({outcome}: {evidence})"
    print(f"mutants: unmutated {args.name} {state} in {seconds} s", flush=True)
    return 0


def report(args, work):
    """Judge every mutant against its unmutated test and write the table."""
    table = read_table(Path(args.table))
    survivors = read_survivors(Path(args.survivors))
    rows = [row for row in table if not args.ids or row["id"] in args.ids]
    if not rows:
        sys.exit("mutants: no rows to report")
    unknown = set(survivors) - {row["id"] for row in table}
    if unknown:
        sys.exit(f"mutants: {args.survivors} names rows that are not in the table: "
                 f"{' '.join(sorted(unknown))}")

    # An unmutated test that left no outcome counts as failing
    baseline = {}
    for test in sorted({row["test"] for row in rows}):
        outcome = read_outcome(work / f"base.{test}.outcome")
        baseline[test] = outcome is not None and outcome[0] == "survived"
        if outcome is None:
            print(f"mutants: unmutated {test} left no outcome")

    # Judge each mutant against a passing unmutated test only
    outcomes = {}
    for row in rows:
        outcome = read_outcome(work / f"mutant.{row['id']}.outcome")
        if outcome is None:
            outcome = ("not judged", 0, "the run left no outcome")
        elif outcome[0] != "line gone" and not baseline[row["test"]]:
            outcome = ("not judged", outcome[1], f"unmutated {row['test']} fails")
        outcomes[row["id"]] = outcome

    # Write the results
    results = Path(args.results)
    with results.open("w") as out:
        out.write(RESULT_HEADER + "\n")
        out.write("\t".join(RESULT_COLUMNS) + "\n")
        for row in rows:
            outcome, seconds, evidence = outcomes[row["id"]]
            if outcome == "survived" and row["id"] in survivors:
                outcome = f"survived, {survivors[row['id']][0]}"
            out.write("\t".join([row["id"], row["file"], row["line"], row["class"], row["test"],
                                 outcome, str(seconds), evidence]) + "\n")

    # Summarize
    killed = [row["id"] for row in rows if outcomes[row["id"]][0] == "killed"]
    accepted = [row["id"] for row in rows
                if outcomes[row["id"]][0] == "survived" and row["id"] in survivors]
    failed = [row["id"] for row in rows if row["id"] not in killed + accepted]
    print(f"mutants: results in {results}")
    for name in accepted:
        status, reason = survivors[name]
        print(f"mutants: {name} survives, {status}: {reason}")
    for name in failed:
        outcome, _, evidence = outcomes[name]
        if outcome in ("does not build", "line gone"):
            print(f"mutants: {name} {outcome}, so its row leaves the table")
        else:
            print(f"mutants: {name} {outcome} {evidence}".rstrip())
    failing = [test for test, passed in baseline.items() if not passed]
    if failing:
        print(f"mutants: unmutated tests fail: {' '.join(failing)}")
    print(f"mutants: {len(rows)} mutants, {len(killed)} killed, {len(accepted)} accepted "
          f"survivors, {len(failed)} failed")
    return 0 if not failed and not failing else 1


def main():
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    parser.add_argument("--table", default="dv/mutants.tsv")
    parser.add_argument("--survivors", default="dv/mutants_survivors.tsv")
    parser.add_argument("--work", default="build/mutants")
    parser.add_argument("--build-jobs", type=int, default=2)
    parser.add_argument("--time-limit", type=int, default=3600,
                        help="wall-clock guard against a hang, in seconds")
    steps = parser.add_subparsers(dest="step", required=True)
    mutant = steps.add_parser("mutant", help="run one mutant")
    mutant.add_argument("name")
    base = steps.add_parser("baseline", help="judge one unmutated unit test")
    base.add_argument("name")
    base.add_argument("--reuse", help="result of the same test in make test")
    plant = steps.add_parser("plant", help="write one mutated file for an equivalence proof")
    plant.add_argument("name")
    plant.add_argument("--out", required=True, help="folder of the mutated file")
    summary = steps.add_parser("report", help="judge the outcomes and write the table")
    summary.add_argument("ids", nargs="*")
    summary.add_argument("--results", default="dv/mutants_results.tsv")
    args = parser.parse_args()

    root = Path.cwd()
    work = (root / args.work).resolve()
    if args.step == "mutant":
        return run_mutant(args, root, work)
    if args.step == "baseline":
        return run_baseline(args, root, work)
    if args.step == "plant":
        return plant_for_proof(args, root)
    return report(args, work)


if __name__ == "__main__":
    sys.exit(main())
