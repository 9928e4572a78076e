#!/usr/bin/env python3
"""Draws one-line RTL faults into the mutant table and runs them on copies of the tree."""
import argparse
import concurrent.futures
import os
import random
import re
import shutil
import subprocess
import sys

ROOT = os.path.dirname(os.path.dirname(os.path.abspath(__file__)))
TABLE = os.path.join(ROOT, "dv", "mutants", "table.tsv")
WORK = os.path.join(ROOT, "build", "mutants")
COLUMNS = ["id", "unit", "kind", "file", "line", "old", "new", "test", "waiver"]

# Fixed operator list: pattern, replacement, and a guard the line must pass
OPERATORS = [
    ("eq_to_ne", r" == ", " != "),
    ("ne_to_eq", r" != ", " == "),
    ("and_to_or", r" && ", " || "),
    ("or_to_and", r" \|\| ", " && "),
    ("plus_to_minus", r" \+ ", " - "),
    ("minus_to_plus", r" - ", " + "),
    ("gt_to_ge", r" > ", " >= "),
    ("ge_to_gt", r" >= ", " > "),
    ("lt_to_le", r"(?<![<=]) < (?!=)", " <= "),
    ("one_to_zero", r"1'b1", "1'b0"),
    ("zero_to_one", r"1'b0", "1'b1"),
    ("negate_if", r"if \((.*)\)(\s*begin)?\s*$", r"if (!(\1))\2"),
    ("shift_right_more", r">>> (\d+)", lambda m: f">>> {int(m.group(1)) + 1}"),
    ("bit_and_to_or", r"(?<=[\w\)\]]) & (?=[\w\(~])", " | "),
    ("bit_or_to_and", r"(?<=[\w\)\]]) \| (?=[\w\(~])", " & "),
    ("drop_not", r"!(?=[\w\(])", ""),
]

CONTROL = re.compile(r"\b(if|case|else|state|valid|ready|count|ptr|full|empty|busy|enable|reinit|restart|"
                     r"pop|push|repeat|pending|credit|spacing|grant|request|flush|active|owed|lock|"
                     r"mode|gear|event|evt|err)\w*", re.I)
SKIP = re.compile(r"^\s*(//|`|localparam|parameter|typedef|input|output|logic|import|module|endmodule|"
                  r"function|endfunction|package|endpackage|assert|assume|cover|property|endproperty|"
                  r"\)|\(|end\b|begin\b)")


def added_lines(path, base):
    """Line numbers of path that were added or changed since the commit base."""
    diff = subprocess.run(["git", "diff", "-U0", base, "--", path], cwd=ROOT, capture_output=True,
                          text=True, check=True).stdout
    numbers = set()
    for match in re.finditer(r"^@@ -\S+ \+(\d+)(?:,(\d+))? @@", diff, re.M):
        start, count = int(match.group(1)), int(match.group(2) or "1")
        numbers.update(range(start, start + count))
    return numbers


def candidate_lines(path):
    lines = []
    in_sim_only = 0
    with open(path) as handle:
        for number, line in enumerate(handle, 1):
            text = line.rstrip("\n")
            if re.match(r"\s*`ifndef\s+SYNTHESIS", text):
                in_sim_only += 1
            if in_sim_only:
                if re.match(r"\s*`endif", text):
                    in_sim_only -= 1
                continue
            code = text.split("//")[0]
            if not code.strip() or SKIP.match(code):
                continue
            if any(re.search(pattern, code) for _, pattern, _ in OPERATORS):
                lines.append((number, text))
    return lines


def shuf(items, seed):
    """Order items with the shuf command, seeded so that a draw can be repeated."""
    data = "\n".join(str(index) for index in range(len(items)))
    source = f"--random-source=<(yes {seed})"
    output = subprocess.run(["bash", "-c", f"shuf {source}"], input=data, capture_output=True,
                            text=True, check=True).stdout.split()
    return [items[int(index)] for index in output]


def read_table():
    rows = []
    if os.path.exists(TABLE):
        with open(TABLE) as handle:
            for line in handle:
                if line.startswith("#") or not line.strip():
                    continue
                fields = line.rstrip("\n").split("\t")
                if fields == COLUMNS:
                    continue
                rows.append(dict(zip(COLUMNS, fields + [""] * (len(COLUMNS) - len(fields)))))
    return rows


def write_table(rows):
    with open(TABLE, "w") as handle:
        handle.write("# Deliberate test bugs. Each row is a one-line RTL fault that is applied to a copy of\n")
        handle.write("# the tree and must make the named test fail. The product never contains them.\n")
        handle.write("\t".join(COLUMNS) + "\n")
        for row in rows:
            handle.write("\t".join(row[column] for column in COLUMNS) + "\n")


def mutate(text, operator):
    _, pattern, replacement = operator
    code, _, comment = text.partition("//")
    new_code, count = re.subn(pattern, replacement, code, count=1)
    if count == 0 or new_code == code:
        return None
    return new_code + ("//" + comment if comment else "")


def draw(args):
    rows = read_table()
    if any(row["unit"] == args.unit for row in rows) and not args.since:
        sys.exit(f"unit {args.unit} already has rows; a later draw for it takes --since")
    pool = {"control": [], "data": []}
    for path in args.files:
        relative = os.path.relpath(os.path.abspath(path), ROOT)
        fresh = added_lines(relative, args.since) if args.since else None
        for number, text in candidate_lines(path):
            if fresh is not None and number not in fresh:
                continue
            kind = "control" if CONTROL.search(text.split("//")[0]) else "data"
            pool[kind].append((relative, number, text))
    wanted = {"control": args.control, "data": args.count - args.control}
    next_id = max([int(row["id"]) for row in rows] + [0]) + 1
    seed = args.seed or random.SystemRandom().randrange(1 << 30)
    for kind in ("control", "data"):
        taken = 0
        for relative, number, text in shuf(pool[kind], seed):
            if taken == wanted[kind]:
                break
            for operator in shuf(OPERATORS, seed + number):
                new = mutate(text, operator)
                if new is not None:
                    break
            else:
                continue
            rows.append({"id": str(next_id), "unit": args.unit, "kind": kind, "file": relative,
                         "line": str(number), "old": text.strip(), "new": new.strip(),
                         "test": args.test, "waiver": ""})
            next_id += 1
            taken += 1
        if taken < wanted[kind]:
            sys.exit(f"only {taken} {kind} lines found for {args.unit}")
    write_table(rows)
    print(f"drew {args.count} rows for {args.unit} (seed {seed})")


def test_command(name):
    for root, _, files in os.walk(os.path.join(ROOT, "dv")):
        if "tests.txt" in files:
            with open(os.path.join(root, "tests.txt")) as handle:
                for line in handle:
                    fields = [field.strip() for field in line.split("|")]
                    if len(fields) == 4 and fields[0] == name:
                        return int(fields[2]), fields[3]
    return None


def proof_test(row):
    """Name of the test that proves the row equivalent, from a waiver of that form."""
    match = re.match(r"proved equivalent by (\S+)", row["waiver"])
    return match.group(1) if match else None


def run_one(row):
    # Each copy builds its own simulator, so drop it once judged to bound the disk use
    tree = os.path.join(WORK, row["id"])
    try:
        return judge(row, tree)
    finally:
        shutil.rmtree(tree, ignore_errors=True)


def judge(row, tree):
    shutil.rmtree(tree, ignore_errors=True)
    for folder in ("rtl", "dv", "scripts", "include", "formal", "doc"):
        shutil.copytree(os.path.join(ROOT, folder), os.path.join(tree, folder),
                        ignore=shutil.ignore_patterns("__pycache__"))
    path = os.path.join(tree, row["file"])
    with open(path) as handle:
        lines = handle.read().split("\n")
    # Edits above the line move it, so take the nearest line with the same text. A text that
    # occurs more than once must sit on its recorded line, or the row could move to a twin.
    recorded = int(row["line"]) - 1
    matches = [index for index, text in enumerate(lines) if text.strip() == row["old"]]
    if not matches:
        return row, "line gone", ""
    if len(matches) > 1 and recorded not in matches:
        return row, "repeated line moved, renumber the row", ""
    number = min(matches, key=lambda index: abs(index - recorded))
    indent = lines[number][: len(lines[number]) - len(lines[number].lstrip())]
    lines[number] = indent + row["new"]
    with open(path, "w") as handle:
        handle.write("\n".join(lines))
    found = test_command(row["test"])
    if found is None:
        return row, "no such test", ""
    timeout, command = found
    try:
        result = subprocess.run(command, shell=True, cwd=tree, capture_output=True, text=True,
                                timeout=timeout)
        output = result.stdout + result.stderr
    except subprocess.TimeoutExpired:
        return row, "time-out", ""
    if "did not build" in output:
        return row, "does not build", output[-2000:]
    failed = result.returncode != 0 or "FAIL" in output or "PASS" not in output
    return row, "killed" if failed else "survived", output[-2000:]


def run(args):
    rows = [row for row in read_table() if not args.ids or row["id"] in args.ids]
    if not rows:
        print("no mutant rows")
        sys.exit(1)
    os.makedirs(WORK, exist_ok=True)
    counts = {}
    problems = 0
    with concurrent.futures.ThreadPoolExecutor(max_workers=args.jobs) as pool:
        for row, outcome, output in pool.map(run_one, rows):
            proof = proof_test(row)
            if outcome == "survived" and proof:
                if test_command(proof) is None:
                    outcome = "survived, proof test missing"
                else:
                    outcome = "proved equivalent"
            waived = outcome == "survived" and row["waiver"] and not proof
            label = "survived, waived: " + row["waiver"] if waived else outcome
            if outcome == "proved equivalent":
                label = f"survived, proved equivalent by {proof} (run by make test)"
            print(f"mutant {row['id']:>3} {row['unit']:10s} {row['file']}:{row['line']} {label}")
            counts[outcome] = counts.get(outcome, 0) + 1
            if outcome not in ("killed", "proved equivalent") and not waived:
                problems += 1
                if output and outcome != "survived":
                    print("\n".join("    " + line for line in output.splitlines()[-10:]))
    waivers = sum(1 for row in rows if row["waiver"] and not proof_test(row))
    if waivers > 2:
        print(f"{waivers} waivers, at most 2 allowed")
        problems += 1
    print("mutants: " + ", ".join(f"{count} {outcome}" for outcome, count in sorted(counts.items())))
    sys.exit(1 if problems else 0)


def main():
    parser = argparse.ArgumentParser()
    sub = parser.add_subparsers(dest="command", required=True)
    draw_parser = sub.add_parser("draw")
    draw_parser.add_argument("--unit", required=True)
    draw_parser.add_argument("--test", required=True, help="test name that must catch the rows")
    draw_parser.add_argument("--count", type=int, default=3)
    draw_parser.add_argument("--control", type=int, default=2, help="rows from control logic")
    draw_parser.add_argument("--seed", type=int, default=0)
    draw_parser.add_argument("--since", help="draw only from lines added since this commit")
    draw_parser.add_argument("files", nargs="+")
    run_parser = sub.add_parser("run")
    run_parser.add_argument("--jobs", type=int, default=max(1, (os.cpu_count() or 2) // 2))
    run_parser.add_argument("ids", nargs="*")
    args = parser.parse_args()
    {"draw": draw, "run": run}[args.command](args)


if __name__ == "__main__":
    main()
