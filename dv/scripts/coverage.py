#!/usr/bin/env python3
# Coverage of the RTL

import argparse
import os
import re
import shlex
import subprocess
import sys
import time
from collections import defaultdict
from pathlib import Path

ROOT = Path(__file__).resolve().parents[2]
TOP_FILES = "rtl/ym_sim.f"
TEST_PLAN = Path("doc/verification.rst")

# Where the test runners leave the data of each Verilator run
UNIT_WORK = Path("build/units")
TOP_WORK = Path("build/top/verilator")
REDUCED_WORK = Path("build/top_reduced/verilator")
CHAIN_WORK = Path("build/chain/verilator")

# Files that no test reads, so that editing them leaves the data of the last
# make test valid
NOT_TEST_INPUTS = ["dv/coverage_waivers.txt", "dv/mutants*.tsv", "dv/scripts/coverage.py"]

BRANCH_NAMES = {
    "if": "if branch",
    "elsif": "if branch",
    "else": "else branch",
    "case": "case item",
    "cond_then": "?: true side",
    "cond_else": "?: false side",
}


def say(message):
    print(message, flush=True)


def percent(hit, total):
    return 100.0 * hit / total if total else 100.0


def read_file_list(path):
    files = []
    for line in Path(path).read_text().splitlines():
        line = line.split("//")[0].strip()
        if line.startswith("-f "):
            files.extend(read_file_list(line[3:].strip()))
        elif line and not line.startswith(("+", "-")):
            files.append(os.path.normpath(line))
    return files


# Tests


class Test:
    def __init__(self, name, result, data):
        self.name = name
        self.result = result
        self.data = data

    def outcome(self):
        return self.result.read_text().strip() if self.result.exists() else ""


def make_tests(fragment, names, seeds, kind):
    """Read a test list and check that each test has its seed."""
    fragment = Path(fragment)
    if not fragment.exists():
        raise SystemExit(f"coverage: {fragment} not found, so the {kind} tests cannot run")
    recipe = (
        "coverage-settings: ; "
        f"$(foreach test,$({names}),$(info test $(test) $({seeds}$(test))))@:"
    )
    command = ["make", "-s", "--no-print-directory", "-f", str(fragment), "--eval", recipe]
    result = subprocess.run([*command, "coverage-settings"], capture_output=True, text=True)
    if result.returncode != 0:
        raise SystemExit(f"coverage: cannot read {fragment}:\n{result.stderr}")
    tests = []
    for line in result.stdout.splitlines():
        words = line.split()
        if words[:1] == ["test"]:
            if len(words) != 3:
                raise SystemExit(f"coverage: {kind} test {words[1]} has no seed in {fragment}")
            tests.append(words[1])
    if not tests:
        raise SystemExit(f"coverage: {fragment} lists no {kind} tests")
    return tests


def list_tests(results):
    units = sorted(path.parent.name for path in Path("dv/units").glob("*/files.f"))
    tests = [
        Test(unit, results / f"unit.{unit}.verilator", UNIT_WORK / unit / "coverage.dat")
        for unit in units
    ]
    for name in make_tests("dv/top/tests.mk", "TOP_TESTS", "TOP_SEED_", "top-level"):
        tests.append(
            Test(f"top {name}", results / f"top.{name}.verilator", TOP_WORK / f"{name}.dat")
        )
    for name in make_tests("dv/top/tests.mk", "TOP_REDUCED_TESTS", "TOP_SEED_reduced_", "reduced"):
        tests.append(
            Test(
                f"reduced {name}",
                results / f"top.reduced_{name}.verilator",
                REDUCED_WORK / f"{name}.dat",
            )
        )
    for name in make_tests("dv/chain/chain.mk", "CHAIN_TESTS", "CHAIN_SEED_", "chain"):
        tests.append(
            Test(f"chain {name}", results / f"chain.{name}.verilator", CHAIN_WORK / f"{name}.dat")
        )
    return units, tests


def newest_input():
    newest = 0.0
    for folder in ("rtl", "dv"):
        for path in Path(folder).rglob("*"):
            if not path.is_file() or "__pycache__" in path.parts:
                continue
            if any(path.match(pattern) for pattern in NOT_TEST_INPUTS):
                continue
            newest = max(newest, path.stat().st_mtime)
    return newest


# A result of make test counts only when it is newer than every test input and
# a passing run left its data
def is_current(test, newest):
    if not test.result.exists() or test.result.stat().st_mtime < newest:
        return False
    return test.outcome() != "PASS" or test.data.exists()


# Start the benches that take longest to build and run, so that a short run of
# few cores still ends with the chain and top-level data
def run_order(test):
    kind = test.name.split()[0]
    rank = {"chain": 0, "top": 1, "reduced": 1}.get(kind, 2)
    return (rank, test.name != "top throughput")


def run_tests(tests, build, jobs):
    tests = sorted(tests, key=run_order)
    say(f"coverage: running {len(tests)} tests: {', '.join(test.name for test in tests)}")
    command = ["make", "-k", "--no-print-directory", f"BUILD={build}"]

    # Share the job slots of the calling make, if it has any
    if "jobserver-auth" not in os.environ.get("MAKEFLAGS", ""):
        command.append(f"-j{jobs}")
    subprocess.run(command + [str(test.result) for test in tests])


# Line and branch coverage


def read_points(path):
    points = []
    for line in Path(path).read_text(errors="replace").splitlines():
        if not line.startswith("C '"):
            continue
        key, count = line[3:].rsplit("' ", 1)
        fields = dict(item.split("\x02", 1) for item in key.split("\x01") if "\x02" in item)
        fields["count"] = int(count)
        points.append(fields)
    return points


def by_location(points):
    merged = {}
    for point in points:
        key = tuple(point.get(field, "") for field in ("f", "l", "n", "t", "o", "S"))
        if key in merged:
            merged[key]["count"] += point["count"]
        else:
            merged[key] = dict(point)
    return list(merged.values())


def expand_lines(text):
    lines = set()
    for part in text.split(","):
        if "-" in part:
            first, last = part.split("-")
            lines.update(range(int(first), int(last) + 1))
        elif part:
            lines.add(int(part))
    return lines


class Waiver:
    def __init__(self, where, file, lines, reason):
        self.where = where
        self.file = file
        self.lines = lines
        self.reason = reason
        self.points = 0
        self.hit = 0

    def span(self):
        if self.lines is None:
            return "whole file"
        if len(self.lines) == 1:
            return f"line {self.lines.start}"
        return f"lines {self.lines.start}-{self.lines.stop - 1}"


def read_waivers(path):
    waivers, errors = [], []
    if not path.exists():
        return waivers, [f"{path} not found"]
    for number, line in enumerate(path.read_text().splitlines(), 1):
        if not line.strip() or line.lstrip().startswith("#"):
            continue
        where = f"{path}:{number}"
        try:
            file, span, anchor, *reason = shlex.split(line)
        except ValueError as error:
            errors.append(f"{where}: {error}")
            continue
        if not reason:
            errors.append(f"{where}: no reason given")
            continue
        if not Path(file).exists():
            errors.append(f"{where}: {file} not found")
            continue

        # Check that the range still starts with the quoted text
        text = Path(file).read_text().splitlines()
        if span == "*":
            lines = None
            if not any(anchor in row for row in text):
                errors.append(f"{where}: '{anchor}' not found in {file}")
                continue
        else:
            first, _, last = span.partition("-")
            lines = range(int(first), int(last or first) + 1)
            if not (0 < lines.start <= len(text) and anchor in text[lines.start - 1]):
                errors.append(f"{where}: line {lines.start} of {file} no longer reads '{anchor}'")
                continue
        waivers.append(Waiver(where, os.path.normpath(file), lines, " ".join(reason)))
    return waivers, errors


def waiver_for(waivers, file, lines):
    for waiver in waivers:
        if waiver.file != file:
            continue
        if waiver.lines is None or all(line in waiver.lines for line in lines):
            return waiver
    return None


# Verilator counts a branch after its last statement, so a branch that ends in
# return is never counted. Such branches stay in the figures and are marked.
def ends_in_return(source, lines):
    last = max(lines)
    text = source[last - 1].split("//")[0] if last <= len(source) else ""
    return re.search(r"\breturn\b[^;]*;\s*(end)?\s*$", text) is not None


class FileCoverage:
    def __init__(self, name):
        self.name = name
        self.line_hits = {}
        self.branches = {}
        self.blind = set()
        self.blind_lines = set()
        self.spans = {}

    def lines(self):
        return sum(self.line_hits.values()), len(self.line_hits)

    def branch_counts(self):
        return sum(1 for count in self.branches.values() if count), len(self.branches)


def measure(points, waivers):
    files = {}
    sources = {}
    for point in by_location(points):
        name = os.path.normpath(point.get("f", ""))
        kind = point.get("t")
        if kind not in ("line", "branch") or not name.startswith("rtl/"):
            continue
        if name.startswith("rtl/macros/"):
            continue
        if name not in sources:
            sources[name] = Path(name).read_text().splitlines() if Path(name).exists() else []
        line = int(point["l"])
        spanned = expand_lines(point.get("S", ""))
        count = point["count"]

        # Drop the points of an exclusion
        waiver = waiver_for(waivers, name, spanned or {line})
        if waiver:
            waiver.points += 1
            waiver.hit += count > 0
            continue

        # Cover a line when any block that holds it ran
        coverage = files.setdefault(name, FileCoverage(name))
        for number in spanned:
            if not waiver_for(waivers, name, {number}):
                coverage.line_hits[number] = coverage.line_hits.get(number, False) or count > 0

        # Count each if and else side, case item and ?: side as a branch
        outcome = point.get("o")
        if kind == "branch" or outcome in BRANCH_NAMES:
            key = (line, int(point["n"]), outcome)
            coverage.branches[key] = coverage.branches.get(key, 0) + count
            if spanned and outcome in ("if", "elsif", "else", "case"):
                if ends_in_return(sources[name], spanned):
                    coverage.blind.add(key)
                    coverage.spans[key] = spanned

    # Mark the missed branches and lines that Verilator cannot count
    for coverage in files.values():
        coverage.blind = {key for key in coverage.blind if not coverage.branches[key]}
        for key in coverage.blind:
            for number in coverage.spans[key]:
                if not coverage.line_hits.get(number, True):
                    coverage.blind_lines.add(number)
    return files, sources


# Cover points

COVER_PATTERN = re.compile(
    r"(?:\b(?P<label>\w+)\s*:\s*)?\bcover\s*(?:property|sequence|final|#0|\()"
)
GROUP_PATTERN = re.compile(r"\bcovergroup\s+(?P<name>\w+)")
SCOPE_PATTERN = re.compile(
    r"^\s*(?:module|interface|program|class)\s+(?:automatic\s+)?(\w+)", re.MULTILINE
)


def strip_comments(text):
    def blank(match):
        return re.sub(r"[^\n]", " ", match.group())

    text = re.sub(r"/\*.*?\*/", blank, text, flags=re.S)
    return re.sub(r"//[^\n]*", "", text)


def source_cover_points():
    found = []
    for folder in ("rtl", "dv"):
        for path in sorted([*Path(folder).rglob("*.sv"), *Path(folder).rglob("*.svh")]):
            text = strip_comments(path.read_text(errors="replace"))
            scopes = [(match.start(), match.group(1)) for match in SCOPE_PATTERN.finditer(text)]

            def scope_at(offset):
                names = [name for start, name in scopes if start <= offset]
                return names[-1] if names else path.stem

            for match in COVER_PATTERN.finditer(text):
                line = text.count("\n", 0, match.end()) + 1
                scope = scope_at(match.start())
                found.append(("property", str(path), line, scope, match.group("label")))
            for match in GROUP_PATTERN.finditer(text):
                line = text.count("\n", 0, match.start()) + 1
                scope = scope_at(match.start())
                found.append(("covergroup", str(path), line, scope, match.group("name")))
    return found


def cover_counts(points):
    properties = defaultdict(int)
    bins = defaultdict(int)
    for point in points:
        kind = point.get("t")
        if kind == "user":
            label = point.get("o", "cover")
            where = int(point["l"]) if label == "cover" else label
            properties[(os.path.normpath(point.get("f", "")), where)] += point["count"]
        elif kind == "covergroup":
            group = point.get("page", "").split("/", 1)[-1]
            parts = point.get("h", "").split(".")
            item = parts[1] if len(parts) > 2 else "?"
            bins[(group, item, point.get("bin", parts[-1]))] += point["count"]
    return properties, bins


# Take the names at the start of each row or item of the plan's cover sections
def plan_cover_points():
    names = []
    lines = TEST_PLAN.read_text().splitlines()
    in_cover = False
    for index, line in enumerate(lines):
        underline = lines[index + 1].strip() if index + 1 < len(lines) else ""
        heading = re.fullmatch(r"([=\-~^\"'`#*+])\1+", underline or "x")
        if line.strip() and heading and len(underline) >= len(line.strip()):
            in_cover = "cover" in line.lower()
            continue
        match = re.match(r"^\s*(?:[*\-|]\s+)*``([A-Za-z_][\w.\[\]]*)``", line)
        if in_cover and match:
            names.append(match.group(1))
    return names


# Report


def unit_owners():
    lists = {}
    for files in sorted(Path("dv/units").glob("*/files.f")):
        lists[files.parent.name] = read_file_list(files)
    owners = {}
    every = set.intersection(*(set(files) for files in lists.values())) if lists else set()
    for unit, files in lists.items():
        for file in files:
            stem = Path(file).stem
            if file in every and stem not in lists:
                owners[file] = "shared"
            elif stem == unit:
                owners[file] = unit

    # Give any other file to the smallest test that compiles it
    for unit, files in sorted(lists.items(), key=lambda item: len(item[1])):
        for file in files:
            owners.setdefault(file, unit)
    return owners, lists


def line_ranges(numbers):
    ranges = []
    for number in sorted(numbers):
        if ranges and number == ranges[-1][1] + 1:
            ranges[-1][1] = number
        else:
            ranges.append([number, number])
    return ranges


def merge(build, data):
    merged = build / "merged.dat"
    merged.unlink(missing_ok=True)
    if not data:
        return
    say(f"MERGE {len(data)} coverage files")
    subprocess.run(["verilator_coverage", "--write", str(merged), *data], check=True)
    info = build / "coverage.info"
    subprocess.run(["verilator_coverage", "--write-info", str(info), str(merged)], check=True)
    annotate = ["--annotate", str(build / "annotated"), "--annotate-min", "1"]
    subprocess.run(
        ["verilator_coverage", *annotate, str(merged)], check=True, stdout=subprocess.DEVNULL
    )


def coverage_table(files, waivers, compiled, threshold, emit, failures):
    emit(f"{'File':34} {'Lines':18} {'Branches':18}")
    lines = [0, 0]
    branches = [0, 0]
    below = []
    for name in sorted(str(path) for path in Path("rtl").glob("*.sv")):
        if any(waiver.file == name and waiver.lines is None for waiver in waivers):
            emit(f"{name:34} excluded")
            continue
        if name not in files:
            if name in compiled:
                emit(f"{name:34} no procedural code")
            else:
                emit(f"{name:34} not simulated")
                failures.append(f"{name} is compiled by no test and has no exclusion")
            continue
        line_hit, line_total = files[name].lines()
        branch_hit, branch_total = files[name].branch_counts()
        lines = [lines[0] + line_hit, lines[1] + line_total]
        branches = [branches[0] + branch_hit, branches[1] + branch_total]
        line_percent = percent(line_hit, line_total)
        branch_percent = percent(branch_hit, branch_total)
        line_text = f"{line_percent:5.1f}% {line_hit}/{line_total}"
        branch_text = f"{branch_percent:5.1f}% {branch_hit}/{branch_total}"
        mark = ""
        if min(line_percent, branch_percent) < threshold:
            below.append(name)
            mark = "  below"
        emit(f"{name:34} {line_text:18} {branch_text:18}{mark}")
    line_text = f"{percent(*lines):5.1f}% {lines[0]}/{lines[1]}"
    branch_text = f"{percent(*branches):5.1f}% {branches[0]}/{branches[1]}"
    emit(f"{'Total':34} {line_text:18} {branch_text:18}")
    return percent(*lines), percent(*branches), below


def cover_table(points, emit, failures):
    properties, bins = cover_counts(points)
    declared = source_cover_points()
    names = set()
    missed = []
    for kind, file, number, scope, label in declared:
        where = f"{file}:{number}"
        if kind == "property":
            name = f"{scope}.{label or 'cover'}"
            names.update({label, name})
            hits = properties.get((file, label or number))
            emit(f"  {name:40} {where:44} {'no data' if hits is None else hits:>10}")
            if not hits:
                missed.append(f"{name} ({where})")
            continue
        names.add(label)
        group_bins = {key: count for key, count in bins.items() if key[0].endswith(label)}
        if not group_bins:
            emit(f"  {label:40} {where:44} {'no data':>10}")
            missed.append(f"{label} ({where})")
        for (_, item, bin_name), count in sorted(group_bins.items()):
            names.update({item, f"{label}.{item}"})
            emit(f"  {label + '.' + item + '.' + bin_name:40} {where:44} {count:>10}")
            if not count:
                missed.append(f"{label}.{item}.{bin_name}")
    if not declared:
        emit("  none in rtl/ or dv/")
    if missed:
        failures.append(f"{len(missed)} cover points or bins never hit: {', '.join(missed)}")
    return names


def uncovered_by_unit(files, sources, owners):
    details = ["", "Uncovered logic by unit"]
    by_unit = defaultdict(list)
    for name in sorted(files):
        by_unit[owners.get(name, "top level")].append(files[name])
    for unit in sorted(by_unit):
        for coverage in by_unit[unit]:
            source = sources[coverage.name]
            missed_lines = [number for number, hit in coverage.line_hits.items() if not hit]
            missed_branches = sorted(key for key, count in coverage.branches.items() if not count)
            if not missed_lines and not missed_branches:
                continue
            details.append(f"{unit}: {coverage.name}")

            # List the missed lines, then the missed branches
            details += missed_details(coverage, source, missed_lines, missed_branches, "  ", 70, 60)
    return details


def missed_details(coverage, source, missed_lines, missed_branches, prefix, line_text, branch_text):
    """Name each missed line span and branch, marking those Verilator cannot count."""
    details = []
    blind = [number for number in missed_lines if number in coverage.blind_lines]
    plain = [number for number in missed_lines if number not in coverage.blind_lines]
    spans = [(first, last, "") for first, last in line_ranges(plain)]
    spans += [(first, last, "  (ends in return)") for first, last in line_ranges(blind)]
    for first, last, note in sorted(spans):
        span = f"{first}" if first == last else f"{first}-{last}"
        details.append(f"{prefix}line {span:9} {source[first - 1].strip()[:line_text]}{note}")
    for key in missed_branches:
        line, _, outcome = key
        what = BRANCH_NAMES.get(outcome, outcome)
        if key in coverage.blind:
            what += ", ends in return"
        details.append(f"{prefix}branch {line:<7} {what:28} {source[line - 1].strip()[:branch_text]}")
    return details


# Lines of each RTL file added or changed since a commit
def changed_lines(since):
    command = ["git", "diff", "--unified=0", "--no-color", since, "--", "rtl"]
    result = subprocess.run(command, capture_output=True, text=True)
    if result.returncode != 0:
        raise SystemExit(f"coverage: cannot compare with {since}:\n{result.stderr}")
    changed = defaultdict(set)
    name = None
    for line in result.stdout.splitlines():
        if line.startswith("+++ "):
            name = os.path.normpath(line[6:]) if line.startswith("+++ b/") else None
            continue
        match = re.match(r"@@ -\S+ \+(\d+)(?:,(\d+))? @@", line)
        if match and name:
            first = int(match.group(1))
            count = int(match.group(2) or 1)
            changed[name].update(range(first, first + count))
    return changed


def uncovered_since(files, sources, since):
    changed = changed_lines(since)
    totals = [0, 0, 0, 0]
    details = []
    for name in sorted(changed):
        coverage = files.get(name)
        if coverage is None:
            continue
        lines = changed[name]
        source = sources[name]
        line_points = {number: hit for number, hit in coverage.line_hits.items() if number in lines}
        branch_points = {key: count for key, count in coverage.branches.items() if key[0] in lines}
        missed_lines = [number for number, hit in line_points.items() if not hit]
        missed_branches = sorted(key for key, count in branch_points.items() if not count)
        totals[0] += len(line_points)
        totals[1] += len(missed_lines)
        totals[2] += len(branch_points)
        totals[3] += len(missed_branches)

        # Name each missed line and branch, marking those Verilator cannot count
        details += missed_details(coverage, source, missed_lines, missed_branches, f"  {name} ", 60, 50)
    return [
        "",
        f"Changed since {since}: {totals[0]} lines with {totals[1]} missed, "
        f"{totals[2]} branches with {totals[3]} missed",
        *details,
    ]


def report(args, build, problems, start):
    failures = list(problems)
    output = []
    emit = output.append
    merged = build / "merged.dat"
    if not merged.exists():
        raise SystemExit("coverage: no coverage data, every test failed or none ran")
    points = read_points(merged)

    # Apply the exclusions
    waivers, errors = read_waivers(Path(args.waivers))
    failures += errors
    files, sources = measure(points, waivers)
    for waiver in waivers:
        if waiver.lines is not None and waiver.points == 0:
            failures.append(f"{waiver.where}: excludes no coverage point of {waiver.file}")

    # Coverage per file and in total
    owners, lists = unit_owners()
    compiled = set(read_file_list(TOP_FILES)).union(*lists.values())
    line_total, branch_total, below = coverage_table(
        files, waivers, compiled, args.threshold, emit, failures
    )
    blind = sum(len(coverage.blind) for coverage in files.values())
    if blind:
        emit(
            f"{blind} of the missed branches end in return, which Verilator never counts "
            f"(marked 'ends in return' in {build / 'report.txt'})."
        )
    if line_total < args.threshold:
        failures.append(f"line coverage {line_total:.1f}% is below {args.threshold:g}%")
    if branch_total < args.threshold:
        failures.append(f"branch coverage {branch_total:.1f}% is below {args.threshold:g}%")

    # Exclusions
    emit("")
    emit("Exclusions")
    for waiver in waivers:
        emit(
            f"  {waiver.file} {waiver.span()}: {waiver.points} points, {waiver.hit} hit. "
            f"{waiver.reason}"
        )
    if not waivers:
        emit("  none")

    # Cover points, and those of the test plan
    emit("")
    emit("Cover points")
    names = cover_table(points, emit, failures)
    emit("")
    if TEST_PLAN.exists():
        planned = plan_cover_points()
        missing = [name for name in planned if name not in names]
        emit(f"Test plan: {len(planned)} cover points named, {len(missing)} found nowhere")
        output.extend(f"  {name}" for name in missing)
        if missing:
            failures.append(f"{len(missing)} cover points of the test plan exist nowhere")
    else:
        emit(f"Test plan: {TEST_PLAN} not found")
        failures.append(f"{TEST_PLAN} not found, so the plan's cover points cannot be checked")

    # Uncovered lines and branches that changed since the given commit
    if args.since:
        output.extend(uncovered_since(files, sources, args.since))

    # Verdict
    details = uncovered_by_unit(files, sources, owners)
    verdict = ["", f"Total: lines {line_total:.1f}%, branches {branch_total:.1f}%"]
    if below:
        verdict.append(f"Files below {args.threshold:g}%: {' '.join(below)}")
    verdict += [f"FAIL  {failure}" for failure in failures]
    outcome = "FAIL" if failures else "PASS"
    verdict.append(f"coverage: {outcome} in {time.time() - start:.0f}s")
    (build / "report.txt").write_text("\n".join(output + details + verdict) + "\n")
    print("\n".join(output + verdict), flush=True)
    print(f"Uncovered lines and branches by unit: {build / 'report.txt'}", flush=True)
    return not failures


def main():
    parser = argparse.ArgumentParser(description="Line, branch and cover point coverage of the RTL")
    parser.add_argument("--build", default="build/coverage", help="report folder")
    parser.add_argument("--tests", default="build", help="build folder of make test")
    parser.add_argument("--waivers", default="dv/coverage_waivers.txt", help="exclusion file")
    parser.add_argument("--jobs", type=int, default=len(os.sched_getaffinity(0)), help="cores")
    parser.add_argument("--threshold", type=float, default=90.0, help="percent required")
    parser.add_argument("--report-only", action="store_true", help="report the last run again")
    parser.add_argument(
        "--no-run", action="store_true", help="take the current data only and run no test"
    )
    parser.add_argument("--waivers-only", action="store_true", help="check the exclusion file only")
    parser.add_argument(
        "--since",
        default=os.environ.get("COVERAGE_SINCE", ""),
        help="also list the uncovered RTL lines changed since this commit (or COVERAGE_SINCE)",
    )
    args = parser.parse_args()
    os.chdir(ROOT)

    # Check that every exclusion still points at its code
    if args.waivers_only:
        waivers, errors = read_waivers(Path(args.waivers))
        for error in errors:
            say(f"FAIL  {error}")
        say(f"coverage: {len(waivers)} exclusions read, {len(errors)} out of date")
        sys.exit(1 if errors else 0)
    build = Path(args.build)
    build.mkdir(parents=True, exist_ok=True)
    start = time.time()
    results = build / "tests.txt"

    if not args.report_only:
        results.unlink(missing_ok=True)
        units, tests = list_tests(Path(args.tests) / "results")
        chain = sum(1 for test in tests if test.name.startswith("chain "))
        reduced = sum(1 for test in tests if test.name.startswith("reduced "))
        top = len(tests) - len(units) - chain - reduced
        say(f"coverage: {len(units)} unit, {top} top-level, {reduced} reduced and {chain} chain tests")

        # Run the tests that make test left without current data
        newest = newest_input()
        missing = [test for test in tests if not is_current(test, newest)]
        if missing and args.no_run:
            say(f"coverage: {len(missing)} tests have no current data and are not run")
            for test in missing:
                test.result = build / "not run"
        elif missing:
            run_tests(missing, args.tests, args.jobs)
        else:
            say("coverage: every test has current data from make test")

        # Take the data of the passing tests only
        rows = []
        data = []
        for test in tests:
            outcome = test.outcome()
            if outcome == "PASS" and not test.data.exists():
                say(f"FAIL  {test.name}: wrote no coverage data ({test.data})")
                outcome = "FAIL"
            elif outcome != "PASS":
                say(f"FAIL  {test.name}: {'failed' if outcome else 'did not run'}")
                outcome = "FAIL"
            rows.append(f"{outcome} {test.name}\n")
            if outcome == "PASS":
                data.append(str(test.data))
        results.write_text("".join(rows))
        merge(build, data)

    # Read the verdict of the tests, kept for a later report
    problems = []
    if not results.exists():
        problems.append(f"{results} not found, so the tests have not run")
    else:
        rows = results.read_text().splitlines()
        failed = [row[5:] for row in rows if row.startswith("FAIL ")]
        if failed:
            problems.append(f"{len(failed)} tests failed and add no coverage: {', '.join(failed)}")
    sys.exit(0 if report(args, build, problems, start) else 1)


if __name__ == "__main__":
    main()
