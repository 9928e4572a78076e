#!/usr/bin/env python3
"""Runs the test list and closes with the pass and fail counts."""
import argparse
import concurrent.futures
import glob
import os
import shutil
import signal
import subprocess
import sys
import time

ROOT = os.path.dirname(os.path.dirname(os.path.abspath(__file__)))
COVERAGE_DATA = os.path.join(ROOT, "build", "coverage", "data")


def read_list(path):
    tests = []
    with open(path) as handle:
        for number, line in enumerate(handle, 1):
            line = line.strip()
            if not line or line.startswith("#"):
                continue
            fields = [field.strip() for field in line.split("|")]
            if len(fields) != 4 or fields[1] not in ("ci", "xfail", "long", "target"):
                sys.exit(f"{path}:{number}: cannot parse '{line}'")
            name, kind, timeout, command = fields
            tests.append((name, kind, int(timeout), command))
    return tests


def run(test, log_dir, timeout_scale):
    name, kind, timeout, command = test
    timeout *= timeout_scale
    log = os.path.join(log_dir, name + ".log")
    env = dict(os.environ)
    # Each test writes its coverage data to its own folder. Coverage builds
    # run slower, so their time-outs are doubled.
    if env.get("SDM_COVERAGE"):
        data = os.path.join(COVERAGE_DATA, name)
        shutil.rmtree(data, ignore_errors=True)
        os.makedirs(data)
        env["SDM_COVERAGE_DATA"] = data
        timeout *= 2
    start = time.time()
    # A test runs in a process group of its own, so a time-out also stops the
    # build or simulation that its shell started
    with open(log, "w") as out:
        process = subprocess.Popen(command, shell=True, cwd=ROOT, stdout=out, env=env,
                                   stderr=subprocess.STDOUT, start_new_session=True)
        try:
            code = process.wait(timeout=timeout)
        except subprocess.TimeoutExpired:
            os.killpg(process.pid, signal.SIGKILL)
            process.wait()
            code = "timeout"
    with open(log) as handle:
        text = handle.read()
    passed = code == 0 and "PASS" in text and "FAIL" not in text
    if env.get("SDM_COVERAGE"):
        with open(os.path.join(env["SDM_COVERAGE_DATA"], "result"), "w") as handle:
            handle.write("PASS\n" if passed else "FAIL\n")
    return name, kind, passed, code, time.time() - start, log


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--list", action="append",
                        help="test list, default dv/tests.txt and dv/*/tests.txt")
    parser.add_argument("--kind", default="ci", help="ci, long or target")
    parser.add_argument("--jobs", type=int, default=os.cpu_count())
    parser.add_argument("--timeout-scale", type=float, default=1.0,
                        help="stretches every time-out, for a loaded machine")
    parser.add_argument("names", nargs="*")
    args = parser.parse_args()

    lists = args.list or ([os.path.join(ROOT, "dv", "tests.txt")]
                          + sorted(glob.glob(os.path.join(ROOT, "dv", "*", "tests.txt"))))
    tests = [test for path in lists for test in read_list(path)]
    kinds = {"ci": ("ci", "xfail"), "long": ("long",), "target": ("target",)}[args.kind]
    tests = [t for t in tests if t[1] in kinds and (not args.names or t[0] in args.names)]
    # Longest time-outs first, so the long simulations do not start last
    tests.sort(key=lambda test: -test[2])
    log_dir = os.path.join(ROOT, "build", "logs")
    os.makedirs(log_dir, exist_ok=True)

    passed = failed = known = 0
    with concurrent.futures.ThreadPoolExecutor(max_workers=args.jobs) as pool:
        results = pool.map(lambda test: run(test, log_dir, args.timeout_scale), tests)
        for name, kind, ok, code, seconds, log in results:
            if kind == "xfail":
                known += 1
                state = "known issue, passed" if ok else "known issue, failed"
            elif ok:
                passed += 1
                state = "PASS"
            else:
                failed += 1
                state = f"FAIL (exit {code}, log {os.path.relpath(log, ROOT)})"
            print(f"{name:40s} {seconds:7.1f} s  {state}", flush=True)
            if kind != "xfail" and not ok:
                with open(log) as handle:
                    tail = handle.read().splitlines()[-20:]
                print("\n".join("    " + line for line in tail))
    if not tests:
        print("no test selected")
        failed += 1
    print(f"{known} known issues run outside the count")
    print(f"{passed} passed, {failed} failed")
    sys.exit(1 if failed else 0)


if __name__ == "__main__":
    main()
