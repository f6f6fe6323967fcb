#!/usr/bin/env python3
"""Plant a mutant row's fault in a file, on the row's line or the nearest line with its old text."""

import os
import sys


def main():
    path, line = sys.argv[1], int(sys.argv[2])
    old, new = os.environ["MUTANT_OLD"], os.environ["MUTANT_NEW"]
    try:
        lines = open(path).read().split("\n")
    except FileNotFoundError:
        sys.exit(1)
    matches = [k for k, text in enumerate(lines) if text.strip() == old]
    if not matches:
        sys.exit(1)
    nearest = min(matches, key=lambda k: abs(k - (line - 1)))
    lines[nearest] = lines[nearest].replace(old, new)
    open(path, "w").write("\n".join(lines))


if __name__ == "__main__":
    main()
