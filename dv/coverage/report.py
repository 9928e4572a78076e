#!/usr/bin/env python3
"""Merges the coverage data of the CI tests and checks it against the target."""
import argparse
import glob
import os
import re
import subprocess
import sys

ROOT = os.path.dirname(os.path.dirname(os.path.dirname(os.path.abspath(__file__))))
sys.path.insert(0, os.path.join(ROOT, "dv"))
import run_tests  # noqa: E402

TARGET = 90.0
COVER_DIR = os.path.join(ROOT, "dv", "coverage")
EXCLUSIONS = os.path.join(COVER_DIR, "exclusions.txt")
COUNTED = re.compile(r"^rtl/(?!macros/)([^/]+)/[^/]+\.svh?$")


def fail(message):
    print(f"FAIL: {message}")
    sys.exit(1)


# DATA FILES
def ci_tests():
    lists = ([os.path.join(ROOT, "dv", "tests.txt")]
             + sorted(glob.glob(os.path.join(ROOT, "dv", "*", "tests.txt"))))
    return [test[0] for path in lists for test in run_tests.read_list(path) if test[1] == "ci"]


def newest_source():
    paths = (glob.glob(os.path.join(ROOT, "rtl", "**", "*.sv*"), recursive=True)
             + glob.glob(os.path.join(COVER_DIR, "*.sv*")))
    return max(paths, key=os.path.getmtime)


def data_files(data_dir):
    """Data files of the present ci tests, never those of an old or xfail test.
    Every coverage run leaves a marker, so a run without its data file fails."""
    names = ci_tests()
    newest = newest_source()
    missing = []
    files = []
    unmeasured = []
    for name in names:
        folder = os.path.join(data_dir, name)
        result = os.path.join(folder, "result")
        if not os.path.exists(result):
            missing.append(name + " (not run)")
            continue
        if open(result).read().strip() != "PASS":
            missing.append(name + " (failed)")
            continue
        if os.path.getmtime(result) < os.path.getmtime(newest):
            missing.append(f"{name} (run before {os.path.relpath(newest, ROOT)} changed)")
            continue
        runs = sorted(glob.glob(os.path.join(folder, "*.run")))
        for run in runs:
            data = run[:-len(".run")] + ".dat"
            if not os.path.exists(data) or os.path.getsize(data) == 0:
                missing.append(f"{name} (a run wrote no data, {os.path.basename(data)})")
            else:
                files.append(data)
        if not runs:
            unmeasured.append(name)
    if not files:
        fail(f"no coverage data under {os.path.relpath(data_dir, ROOT)}")
    return files, missing, unmeasured


def merge(files, merged):
    result = subprocess.run(["verilator_coverage", "--write", merged] + files,
                            cwd=ROOT, capture_output=True, text=True)
    if result.returncode != 0 or not os.path.exists(merged):
        print(result.stdout + result.stderr)
        fail("verilator_coverage could not merge the data")


def read_points(path):
    """Yields the fields and count of every point in a coverage data file."""
    entry = re.compile(r"^C '(.*)' (\d+)$")
    with open(path, errors="replace") as handle:
        for number, line in enumerate(handle, 1):
            if line.startswith("#") or not line.strip():
                continue
            match = entry.match(line.rstrip("\n"))
            if not match:
                fail(f"{path}:{number}: cannot parse the coverage line")
            fields = {}
            for part in match.group(1).split("\x01")[1:]:
                key, _, value = part.partition("\x02")
                fields[key] = value
            yield fields, int(match.group(2))


def line_list(text):
    lines = set()
    for part in text.split(","):
        if not part:
            continue
        first, _, last = part.partition("-")
        lines.update(range(int(first), int(last or first) + 1))
    return lines


# EXCLUSIONS
def read_exclusions():
    """Reads file | lines | kind | reason rows. Every row must give a reason."""
    rows = []
    if not os.path.exists(EXCLUSIONS):
        fail(f"{os.path.relpath(EXCLUSIONS, ROOT)} is missing")
    with open(EXCLUSIONS) as handle:
        for number, line in enumerate(handle, 1):
            line = line.strip()
            if not line or line.startswith("#"):
                continue
            fields = [field.strip() for field in line.split("|")]
            where = f"{os.path.relpath(EXCLUSIONS, ROOT)}:{number}"
            if (len(fields) != 4 or fields[2] not in ("line", "branch", "all")
                    or not re.fullmatch(r"\d+(-\d+)?|assertions|return", fields[1])
                    or not fields[3]):
                fail(f"{where}: cannot parse '{line}'")
            path, span, kind, reason = fields
            if not os.path.exists(os.path.join(ROOT, path)):
                fail(f"{where}: no file {path}")
            if span == "return":
                if not os.path.isdir(os.path.join(ROOT, path)):
                    fail(f"{where}: a return row names a folder")
                lines = None
            elif span == "assertions":
                lines = assertion_lines(path, where)
            else:
                lines = line_list(span)
            rows.append({"path": path, "lines": lines, "kind": kind,
                         "reason": reason, "used": 0, "text": line, "points": {}})
    return rows


def assertion_lines(path, where):
    """Lines of the file's `ifndef SYNTHESIS blocks, which hold only assertions."""
    with open(os.path.join(ROOT, path)) as handle:
        text = handle.read().splitlines()
    lines = set()
    depth = 0
    for number, line in enumerate(text, 1):
        words = line.split()
        word = words[0] if words else ""
        if depth == 0 and words[:2] == ["`ifndef", "SYNTHESIS"]:
            depth = 1
        elif depth:
            depth += word in ("`ifdef", "`ifndef")
            depth -= word == "`endif"
        else:
            continue
        lines.add(number)
    if not lines:
        fail(f"{where}: {path} has no `ifndef SYNTHESIS block")
    return lines


SOURCES = {}


def source_line(path, number):
    if path not in SOURCES:
        with open(os.path.join(ROOT, path)) as handle:
            SOURCES[path] = handle.read().splitlines()
    text = SOURCES[path]
    return text[number - 1].strip() if 0 < number <= len(text) else ""


def return_arm(path, number):
    """An if or case arm whose body starts with a return statement."""
    text = source_line(path, number)
    if text.startswith("return") or re.search(r"(\)|:|\belse)\s*return\b", text):
        return True
    if text.endswith("begin"):
        following = number + 1
        while source_line(path, following) == "" and following < number + 4:
            following += 1
        return source_line(path, following).startswith("return")
    return False


def excluded_point(rows, path, number, first, kind, label, count):
    """Return-arm rows, which act on whole points rather than on lines."""
    for row in rows:
        if (row["lines"] is None and path.startswith(row["path"].rstrip("/") + "/")
                and row["kind"] in (kind, "all") and return_arm(path, first)):
            row["used"] += 1
            key = f"{path}:{number} {kind} {label}"
            row["points"][key] = row["points"].get(key, 0) + count
            return True
    return False


def excluded(rows, path, line, kind):
    for row in rows:
        if (row["lines"] is not None and row["path"] == path and line in row["lines"]
                and row["kind"] in (kind, "all")):
            row["used"] += 1
            return True
    return False


# COVER POINTS
def expected_cover_points():
    """Labels written in the cover modules, with the macros' prefixes."""
    prefixes = {"STATE": "c_state_", "MOVE": "c_move_", "EVENT": "c_event_", "GEAR": "c_gear_"}
    labels = []
    for path in sorted(glob.glob(os.path.join(COVER_DIR, "*.sv"))):
        with open(path) as handle:
            for line in handle:
                match = re.match(r"\s*`SDM_COVER_(STATE|MOVE|EVENT|GEAR)\((\w+)", line)
                if match:
                    labels.append(prefixes[match.group(1)] + match.group(2))
                match = re.match(r"\s*`SDM_COVER_PARITY_\w+\((\w+)", line)
                if match:
                    labels.append("c_" + match.group(1))
                match = re.match(r"\s*(c_\w+)\s*:", line)
                if match:
                    labels.append(match.group(1))
    return labels


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--data", default=os.path.join(ROOT, "build", "coverage", "data"))
    parser.add_argument("--annotate", action="store_true",
                        help="also write annotated sources to build/coverage/annotated")
    args = parser.parse_args()

    files, missing, unmeasured = data_files(args.data)
    merged = os.path.join(ROOT, "build", "coverage", "merged.dat")
    exclusions = read_exclusions()
    merge(files, merged)

    # Points of one source location are summed over builds and instances
    lines = {}  # (path, line) -> counts of the line points that hold it
    branches = {}  # (path, line, column, comment) -> count
    covers = {}  # label -> count
    for fields, count in read_points(merged):
        path = os.path.relpath(os.path.join(ROOT, fields.get("f", "")), ROOT)
        kind = fields.get("t", "")
        if kind == "user" or fields.get("page", "").startswith("v_user"):
            covers[fields.get("o", "")] = covers.get(fields.get("o", ""), 0) + count
            continue
        if not COUNTED.match(path):
            continue
        if kind == "line":
            block = (path, fields.get("l"), fields.get("n"), fields.get("o"))
            spans = sorted(line_list(fields.get("S", fields.get("l", ""))))
            arm = spans and fields.get("o") != "block"
            if arm and excluded_point(exclusions, path, int(fields.get("l")), spans[0], "line",
                                      fields.get("o"), count):
                continue
            for number in spans:
                lines.setdefault((path, number), {})
                lines[(path, number)][block] = lines[(path, number)].get(block, 0) + count
        elif kind == "branch":
            number = int(fields.get("l", 0))
            if fields.get("o") in ("if", "elsif") and excluded_point(
                    exclusions, path, number, number, "branch", fields.get("o"), count):
                continue
            key = (path, number, fields.get("n"), fields.get("o"))
            branches[key] = branches.get(key, 0) + count

    # A line is hit when every block that holds it ran
    units = {}
    missed_lines = {}
    missed_branches = {}
    for (path, number), blocks in sorted(lines.items()):
        if excluded(exclusions, path, number, "line"):
            continue
        unit = units.setdefault(COUNTED.match(path).group(1), [0, 0, 0, 0])
        unit[1] += 1
        if all(count > 0 for count in blocks.values()):
            unit[0] += 1
        else:
            missed_lines.setdefault(path, []).append(number)
    for (path, number, _, comment), count in sorted(branches.items()):
        if excluded(exclusions, path, number, "branch"):
            continue
        unit = units.setdefault(COUNTED.match(path).group(1), [0, 0, 0, 0])
        unit[3] += 1
        if count > 0:
            unit[2] += 1
        else:
            missed_branches.setdefault(path, []).append(f"{number} {comment}")

    # REPORT
    failures = [f"no coverage data from {name}" for name in missing]
    # Every module with procedural code must have been built with coverage. Packages
    # and modules of instances and assigns alone carry no points.
    present = {path for path, _ in lines} | {key[0] for key in branches}
    for path in sorted(glob.glob(os.path.join(ROOT, "rtl", "*", "*.sv"))):
        name = os.path.relpath(path, ROOT)
        if not COUNTED.match(name) or name.endswith("_pkg.sv") or name in present:
            continue
        with open(path) as handle:
            if re.search(r"\b(always\w*|function|initial)\b", handle.read()):
                failures.append(f"no coverage data for {name}")
    print(f"{len(files)} data files from {os.path.relpath(args.data, ROOT)}")
    print(f"ci tests that simulate no RTL: {' '.join(unmeasured) or 'none'}")
    print(f"{'unit':12s} {'lines':>15s} {'branches':>17s}")
    total = [0, 0, 0, 0]
    for name in sorted(units):
        counts = units[name]
        total = [a + b for a, b in zip(total, counts)]
        print(row(name, counts))
        for label, hit, count in (("lines", counts[0], counts[1]),
                                  ("branches", counts[2], counts[3])):
            if count == 0 or 100.0 * hit / count < TARGET:
                failures.append(f"rtl/{name} {label} under {TARGET:.0f}%")
    print(row("total", total))
    for label, hit, count in (("lines", total[0], total[1]), ("branches", total[2], total[3])):
        if count == 0 or 100.0 * hit / count < TARGET:
            failures.append(f"total {label} under {TARGET:.0f}%")

    print("\nexclusions")
    for item in exclusions:
        print(f"  {item['text']}  ({item['used']} points)")
        for point, count in sorted(item["points"].items()):
            print(f"    {point}, count {count}")
        if item["used"] == 0:
            failures.append(f"exclusion matches no point: {item['text']}")

    print("\ncover points")
    expected = expected_cover_points()
    for label in expected:
        count = covers.get(label)
        state = "not built" if count is None else ("MISSED" if count == 0 else f"{count}")
        print(f"  {label:36s} {state}")
        if not count:
            state = "never built" if count is None else "never hit"
            failures.append(f"cover point {label} {state}")
    for label in sorted(set(covers) - set(expected)):
        failures.append(f"cover point {label} is not in the expected list")

    with open(os.path.join(ROOT, "build", "coverage", "missed.txt"), "w") as handle:
        for path in sorted(set(missed_lines) | set(missed_branches)):
            handle.write(f"{path}\n")
            if path in missed_lines:
                handle.write("  lines " + " ".join(map(str, missed_lines[path])) + "\n")
            for item in missed_branches.get(path, []):
                handle.write(f"  branch {item}\n")
    print("\nmissed lines and branches listed in build/coverage/missed.txt")

    if args.annotate:
        subprocess.run(["verilator_coverage", "--annotate",
                        os.path.join(ROOT, "build", "coverage", "annotated"), merged], cwd=ROOT)

    if failures:
        print()
        for item in failures:
            print(f"FAIL: {item}")
        sys.exit(1)
    print("PASS: coverage at target")


def row(name, counts):
    def percent(hit, count):
        return f"{100.0 * hit / count:5.1f}%" if count else "  n/a "
    return (f"{name:12s} {counts[0]:6d}/{counts[1]:<6d}{percent(counts[0], counts[1])} "
            f"{counts[2]:6d}/{counts[3]:<6d}{percent(counts[2], counts[3])}")


if __name__ == "__main__":
    main()
