#!/usr/bin/env python3
"""Expand nested -f file lists into one ordered list of absolute source paths."""
import os
import sys


def expand(path, root, seen, out):
    with open(path) as handle:
        for number, raw in enumerate(handle, 1):
            line = raw.split("//")[0].strip()
            if not line or line.startswith("#"):
                continue
            if line.startswith("-f "):
                expand(os.path.join(root, line[3:].strip()), root, seen, out)
            elif line.startswith("-") or " " in line:
                sys.exit(f"{path}:{number}: cannot parse '{line}'")
            else:
                source = os.path.join(root, line)
                if not os.path.isfile(source):
                    sys.exit(f"{path}:{number}: missing {line}")
                if source not in seen:
                    seen.add(source)
                    out.append(source)


def main():
    root = os.getcwd()
    seen, out = set(), []
    for path in sys.argv[1:]:
        expand(os.path.join(root, path), root, seen, out)
    if not out:
        sys.exit("no sources")
    print(" ".join(out))


if __name__ == "__main__":
    main()
