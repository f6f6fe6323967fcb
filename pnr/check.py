#!/usr/bin/env python3
"""Layout checks of the reduced survey build."""

import argparse
import fnmatch
import glob
import json
import os
import re
import sys

CORNERS = {"WC": "slow", "BC": "fast"}
CHECKS = {"max": "setup", "min": "hold"}
SLACK = re.compile(r"^\s*(-?[0-9.]+)\s+slack \((MET|VIOLATED)\)")
PORT = re.compile(r"^\s*(input|output|inout)\s+(?:wire\s+)?(?:\[(\d+):(\d+)\]\s*)?(.+?);")
PORT_DELAY = re.compile(r"^set_(input|output)_delay\s.*?-(min|max)\b.*\[get_ports\s+(?:\{([^}]*)\}|([^\]\s]+))\]")
CLOCK_PORT = re.compile(r"^create_clock\s.*\[get_ports\s+(?:\{([^}]*)\}|([^\]\s]+))\]")
CROSSING = re.compile(r"^crossing (\S+) to (\S+)$")
ELAPSED = re.compile(r"Elapsed time: (\S+)\[h:\]min:sec\. .*Peak memory: (\d+)KB")


def read(path):
    if not os.path.exists(path):
        raise FileNotFoundError(f"missing report {path}")
    with open(path) as handle:
        return handle.read().splitlines()


def worst_slack(path):
    slacks = [float(match.group(1)) for match in map(SLACK.match, read(path)) if match]
    if not slacks:
        raise ValueError(f"no slack in {path}")
    return min(slacks)


def crossing_slacks(path):
    """Worst slack of each clock pair in a crossing report, None for a pair without a timed path."""
    slacks = {}
    pair = None
    for line in read(path):
        match = CROSSING.match(line)
        if match:
            pair = f"{match.group(1)} to {match.group(2)}"
            slacks[pair] = None
            continue
        match = SLACK.match(line)
        if match and pair is not None:
            slack = float(match.group(1))
            slacks[pair] = slack if slacks[pair] is None else min(slacks[pair], slack)
    if not slacks:
        raise ValueError(f"no clock pair in {path}")
    return slacks


def failing_endpoints(path):
    count = 0
    for line in read(path):
        fields = line.replace("(VIOLATED)", "").split()
        if len(fields) >= 4:
            try:
                count += float(fields[-1]) < 0
            except ValueError:
                pass
    return count


def drc_count(path):
    return sum(line.strip().startswith("violation type") for line in read(path))


def routing(path):
    figures = {}
    for line in read(path):
        name, _, value = line.rpartition(" ")
        figures[name] = int(value)
    return figures


def top_ports(path, top):
    """Port bits of the top module of a netlist, by direction."""
    ports = {}
    inside = False
    for line in read(path):
        if line.startswith("module "):
            inside = line.split()[1].split("(")[0] == top
        elif inside and line.startswith("endmodule"):
            break
        match = PORT.match(line) if inside else None
        if match:
            direction, high, low, names = match.groups()
            for name in names.replace(",", " ").split():
                name = name.lstrip("\\")
                if high is None:
                    ports[name] = direction
                else:
                    step = 1 if int(low) <= int(high) else -1
                    for bit in range(int(low), int(high) + step, step):
                        ports[f"{name}[{bit}]"] = direction
    if not ports:
        raise ValueError(f"no ports of {top} in {path}")
    return ports


def port_delays(path):
    """Ports of each kind of delay in the final constraints, and the clock ports."""
    delays = {}
    clocks = set()
    for line in read(path):
        match = PORT_DELAY.match(line)
        if match:
            direction, delay, braced, plain = match.groups()
            delays.setdefault((direction, delay), set()).update((braced or plain).split())
        match = CLOCK_PORT.match(line)
        if match:
            clocks.update((match.group(1) or match.group(2)).split())
    return delays, clocks


def matches(port, patterns):
    base = port.split("[")[0]
    return any(pattern in (port, base) or fnmatch.fnmatchcase(port, pattern.replace("[", "[[]"))
               for pattern in patterns)


def seconds(text):
    total = 0.0
    for part in text.split(":"):
        total = total * 60 + float(part)
    return total


def step_times(log_dir):
    steps = []
    for path in sorted(glob.glob(os.path.join(log_dir, "*.log"))):
        for line in read(path):
            match = ELAPSED.search(line)
            if match:
                steps.append((os.path.basename(path), seconds(match.group(1)), int(match.group(2))))
    return steps


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("reports")
    parser.add_argument("logs")
    parser.add_argument("results")
    parser.add_argument("--top", default="kg_b1c_survey")
    args = parser.parse_args()

    failures = []
    try:
        # Slack at each corner
        for corner, corner_name in CORNERS.items():
            for delay, check in CHECKS.items():
                prefix = os.path.join(args.reports, f"6_signoff_{corner}_{delay}")
                slack = worst_slack(prefix + "_worst.rpt")
                failing = failing_endpoints(prefix + "_failing.rpt")
                print(f"pnr: {check} at the {corner_name} corner ({corner}): worst slack {slack:.1f} ps, "
                      f"{failing} failing endpoints")
                if slack < 0:
                    failures.append(f"{check} slack at {corner}")

        # Crossing paths between the core and sample clocks at each corner
        for corner, corner_name in CORNERS.items():
            slacks = crossing_slacks(os.path.join(args.reports, f"6_signoff_{corner}_crossing.rpt"))
            untimed = [pair for pair, slack in slacks.items() if slack is None]
            timed = {pair: slack for pair, slack in slacks.items() if slack is not None}
            if timed:
                pair = min(timed, key=timed.get)
                print(f"pnr: crossings at the {corner_name} corner ({corner}): worst slack {timed[pair]:.1f} ps "
                      f"({pair}), {len(timed)} of {len(slacks)} clock pairs timed")
                if timed[pair] < 0:
                    failures.append(f"crossing slack at {corner}")
            if untimed:
                print(f"pnr: no timed crossing path at {corner}: " + ", ".join(untimed))
                failures.append(f"untimed crossings at {corner}")

        # Routing and DRC
        figures = routing(os.path.join(args.reports, "6_signoff_routing.txt"))
        violations = drc_count(os.path.join(args.reports, "5_route_drc.rpt"))
        with open(os.path.join(args.logs, "5_2_route.json")) as handle:
            violations = max(violations, json.load(handle)["detailedroute__route__drc_errors"])
        print(f"pnr: {figures['signal nets']} signal nets, {figures['unrouted nets']} unrouted, "
              f"{violations} router DRC violations")
        if figures["unrouted nets"] or figures["signal nets"] == 0:
            failures.append("unrouted nets")
        if violations:
            failures.append("DRC violations")

        # Minimum and maximum delays on every port but the clocks
        ports = top_ports(os.path.join(args.results, "6_final.v"), args.top)
        delays, clocks = port_delays(os.path.join(args.results, "6_final.sdc"))
        missing = []
        for port, direction in sorted(ports.items()):
            if direction == "inout" or matches(port, clocks):
                continue
            for delay in ("min", "max"):
                if not matches(port, delays.get((direction, delay), ())):
                    missing.append(f"{port} ({delay})")
        print(f"pnr: {len(ports)} port bits, {len(missing)} without a minimum or maximum delay")
        if missing:
            print("pnr: without delay: " + ", ".join(missing[:20]))
            failures.append("port delays")
    except (OSError, ValueError, KeyError) as error:
        print(f"pnr: FAIL {error}")
        return 1

    # Run time and memory by step
    steps = step_times(args.logs)
    if not steps:
        print(f"pnr: FAIL no step times in {args.logs}")
        return 1
    for name, wall, memory in steps:
        print(f"pnr: step {name}: {wall:.0f} s, peak {memory / 1048576:.2f} GB")
    print(f"pnr: layout steps {sum(wall for _, wall, _ in steps) / 60:.1f} min in all, "
          f"peak {max(memory for _, _, memory in steps) / 1048576:.2f} GB")

    if failures:
        print("pnr: FAIL " + ", ".join(failures))
        return 1
    print("pnr: layout checks passed")
    return 0


if __name__ == "__main__":
    sys.exit(main())
