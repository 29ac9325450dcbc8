#!/usr/bin/env python3
"""Check a gatesyn run of the top: the layout estimate meets the clock, and every port-to-port
path is in the allowed list."""

import argparse
import re
import sys

ENDPOINT = re.compile(r"^Endpoint (\S+), slack (\S+), from (\S+)$")
NO_PATH = "no path is found"
HEADER = re.compile(r"^# from (\S+)$")
ESTIMATE = re.compile(r"\[FLOW-040\] (.*)$")


def base_name(port):
    """Drop the bit index, so that a bus is listed once."""
    return re.sub(r"\[\d+\]$", "", port)


def read_allowed(path):
    allowed = {}
    with open(path) as handle:
        for number, line in enumerate(handle, 1):
            line = line.strip()
            if not line or line.startswith("#"):
                continue
            fields = line.split(None, 2)
            if len(fields) < 3:
                raise ValueError(f"{path}:{number}: needs from, to and a reason")
            allowed[(fields[0], fields[1])] = fields[2]
    return allowed


def read_report(path):
    paths = []
    inputs = 0
    with open(path) as handle:
        lines = handle.read().splitlines()
    for number, line in enumerate(lines, 1):
        text = line.strip()
        if not text or text == NO_PATH:
            continue
        if HEADER.match(text):
            inputs += 1
            continue
        match = ENDPOINT.match(text)
        if not match:
            raise ValueError(f"{path}:{number}: line not understood: {text}")
        paths.append((base_name(match.group(3)), base_name(match.group(1)), match.group(2)))
    return paths, inputs


def check_estimate(log):
    """The FLOW-040 note gives the clock against the layout estimate."""
    with open(log) as handle:
        notes = [match.group(1) for match in map(ESTIMATE.search, handle) if match]
    if len(notes) != 1:
        print(f"clock: FAIL, {len(notes)} FLOW-040 notes in {log}, expected 1")
        return 1
    note = notes[0]
    print(f"clock: {note}")
    if "missed" in note:
        print("clock: FAIL, the layout estimate misses the clock")
        return 1
    if "clock of" not in note:
        print("clock: FAIL, note not understood")
        return 1
    print("clock: PASS")
    return 0


def check_paths(report, allowed_list):
    try:
        allowed = read_allowed(allowed_list)
        paths, inputs = read_report(report)
    except (OSError, ValueError) as error:
        print(f"port paths: FAIL, {error}")
        return 1
    if inputs == 0:
        print(f"port paths: FAIL, {report} names no input port")
        return 1

    print(f"port paths: {len(paths)} paths from {inputs} input ports checked against {allowed_list}")
    seen = set()
    refused = []
    for start, end, slack in paths:
        if (start, end) in allowed:
            seen.add((start, end))
        else:
            refused.append(f"{start} to {end} (slack {slack})")
    for start, end in sorted(seen):
        print(f"port paths: allowed {start} to {end}: {allowed[(start, end)]}")
    for path in sorted(set(refused)):
        print(f"port paths: not allowed: {path}")
    if refused:
        print(f"port paths: FAIL, {len(set(refused))} paths not in the allowed list")
        return 1
    print("port paths: PASS")
    return 0


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("run", help="folder of a synthesis run")
    parser.add_argument("allowed", help="allowed list of port-to-port paths: from, to, reason")
    args = parser.parse_args()

    try:
        clock = check_estimate(f"{args.run}/synth.log")
    except OSError as error:
        print(f"clock: FAIL, {error}")
        clock = 1
    paths = check_paths(f"{args.run}/port_paths.rpt", args.allowed)
    return 1 if clock or paths else 0


if __name__ == "__main__":
    sys.exit(main())
