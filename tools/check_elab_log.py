#!/usr/bin/env python3
"""Elaboration log check."""

import argparse
import re
import sys

# Lines that are expected in a clean log
ACCEPTED = [
    (re.compile(r"^generated-by: gatesyn \S+"), "version"),
    (re.compile(r"^Note: \[BASE-008\] inputs generated-by: unknown$"), "sources carry no generator"),
]

# Lines that fail the design
REFUSED = [
    (re.compile(r"^Warning: \[SV-276\] "), "read past the end of an array"),
]


def classify(line):
    for pattern, name in REFUSED:
        if pattern.search(line):
            return "refused", name
    for pattern, name in ACCEPTED:
        if pattern.search(line):
            return "accepted", name
    return "unclassified", None


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--status", type=int, required=True, help="exit status of the lint run")
    parser.add_argument("log")
    args = parser.parse_args()

    counts = {"accepted": 0, "refused": 0, "unclassified": 0}
    with open(args.log, encoding="utf-8", errors="replace") as log:
        for number, line in enumerate(log, 1):
            line = line.rstrip("\n")
            if not line.strip():
                continue
            kind, name = classify(line)
            counts[kind] += 1
            if kind == "refused":
                print(f"elab: FAIL {name}, {args.log}:{number}: {line}")
            elif kind == "unclassified":
                print(f"elab: FAIL unclassified line, {args.log}:{number}: {line}")

    if counts["accepted"] == 0:
        print(f"elab: FAIL {args.log} holds no version line, so the run did not start")
    print(f"elab: exit status {args.status}, {counts['accepted']} lines accepted, "
          f"{counts['refused']} refused, {counts['unclassified']} unclassified")
    failed = args.status != 0 or counts["refused"] or counts["unclassified"] or not counts["accepted"]
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
