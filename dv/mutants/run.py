#!/usr/bin/env python3
"""Mutant runner"""

import argparse
import concurrent.futures
import os
import re
import shutil
import subprocess
import sys
import time

from table import read_rows, set_status, write_rows

REPO = os.path.dirname(os.path.dirname(os.path.dirname(os.path.abspath(__file__))))
TABLE = os.path.join(REPO, "dv", "mutants", "mutants.txt")
CLOSING = re.compile(r"^\s*(?:\w+:\s*)?(\d+) passed, (\d+) failed", re.MULTILINE)
MAX_WAIVED = 2


def make_copy(work, name, mutated=None):
    """Lay out a tree that make can run in: links to the repository, one RTL file copied."""
    root = os.path.join(work, name)
    if os.path.lexists(root):
        shutil.rmtree(root)
    os.makedirs(os.path.join(root, "rtl"))
    for entry in ("Makefile", "tools", "dv"):
        os.symlink(os.path.join(REPO, entry), os.path.join(root, entry))
    for entry in os.listdir(os.path.join(REPO, "rtl")):
        if mutated and entry == os.path.basename(mutated[0]):
            continue
        os.symlink(os.path.join(REPO, "rtl", entry), os.path.join(root, "rtl", entry))
    if mutated:
        path, text = mutated
        with open(os.path.join(root, path), "w") as handle:
            handle.write(text)
    return root


def apply(row):
    """The mutated file text, or an error when the old text is not on its line."""
    path = os.path.join(REPO, row["file"])
    if not os.path.exists(path):
        return None, f"{row['file']} is gone"
    with open(path) as handle:
        lines = handle.read().split("\n")
    number = int(row["line"])
    if number > len(lines) or lines[number - 1].strip() != row["old"]:
        elsewhere = [str(index + 1) for index, text in enumerate(lines) if text.strip() == row["old"]]
        where = f"; it is now on line {', '.join(elsewhere)}" if elsewhere else "; it is gone"
        return None, f"old text not found on {row['file']}:{number}{where}"
    text = lines[number - 1]
    indent = text[:len(text) - len(text.lstrip())]
    lines[number - 1] = indent + row["new"]
    return "\n".join(lines), None


def builds(root, unit):
    """Elaborate the unit testbench with slang, the build check shared by every simulator."""
    result = subprocess.run(
        ["slang", "-q", "-f", f"dv/{unit}/files.f", "--top", f"tb_chl_{unit}"],
        cwd=root,
        stdout=subprocess.PIPE,
        stderr=subprocess.STDOUT,
        text=True,
        errors="replace",
    )
    return result.returncode == 0, result.stdout


def simulate(root, unit, timeout):
    """Run the unit test in the copy; returns exit code (None on time-out), counts and log."""
    log_path = os.path.join(root, "sim.log")
    start = time.time()
    try:
        result = subprocess.run(
            ["make", "-C", root, "-s", "--no-print-directory", f"run-sim-{unit}"],
            stdout=subprocess.PIPE,
            stderr=subprocess.STDOUT,
            text=True,
            errors="replace",
            timeout=timeout,
        )
        output, code = result.stdout, result.returncode
    except subprocess.TimeoutExpired as error:
        output = error.stdout.decode(errors="replace") if isinstance(error.stdout, bytes) else ""
        code = None
    with open(log_path, "w") as handle:
        handle.write(output)
    closing = CLOSING.findall(output)
    passed, failed = (int(closing[-1][0]), int(closing[-1][1])) if closing else (None, None)
    return code, passed, failed, time.time() - start, log_path


def check_baseline(work, unit, timeout):
    """The unmutated unit must build and pass before its mutants mean anything."""
    if not os.path.exists(os.path.join(REPO, "dv", unit, "files.f")):
        return False, "no testbench"
    root = make_copy(work, f"base-{unit}")
    ok, log = builds(root, unit)
    if not ok:
        return False, "testbench does not build: " + log.strip().splitlines()[0]
    code, passed, failed, seconds, log_path = simulate(root, unit, timeout)
    if code != 0 or not passed or failed:
        return False, f"test fails unmutated (exit {code}, {passed} passed, {failed} failed; {log_path})"
    return True, f"{passed} checks pass unmutated in {seconds:.1f} s"


def run_row(work, row, timeout):
    text, problem = apply(row)
    if problem:
        return "line-moved", problem
    root = make_copy(work, row["id"], (row["file"], text))
    ok, log = builds(root, row["test"])
    if not ok:
        first = next((line for line in log.splitlines() if "error" in line), log.strip())
        return "build-error", first
    code, passed, failed, seconds, log_path = simulate(root, row["test"], timeout)
    if code is None:
        return "timeout", f"no result after {timeout} s ({log_path})"
    detail = f"exit {code}, {passed} passed, {failed} failed, {seconds:.1f} s"
    if code != 0 or failed or passed is None:
        return "killed", detail
    return "survived", detail


def relocate(table):
    """Move rows whose old text now sits on another line, or in another file of the same unit."""
    rows = read_rows(table)
    moved = lost = 0
    for row in rows:
        _, problem = apply(row)
        if not problem:
            continue
        prefix = os.path.basename(row["file"]).split("_")[1].split(".")[0]
        matches = []
        for name in sorted(os.listdir(os.path.join(REPO, "rtl"))):
            if not re.fullmatch(rf"chl_{prefix}(_\w+)?\.sv", name):
                continue
            with open(os.path.join(REPO, "rtl", name)) as handle:
                for number, text in enumerate(handle, 1):
                    if text.strip() == row["old"]:
                        matches.append(("rtl/" + name, str(number)))
        if len(matches) == 1:
            print(f"relocate {row['id']}: {row['file']}:{row['line']} -> {':'.join(matches[0])}")
            row["file"], row["line"] = matches[0]
            moved += 1
        else:
            print(f"relocate {row['id']}: {problem}; {len(matches)} matching lines, left as it is")
            lost += 1
    write_rows(table, rows)
    print(f"relocate: {moved} rows moved, {lost} need a decision")
    return 1 if lost else 0


def waiver_problem(row):
    """An equivalence waiver must name a proof that exists; any other is a reason."""
    waiver = row["waiver"]
    if waiver.startswith("equivalent:"):
        proof = waiver.split(":", 1)[1].strip()
        if not os.path.exists(os.path.join(REPO, proof)):
            return f"proof {proof} not found"
    return None


def main():
    parser = argparse.ArgumentParser(description="Run mutants against their unit tests.")
    parser.add_argument("units", nargs="*", help="units to run (default: every unit in the table)")
    parser.add_argument("--only-passing", action="store_true",
                        help="skip units whose own test does not exist or does not pass")
    parser.add_argument("--jobs", type=int, default=os.cpu_count() or 2)
    parser.add_argument("--timeout", type=int, default=600, help="wall-clock limit per run, s")
    parser.add_argument("--work", default=os.path.join(REPO, "build", "qa", "mutants"))
    parser.add_argument("--table", default=TABLE)
    parser.add_argument("--no-record", action="store_true", help="leave the status column alone")
    parser.add_argument("--relocate", action="store_true",
                        help="update the line of rows whose old text has moved, then stop")
    args = parser.parse_args()

    if args.relocate:
        return relocate(args.table)

    rows = read_rows(args.table)

    # Reject a table whose ids repeat, because the status of one row would be written to all
    seen = {}
    for row in rows:
        seen.setdefault(row["id"], []).append(row["line"])
    repeated = {row_id: lines for row_id, lines in seen.items() if len(lines) > 1}
    for row_id, lines in sorted(repeated.items()):
        print(f"mutants: id {row_id} names {len(lines)} rows (lines {', '.join(lines)})")
    if repeated:
        print(f"0 passed, {len(rows)} failed")
        return 1

    # Reject a table with more waived survivors than allowed
    reasons = [row for row in rows if row["waiver"] not in ("", "-")
               and not row["waiver"].startswith("equivalent:")]
    if len(reasons) > MAX_WAIVED:
        print(f"mutants: {len(reasons)} rows carry a waiver with a reason, at most {MAX_WAIVED} may")
        print(f"0 passed, {len(rows)} failed")
        return 1

    units = args.units or sorted({row["test"] for row in rows})
    rows = [row for row in rows if row["test"] in units]
    os.makedirs(args.work, exist_ok=True)

    # Check each unit unmutated
    print(f"mutants: {len(rows)} rows for {len(units)} units, {args.jobs} at a time", flush=True)
    ready = {}
    with concurrent.futures.ThreadPoolExecutor(max_workers=args.jobs) as pool:
        baselines = {unit: pool.submit(check_baseline, args.work, unit, args.timeout) for unit in units}
        for unit in units:
            ok, note = baselines[unit].result()
            ready[unit] = ok
            print(f"{'BASE ' if ok else 'NOBASE'} {unit}: {note}", flush=True)

    skipped = [row for row in rows if not ready[row["test"]]]
    # A row that has run before and now cannot run is a failure, never a silent skip
    lapsed = [row for row in skipped if row["status"] in ("killed", "survived")]
    for row in lapsed:
        print(f"LAPSED {row['id']} {row['test']}: ran before as {row['status']}, and its unit test "
              "no longer passes unmutated")
    if args.only_passing:
        rows = [row for row in rows if ready[row["test"]]]
        if skipped:
            print(f"mutants: {len(skipped)} rows wait for their unit test to pass: " +
                  ", ".join(sorted({row["test"] for row in skipped})))

    # Run every mutant in its own copy
    results = {}
    with concurrent.futures.ThreadPoolExecutor(max_workers=args.jobs) as pool:
        futures = {}
        for row in rows:
            if ready[row["test"]]:
                futures[pool.submit(run_row, args.work, row, args.timeout)] = row
            else:
                results[row["id"]] = ("not-run", "unit test does not pass unmutated")
                print(f"NOTRUN {row['id']} {row['test']}: unit test does not pass unmutated")
        for future in concurrent.futures.as_completed(futures):
            row = futures[future]
            status, detail = future.result()
            results[row["id"]] = (status, detail)
            where = f"{row['file']}:{row['line']}"
            print(f"{status.upper():11} {row['id']} {row['test']:7} {where:28} {detail}", flush=True)
            if not args.no_record:
                set_status(args.table, row["id"], status)

    # Sort out survivors and their waivers
    passed = failed = 0
    survivors = []
    for row in rows:
        status, detail = results[row["id"]]
        if status == "killed":
            passed += 1
        elif status == "survived" and row["waiver"] not in ("", "-") and not waiver_problem(row):
            passed += 1
            print(f"WAIVED {row['id']}: {row['waiver']}")
        else:
            failed += 1
            if status == "survived":
                survivors.append(row)
            problem = waiver_problem(row) if row["waiver"] not in ("", "-") else None
            if problem:
                print(f"mutants: {row['id']} waiver is not valid: {problem}")

    if survivors:
        print("survivors:")
        for row in survivors:
            print(f"  {row['id']} {row['test']} {row['file']}:{row['line']}")
            print(f"      old  {row['old']}")
            print(f"      new  {row['new']}")
    other = [row for row in rows if results[row["id"]][0] not in ("killed", "survived")]
    for row in other:
        status, detail = results[row["id"]]
        print(f"mutants: {row['id']} {status}, not a kill: {detail}")
    if args.only_passing:
        failed += len(lapsed)
    print(f"{passed} passed, {failed} failed")
    return 1 if failed or not rows else 0


if __name__ == "__main__":
    sys.exit(main())
