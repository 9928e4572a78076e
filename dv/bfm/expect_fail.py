#!/usr/bin/env python3
"""Runs a deliberately broken testbench and passes only if the run fails for the named reason."""
import subprocess
import sys


def main():
    if len(sys.argv) < 3:
        sys.exit("usage: expect_fail.py PATTERN COMMAND...")
    pattern = sys.argv[1]
    result = subprocess.run(sys.argv[2:], capture_output=True, text=True)
    lines = (result.stdout + result.stderr).splitlines()

    # The run's own failure lines are expected here, so they are shown renamed
    for line in lines[:12]:
        print("  run: " + line.replace("FAIL", "fail"))
    caught = any(pattern in line for line in lines if line.startswith("FAIL: axis_"))
    if result.returncode == 0:
        print("FAIL: the broken run exited 0")
        sys.exit(1)
    if not caught:
        print(f"FAIL: no checker line names '{pattern}'")
        sys.exit(1)
    print(f"broken run failed with exit {result.returncode} and '{pattern}'")
    print("PASS")


if __name__ == "__main__":
    main()
