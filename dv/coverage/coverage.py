#!/usr/bin/env python3
"""Coverage run and report"""

import argparse
import concurrent.futures
import csv
import os
import re
import resource
import signal
import subprocess
import sys
import time

REPO = os.path.dirname(os.path.dirname(os.path.dirname(os.path.abspath(__file__))))
CLOSING = re.compile(r"^\s*(?:\w+:\s*)?(\d+) passed, (\d+) failed", re.MULTILINE)
TARGET = 90.0


def design_files(listing):
    """RTL files of the design, in list order; nested lists hold the macro models and are skipped."""
    files = []
    with open(os.path.join(REPO, listing)) as handle:
        for text in handle:
            text = text.split("//")[0].strip()
            if text.endswith(".sv") or text.endswith(".v"):
                files.append(text)
    return files


def function_span(file_name, name):
    """First and last line of a function body, for exclusions given by function name."""
    first = None
    with open(os.path.join(REPO, file_name)) as handle:
        for number, text in enumerate(handle, 1):
            if first is None and re.search(rf"\bfunction\b.*\b{name}\s*\(", text):
                first = number
            elif first is not None and re.search(r"\bendfunction\b", text):
                return first, number
    return None


def read_exclusions(path):
    """Entries of path, line range and reason; an entry without a reason is an error."""
    entries = []
    problems = []
    with open(path) as handle:
        for number, text in enumerate(handle, 1):
            text = text.strip()
            if not text or text.startswith("#"):
                continue
            fields = text.split(None, 2)
            if len(fields) < 3 or not fields[2].strip():
                problems.append(f"{path}:{number}: an exclusion needs a file, lines and a reason")
                continue
            file_name, span, reason = fields
            if span == "*":
                low, high = 1, sys.maxsize
            elif re.fullmatch(r"\w+\(\)", span):
                found = os.path.exists(os.path.join(REPO, file_name)) and function_span(
                    file_name, span[:-2])
                if not found:
                    problems.append(f"{path}:{number}: no function {span} in {file_name}")
                    continue
                low, high = found
            elif re.fullmatch(r"\d+(-\d+)?", span):
                low, _, high = span.partition("-")
                low, high = int(low), int(high or low)
            else:
                problems.append(f"{path}:{number}: lines must be N, N-M, name() or *")
                continue
            entries.append((file_name, low, high, reason))
    return entries, problems


def excluded(entries, file_name, line):
    return any(name == file_name and low <= line <= high for name, low, high, _ in entries)


def run_job(name, binary, plusargs, data_dir, log_dir, timeout):
    data = os.path.join(data_dir, name + ".dat")
    log = os.path.join(log_dir, name + ".log")
    if os.path.exists(data):
        os.remove(data)
    if not os.path.exists(binary):
        return name, False, "testbench did not build", None
    with open(os.path.join(data_dir, name + ".args"), "w") as handle:
        handle.write(" ".join(plusargs) + "\n")
    start = time.time()
    command = [binary] + plusargs + [f"+verilator+coverage+file+{data}"]
    # Limit the processor time as the test runner does, with a wall-clock limit against a hang
    try:
        result = subprocess.run(command, cwd=REPO, stdout=subprocess.PIPE, stderr=subprocess.STDOUT,
                                text=True, errors="replace", timeout=4 * timeout,
                                preexec_fn=lambda: resource.setrlimit(resource.RLIMIT_CPU, (timeout, timeout + 5)))
        output, code = result.stdout, result.returncode
        if code != 0 and code is not None and code < 0 and -code == signal.SIGXCPU:
            output += f"\nprocessor time limit of {timeout} s reached\n"
    except subprocess.TimeoutExpired:
        output, code = f"wall-clock time-out after {4 * timeout} s\n", None
    with open(log, "w") as handle:
        handle.write(output)
    closing = CLOSING.findall(output)
    good, bad = (int(closing[-1][0]), int(closing[-1][1])) if closing else (0, 0)
    ok = code == 0 and bool(closing) and bad == 0 and good > 0
    detail = f"{good} checks passed, {bad} failed, exit {code}, {time.time() - start:.0f} s"
    return name, ok, detail, data if ok and os.path.exists(data) else None


def earlier_run(name, binary, plusargs, data_dir, results):
    """Result of the run that make test left for this model and these plusargs, or None.

    The plusargs must be newer than the model, and the data and the test runner's result newer than the
    plusargs, so that a rebuilt model or a run of this script in between is not taken for the test run."""
    data = os.path.join(data_dir, name + ".dat")
    args_file = os.path.join(data_dir, name + ".args")
    result_file = os.path.join(results, "vl-" + name + ".result")
    if not results or not all(os.path.exists(path) for path in (binary, args_file, result_file)):
        return None
    with open(args_file) as handle:
        if handle.read().split() != plusargs:
            return None
    built = os.path.getmtime(binary)
    written = os.path.getmtime(args_file)
    if written < built or os.path.getmtime(result_file) < written:
        return None
    with open(result_file) as handle:
        status = (handle.read().split() or ["none"])[0]
    if status == "pass":
        if not os.path.exists(data) or os.path.getmtime(data) < written:
            return None
        return True, data
    return False, result_file


HEADER = "# SystemC::Coverage-3"
POINT = re.compile(r"^C '(.*)' (\d+)$")


def read_points(path, problems=None):
    """Coverage points of a Verilator data file as dictionaries of their fields.

    A line that is neither the header nor a point is reported in problems, so that a
    damaged or truncated file cannot pass as a short one."""
    points = []
    with open(path, encoding="latin-1") as handle:
        for number, text in enumerate(handle, 1):
            text = text.rstrip("\n")
            if text == HEADER or not text.strip():
                continue
            match = POINT.match(text)
            fields = {}
            if match:
                parts = [part.split("\x02", 1) for part in match.group(1).split("\x01") if part]
                if all(len(part) == 2 for part in parts):
                    fields = dict(parts)
            if not fields or "page" not in fields:
                if problems is not None:
                    problems.append(f"{os.path.relpath(path, REPO)}:{number}: unparsed line")
                continue
            fields["count"] = int(match.group(2))
            points.append(fields)
    return points


def cover_name(point):
    """Plan name of a cover property or covergroup bin, or None for line and branch points."""
    page = point.get("page", "")
    if page.startswith("v_user/"):
        return page[len("v_user/"):] + "." + point.get("o", "")
    if page.startswith("v_covergroup/"):
        return point.get("h", "")
    return None


def read_plan(path):
    """Cover point names from the csv tables of the plan whose header starts with Cover point."""
    names = {}
    problems = []
    inside = False
    body = False
    if not os.path.exists(path):
        return names, [f"{path}: the plan is missing"]
    with open(path) as handle:
        for number, text in enumerate(handle, 1):
            stripped = text.strip()
            if stripped.startswith(".. csv-table::"):
                inside, body = True, False
                continue
            if not inside:
                continue
            if stripped.startswith(":header:"):
                if '"Cover point"' not in stripped:
                    inside = False
                continue
            if stripped.startswith(":"):
                continue
            if not stripped:
                if body:
                    inside = False
                body = True
                continue
            if not text.startswith("   "):
                inside = False
                continue
            row = next(csv.reader([stripped], skipinitialspace=True))
            match = re.fullmatch(r"``([\w.\[\]]+)``", row[0].strip()) if row else None
            if len(row) != 3 or not match:
                problems.append(f"{path}:{number}: plan row must be ``name``, file, tests")
                continue
            if match.group(1) in names:
                problems.append(f"{path}:{number}: {match.group(1)} is listed twice")
            names[match.group(1)] = [test.strip() for test in row[2].split(",") if test.strip()]
    if not names:
        problems.append(f"{path}: no cover points found")
    return names, problems


def read_waivers(path, plan):
    """Waived cover points: name, the test that would hit it and the reason."""
    waivers = {}
    problems = []
    if not os.path.exists(path):
        return waivers, [f"{path}: the waiver file is missing"]
    with open(path) as handle:
        for number, text in enumerate(handle, 1):
            text = text.strip()
            if not text or text.startswith("#"):
                continue
            fields = text.split(None, 2)
            if len(fields) < 3 or not fields[2].strip():
                problems.append(f"{path}:{number}: a waiver needs a cover point, a test and a reason")
                continue
            name, test, reason = fields
            if name not in plan:
                problems.append(f"{path}:{number}: {name} is not in the plan")
                continue
            waivers[name] = (test, reason)
    return waivers, problems


def read_lines(info_path):
    """Per file, the hit count of every instrumented line from the lcov file."""
    lines = {}
    current = None
    with open(info_path) as handle:
        for text in handle:
            text = text.strip()
            if text.startswith("SF:"):
                current = lines.setdefault(os.path.relpath(os.path.join(REPO, text[3:]), REPO), {})
            elif text.startswith("DA:") and current is not None:
                number, count = text[3:].split(",")[:2]
                current[int(number)] = current.get(int(number), 0) + int(count)
    return lines


def percent(hit, total):
    return 100.0 * hit / total if total else None


def main():
    parser = argparse.ArgumentParser(description="Run the testbenches with coverage and report it.")
    parser.add_argument("--dir", default=os.path.join(REPO, "build", "coverage"))
    parser.add_argument("--units", default="", help="unit testbenches, space separated")
    parser.add_argument("--top-tests", default="", help="top-level tests, space separated")
    parser.add_argument("--seed", default="1")
    parser.add_argument("--run-flags", default="", help="Verilator run-time plusargs")
    parser.add_argument("--jobs", type=int, default=os.cpu_count() or 2)
    parser.add_argument("--timeout", type=int, default=1200, help="processor seconds per run")
    parser.add_argument("--design", default="rtl/chl_top.f")
    parser.add_argument("--exclusions", default="dv/coverage/exclusions.txt")
    parser.add_argument("--plan", default="dv/coverage/plan.rst")
    parser.add_argument("--waivers", default="dv/coverage/cover_waivers.txt")
    parser.add_argument("--models", default=os.path.join(REPO, "build", "vl"),
                        help="folder of the Verilator models, one folder per testbench")
    parser.add_argument("--results", default="",
                        help="result files of the test runner, whose passed runs are taken as they are")
    parser.add_argument("--no-run", action="store_true",
                        help="report on the data files of an earlier run instead of running")
    args = parser.parse_args()

    data_dir = os.path.join(args.dir, "dat")
    log_dir = os.path.join(args.dir, "logs")
    os.makedirs(data_dir, exist_ok=True)
    os.makedirs(log_dir, exist_ok=True)
    failed_runs = []
    failed_logs = {}

    entries, problems = read_exclusions(os.path.join(REPO, args.exclusions))
    plan, plan_problems = read_plan(os.path.join(REPO, args.plan))
    waivers, waiver_problems = read_waivers(os.path.join(REPO, args.waivers), plan)
    problems += plan_problems + waiver_problems
    for problem in problems:
        print(f"coverage: {problem}")
    reported = len(problems)
    print(f"coverage: {len(plan)} cover points in the plan, {len(waivers)} waived")

    # Run every testbench with the fixed seed
    base = args.run_flags.split() + [f"+seed={args.seed}"]
    jobs = [(unit, os.path.join(args.models, unit, "sim"), base) for unit in args.units.split()]
    jobs += [(f"top-{test}", os.path.join(args.models, "top", "sim"), base + [f"+test={test}"])
             for test in args.top_tests.split()]
    print(f"coverage: {len(jobs)} runs, seed {args.seed}, {args.jobs} at a time", flush=True)
    data_files = []
    run_data = {}
    if args.no_run:
        # Take the data files that an earlier run left, a missing one failing as a run
        for name, _, _ in jobs:
            data = os.path.join(data_dir, name + ".dat")
            if os.path.exists(data):
                data_files.append(data)
                run_data[name] = data
            else:
                print(f"FAIL  {name}: no data file from an earlier run")
                failed_runs.append(name)
    else:
        # Take what make test left, and run the rest
        pending = []
        for name, binary, plusargs in jobs:
            earlier = earlier_run(name, binary, plusargs, data_dir, args.results)
            if earlier is None:
                pending.append((name, binary, plusargs))
            elif earlier[0]:
                print(f"TAKEN {name}: passed in the test run", flush=True)
                data_files.append(earlier[1])
                run_data[name] = earlier[1]
            else:
                print(f"FAIL  {name}: failed in the test run ({earlier[1]})", flush=True)
                failed_runs.append(name)
                failed_logs[name] = os.path.join(args.results, "vl-" + name + ".log")
        print(f"coverage: {len(jobs) - len(pending)} runs taken from the test run, {len(pending)} to run",
              flush=True)
        with concurrent.futures.ThreadPoolExecutor(max_workers=args.jobs) as pool:
            futures = [pool.submit(run_job, name, binary, plusargs, data_dir, log_dir, args.timeout)
                       for name, binary, plusargs in pending]
            for future in concurrent.futures.as_completed(futures):
                name, ok, detail, data = future.result()
                print(f"{'RAN ' if ok else 'FAIL'}  {name}: {detail}", flush=True)
                if not ok:
                    failed_runs.append(name)
                if data:
                    data_files.append(data)
                    run_data[name] = data
    if not data_files:
        print("coverage: no coverage data was written")
        print(f"0 passed, {len(jobs) or 1} failed")
        return 1

    # Merge the data and write the lcov file and the annotated sources
    merged = os.path.join(args.dir, "merged.dat")
    info = os.path.join(args.dir, "coverage.info")
    annotated = os.path.join(args.dir, "annotated")
    for extra in (["--write", merged], ["--write-info", info],
                  ["--annotate", annotated, "--annotate-min", "1"]):
        subprocess.run(["verilator_coverage"] + extra + sorted(data_files), cwd=REPO, check=True,
                       stdout=subprocess.DEVNULL)
    print(f"coverage: merged {len(data_files)} data files into {os.path.relpath(merged, REPO)}")

    # Gather line and branch figures per design file
    lines = read_lines(info)
    branches = {}
    covers = {}
    merged_points = read_points(merged, problems)
    if not merged_points:
        problems.append(f"{os.path.relpath(merged, REPO)}: the merged data holds no points")
    for point in merged_points:
        file_name = os.path.relpath(os.path.join(REPO, point.get("f", "")), REPO)
        name = cover_name(point)
        if point.get("t") == "branch":
            line = int(point.get("l", 0))
            key = (line, point.get("n"), point.get("o"))
            slot = branches.setdefault(file_name, {})
            slot[key] = slot.get(key, 0) + point["count"]
        elif name is not None:
            covers[name] = covers.get(name, 0) + point["count"]

    rows = []
    passed = failed = 0
    files = design_files(args.design)
    for file_name in files:
        whole = [reason for name, low, high, reason in entries
                 if name == file_name and low == 1 and high == sys.maxsize]
        if whole:
            rows.append((file_name, "-", "-", "excluded: " + whole[0]))
            continue
        file_lines = {number: count for number, count in lines.get(file_name, {}).items()
                      if not excluded(entries, file_name, number)}
        file_branches = {key: count for key, count in branches.get(file_name, {}).items()
                         if not excluded(entries, file_name, key[0])}
        if not file_lines and not file_branches:
            rows.append((file_name, "-", "-", "FAIL, not measured"))
            failed += 1
            continue
        line_hit = sum(1 for count in file_lines.values() if count)
        branch_hit = sum(1 for count in file_branches.values() if count)
        line_pct = percent(line_hit, len(file_lines))
        branch_pct = percent(branch_hit, len(file_branches))
        ok = all(value is None or value >= TARGET for value in (line_pct, branch_pct))
        passed += ok
        failed += not ok
        line_text = f"{line_hit}/{len(file_lines)} {line_pct:.1f}%" if line_pct is not None else "-"
        branch_text = (f"{branch_hit}/{len(file_branches)} {branch_pct:.1f}%"
                       if branch_pct is not None else "-")
        rows.append((file_name, line_text, branch_text, "pass" if ok else "FAIL"))

    # Cover points against the plan and the waivers
    hit_by = {}
    for run, data in sorted(run_data.items()):
        points = read_points(data, problems)
        if not points:
            problems.append(f"{os.path.relpath(data, REPO)}: the data of run {run} holds no points")
        for point in points:
            name = cover_name(point)
            if name is not None and point["count"]:
                hit_by.setdefault(name, []).append(run)
    cover_rows = []
    cover_passed = cover_failed = 0
    for name in plan:
        runs = ", ".join(hit_by.get(name, []))
        if name not in covers:
            cover_rows.append((name, "-", "FAIL, not in the coverage data", ""))
            cover_failed += 1
        elif covers[name] and name in waivers:
            cover_rows.append((name, str(covers[name]), "FAIL, hit but waived", runs))
            cover_failed += 1
        elif covers[name]:
            cover_rows.append((name, str(covers[name]), "hit", runs))
            cover_passed += 1
        elif name in waivers:
            test, reason = waivers[name]
            cover_rows.append((name, "0", f"waived, {test}: {reason}", ""))
            cover_passed += 1
        else:
            cover_rows.append((name, "0", "FAIL, missed", ""))
            cover_failed += 1
    for name in sorted(set(covers) - set(plan)):
        cover_rows.append((name, str(covers[name]), "FAIL, not in the plan", ""))
        cover_failed += 1

    # Write the report and echo it
    report = os.path.join(args.dir, "report.txt")
    width = max(len(row[0]) for row in rows)
    table = [f"{'File':{width}}  {'Lines':>18}  {'Branches':>18}  Result",
             f"{'-' * width}  {'-' * 18}  {'-' * 18}  ------"]
    table += [f"{name:{width}}  {line:>18}  {branch:>18}  {result}"
              for name, line, branch, result in rows]
    width = max([len(row[0]) for row in cover_rows] + [11])
    table += ["", f"{'Cover point':{width}}  {'Hits':>8}  Result, runs that hit it",
              f"{'-' * width}  {'-' * 8}  ------"]
    for name, count, result, runs in cover_rows:
        table.append(f"{name:{width}}  {count:>8}  {result}" + (f" ({runs})" if runs else ""))
    hit = sum(1 for name in plan if covers.get(name))
    waived = sum(1 for name in plan if name in covers and not covers[name] and name in waivers)
    table.append(f"Cover points: {len(plan)} in the plan, {hit} hit, {waived} waived, "
                 f"{cover_failed} failed")
    with open(report, "w") as handle:
        handle.write("\n".join(table) + "\n")
    print("\n".join(table))
    print(f"coverage: target {TARGET:.0f}% of lines and branches per file and every cover point "
          f"hit or waived; report in {os.path.relpath(report, REPO)}, annotated sources in "
          f"{os.path.relpath(annotated, REPO)}")

    for name in failed_runs:
        log = failed_logs.get(name, os.path.join(log_dir, name + ".log"))
        print(f"coverage: run {name} failed or did not build, see {log}")
    for problem in problems[reported:]:
        print(f"coverage: {problem}")
    passed += cover_passed
    failed += cover_failed + len(failed_runs) + len(problems)
    print(f"{passed} passed, {failed} failed")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
