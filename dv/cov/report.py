#!/usr/bin/env python3
"""Coverage report of the RTL"""

import argparse
import fnmatch
import os
import re
import sys
from collections import defaultdict

class CoverageError(Exception):
    pass


def read_exclusions(path):
    """Return (glob, first line, last line, reason) for every coverage_off line."""
    exclusions = []
    reason = []
    pattern = re.compile(r'^coverage_off\s+-file\s+"([^"]+)"(?:\s+-lines\s+(\d+)(?:\s*-\s*(\d+))?)?$')
    with open(path) as handle:
        for number, raw in enumerate(handle, 1):
            line = raw.strip()
            if not line:
                reason = []
            elif line == "`verilator_config":
                continue
            elif line.startswith("//"):
                reason.append(line[2:].strip())
            else:
                match = pattern.match(line)
                if not match:
                    raise CoverageError(f"{path}:{number}: cannot read '{line}'")
                if not reason:
                    raise CoverageError(f"{path}:{number}: exclusion without a reason above it")
                first = int(match.group(2)) if match.group(2) else None
                last = int(match.group(3)) if match.group(3) else first
                exclusions.append((match.group(1), first, last, " ".join(reason)))
    return exclusions


def excluded(exclusions, path, line):
    for glob, first, last, _ in exclusions:
        if fnmatch.fnmatch(path, glob) and (first is None or first <= line <= last):
            return True
    return False


def read_points(path):
    """Yield (fields, count) for every point of one coverage file."""
    with open(path, encoding="latin-1") as handle:
        header = handle.readline().strip()
        if header != "# SystemC::Coverage-3":
            raise CoverageError(f"{path}: unknown header '{header}'")
        for number, raw in enumerate(handle, 2):
            match = re.match(r"^C '(.*)' (\d+)$", raw.rstrip("\n"))
            if not match:
                raise CoverageError(f"{path}:{number}: cannot read '{raw.strip()[:80]}'")
            fields = {}
            for item in match.group(1).split("\x01")[1:]:
                key, sep, value = item.partition("\x02")
                if not sep:
                    raise CoverageError(f"{path}:{number}: field without a value")
                fields[key] = value
            for key in ("f", "l", "page"):
                if key not in fields:
                    raise CoverageError(f"{path}:{number}: point without '{key}'")
            yield fields, int(match.group(2))


def cover_name(fields):
    """Name a cover point by its scope inside its checker."""
    hierarchy = fields.get("h", "").replace("__BRA__", "[").replace("__KET__", "]").replace("__DOT__", ".")
    scopes = hierarchy.split(".")
    checkers = [index for index, scope in enumerate(scopes) if re.fullmatch(r"u_\w*chk", scope)]
    if checkers and checkers[-1] + 1 < len(scopes):
        return ".".join(scopes[checkers[-1] + 1:])
    return fields.get("o") or "cover"


def line_list(text):
    lines = set()
    for part in filter(None, text.split(",")):
        first, _, last = part.partition("-")
        lines.update(range(int(first), int(last or first) + 1))
    return lines


def relative(path, root):
    return os.path.relpath(os.path.normpath(os.path.join(root, path)), root)


def percent(hit, total):
    return 100.0 * hit / total if total else 100.0


def ranges(numbers):
    numbers = sorted(numbers)
    groups = []
    for number in numbers:
        if groups and number == groups[-1][1] + 1:
            groups[-1][1] = number
        else:
            groups.append([number, number])
    return ",".join(f"{a}" if a == b else f"{a}-{b}" for a, b in groups)


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--exclude", required=True)
    parser.add_argument("--target", type=float, required=True)
    parser.add_argument("--known", action="append", default=[])
    parser.add_argument("--root", default=".")
    parser.add_argument("--missed", help="file for the uncovered lines of every file")
    parser.add_argument("data", nargs="+")
    args = parser.parse_args()
    root = os.path.abspath(args.root)

    # Read the exclusions
    exclusions = read_exclusions(args.exclude)
    print(f"coverage: {len(exclusions)} exclusions in {args.exclude}")
    for glob, first, last, reason in exclusions:
        lines = f" lines {first}-{last}" if first else ""
        print(f"  excluded {glob}{lines}: {reason}")

    # Sum the counts of each point over runs and instances
    code = defaultdict(int)
    code_lines = {}
    covers = defaultdict(int)
    for path in args.data:
        print(f"coverage: reading {path}")
        for fields, count in read_points(path):
            kind, _, _ = fields["page"].partition("/")
            source = relative(fields["f"], root)
            line = int(fields["l"])
            if kind == "v_user":
                covers[(source, line, cover_name(fields))] += count
            elif kind in ("v_line", "v_branch"):
                if not source.startswith("rtl/") or excluded(exclusions, source, line):
                    continue
                key = (source, line, fields.get("n", ""), fields.get("o", ""), kind)
                code[key] += count
                code_lines[key] = line_list(fields.get("S", ""))
            else:
                raise CoverageError(f"{path}: unexpected coverage type {fields['page']}")
    if not code:
        raise CoverageError("no line coverage of the RTL in the data")

    # Count lines, where a line is hit only when every point on it is
    line_hit = {}
    for key, count in code.items():
        source = key[0]
        for line in code_lines[key]:
            if excluded(exclusions, source, line):
                continue
            line_hit[(source, line)] = line_hit.get((source, line), True) and count > 0
    kinds = sorted({f"{key[4]}:{key[3]}" for key in code})
    print(f"coverage: {len(code)} points of the kinds {' '.join(kinds)}")

    # Add up per unit, a unit being the folder under rtl/
    units = defaultdict(lambda: [0, 0, 0, 0])
    files = defaultdict(lambda: [0, 0, set()])
    for (source, line), hit in line_hit.items():
        unit = source.split("/")[1]
        units[unit][0] += hit
        units[unit][1] += 1
        files[source][0] += 1 - hit
        files[source][1] += 1
        if not hit:
            files[source][2].add(line)
    for key, count in code.items():
        if key[4] == "v_branch":
            unit = key[0].split("/")[1]
            units[unit][2] += count > 0
            units[unit][3] += 1

    print()
    print(f"{'unit':<10} {'lines':>15} {'%':>6} {'branches':>15} {'%':>6}")
    totals = [0, 0, 0, 0]
    for unit in sorted(units):
        lh, lt, bh, bt = units[unit]
        totals = [a + b for a, b in zip(totals, units[unit])]
        print(f"{unit:<10} {lh:>7}/{lt:<7} {percent(lh, lt):6.1f} {bh:>7}/{bt:<7} {percent(bh, bt):6.1f}")
    lh, lt, bh, bt = totals
    line_percent = percent(lh, lt)
    branch_percent = percent(bh, bt)
    print(f"{'total':<10} {lh:>7}/{lt:<7} {line_percent:6.1f} {bh:>7}/{bt:<7} {branch_percent:6.1f}")

    # List the files with the most uncovered lines
    print()
    print("coverage: files with the most uncovered lines")
    for source, (missed, total, _) in sorted(files.items(), key=lambda item: -item[1][0])[:15]:
        print(f"  {missed:>5} of {total:>5} lines missed  {source}")
    if args.missed:
        with open(args.missed, "w") as handle:
            for source in sorted(files):
                if files[source][2]:
                    handle.write(f"{source}: {ranges(files[source][2])}\n")
        print(f"coverage: uncovered lines of every file in {args.missed}")

    # List the cover points
    print()
    print(f"coverage: {len(covers)} cover points")
    shortfalls = []
    for (source, line, name), count in sorted(covers.items()):
        label = f"{os.path.basename(source)}:{line} {name}"
        print(f"  {count:>10}  {label}")
        if count == 0:
            shortfalls.append((f"cover:{os.path.basename(source)}:{name}", f"cover point {label} never hit"))
    if line_percent < args.target:
        shortfalls.append(("line", f"line coverage {line_percent:.1f} % is below the {args.target:g} % target"))
    if branch_percent < args.target:
        shortfalls.append(("branch", f"branch coverage {branch_percent:.1f} % is below the {args.target:g} % target"))

    # Fail on a shortfall unless it is a registered known issue
    print()
    failed = 0
    for name, text in shortfalls:
        if name in args.known:
            print(f"KNOWN ISSUE {text}")
        else:
            print(f"FAILED {text}")
            failed += 1
    met = not shortfalls
    print(f"coverage: requirement {'met' if met else 'NOT MET'}, lines {line_percent:.1f} %, "
          f"branches {branch_percent:.1f} %, {sum(1 for c in covers.values() if c)} of {len(covers)} cover points hit")
    print(f"coverage: {len(shortfalls)} shortfalls, {len(shortfalls) - failed} registered as known issues, {failed} failed")
    return 1 if failed else 0


if __name__ == "__main__":
    try:
        sys.exit(main())
    except (CoverageError, OSError, ValueError) as error:
        print(f"coverage: error: {error}")
        sys.exit(2)
