#!/usr/bin/env python3
"""Draw mutant lines for mutation testing"""

import argparse
import hashlib
import re
import shlex
import subprocess
import sys
from pathlib import Path

HEADER = ("# Deliberate test bugs for mutation testing. Each row is one planted fault, "
          "applied only to a copy of the design, never to rtl/.")
COLUMNS = ["id", "file", "line", "class", "old", "new", "test"]

# Files that hold no unit logic, or only logic that times assertions
SKIP_FILES = {"ym_pkg.sv", "ym_top_pnr.sv", "ym_clear_track.sv"}

# Most rows per unit and class, so that every draw is spread across the units
UNIT_CAP = 2

RANDOM_BYTES = 1 << 20

TOKEN_RE = re.compile(r"""
    (?P<space>\s+)
  | (?P<string>"(?:[^"\\]|\\.)*")
  | (?P<number>\d*'[sS]?[bBoOdDhH][0-9a-fA-FxXzZ_?]+|'[01xzXZ]\b|\d[\d_]*(?:\.\d+)?)
  | (?P<name>[A-Za-z_$][A-Za-z0-9_$]*)
  | (?P<op><<<=|>>>=|===|!==|<<<|>>>|\|->|\|=>|<<|>>|<=|>=|==|!=|&&|\|\||->|\+:|-:|\+\+|--|
        \+=|-=|~&|~\||~\^|\^~|::|\#\#|\*\*|.)
""", re.VERBOSE)

OPERAND_END = {")", "]", "}"}

# A line whose target has one of these words is control logic
CONTROL_WORDS = {
    "valid", "ready", "en", "enable", "state", "count", "cnt", "sel", "select", "last",
    "first", "busy", "done", "start", "full", "empty", "ptr", "pending", "req", "ack",
    "grant", "load", "take", "hit", "stall", "flush", "clear", "lock", "locked", "phase",
    "slot", "index", "wr", "rd", "we", "re", "hold", "skid", "arm", "fire", "expired",
    "match", "close", "closing", "early", "arrive", "release", "older", "now", "error",
    "fault", "timeout", "gap", "head", "tail", "idle", "drop", "irq", "pulse", "commit",
    "switch", "active", "mask", "cycle", "timer", "swap", "win", "claim", "stage", "age",
    "window", "wait", "run", "go", "stop", "flag", "bank", "mode", "keep", "push", "pop",
    "write", "read", "eligible", "found", "blocked",
}

DECLARATION_START = re.compile(
    r"^(localparam|parameter|typedef|logic|wire|reg|bit|int|integer|input|output|inout|"
    r"function|endfunction|task|endtask|module|endmodule|import|genvar|for|generate|"
    r"endgenerate|return|\.|\)|#\(|[A-Za-z_][A-Za-z0-9_]*_[te]\b|"
    r"[A-Za-z_][A-Za-z0-9_]*::[A-Za-z_][A-Za-z0-9_]*_[te]\b)")
CHECK_BLOCK = re.compile(r"begin\s*:\s*g_(bad\w*|\w*_checks?)\b")
ELABORATION_BLOCK = re.compile(r"begin\s*:\s*g_\w+")
ASSERTION_START = re.compile(r"^(\w+\s*:\s*)?(assert|assume|cover|restrict)\b|^\w+\s*:\s*$")
SYSTEM_TASK = re.compile(r"\$(error|fatal|warning|info|display|write)\b")


def lex(code):
    """Yield (start, kind, text) for every token of one line of code."""
    for match in TOKEN_RE.finditer(code):
        kind = match.lastgroup
        if kind != "space":
            yield match.start(), kind, match.group()


def is_operand_end(token):
    return token is not None and (token[1] in ("name", "number") or token[2] in OPERAND_END)


def assignment_split(tokens):
    """Return the index of the assignment operator at depth 0, or None."""
    depth = 0
    for index, (_, kind, text) in enumerate(tokens):
        if text in "([{":
            depth += 1
        elif text in ")]}":
            depth -= 1
        elif depth == 0 and text in ("=", "<="):
            return index
        elif depth == 0 and text == "?":
            return None
    return None


def find_operator(tokens):
    """Return (name, token index, replacement) for the first operator that fits."""
    split = assignment_split(tokens)
    nonblocking = split if split is not None and tokens[split][2] == "<=" else None

    # Arithmetic in an index, a width or between two constants only moves a bound
    depth = []
    level = 0
    for _, _, text in tokens:
        if text == "[":
            level += 1
        elif text == "]":
            level -= 1
        depth.append(level)
    sized = set()
    stack = []
    for index, (_, _, text) in enumerate(tokens):
        if text == "(":
            stack.append(index)
        elif text == ")" and stack:
            opened = stack.pop()
            if index + 1 < len(tokens) and tokens[index + 1][2] == "'":
                sized.update(range(opened, index))
            if opened > 0 and tokens[opened - 1][2] == "{":
                sized.update(range(opened, index))

    def constant(token):
        return token[1] == "number" or (token[1] == "name" and token[2][0].isupper())

    def binary(index):
        return index > 0 and is_operand_end(tokens[index - 1])

    def arithmetic(index):
        if not binary(index) or depth[index] > 0 or index in sized:
            return False
        after = tokens[index + 1] if index + 1 < len(tokens) else None
        return not (after is not None and constant(tokens[index - 1]) and constant(after))

    def first(match):
        for index, token in enumerate(tokens):
            if index != nonblocking and match(index, token):
                return index
        return None

    # The fixed operator list, tried in order
    operators = [
        ("eq", lambda i, t: t[2] == "==", "!="),
        ("ne", lambda i, t: t[2] == "!=", "=="),
        ("lt", lambda i, t: t[2] == "<", "<="),
        ("le", lambda i, t: t[2] == "<=", "<"),
        ("gt", lambda i, t: t[2] == ">", ">="),
        ("ge", lambda i, t: t[2] == ">=", ">"),
        ("and", lambda i, t: t[2] == "&&", "||"),
        ("or", lambda i, t: t[2] == "||", "&&"),
        ("add", lambda i, t: t[2] == "+" and arithmetic(i), "-"),
        ("sub", lambda i, t: t[2] == "-" and arithmetic(i), "+"),
        ("bit_and", lambda i, t: t[2] == "&" and binary(i), "|"),
        ("bit_or", lambda i, t: t[2] == "|" and binary(i), "&"),
        ("const", lambda i, t: t[2] in ("1'b1", "1'b0"), None),
        ("not", lambda i, t: t[2] == "!", ""),
    ]
    for name, match, replacement in operators:
        index = first(match)
        if index is not None:
            if name == "const":
                replacement = "1'b0" if tokens[index][2] == "1'b1" else "1'b1"
            return name, index, replacement
    return None


def classify(code, tokens, operator, index):
    """Return control for conditions, flags and control registers, else datapath."""
    if operator in ("eq", "ne", "lt", "le", "gt", "ge", "and", "or", "not"):
        return "control"
    if operator == "const":
        before = [text for _, _, text in tokens[max(0, index - 2):index]]
        if before[-1:] == ["return"] or (len(before) == 2 and before[1] == ":" and
                                         before[0].lower() in CONTROL_WORDS):
            return "control"
    split = assignment_split(tokens)
    if split is None:
        return "datapath"
    if operator == "const" and index == split + 1 and tokens[-1][2] == ";" and len(tokens) == split + 3:
        return "control"
    target = re.sub(r"\[[^\]]*\]", "", code[:tokens[split][0]])
    words = set(re.split(r"[^A-Za-z0-9]+", target.lower().replace("assign ", "")))
    return "control" if words & CONTROL_WORDS else "datapath"


def strip_comment(line):
    code = line.split("//", 1)[0]
    return code.rstrip()


def candidates(path):
    """Yield (line number, class, old text, new text) for one RTL file."""
    lines = path.read_text().splitlines()
    skip_indent = None
    reset_depth = None
    in_assertion = False
    in_block_comment = False
    in_header = False

    for number, line in enumerate(lines, start=1):
        indent = len(line) - len(line.lstrip())
        stripped = line.strip()

        # Leave out block comments
        if in_block_comment:
            if "*/" in line:
                in_block_comment = False
            continue
        if stripped.startswith("/*"):
            in_block_comment = "*/" not in stripped
            continue

        # Leave out the checks: a Checks section, check blocks and assertions
        if skip_indent is not None:
            if stripped and indent < skip_indent and not stripped.startswith("//"):
                skip_indent = None
            else:
                continue
        if stripped == "// Checks":
            skip_indent = indent
            continue
        code = strip_comment(stripped)
        if not code:
            continue
        if CHECK_BLOCK.search(code):
            skip_indent = indent + 1
            continue
        if in_assertion:
            in_assertion = not code.endswith(";")
            continue
        if ASSERTION_START.match(code):
            in_assertion = not code.endswith(";") or code.endswith(":")
            continue
        if code == "`ifndef SYNTHESIS":
            skip_indent = 0
            continue

        # Leave out the module header and the port and parameter lists
        if code.startswith("module "):
            in_header = True
        if in_header:
            in_header = not code.endswith(");")
            continue

        # Leave out the reset branch, whose values are not logic under test
        if reset_depth is not None:
            reset_depth -= len(re.findall(r"\bend\b", code))
            if reset_depth <= 0:
                reset_depth = None
            else:
                reset_depth += len(re.findall(r"\bbegin\b", code))
            continue
        if re.match(r"^if\s*\(\s*!\s*rst_ni\s*\)\s*begin$", code):
            reset_depth = 1
            continue

        # Leave out declarations, instances, loops and elaboration-time blocks
        if DECLARATION_START.match(code) or SYSTEM_TASK.search(code):
            continue
        if ELABORATION_BLOCK.search(code) or code.startswith("`"):
            continue

        tokens = list(lex(code))
        found = find_operator(tokens)
        if found is None:
            continue
        operator, index, replacement = found
        start, _, text = tokens[index]
        new = code[:start] + replacement + code[start + len(text):]
        if replacement == "" and new[start:start + 1] == " ":
            new = new[:start] + new[start + 1:]
        old_text = stripped
        new_text = new + stripped[len(code):]
        yield number, classify(code, tokens, operator, index), old_text, new_text


def unit_files(root):
    """Map each RTL file to the unit test that should catch its faults."""
    lists = {}
    for files in sorted((root / "dv/units").glob("*/files.f")):
        unit = files.parent.name
        rtl = [entry.strip() for entry in files.read_text().split()
               if entry.strip().startswith("rtl/ym_")]
        lists[unit] = rtl

    owner = {}
    for path in sorted((root / "rtl").glob("ym_*.sv")):
        if path.name in SKIP_FILES:
            continue
        name = f"rtl/{path.name}"
        users = [unit for unit, rtl in lists.items() if name in rtl]
        if not users:
            continue
        if path.stem in users:
            owner[name] = path.stem
        else:
            owner[name] = min(users, key=lambda unit: (len(lists[unit]), unit))
    return owner


def random_stream(seed, path):
    """Write a random stream for shuf that depends only on the seed."""
    with path.open("wb") as stream:
        for counter in range(RANDOM_BYTES // 32):
            stream.write(hashlib.sha256(f"{seed}:{counter}".encode()).digest())


def read_table(path):
    comments = []
    rows = []
    for line in path.read_text().splitlines():
        if line.startswith("#"):
            comments.append(line)
        elif line.split("\t")[0] != "id" and line.strip():
            rows.append(dict(zip(COLUMNS, line.split("\t"))))
    return comments, rows


def shuffle(keys, source):
    result = subprocess.run(["shuf", f"--random-source={source}"], input="\n".join(keys) + "\n",
                            capture_output=True, text=True, check=True)
    return result.stdout.splitlines()


def main():
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    parser.add_argument("--seed", required=True)
    parser.add_argument("--units", nargs="+", required=True)
    parser.add_argument("--files", nargs="+", default=[])
    parser.add_argument("--match", default=None,
                        help="keep only the candidate lines whose text matches this pattern")
    parser.add_argument("--unit-cap", type=int, default=UNIT_CAP,
                        help="most rows per unit and class")
    parser.add_argument("--control", type=int, default=15)
    parser.add_argument("--datapath", type=int, default=15)
    parser.add_argument("--table", default="dv/mutants.tsv")
    parser.add_argument("--work", default="build/mutants")
    parser.add_argument("--append", action="store_true")
    args = parser.parse_args()

    root = Path.cwd()
    table = Path(args.table)
    work = Path(args.work)
    work.mkdir(parents=True, exist_ok=True)

    # Refuse to redraw a committed table
    comments, old_rows = ([HEADER], [])
    if table.exists():
        if not args.append:
            sys.exit(f"draw: {table} exists; later draws only add rows (--append)")
        comments, old_rows = read_table(table)
    taken = {(row["file"], " ".join(row["old"].split())) for row in old_rows}

    # List the candidate lines
    owner = unit_files(root)
    unknown = set(args.units) - set(owner.values())
    if unknown:
        sys.exit(f"draw: no RTL file belongs to {' '.join(sorted(unknown))}")

    # Keep to the named files and to the lines that match the pattern, when given
    try:
        match = re.compile(args.match) if args.match else None
    except re.error as error:
        sys.exit(f"draw: --match {args.match!r}: {error}")
    if args.unit_cap < 1:
        sys.exit("draw: --unit-cap must be at least 1")
    stray = [name for name in args.files if owner.get(name) not in args.units]
    if stray:
        sys.exit(f"draw: {' '.join(stray)} belongs to none of the units")
    pool = {"control": {}, "datapath": {}}
    for name, unit in sorted(owner.items()):
        if unit not in args.units or (args.files and name not in args.files):
            continue
        count = 0
        for number, kind, old, new in candidates(root / name):
            if match is not None and not match.search(old):
                continue
            if (name, " ".join(old.split())) not in taken:
                pool[kind][f"{name}:{number}"] = (name, number, kind, old, new, unit)
                count += 1
        print(f"draw: {name:28} {unit:20} {count:4} candidate lines")
    print(f"draw: {len(pool['control'])} control and {len(pool['datapath'])} datapath candidates")

    # Draw each class with shuf, at most --unit-cap rows per unit
    source = work / f"random.{args.seed}"
    random_stream(args.seed, source)
    drawn = []
    for kind, wanted in (("control", args.control), ("datapath", args.datapath)):
        if wanted == 0:
            continue
        per_unit = {}
        picked = []
        for key in shuffle(sorted(pool[kind]), source):
            entry = pool[kind][key]
            if per_unit.get(entry[5], 0) < args.unit_cap:
                per_unit[entry[5]] = per_unit.get(entry[5], 0) + 1
                picked.append(entry)
            if len(picked) == wanted:
                break
        if len(picked) < wanted:
            sys.exit(f"draw: only {len(picked)} {kind} lines for {wanted} rows")
        print(f"draw: shuf --random-source={source} drew {len(picked)} {kind} lines")
        drawn.extend(picked)

    # Number the new rows after every id the table has used, rows that left it included
    used = [int(row["id"][1:]) for row in old_rows]
    used += [int(number) for line in comments for number in re.findall(r"\bM(\d+)\b", line)]
    first_id = 1 + max(used, default=0)
    drawn.sort(key=lambda entry: (entry[0], entry[1]))
    command = " ".join(["scripts/mutants/draw.py", "--seed", args.seed, "--units", *args.units,
                        *(["--files", *args.files] if args.files else []),
                        *(["--match", shlex.quote(args.match)] if args.match else []),
                        *(["--unit-cap", str(args.unit_cap)] if args.unit_cap != UNIT_CAP else []),
                        "--control", str(args.control), "--datapath", str(args.datapath)])
    comments.append(f"# Rows M{first_id:02d} to M{first_id + len(drawn) - 1:02d} drawn by: "
                    f"{command}{' --append' if args.append else ''}")

    # Write the table
    with table.open("w") as out:
        out.write("\n".join(comments) + "\n")
        out.write("\t".join(COLUMNS) + "\n")
        for row in old_rows:
            out.write("\t".join(row[column] for column in COLUMNS) + "\n")
        for offset, (name, number, kind, old, new, unit) in enumerate(drawn):
            out.write("\t".join([f"M{first_id + offset:02d}", name, str(number), kind, old, new,
                                 unit]) + "\n")
    print(f"draw: wrote {len(drawn)} rows to {table}")


if __name__ == "__main__":
    main()
