#!/usr/bin/env python3
"""Prints cells, area, macros and the worst setup paths per unit from a synthesis run."""
import argparse
import re
import sys

# Instance prefixes of sdm_top, most specific first
UNITS = [
    ("u_regs.", "regs"),
    ("u_sample_path.u_ingest.", "ingest"),
    ("u_sample_path.u_sched.", "sched"),
    ("u_sample_path.u_fifo.", "sched"),
    ("u_sample_path.u_agc.", "agc"),
    ("u_sample_path.u_timing.", "timing"),
    ("u_symbol_path.u_sched.", "symsched"),
    ("u_symbol_path.u_recovery.", "recovery"),
    ("u_symbol_path.u_eq.", "eq"),
    ("u_symbol_path.u_carrier.", "carrier"),
    ("u_symbol_path.u_slicer.", "slicer"),
    ("u_symbol_path.u_monitor.", "monitor"),
    ("u_symbol_path.u_output.", "output"),
    ("u_symbol_path.", "top"),
    ("u_sample_path.", "top"),
]


class ReportError(Exception):
    pass


def register_of(pin):
    """Drops bit indices, the Yosys cell suffix and the pin, so that a bus reads as one name."""
    name = pin.replace("\\", "").rsplit("/", 1)[0]
    name = re.sub(r"\$_[A-Z0-9_]+_$", "", name)
    return re.sub(r"\[[0-9]+\]", "", name)


def unit_of(name, design):
    name = name.replace("\\", "")
    if "/" not in name:
        return "port"
    if design != "sdm_top":
        return design
    for prefix, unit in UNITS:
        if name.startswith(prefix):
            return unit
    return "top"


def parse_stat(path):
    cells = area = None
    macros = {}
    with open(path) as handle:
        for line in handle:
            words = line.split()
            match = re.match(r"\s*Chip area for (?:top )?module '\\?(\S+)': ([0-9.]+)", line)
            if match:
                area = float(match.group(2))
            elif re.match(r"\s*\d+\s+[0-9.E+-]+\s+cells$", line.rstrip()):
                cells = int(words[0])
            elif len(words) >= 2 and words[-1].startswith("fake") and words[0].isdigit():
                macros[words[-1]] = macros.get(words[-1], 0) + int(words[0])
    if cells is None or area is None:
        raise ReportError(f"{path}: no cell count or chip area")
    return cells, area, macros


def parse_sta(path):
    summary = {}
    paths = []
    section = None
    seen = set()
    with open(path) as handle:
        for number, raw in enumerate(handle, 1):
            line = raw.rstrip("\n")
            if line.startswith("SECTION "):
                section = line.split()[1]
                seen.add(section)
                continue
            if section == "summary":
                words = line.split()
                if len(words) != 2:
                    raise ReportError(f"{path}:{number}: cannot parse '{line}'")
                summary[words[0]] = words[1]
            elif section == "endpoints":
                words = line.split()
                if len(words) != 4 or words[0] != "path":
                    raise ReportError(f"{path}:{number}: cannot parse '{line}'")
                paths.append((float(words[1]), words[2], words[3]))
    for needed in ("summary", "endpoints", "end"):
        if needed not in seen:
            raise ReportError(f"{path}: section {needed} missing")
    for key in ("design", "clocks", "margin", "instances", "macros", "wns", "tns", "hold_wns"):
        if key not in summary:
            raise ReportError(f"{path}: summary has no {key}")
    if summary["clocks"] == "0":
        raise ReportError(f"{path}: no clock is defined")
    return summary, paths


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("stat", help="yosys synth_stat.txt")
    parser.add_argument("sta", help="output of syn/sta.tcl")
    parser.add_argument("--paths", type=int, default=3, help="worst register pairs printed per unit")
    args = parser.parse_args()

    try:
        cells, area, macros = parse_stat(args.stat)
        summary, paths = parse_sta(args.sta)
    except (OSError, ValueError, ReportError) as error:
        print(f"FAIL {error}")
        return 1

    design = summary["design"]
    macro_total = sum(macros.values())
    if macro_total != int(summary["macros"]):
        print(f"FAIL macro count {macro_total} in the netlist, {summary['macros']} in the database")
        return 1

    # SUMMARY
    print(f"design      {design}")
    print(f"cells       {cells}")
    print(f"area        {area:.1f} um2")
    print(f"macros      {macro_total}")
    for name in sorted(macros):
        print(f"  {name:22s} {macros[name]}")
    print(f"setup WNS   {float(summary['wns']):.1f} ps")
    print(f"setup TNS   {float(summary['tns']):.1f} ps")
    print(f"hold WNS    {float(summary['hold_wns']):.1f} ps")

    # ENDPOINTS PER UNIT
    by_unit = {}
    for slack, start, end in paths:
        by_unit.setdefault(unit_of(end, design), []).append((slack, start, end))
    failing = sum(1 for path in paths if path[0] < 0)
    print(f"failing endpoints {failing}, endpoints under {summary['margin']} ps {len(paths)}")
    for unit in sorted(by_unit, key=lambda name: min(path[0] for path in by_unit[name])):
        group = sorted(by_unit[unit])
        negative = [path[0] for path in group if path[0] < 0]
        print(f"unit {unit}: worst {group[0][0]:.1f} ps, {len(negative)} failing, "
              f"TNS {sum(negative):.1f} ps")
        pairs = {}
        for slack, start, end in group:
            key = (register_of(start), register_of(end))
            worst, count = pairs.get(key, (slack, 0))
            pairs[key] = (min(worst, slack), count + 1)
        ranked = sorted(pairs.items(), key=lambda item: item[1][0])
        for (start, end), (slack, count) in ranked[:args.paths]:
            print(f"  {slack:8.1f} ps  {count:5d} bits  {start}  ->  {end}")
    return 0


if __name__ == "__main__":
    sys.exit(main())
