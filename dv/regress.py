#!/usr/bin/env python3
"""Run test jobs in parallel and report one closing line."""

import argparse
import concurrent.futures
import os
import re
import subprocess
import sys
import time

CLOSING = re.compile(r"^\s*(?:\w+:\s*)?(\d+) passed, (\d+) failed", re.MULTILINE)


def read_known(path):
    known = {}
    if not os.path.exists(path):
        return known
    with open(path) as handle:
        for line in handle:
            line = line.strip()
            if not line or line.startswith("#"):
                continue
            name, _, reason = line.partition(" ")
            known[name] = reason.strip()
    return known


def run_job(name, target, log_dir, timeout):
    log_path = os.path.join(log_dir, name + ".log")
    start = time.time()
    try:
        result = subprocess.run(
            ["make", "--no-print-directory", "-s", target],
            stdout=subprocess.PIPE,
            stderr=subprocess.STDOUT,
            timeout=timeout,
            text=True,
            errors="replace",
        )
        output, code = result.stdout, result.returncode
    except subprocess.TimeoutExpired as error:
        output = (error.stdout or "") if isinstance(error.stdout, str) else ""
        output += f"\nwall-clock time-out after {timeout} s\n"
        code = -1
    with open(log_path, "w") as handle:
        handle.write(output)
    closing = CLOSING.findall(output)
    checks_passed = int(closing[-1][0]) if closing else 0
    checks_failed = int(closing[-1][1]) if closing else 0
    # A run passes only with a zero exit code, a closing line and no failed check
    ok = code == 0 and bool(closing) and checks_failed == 0 and checks_passed > 0
    return name, ok, code, checks_passed, checks_failed, time.time() - start, log_path


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("jobs", nargs="+", help="name=make-target pairs")
    parser.add_argument("--known", default="dv/known_failures.txt")
    parser.add_argument("--logs", default="build/logs")
    parser.add_argument("--parallel", type=int, default=os.cpu_count() or 2)
    parser.add_argument("--timeout", type=int, default=1200)
    args = parser.parse_args()

    os.makedirs(args.logs, exist_ok=True)
    known = read_known(args.known)
    jobs = [job.split("=", 1) for job in args.jobs]
    print(f"running {len(jobs)} test runs, {args.parallel} at a time", flush=True)

    passed = failed = known_failed = 0
    with concurrent.futures.ThreadPoolExecutor(max_workers=args.parallel) as pool:
        futures = [pool.submit(run_job, n, t, args.logs, args.timeout) for n, t in jobs]
        for future in concurrent.futures.as_completed(futures):
            name, ok, code, good, bad, seconds, log = future.result()
            detail = f"{good} checks passed, {bad} failed, exit {code}, {seconds:.0f} s"
            if ok:
                passed += 1
                note = " (listed as a known failure, now passes)" if name in known else ""
                print(f"PASS  {name}: {detail}{note}", flush=True)
            elif name in known:
                known_failed += 1
                print(f"KNOWN {name}: {detail}; {known[name]} (log {log})", flush=True)
            else:
                failed += 1
                print(f"FAIL  {name}: {detail} (log {log})", flush=True)

    if known_failed:
        print(f"{known_failed} known failures, listed in {args.known}")
    print(f"{passed} passed, {failed} failed")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
