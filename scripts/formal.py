#!/usr/bin/env python3
"""Runs every SymbiYosys proof under formal/ and prints one line per proof."""
import concurrent.futures
import glob
import os
import re
import shutil
import signal
import subprocess
import sys
import time

ROOT = os.path.dirname(os.path.dirname(os.path.abspath(__file__)))
WORK = os.path.join("build", "formal")
PKG = os.path.join(WORK, "pkg")
TOOLS = ("sby", "yosys", "yosys-abc", "yices-smt2")
JOBS = 4
TIMEOUT = 600

# Small packages for the proofs, made from the shipped ones so they cannot drift. Every
# substitution must match exactly once. The bounded checks use two channels.
SMALL = {
    "INGEST_DEPTH": "4",
    "INTERP_DEPTH": "4",
    "HOLD_DEPTH": "4",
    "ICOUNT_W": "4",
}
# The output proofs carry records of 2-bit fields, since no field steers the unit, in
# rings of 2 records
OUTPUT = {"OUT_FIFO_DEPTH": "8", "DATA_W": "2", "ERR_W": "2", "DEC_W": "2", "HOLD_DEPTH": "2"}
PACKAGES = {
    "sdm_ram_macro_pkg.sv": ("rtl/common/sdm_ram_pkg.sv", {
        "FLOP_LIMIT_BITS": "16",
    }),
    "sdm_pkg.sv": ("rtl/common/sdm_pkg.sv", dict(SMALL, NUM_CH="4", CH_W="2")),
    "sdm_pkg_two.sv": ("rtl/common/sdm_pkg.sv", dict(SMALL, NUM_CH="2", CH_W="1")),
    "sdm_pkg_output.sv": ("rtl/common/sdm_pkg.sv", dict(SMALL, NUM_CH="2", CH_W="1", **OUTPUT)),
    "sdm_pkg_out_fifo.sv": ("rtl/common/sdm_pkg.sv", dict(SMALL, NUM_CH="2", CH_W="1",
                                                          **dict(OUTPUT, OUT_FIFO_DEPTH="2"))),
}


def fail(message):
    print(f"formal: {message}", flush=True)
    sys.exit(1)


def make_packages():
    os.makedirs(PKG, exist_ok=True)
    for target, (source, values) in PACKAGES.items():
        with open(source) as handle:
            text = handle.read()
        for name, value in values.items():
            pattern = re.compile(rf"(localparam int {name} = )[^;]+;")
            text, count = pattern.subn(rf"\g<1>{value};", text)
            if count != 1:
                fail(f"{source} has {count} definitions of {name}, expected one")
        with open(os.path.join(PKG, target), "w") as handle:
            handle.write(text)


def read_options(path):
    """Mode and depth from the [options] section, and the engine line."""
    section = None
    options = {}
    engines = []
    with open(path) as handle:
        for line in handle:
            line = line.strip()
            if not line or line.startswith("#"):
                continue
            if line.startswith("["):
                section = line.strip("[]")
                continue
            if section == "options":
                key, _, value = line.partition(" ")
                options[key] = value.strip()
            elif section == "engines":
                engines.append(line)
    mode = options.get("mode")
    if mode not in ("prove", "bmc"):
        fail(f"{path}: mode '{mode}' is not prove or bmc")
    if len(engines) != 1:
        fail(f"{path}: expected one engine, found {len(engines)}")
    if mode == "bmc" and "depth" not in options:
        fail(f"{path}: a bounded check must state its depth")
    if engines[0].startswith("abc pdr"):
        depth = "unbounded"
    else:
        depth = options.get("depth", "20")
    return mode, depth, engines[0]


def proof_name(path):
    return os.path.splitext(os.path.relpath(path, "formal"))[0].replace(os.sep, "_")


def run(path):
    name = proof_name(path)
    mode, depth, engine = read_options(path)
    workdir = os.path.join(WORK, name)
    start = time.time()
    # sby runs in a session of its own, so a time-out also ends the solvers it started
    process = subprocess.Popen(["sby", "-f", "-d", workdir, path], stdout=subprocess.PIPE,
                               stderr=subprocess.STDOUT, text=True, start_new_session=True)
    try:
        output, _ = process.communicate(timeout=TIMEOUT)
    except subprocess.TimeoutExpired:
        os.killpg(process.pid, signal.SIGKILL)
        process.communicate()
        return name, mode, engine, depth, "TIMEOUT", time.time() - start
    seconds = time.time() - start
    with open(os.path.join(WORK, name + ".log"), "w") as handle:
        handle.write(output)
    done = re.findall(r"DONE \((\w+), rc=(\d+)\)", output)
    if len(done) != 1:
        return name, mode, engine, depth, "UNPARSED", seconds
    status, code = done[0]
    if status == "PASS" and code != "0":
        status = "UNPARSED"
    return name, mode, engine, depth, status, seconds


def main():
    os.chdir(ROOT)
    for tool in TOOLS:
        if shutil.which(tool) is None:
            fail(f"{tool} is not on PATH")
    proofs = sorted(glob.glob(os.path.join("formal", "*", "*.sby")))
    if not proofs:
        fail("no proofs under formal/")
    # Names on the command line pick single proofs, as a mutant run does
    wanted = sys.argv[1:]
    unknown = set(wanted) - {proof_name(path) for path in proofs}
    if unknown:
        fail(f"no proof named {', '.join(sorted(unknown))}")
    if wanted:
        proofs = [path for path in proofs if proof_name(path) in wanted]
    make_packages()

    failed = 0
    start = time.time()
    with concurrent.futures.ThreadPoolExecutor(max_workers=JOBS) as pool:
        for name, mode, engine, depth, status, seconds in pool.map(run, proofs):
            print(f"{name:36s} {mode:5s} {engine:14s} depth {depth:9s} {status:8s} "
                  f"{seconds:6.1f} s", flush=True)
            if status != "PASS":
                failed += 1
    print(f"{len(proofs) - failed} passed, {failed} failed, {time.time() - start:.0f} s")
    sys.exit(1 if failed else 0)


if __name__ == "__main__":
    main()
