#!/usr/bin/env python3
"""Worst slack by unit and the worst paths from a synthesis log."""

import argparse
import re
import sys

SECTIONS = ["worst slack", "total negative slack", "endpoints", "worst paths", "crossing paths", "cell usage"]
HEADING = re.compile(r"^==== (.+) ====$")
ESTIMATE = re.compile(r"\[FLOW-040\]\s*(.*)$")
ENDPOINT = re.compile(r"^Endpoint (\S+), slack (-?[0-9.]+)(?:, from (\S+))?")
CROSSING = re.compile(r"^crossing (\S+) to (\S+)$")
PATH_STEP = re.compile(r"^\s+[0-9.]+\s+[0-9.]+\s+[v^]\s+(\d+)\s+\S+\s+\S+\s+\S+ -> \S+ \((\S+)\)")


def split_sections(path):
    sections = {"estimate": []}
    current = None
    with open(path) as log:
        for line in log:
            line = line.rstrip("\n")
            estimate = ESTIMATE.search(line)
            if estimate:
                sections["estimate"].append(estimate.group(1))
            match = HEADING.match(line)
            if match:
                current = match.group(1)
                sections[current] = []
            elif current is not None:
                sections[current].append(line)
    return sections


def instances(name):
    # Split a flat name at the dots that are not inside an index
    return re.split(r"\.(?![^\[]*\])", name)


def unit_of(name):
    # Name the unit by the instance below the core, or by the top's own logic
    parts = instances(name)
    if "u_core" in parts:
        index = parts.index("u_core")
        if index + 1 < len(parts) - 1:
            return parts[index + 1]
        return "core"
    return "top"


def block_of(name):
    # Name the block by its instance path without generate indices or the register
    parts = instances(name)[:-1]
    if parts and parts[0] == "u_core":
        parts = parts[1:]
    return ".".join(re.sub(r"\[\d+\]", "", part) for part in parts) or "top"


def read_paths(lines):
    paths = []
    for line in lines:
        match = ENDPOINT.match(line)
        if match:
            paths.append({"end": match.group(1), "slack": float(match.group(2)), "start": "", "cells": 0,
                          "fanout": 0, "fanout_cell": ""})
            continue
        if not paths:
            continue
        if line.startswith("Startpoint "):
            paths[-1]["start"] = line.split()[1].rstrip(",")
        step = PATH_STEP.match(line)
        if step:
            paths[-1]["cells"] += 1
            if int(step.group(1)) > paths[-1]["fanout"]:
                paths[-1]["fanout"] = int(step.group(1))
                paths[-1]["fanout_cell"] = step.group(2)
    return paths


def read_crossings(lines):
    # Split the section by clock pair; a pair without paths keeps an empty list
    crossings = []
    for line in lines:
        match = CROSSING.match(line)
        if match:
            crossings.append({"launch": match.group(1), "capture": match.group(2), "lines": []})
        elif crossings:
            crossings[-1]["lines"].append(line)
    for crossing in crossings:
        crossing["paths"] = read_paths(crossing.pop("lines"))
    return crossings


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("log")
    parser.add_argument("--paths", type=int, default=10)
    args = parser.parse_args()

    print(f"synth report: reading {args.log}")
    sections = split_sections(args.log)
    missing = [name for name in SECTIONS if not any(line.strip() for line in sections.get(name, []))]
    if missing:
        sys.exit(f"synth report: missing sections: {', '.join(missing)}")

    endpoints = []
    for line in sections["endpoints"]:
        match = ENDPOINT.match(line)
        if match:
            endpoints.append((match.group(1), float(match.group(2)), match.group(3) or ""))
    if not endpoints:
        sys.exit("synth report: no endpoint lines")

    worst = {}
    failing = {}
    block_worst = {}
    block_failing = {}
    for end, slack, start in endpoints:
        unit = unit_of(end)
        if unit not in worst or slack < worst[unit][0]:
            worst[unit] = (slack, end, start)
        block = block_of(end)
        if block not in block_worst or slack < block_worst[block][0]:
            block_worst[block] = (slack, end, start)
        if slack < 0:
            failing[unit] = failing.get(unit, 0) + 1
            block_failing[block] = block_failing.get(block, 0) + 1

    print(sections["worst slack"][0].strip())
    print(sections["total negative slack"][0].strip())
    # Print the layout estimate, which reports by fan-out alone can contradict
    for estimate in sections["estimate"]:
        print(f"layout estimate: {estimate}")
    if not sections["estimate"]:
        print("layout estimate: none in the log")
    print()
    print(f"{'unit':<12} {'worst slack ps':>15} {'failing ends':>13}  endpoint")
    for unit, (slack, end, _) in sorted(worst.items(), key=lambda item: item[1][0]):
        print(f"{unit:<12} {slack:15.1f} {failing.get(unit, 0):13d}  {end}")

    print()
    print(f"{'block':<48} {'worst slack ps':>15} {'failing ends':>13}  from")
    for block, (slack, end, start) in sorted(block_worst.items(), key=lambda item: item[1][0])[:args.paths]:
        print(f"{block:<48} {slack:15.1f} {block_failing.get(block, 0):13d}  {start}")

    print()
    print(f"{'crossing':<26} {'worst slack ps':>15}  endpoint")
    crossings = read_crossings(sections["crossing paths"])
    for crossing in crossings:
        pair = f"{crossing['launch']} to {crossing['capture']}"
        if crossing["paths"]:
            path = crossing["paths"][0]
            print(f"{pair:<26} {path['slack']:15.1f}  {path['end']}")
        else:
            print(f"{pair:<26} {'no path':>15}")
    if not crossings:
        print("one clock only")

    print()
    print(f"worst {args.paths} paths")
    for path in read_paths(sections["worst paths"])[:args.paths]:
        print(f"{path['slack']:9.1f} ps  {path['cells']:3d} cells  fan-out {path['fanout']:4d} ({path['fanout_cell']})")
        print(f"           from {path['start']}")
        print(f"           to   {path['end']}")
    return 0


if __name__ == "__main__":
    sys.exit(main())
