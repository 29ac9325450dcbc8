#!/usr/bin/env python3
"""Runs the fill_place test of the top-level testbench over outage places.

Each run sends a stream of single-packet spectra at the full rate, stops the source at a chosen place and resumes it
with a jump, a restart, or two jumps, and counts the packets lost to overflow without the reference model. The
command that runs one test is given whole by --run; the plusargs of each run are added to it.

Modes:
  search   the smallest longest jump over a grid of outage places: every place is run at the current smallest, and a
           place that loses a packet there is bisected to its own longest jump, which becomes the new smallest
  check    every place of the grid at one jump, which must lose no packet
  restart  a restart at every place of the grid and every restart offset given, which must lose no packet
  pairs    two jumps at every place of the grid, the second after the given spacing, which must lose no packet

With --expect-loss, check, restart and pairs pass only if some run lost a packet, to show a stated limit.

A place is the number of spectra sent before the outage (--lives) and the block offset of the first missing
spectrum (--offsets). A run that does not end with its counters printed, or exits non-zero, fails the mode: it is
never read as a pass or as a loss.
"""

import argparse
import concurrent.futures
import re
import shlex
import subprocess
import sys
import time
from pathlib import Path

BLOCK_SPECTRA = 256
COUNTERS = re.compile(r"tb: OVERFLOW (\d+), PACKETS (\d+) of (\d+) delivered, MISSING (\d+) for (\d+) fills")
SUMMARY = re.compile(r"(\d+) passed, (\d+) failed")


class RunError(Exception):
    """A run that ended without a readable result."""


def parse_list(text):
    """Comma-separated integers and ranges first:last:step."""
    values = []
    for part in text.split(","):
        part = part.strip()
        if not part:
            continue
        if ":" in part:
            fields = [int(x) for x in part.split(":")]
            first, last = fields[0], fields[1]
            step = fields[2] if len(fields) > 2 else 1
            values.extend(range(first, last + 1, step))
        else:
            values.append(int(part))
    return values


class Runner:
    def __init__(self, args):
        self.command = shlex.split(args.run)
        test = "jump_bound" if args.stated else "fill_place"
        self.common = [f"+test={test}", "+count_overflow", f"+tm_tiles={args.tiles}", f"+after={args.after}"]
        self.stated = args.stated
        if args.tiers:
            self.common.append("+tiers")
        self.common.extend(args.plusargs.split())
        self.logs = Path(args.logs)
        self.logs.mkdir(parents=True, exist_ok=True)
        self.record = open(self.logs / "runs.txt", "a", encoding="utf-8")
        self.count = 0

    def run(self, name, plusargs):
        """Runs one test and returns its overflow count."""
        log = self.logs / f"{name}.log"
        start = time.time()
        try:
            result = subprocess.run(self.command + self.common + plusargs, stdout=subprocess.PIPE,
                                    stderr=subprocess.STDOUT, text=True, check=False)
        except OSError as error:
            raise RunError(f"{name}: cannot run the testbench: {error}") from error
        log.write_text(result.stdout, encoding="utf-8")
        self.count += 1
        counters = COUNTERS.search(result.stdout)
        summary = SUMMARY.search(result.stdout)
        if result.returncode != 0 or counters is None or summary is None or int(summary.group(2)) != 0:
            raise RunError(f"{name}: exit {result.returncode}, no clean counters or summary, see {log}")
        overflow = int(counters.group(1))
        line = f"{name} {' '.join(plusargs)} OVERFLOW {overflow} {time.time() - start:.0f} s"
        self.record.write(line + "\n")
        self.record.flush()
        print(line, flush=True)
        return overflow


def place_args(live, offset):
    start_offset = (offset - live) % BLOCK_SPECTRA
    return [f"+live={live}", f"+start_offset={start_offset}"]


def jump_run(runner, live, offset, jump, silence):
    if runner.stated:
        return runner.run(f"stated_l{live}_o{offset}", place_args(live, offset) + [f"+silence={silence}"])
    name = f"jump_l{live}_o{offset}_j{jump}"
    return runner.run(name, place_args(live, offset) + [f"+jump={jump}", f"+silence={silence}"])


def grid(args):
    return [(live, offset) for live in parse_list(args.lives) for offset in parse_list(args.offsets)]


def run_all(pool, tasks):
    """Runs (key, callable) pairs and returns {key: result}; any run error ends the mode."""
    futures = {pool.submit(call): key for key, call in tasks}
    results = {}
    for future in concurrent.futures.as_completed(futures):
        try:
            results[futures[future]] = future.result()
        except RunError:
            # Drop the queued runs, so the mode ends once the running ones finish
            for other in futures:
                other.cancel()
            raise
    return results


def bisect_place(pool, runner, args, place, good, bad):
    """Longest passing jump at a place, knowing that good passes and bad loses, with parallel probes."""
    live, offset = place
    # The longest jump of a place that loses at the smallest so far usually lies just below it: probe downwards at
    # growing steps first, then bisect what is left
    steps = [8 << k for k in range(args.jobs)]
    probes = [bad - step for step in steps if good < bad - step]
    if probes:
        results = run_all(pool, [(p, lambda p=p: jump_run(runner, live, offset, p, args.silence)) for p in probes])
        passing = [p for p in probes if results[p] == 0]
        losing = [p for p in probes if results[p] > 0]
        if passing:
            good = max(good, max(passing))
        if losing:
            bad = min([bad] + [p for p in losing if p > good])
    while bad - good > 1:
        count = min(args.jobs, bad - good - 1)
        probes = sorted({good + (bad - good) * (k + 1) // (count + 1) for k in range(count)})
        probes = [p for p in probes if good < p < bad]
        results = run_all(pool, [(p, lambda p=p: jump_run(runner, live, offset, p, args.silence)) for p in probes])
        for probe in probes:
            if results[probe] == 0:
                good = max(good, probe)
        losing = [p for p in probes if results[p] > 0 and p > good]
        bad = min(losing) if losing else bad
    return good


def outcome(args, losing):
    """Exit status: no loss is a pass, unless a loss is expected, as beyond a stated limit."""
    if args.expect_loss:
        if not losing:
            print("fill places: no run lost a packet, but a loss was expected", flush=True)
        return 0 if losing else 1
    return 1 if losing else 0


def mode_search(pool, runner, args):
    places = grid(args)
    smallest = args.jump
    worst = None
    pending = list(places)
    while pending:
        results = run_all(pool, [(place, lambda place=place: jump_run(runner, *place, smallest, args.silence))
                                 for place in pending])
        losing = sorted((p for p in pending if results[p] > 0), key=lambda p: -results[p])
        if not losing:
            break
        place = losing[0]
        smallest = bisect_place(pool, runner, args, place, args.floor, smallest)
        worst = place
        print(f"search: longest jump {smallest} at {place[0]} spectra, outage offset {place[1]}", flush=True)
        pending = losing[1:]
    where = f"at {worst[0]} spectra and outage offset {worst[1]}" if worst else "nowhere below the start"
    print(f"search result: TM_TILES {args.tiles}, tiers {'on' if args.tiers else 'off'}: smallest longest jump "
          f"{smallest} over {len(places)} places, lowered {where}; {runner.count} runs", flush=True)
    return 0


def mode_check(pool, runner, args):
    places = grid(args)
    results = run_all(pool, [(place, lambda place=place: jump_run(runner, *place, args.jump, args.silence))
                             for place in places])
    losing = sorted(p for p in places if results[p] > 0)
    jump = "stated" if args.stated else args.jump
    for live, offset in losing:
        print(f"check: jump {jump} lost {results[(live, offset)]} packets at {live} spectra, outage offset {offset}",
              flush=True)
    print(f"check result: TM_TILES {args.tiles}, tiers {'on' if args.tiers else 'off'}, jump {jump}: "
          f"{len(places) - len(losing)} of {len(places)} places lost no packet", flush=True)
    return outcome(args, losing)


def mode_restart(pool, runner, args):
    tasks = []
    for live, offset in grid(args):
        for restart_offset in parse_list(args.restart_offsets):
            name = f"restart_l{live}_o{offset}_r{restart_offset}"
            plusargs = place_args(live, offset) + [f"+restart_offset={restart_offset}", f"+silence={args.silence}"]
            tasks.append(((live, offset, restart_offset), lambda n=name, a=plusargs: runner.run(n, a)))
    results = run_all(pool, tasks)
    losing = sorted(k for k, v in results.items() if v > 0)
    for live, offset, restart_offset in losing:
        print(f"restart: lost {results[(live, offset, restart_offset)]} packets at {live} spectra, outage offset "
              f"{offset}, restart offset {restart_offset}", flush=True)
    print(f"restart result: TM_TILES {args.tiles}, tiers {'on' if args.tiers else 'off'}: {len(results) - len(losing)} "
          f"of {len(results)} restarts lost no packet", flush=True)
    return outcome(args, losing)


def mode_pairs(pool, runner, args):
    tasks = []
    for live, offset in grid(args):
        for spacing in parse_list(args.spacings):
            name = f"pair_l{live}_o{offset}_j{args.jump}_s{spacing}_k{args.second_jump}"
            plusargs = place_args(live, offset) + [
                f"+jump={args.jump}", f"+silence={args.silence}", f"+second_live={spacing}",
                f"+second_jump={args.second_jump}", f"+second_silence={args.second_silence}"
            ]
            tasks.append(((live, offset, spacing), lambda n=name, a=plusargs: runner.run(n, a)))
    results = run_all(pool, tasks)
    losing = sorted(k for k, v in results.items() if v > 0)
    for live, offset, spacing in losing:
        print(f"pairs: lost {results[(live, offset, spacing)]} packets at {live} spectra, outage offset {offset}, "
              f"second jump {spacing} spectra later", flush=True)
    print(f"pairs result: TM_TILES {args.tiles}, tiers {'on' if args.tiers else 'off'}, jumps {args.jump} and "
          f"{args.second_jump}: {len(results) - len(losing)} of {len(results)} runs lost no packet", flush=True)
    return outcome(args, losing)


def main():
    parser = argparse.ArgumentParser(description=__doc__, formatter_class=argparse.RawDescriptionHelpFormatter)
    parser.add_argument("mode", choices=["search", "check", "restart", "pairs"])
    parser.add_argument("--run", required=True, help="command that runs the testbench once")
    parser.add_argument("--logs", required=True, help="folder for the run logs and runs.txt")
    parser.add_argument("--jobs", type=int, default=4)
    parser.add_argument("--tiles", type=int, default=64, help="TM_TILES")
    parser.add_argument("--tiers", action="store_true", help="every tier enabled")
    parser.add_argument("--lives", default="300,600,900,1200", help="spectra sent before the outage")
    parser.add_argument("--offsets", default="0:255:16", help="block offsets of the first missing spectrum")
    parser.add_argument("--jump", type=int, default=0, help="search: start; check and pairs: the (first) jump")
    parser.add_argument("--floor", type=int, default=8, help="search: a jump known to lose no packet")
    parser.add_argument("--silence", type=int, default=20000, help="cycles of silence before the (first) resume")
    parser.add_argument("--after", type=int, default=600, help="spectra sent after the last resume")
    parser.add_argument("--restart-offsets", default="0,128,240,255")
    parser.add_argument("--spacings", default="0", help="pairs: spectra between the two outages")
    parser.add_argument("--second-jump", type=int, default=0)
    parser.add_argument("--second-silence", type=int, default=20000)
    parser.add_argument("--plusargs", default="", help="more plusargs for every run, such as +margin=32")
    parser.add_argument("--stated", action="store_true",
                        help="check: the longest jump that the testbench holds for the ring, instead of --jump")
    parser.add_argument("--expect-loss", action="store_true",
                        help="check, restart and pairs: pass only if some run lost a packet")
    args = parser.parse_args()
    if args.stated and args.mode != "check":
        parser.error("--stated is for check")
    if args.mode != "restart" and not args.stated and args.jump <= 0:
        parser.error("give --jump")
    if args.mode == "pairs" and args.second_jump <= 0:
        parser.error("give --second-jump")

    runner = Runner(args)
    modes = {"search": mode_search, "check": mode_check, "restart": mode_restart, "pairs": mode_pairs}
    try:
        with concurrent.futures.ThreadPoolExecutor(max_workers=args.jobs) as pool:
            status = modes[args.mode](pool, runner, args)
    except RunError as error:
        print(f"fill places: {error}", file=sys.stderr)
        return 1
    return status


if __name__ == "__main__":
    sys.exit(main())
