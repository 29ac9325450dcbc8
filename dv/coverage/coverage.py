#!/usr/bin/env python3
"""Coverage run and report"""

import argparse
import concurrent.futures
import os
import re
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
    start = time.time()
    command = [binary] + plusargs + [f"+verilator+coverage+file+{data}"]
    try:
        result = subprocess.run(command, cwd=REPO, stdout=subprocess.PIPE, stderr=subprocess.STDOUT,
                                text=True, errors="replace", timeout=timeout)
        output, code = result.stdout, result.returncode
    except subprocess.TimeoutExpired:
        output, code = f"wall-clock time-out after {timeout} s\n", None
    with open(log, "w") as handle:
        handle.write(output)
    closing = CLOSING.findall(output)
    good, bad = (int(closing[-1][0]), int(closing[-1][1])) if closing else (0, 0)
    ok = code == 0 and bool(closing) and bad == 0 and good > 0
    detail = f"{good} checks passed, {bad} failed, exit {code}, {time.time() - start:.0f} s"
    return name, ok, detail, data if os.path.exists(data) else None


def read_points(path):
    """Coverage points of a Verilator data file as dictionaries of their fields."""
    points = []
    with open(path, encoding="latin-1") as handle:
        for text in handle:
            if not text.startswith("C '"):
                continue
            body, count = text[3:].rsplit("' ", 1)
            fields = dict(part.split("\x02", 1) for part in body.split("\x01") if "\x02" in part)
            fields["count"] = int(count)
            points.append(fields)
    return points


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
    parser.add_argument("--timeout", type=int, default=1200)
    parser.add_argument("--design", default="rtl/chl_top.f")
    parser.add_argument("--exclusions", default="dv/coverage/exclusions.txt")
    args = parser.parse_args()

    data_dir = os.path.join(args.dir, "dat")
    log_dir = os.path.join(args.dir, "logs")
    os.makedirs(data_dir, exist_ok=True)
    os.makedirs(log_dir, exist_ok=True)
    failed_runs = []

    entries, problems = read_exclusions(os.path.join(REPO, args.exclusions))
    for problem in problems:
        print(f"coverage: {problem}")

    # Run every testbench with the fixed seed
    base = args.run_flags.split() + [f"+seed={args.seed}"]
    jobs = [(unit, os.path.join(args.dir, "vl", unit, "sim"), base) for unit in args.units.split()]
    jobs += [(f"top-{test}", os.path.join(args.dir, "vl", "top", "sim"), base + [f"+test={test}"])
             for test in args.top_tests.split()]
    print(f"coverage: {len(jobs)} runs, seed {args.seed}, {args.jobs} at a time", flush=True)
    data_files = []
    with concurrent.futures.ThreadPoolExecutor(max_workers=args.jobs) as pool:
        futures = [pool.submit(run_job, name, binary, plusargs, data_dir, log_dir, args.timeout)
                   for name, binary, plusargs in jobs]
        for future in concurrent.futures.as_completed(futures):
            name, ok, detail, data = future.result()
            print(f"{'RAN ' if ok else 'FAIL'}  {name}: {detail}", flush=True)
            if not ok:
                failed_runs.append(name)
            if data:
                data_files.append(data)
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
    user = []
    for point in read_points(merged):
        file_name = os.path.relpath(os.path.join(REPO, point.get("f", "")), REPO)
        if point.get("t") == "branch":
            line = int(point.get("l", 0))
            key = (line, point.get("n"), point.get("o"))
            slot = branches.setdefault(file_name, {})
            slot[key] = slot.get(key, 0) + point["count"]
        elif point.get("page", "").startswith("v_user"):
            user.append(point)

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

    # Write the report and echo it
    report = os.path.join(args.dir, "report.txt")
    width = max(len(row[0]) for row in rows)
    table = [f"{'File':{width}}  {'Lines':>18}  {'Branches':>18}  Result",
             f"{'-' * width}  {'-' * 18}  {'-' * 18}  ------"]
    table += [f"{name:{width}}  {line:>18}  {branch:>18}  {result}"
              for name, line, branch, result in rows]
    user_hit = sum(1 for point in user if point["count"])
    table.append("")
    table.append(f"Cover points: {user_hit} of {len(user)} hit")
    for point in user:
        if not point["count"]:
            table.append(f"  not hit: {point.get('f')}:{point.get('l')} {point.get('h', '')}")
    with open(report, "w") as handle:
        handle.write("\n".join(table) + "\n")
    print("\n".join(table))
    print(f"coverage: target {TARGET:.0f}% of lines and branches per file; "
          f"report in {os.path.relpath(report, REPO)}, annotated sources in "
          f"{os.path.relpath(annotated, REPO)}")

    for name in failed_runs:
        print(f"coverage: run {name} failed or did not build, see {log_dir}/{name}.log")
    failed += len(failed_runs) + len(problems)
    print(f"{passed} passed, {failed} failed")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
