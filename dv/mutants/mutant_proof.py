#!/usr/bin/env python3
"""Proves named rows of the mutant table equivalent to the design.

The mutated file is elaborated with the rest of its unit build as the gate
design and the unchanged tree as the gold design, with the RAM macro stubs
as black boxes. Both engines match the registers of the two designs by name
and prove the logic between them for every state, so a pass covers every
input sequence.

* eqy proves each partition with SymbiYosys. Its sat strategy is not used,
  because it passed a planted change in the next-state logic of a register.
* The equiv engine runs the equiv passes of Yosys in one process. It is used
  for units whose eqy partitions run to thousands (sdm_regs), because eqy
  starts a solver per partition.

With --prune the equiv engine first drops, in both designs, the register bits
that reach no output. A fault in a bit that is never read then leaves the two
designs alike, where a match by name would compare the dead bit and fail.
"""
import argparse
import os
import re
import shutil
import subprocess
import sys

ROOT = os.path.dirname(os.path.dirname(os.path.dirname(os.path.abspath(__file__))))
TABLE = os.path.join(ROOT, "dv", "mutants", "table.tsv")
BUILDS = os.path.join(ROOT, "rtl", "builds.txt")
WORK = os.path.join(ROOT, "build", "tests", "mutant_proof")


def rows(ids):
    found = {}
    with open(TABLE) as handle:
        for line in handle:
            fields = line.rstrip("\n").split("\t")
            if fields[0] in ids:
                found[fields[0]] = fields
    return found


def sources(design):
    """Sources of the first unit build that holds the design file, stubs in place of models."""
    with open(BUILDS) as handle:
        for line in handle:
            fields = line.split()
            if not fields or fields[0].startswith("#"):
                continue
            listed = subprocess.run(["python3", "syn/flist.py"] + fields[1:], cwd=ROOT,
                                    capture_output=True, text=True, check=True).stdout.split()
            if os.path.join(ROOT, design) in listed and fields[0] != "sdm_top":
                return listed
    return None


def read_script(files, top, prune=False):
    script = (f"read_slang -D SYNTHESIS {' '.join(files)} --top {top}\n"
              f"prep -top {top}\n"
              "memory_map\nopt_clean\n")
    if prune:
        # Drop the register bits that reach no output, one bit at a time, and tie the wire bits
        # they leave undriven to 0, so that a dead bit cannot fail the match by name. The bits
        # lose their enables too, because equiv_simple does not follow single-bit enable
        # flip-flops back in time.
        script += ("opt -keepdc\nsimplemap t:$*ff* t:$*dff*\ndffunmap\n"
                   "setundef -zero -undriven\nopt_clean\n")
    return script


def run_eqy(folder, files, gate, top):
    with open(os.path.join(folder, "proof.eqy"), "w") as handle:
        handle.write("[gold]\n" + read_script(files, top) + "\n")
        handle.write("[gate]\n" + read_script(gate, top) + "\n")
        handle.write("[strategy sby]\nuse sby\ndepth 4\nengine smtbmc yices\n")
    run = subprocess.run(["eqy", "-f", "-j", "2", "proof.eqy"], cwd=folder, capture_output=True,
                         text=True, timeout=3600)
    tail = run.stdout.splitlines()[-4:]
    print("\n".join(tail))
    return run.returncode == 0 and any("DONE (PASS" in line for line in tail)


def run_equiv(folder, files, gate, top, prune):
    script = ""
    for name, sources in (("gold", files), ("gate", gate)):
        script += "design -reset\n" + read_script(sources, top, prune)
        script += f"rename {top} {name}\ndesign -stash {name}\n"
    script += ("design -reset\ndesign -copy-from gold -as gold gold\n"
               "design -copy-from gate -as gate gate\n"
               "design -copy-from gold =A:blackbox\n"
               "equiv_make gold gate equiv\nhierarchy -top equiv\n"
               "equiv_struct\nequiv_simple -seq 2\nequiv_induct\nequiv_status -assert\n")
    with open(os.path.join(folder, "proof.ys"), "w") as handle:
        handle.write(script)
    run = subprocess.run(["yosys", "-ql", "proof.log", "proof.ys"], cwd=folder,
                         capture_output=True, text=True, timeout=3600)
    with open(os.path.join(folder, "proof.log")) as handle:
        status = [line.strip() for line in handle if "equivalent" in line and "$equiv" in line]
    print("\n".join(status[-2:]))
    return run.returncode == 0


def prove(row, engine_name, prune):
    design = row[3]
    folder = os.path.join(WORK, row[0])
    shutil.rmtree(folder, ignore_errors=True)
    os.makedirs(folder)
    files = sources(design)
    if files is None:
        return f"row {row[0]}: {design} is in no unit build"
    with open(os.path.join(ROOT, design)) as handle:
        lines = handle.read().split("\n")
    modules = [match.group(1) for text in lines
               for match in [re.match(r"module\s+(\w+)", text)] if match]
    if len(modules) != 1:
        return f"row {row[0]}: {design} holds {len(modules)} modules"
    matches = [index for index, text in enumerate(lines) if text.strip() == row[5]]
    if not matches:
        return f"row {row[0]}: line gone"
    number = min(matches, key=lambda index: abs(index - int(row[4]) + 1))
    indent = lines[number][: len(lines[number]) - len(lines[number].lstrip())]
    lines[number] = indent + row[6]
    mutant = os.path.join(folder, "mutant.sv")
    with open(mutant, "w") as handle:
        handle.write("\n".join(lines))
    gate = [mutant if path == os.path.join(ROOT, design) else path for path in files]
    if engine_name == "equiv":
        proved = run_equiv(folder, files, gate, modules[0], prune)
    else:
        proved = run_eqy(folder, files, gate, modules[0])
    if proved:
        return None
    return f"row {row[0]}: not proved by {engine_name}"


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--engine", choices=("eqy", "equiv"), default="eqy")
    parser.add_argument("--prune", action="store_true",
                        help="drop the register bits that reach no output before the match")
    parser.add_argument("ids", nargs="+")
    args = parser.parse_args()
    if args.prune and args.engine != "equiv":
        parser.error("--prune applies to the equiv engine only")
    ids = args.ids
    found = rows(ids)
    missing = [number for number in ids if number not in found]
    if not ids or missing:
        print(f"FAIL: rows {missing or 'none'} not in the mutant table")
        sys.exit(1)
    problems = []
    for number in ids:
        outcome = prove(found[number], args.engine, args.prune)
        print(f"row {number}: {found[number][5]} -> {found[number][6]}: "
              f"{'proved equivalent' if outcome is None else outcome}")
        if outcome is not None:
            problems.append(outcome)
    print("PASS" if not problems else "FAIL: " + "; ".join(problems))
    sys.exit(1 if problems else 0)


if __name__ == "__main__":
    main()
