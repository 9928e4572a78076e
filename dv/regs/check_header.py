#!/usr/bin/env python3
"""Checks the C register header against the RTL register package."""
import os
import re
import subprocess
import sys
import tempfile

ROOT = os.path.dirname(os.path.dirname(os.path.dirname(os.path.abspath(__file__))))
PKG = os.path.join(ROOT, "rtl", "regs", "sdm_regs_pkg.sv")
TYPES = os.path.join(ROOT, "rtl", "common", "sdm_pkg.sv")
HEADER = os.path.join(ROOT, "include", "sdm_regs.h")
SPEC = os.path.join(ROOT, "doc", "interface.rst")

# Package names whose header name is not SDM_ plus the name
SPECIAL = {
    "REG_PROFILE0": "SDM_PROFILE(0)",
    "REG_STICKY0": "SDM_STICKY(0)",
    "REG_CH_CFG0": "SDM_CH_CFG(0, 0)",
    "REG_CH_STATUS0": "SDM_CH_STATUS(0, 0)",
}
NOT_IN_HEADER = {"ADDR_W"}


def sv_value(text):
    text = text.replace("_", "")
    match = re.fullmatch(r"(\d+)?'([hdb])([0-9a-fA-F]+)", text)
    if match:
        return int(match.group(3), {"h": 16, "d": 10, "b": 2}[match.group(2)])
    return int(text, 0)


def package_values():
    values = {}
    with open(PKG) as handle:
        for line in handle:
            match = re.match(r"\s*localparam\s+(?:int|logic\s*\[[^]]+\])\s+(\w+)\s*=\s*([^;]+);", line)
            if match and match.group(1) not in NOT_IN_HEADER:
                values[match.group(1)] = sv_value(match.group(2).strip())
    with open(TYPES) as handle:
        text = handle.read()
    body = re.search(r"typedef enum logic \[3:0\] \{(.*?)\} event_e;", text, re.S).group(1)
    for name, value in re.findall(r"(EVT_\w+)\s*=\s*([^,\s]+)", body):
        values[name] = sv_value(value)
    values["NUM_CH"] = int(re.search(r"localparam int NUM_CH = (\d+);", text).group(1))
    return values


def header_name(name):
    if name in SPECIAL:
        return SPECIAL[name]
    if name.startswith("REG_"):
        return "SDM_" + name[4:]
    return "SDM_" + name


def header_values(names):
    source = ['#include <stdio.h>', '#include "sdm_regs.h"', "int main(void) {"]
    for name in names:
        source.append(f'  printf("%s %lu\\n", "{name}", (unsigned long)({name}));')
    source.append("  return 0;\n}\n")
    with tempfile.TemporaryDirectory() as folder:
        program = os.path.join(folder, "dump.c")
        with open(program, "w") as handle:
            handle.write("\n".join(source))
        binary = os.path.join(folder, "dump")
        subprocess.run(["gcc", "-std=c99", "-Wall", "-Werror", "-I", os.path.dirname(HEADER),
                        program, "-o", binary], check=True)
        output = subprocess.run([binary], check=True, capture_output=True, text=True).stdout
    return {line.rsplit(" ", 1)[0]: int(line.rsplit(" ", 1)[1]) for line in output.splitlines()}


def recommended_resets():
    """Word and Reset columns of the specification's Recommended settings table."""
    with open(SPEC) as handle:
        text = handle.read()
    section = re.search(r"\nRecommended settings\n~+\n(.*?)\n\S[^\n]*\n~+\n", text, re.S)
    if section is None:
        return {}
    rows = re.findall(r"\* - ``(\w+)``\n\s+- (0x[0-9A-Fa-f]{8})\n", section.group(1))
    return {word: int(value, 16) for word, value in rows}


def main():
    package = package_values()
    names = {name: header_name(name) for name in package}
    header = header_values(sorted(set(names.values())))
    errors = []
    for name, value in sorted(package.items()):
        seen = header[names[name]]
        if seen != value:
            errors.append(f"{name}: package {value:#x}, header {names[name]} = {seen:#x}")
    with open(HEADER) as handle:
        defined = set(re.findall(r"#define\s+(SDM_\w+)", handle.read())) - {"SDM_REGS_H"}
    covered = {re.sub(r"\(.*", "", value) for value in names.values()}
    for extra in sorted(defined - covered):
        errors.append(f"{extra} is in the header but not in the package")
    # Reset values against the specification, which must list TIMEOUT among them
    resets = recommended_resets()
    compared = [word for word in resets if f"{word}_RESET" in package]
    if "TIMEOUT" not in compared:
        errors.append("the Recommended settings table gives no TIMEOUT reset to compare")
    for word in compared:
        if resets[word] != package[f"{word}_RESET"]:
            errors.append(f"{word}_RESET: package {package[f'{word}_RESET']:#x}, "
                          f"specification {resets[word]:#x}")
    print(f"{len(package)} names compared, {len(compared)} reset values against the specification")
    for error in errors:
        print("  " + error)
    print("FAIL" if errors else "PASS")
    sys.exit(1 if errors else 0)


if __name__ == "__main__":
    main()
