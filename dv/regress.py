#!/usr/bin/env python3
"""Test runner"""

import argparse
import os
import re
import resource
import shutil
import subprocess
import sys
import tempfile
import threading
import time

CLOSING = re.compile(r"^\s*(?:\w+:\s*)?(\d+) passed, (\d+) failed", re.MULTILINE)
LONGEST = 10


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


def read_times(path):
    """Seconds of each run from the time list, for the order of the runs."""
    times = {}
    if not path or not os.path.exists(path):
        return times
    with open(path) as handle:
        for line in handle:
            fields = line.split("#")[0].split()
            if len(fields) >= 2:
                times[fields[0]] = float(fields[1])
    return times


def make_flags(extra):
    """MAKEFLAGS of the caller without its job slots, so that variables given on the command line still reach
    the runs, and with extra in their place."""
    words = os.environ.get("MAKEFLAGS", "").split(" -- ", 1)
    options = [word for word in words[0].split()
               if not word.startswith("-j") and not word.startswith("--jobserver")]
    flags = " ".join(options + extra)
    if len(words) > 1:
        flags += " -- " + words[1]
    return flags.strip()


class JobServer:
    """A make job server on a named pipe, shared by the runs and the compile jobs of each build.

    Every run and every build takes one token before it starts. A build is a make that joins the server, so its
    compile jobs take further tokens, and the sum of both never exceeds the core count."""

    def __init__(self, slots):
        self.folder = tempfile.mkdtemp(prefix="regress-")
        self.path = os.path.join(self.folder, "jobs")
        os.mkfifo(self.path)
        self.fd = os.open(self.path, os.O_RDWR)
        os.write(self.fd, b"+" * slots)
        self.slots = slots

    def take(self):
        while True:
            try:
                return os.read(self.fd, 1)
            except InterruptedError:
                continue

    def give(self, token):
        os.write(self.fd, token)

    def environment(self, join):
        env = dict(os.environ)
        extra = [f"-j{self.slots}", f"--jobserver-auth=fifo:{self.path}"] if join else []
        env["MAKEFLAGS"] = make_flags(extra)
        env.pop("MFLAGS", None)
        return env

    def close(self):
        os.close(self.fd)
        shutil.rmtree(self.folder, ignore_errors=True)


class Job:
    def __init__(self, name, target, needs=None, build=False, expected=0.0):
        self.name = name
        self.target = target
        self.needs = needs
        self.build = build
        self.expected = expected
        self.state = "waiting"
        self.ok = False
        self.code = None
        self.passed = 0
        self.failed = 0
        self.seconds = 0.0
        self.cpu = 0.0
        self.log = ""


def execute(job, server, log_dir, timeout):
    """Run one make target with its output in a log, and take its wall and processor time.

    Each process of a run may use timeout processor seconds, which holds on a loaded machine as on a quiet
    one. A run that is still going after four times as long on the clock is stopped as hung."""
    job.log = os.path.join(log_dir, job.name + ".log")
    start = time.time()

    def limit():
        resource.setrlimit(resource.RLIMIT_CPU, (timeout, timeout + 5))

    with open(job.log, "w") as handle:
        process = subprocess.Popen(["make", "--no-print-directory", "-s", job.target], stdout=handle,
                                   stderr=subprocess.STDOUT, env=server.environment(job.build),
                                   start_new_session=True, preexec_fn=limit)
        expired = threading.Event()

        # Stop the whole process group at the wall-clock limit
        def stop():
            expired.set()
            try:
                os.killpg(process.pid, 9)
            except ProcessLookupError:
                pass

        timer = threading.Timer(4 * timeout, stop)
        timer.start()
        _, status, usage = os.wait4(process.pid, 0)
        timer.cancel()
        process.returncode = os.waitstatus_to_exitcode(status)
        if expired.is_set():
            handle.write(f"\nwall-clock time-out after {4 * timeout} s\n")
        elif process.returncode != 0 and usage.ru_utime + usage.ru_stime >= timeout:
            handle.write(f"\nprocessor time limit of {timeout} s reached\n")
    job.seconds = time.time() - start
    job.cpu = usage.ru_utime + usage.ru_stime
    job.code = -1 if expired.is_set() else process.returncode
    if job.build:
        job.ok = job.code == 0
        return
    with open(job.log, errors="replace") as handle:
        closing = CLOSING.findall(handle.read())
    job.passed = int(closing[-1][0]) if closing else 0
    job.failed = int(closing[-1][1]) if closing else 0

    # A run passes only with a zero exit code, a closing line and no failed check
    job.ok = job.code == 0 and bool(closing) and job.failed == 0 and job.passed > 0


def main():
    parser = argparse.ArgumentParser(description="Run test jobs in parallel and report one closing line.")
    parser.add_argument("jobs", nargs="*", help="name=make-target, or name=make-target@build for a run that "
                        "needs a build")
    parser.add_argument("--build", action="append", default=[], help="name=make-target of a build")
    parser.add_argument("--known", default="dv/known_failures.txt")
    parser.add_argument("--times", default="dv/run_times.txt")
    parser.add_argument("--logs", default="build/logs")
    parser.add_argument("--parallel", type=int, default=os.cpu_count() or 2)
    parser.add_argument("--timeout", type=int, default=1200, help="processor seconds per process of a run")
    args = parser.parse_args()

    os.makedirs(args.logs, exist_ok=True)
    known = read_known(args.known)
    times = read_times(args.times)
    builds = {}
    for spec in args.build:
        name, target = spec.split("=", 1)
        builds[name] = Job(name, target, build=True, expected=times.get(name, float("inf")))
    runs = []
    for spec in args.jobs:
        name, target = spec.split("=", 1)
        target, _, needs = target.partition("@")
        if needs and needs not in builds:
            parser.error(f"{name} needs the build {needs}, which is not given")
        # A run missing from the time list goes first, as if it were the longest
        runs.append(Job(name, target, needs or None, expected=times.get(name, float("inf"))))
    if not runs:
        parser.error("no runs given")
    runs.sort(key=lambda job: -job.expected)
    needed = {job.needs for job in runs}
    builds = {name: job for name, job in builds.items() if name in needed}
    print(f"running {len(builds)} builds and {len(runs)} test runs on {args.parallel} job slots, "
          f"longest first", flush=True)

    server = JobServer(args.parallel)
    lock = threading.Condition()
    # The longest build goes first, since the runs of the top-level model wait on it
    order = sorted(builds.values(), key=lambda job: -job.expected) + runs
    passed = failed = known_failed = 0
    start = time.time()

    def finish(job, token):
        nonlocal passed, failed, known_failed
        server.give(token)
        with lock:
            job.state = "done"
            if job.build:
                status = "BUILT" if job.ok else "FAIL "
                print(f"{status} {job.name}: exit {job.code}, {job.seconds:.0f} s, {job.cpu:.0f} s processor"
                      + ("" if job.ok else f" (log {job.log})"), flush=True)
                if not job.ok:
                    failed += 1
            else:
                report(job)
            lock.notify_all()

    def report(job):
        nonlocal passed, failed, known_failed
        detail = (f"{job.passed} checks passed, {job.failed} failed, exit {job.code}, {job.seconds:.0f} s, "
                  f"{job.cpu:.0f} s processor")
        if job.state == "done" and job.code is None and job.needs and not builds[job.needs].ok:
            detail = f"not run, because {job.needs} failed"
        if job.ok:
            passed += 1
            note = " (listed as a known failure, now passes)" if job.name in known else ""
            print(f"PASS  {job.name}: {detail}{note}", flush=True)
            result = "pass"
        elif job.name in known:
            known_failed += 1
            print(f"KNOWN {job.name}: {detail}; {known[job.name]} (log {job.log})", flush=True)
            result = "known"
        else:
            failed += 1
            print(f"FAIL  {job.name}: {detail} (log {job.log})", flush=True)
            result = "fail"
        with open(os.path.join(args.logs, job.name + ".result"), "w") as handle:
            handle.write(f"{result} {job.seconds:.1f} {job.cpu:.1f}\n")

    def work(job, token):
        try:
            execute(job, server, args.logs, args.timeout)
        except Exception as error:  # a runner fault fails the run, never passes it
            job.ok = False
            job.code = None
            with open(job.log or os.path.join(args.logs, job.name + ".log"), "a") as handle:
                handle.write(f"\nrunner error: {error}\n")
        finish(job, token)

    def first_ready():
        for job in order:
            if job.state != "waiting":
                continue
            need = builds.get(job.needs) if job.needs else None
            if need is None or need.state == "done":
                return job
        return None

    # Wait for a job whose build is done, then take a slot for it
    threads = []
    while True:
        with lock:
            while not first_ready() and any(job.state == "waiting" for job in order):
                lock.wait()
            ready = first_ready()
            if ready is None:
                break
            need = builds.get(ready.needs) if ready.needs else None
            if need is not None and not need.ok:
                # A run whose model did not build fails without running
                ready.state = "done"
                ready.log = need.log
                report(ready)
                continue
        token = server.take()
        with lock:
            ready.state = "running"
        thread = threading.Thread(target=work, args=(ready, token))
        thread.start()
        threads.append(thread)
    for thread in threads:
        thread.join()
    server.close()
    wall = time.time() - start

    # Times of this run, for the time list and the longest runs
    with open(os.path.join(args.logs, "run_times.txt"), "w") as handle:
        handle.write("# run, wall seconds, processor seconds\n")
        for job in sorted(list(builds.values()) + runs, key=lambda job: -job.seconds):
            handle.write(f"{job.name} {job.seconds:.0f} {job.cpu:.0f}\n")
    print(f"longest {min(LONGEST, len(runs))} runs (wall and processor seconds):")
    for job in sorted(runs, key=lambda job: -job.seconds)[:LONGEST]:
        print(f"  {job.name:32} {job.seconds:6.0f} {job.cpu:6.0f}")
    run_cpu = sum(job.cpu for job in runs)
    build_cpu = sum(job.cpu for job in builds.values())
    print(f"time: {wall:.0f} s wall, {run_cpu / 60:.1f} processor minutes in runs and {build_cpu / 60:.1f} in "
          f"builds, on {args.parallel} job slots")
    if known_failed:
        print(f"{known_failed} known failures, listed in {args.known}")
    print(f"{passed} passed, {failed} failed")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
