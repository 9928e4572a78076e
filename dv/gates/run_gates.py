#!/usr/bin/env python3
"""Gate-level runs of a synthesized netlist from make synth."""
import argparse
import concurrent.futures
import filecmp
import os
import shutil
import subprocess
import sys
import time

ROOT = os.path.dirname(os.path.dirname(os.path.dirname(os.path.abspath(__file__))))
CELL_FILES = ("AO_RVT_TT_201020", "INVBUF_RVT_TT_201020", "OA_RVT_TT_201020",
              "SIMPLE_RVT_TT_201020")
SEQ_FILE = "SEQ_RVT_TT_220101"
PACKAGES = ("rtl/common/sdm_pkg.sv", "rtl/regs/sdm_regs_pkg.sv")
MACRO_LIST = "rtl/macros/macros.f"
HARNESS = ("dv/common/sdm_tb_pkg.sv", "dv/common/channel_gen.sv", "dv/common/apb_bfm.sv",
           "dv/common/axis_source.sv", "dv/common/axis_sink.sv", "dv/top/top_harness_pkg.sv",
           "dv/top/top_harness.sv")
VERILATOR = ["verilator", "--binary", "--timing", "-Wno-fatal", "-Wno-lint", "-Wno-style",
             "-Wno-DECLFILENAME", "-Wno-SPECIFYIGN", "--x-assign", "unique", "--x-initial",
             "unique", "-O2", "-CFLAGS", "-O1"]

# The benches of each netlist: the Verilator bench with its plusargs, and the Icarus
# bench of the reset from an unknown state
BENCHES = {
    "sdm_top": ("tb_gates", HARNESS + ("dv/gates/tb_gates.sv",), ["+samples=5000"],
                "tb_gates_reset"),
    "sdm_output": ("tb_output", ("dv/output/tb_output.sv",), ["+seed=11", "+profile=0"],
                   "tb_gates_reset_output"),
}


class GateError(Exception):
    pass


def macro_files():
    files = []
    with open(os.path.join(ROOT, MACRO_LIST)) as handle:
        for line in handle:
            line = line.strip()
            if line and not line.startswith("#"):
                files.append(os.path.join(ROOT, line))
    return files


def cell_path(flow_home, name):
    path = os.path.join(flow_home, "platforms", "asap7", "verilog", "stdcell",
                        f"asap7sc7p5t_{name}.v")
    if not os.path.isfile(path):
        raise GateError(f"missing cell models {path}")
    return path


def run(command, log, timeout, env=None):
    start = time.time()
    with open(log, "w") as handle:
        try:
            result = subprocess.run(command, cwd=ROOT, stdout=handle, stderr=subprocess.STDOUT,
                                    timeout=timeout, env=env)
        except subprocess.TimeoutExpired as error:
            raise GateError(f"{command[0]} timed out after {timeout} s, log {log}") from error
    with open(log) as handle:
        text = handle.read()
    return result.returncode, text, time.time() - start


def passed(code, text, word):
    return code == 0 and any(line.startswith(word) for line in text.splitlines())


def icarus_reset(bench, netlist, flow_home, work, timeout):
    sources = [os.path.join(ROOT, path) for path in PACKAGES] + macro_files() + [netlist]
    sources += [cell_path(flow_home, name) for name in CELL_FILES + (SEQ_FILE,)]
    sources.append(os.path.join(ROOT, "dv", "gates", bench + ".sv"))
    image = os.path.join(work, "reset.vvp")
    code, text, build = run(["iverilog", "-g2012", "-o", image, "-s", bench] + sources,
                            os.path.join(work, "reset_build.log"), timeout)
    if code != 0 or not os.path.isfile(image):
        raise GateError(f"Icarus build failed, log {work}/reset_build.log")
    code, text, seconds = run(["vvp", "-n", image], os.path.join(work, "reset.log"), timeout)
    if not passed(code, text, "PASS tb_gates_reset"):
        print(text[-3000:])
        raise GateError(f"reset from X failed, log {work}/reset.log")
    print(f"icarus reset   PASS  build {build:.0f} s, run {seconds:.0f} s")
    print("  " + [line for line in text.splitlines() if line.startswith("PASS")][0])


def verilator_build(top, files, work, jobs, timeout):
    obj = os.path.join(work, "obj")
    shutil.rmtree(obj, ignore_errors=True)
    listing = os.path.join(work, "tb.f")
    with open(listing, "w") as handle:
        handle.write("\n".join(files) + "\n")
    code, _, seconds = run(VERILATOR + ["-j", str(jobs), "-Mdir", obj, "--top-module", top,
                                       "-f", listing], os.path.join(work, "build.log"), timeout)
    binary = os.path.join(obj, f"V{top}")
    if code != 0 or not os.path.isfile(binary):
        raise GateError(f"Verilator build failed, log {work}/build.log")
    return binary, seconds


def verilator_test(top, netlist, flow_home, work, jobs, timeout):
    bench, bench_files, plusargs, _ = BENCHES[top]
    cells = [cell_path(flow_home, name) for name in CELL_FILES]
    sources = list(PACKAGES) + macro_files() + [netlist] + cells
    sources += ["dv/gates/asap7_flops.sv"] + list(bench_files)
    # The RTL bench builds beside the netlist, which takes far longer
    with concurrent.futures.ThreadPoolExecutor(max_workers=2) as pool:
        netlist_build = pool.submit(verilator_build, bench, sources, work, jobs, timeout)
        rtl_build = None
        if bench == "tb_gates":
            rtl_work = os.path.join(work, "rtl")
            os.makedirs(rtl_work, exist_ok=True)
            rtl_build = pool.submit(verilator_build, bench, ["-f dv/gates/tb.f"], rtl_work, jobs,
                                    timeout)
        runs = {}
        runs["netlist"], build = netlist_build.result()
        print(f"verilator      built {bench} on the netlist in {build:.0f} s")
        if rtl_build is not None:
            runs["rtl"], build = rtl_build.result()
            print(f"verilator      built {bench} on the RTL in {build:.0f} s")

    logs = {}
    for kind, image in runs.items():
        logs[kind] = os.path.join(work, f"records_{kind}.txt")
        args = [image, "+verilator+rand+reset+2", "+verilator+seed+1"] + plusargs
        if bench == "tb_gates":
            args.append(f"+sink_log={logs[kind]}")
        code, text, seconds = run(args, os.path.join(work, f"run_{kind}.log"), timeout)
        if not passed(code, text, "PASS"):
            print(text[-3000:])
            raise GateError(f"{bench} failed on the {kind}, log {work}/run_{kind}.log")
        summary = [line for line in text.splitlines() if line and not line.startswith("-")]
        print(f"verilator      {bench} PASS on the {kind} in {seconds:.0f} s: {summary[-2]}")

    if "rtl" in runs:
        if not filecmp.cmp(logs["rtl"], logs["netlist"], shallow=False):
            raise GateError(f"the output streams differ: {logs['rtl']} and {logs['netlist']}")
        with open(logs["rtl"]) as handle:
            count = sum(1 for _ in handle)
        print(f"compare        {count} output records, netlist equal to RTL")


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("top", choices=sorted(BENCHES))
    parser.add_argument("netlist")
    parser.add_argument("--jobs", type=int, default=2)
    parser.add_argument("--timeout", type=int, default=7200)
    parser.add_argument("--skip-verilator", action="store_true",
                        help="run the Icarus reset check alone")
    args = parser.parse_args()

    flow_home = os.environ.get("FLOW_HOME", "")
    work = os.path.join(ROOT, "build", "gates", args.top)
    os.makedirs(work, exist_ok=True)
    try:
        if not os.path.isdir(flow_home):
            raise GateError("FLOW_HOME does not point to ORFS")
        netlist = os.path.abspath(args.netlist)
        if not os.path.isfile(netlist):
            raise GateError(f"no netlist {netlist}, run make synth first")
        for tool in ("iverilog", "vvp", "verilator"):
            if shutil.which(tool) is None:
                raise GateError(f"{tool} is not on PATH")
        # The Icarus check runs beside the Verilator builds
        with concurrent.futures.ThreadPoolExecutor(max_workers=1) as pool:
            reset = pool.submit(icarus_reset, BENCHES[args.top][3], netlist, flow_home, work,
                                args.timeout)
            if not args.skip_verilator:
                verilator_test(args.top, netlist, flow_home, work, args.jobs, args.timeout)
            reset.result()
        if args.skip_verilator:
            print("verilator      not run (--skip-verilator)")
            return 1
    except (OSError, GateError) as error:
        print(f"FAIL {error}")
        return 1
    print(f"PASS gates {args.top}")
    return 0


if __name__ == "__main__":
    sys.exit(main())
