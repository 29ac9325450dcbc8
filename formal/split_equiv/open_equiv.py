#!/usr/bin/env python3
"""Refactored unit against its RTL before the change, with Yosys and ABC."""

import argparse
import pathlib
import re
import subprocess
import sys
import time

HERE = pathlib.Path(__file__).resolve().parent
ROOT = HERE.parents[1]
sys.path.insert(0, str(HERE))
import extract  # noqa: E402

# RAM wrappers stay black boxes, compared at their pins
BOXES = ["chl_ram_1p", "chl_ram_1w1r"]
PORT_END = re.compile(r"^\);", re.M)


def run(command, log_path, timeout):
    """Run a command into its log and return its exit status, or None on a time-out."""
    with open(log_path, "w") as log:
        try:
            return subprocess.run(command, stdout=log, stderr=subprocess.STDOUT, cwd=ROOT, timeout=timeout).returncode
        except subprocess.TimeoutExpired:
            return None


def write_stubs(work):
    """Cut each RAM wrapper after its port list, so that only its pins remain."""
    stubs = []
    for box in BOXES:
        text = (ROOT / "rtl" / f"{box}.sv").read_text()
        match = PORT_END.search(text)
        if not match:
            sys.exit(f"open-equiv: no port list end in rtl/{box}.sv")
        stub = work / f"{box}_pins.sv"
        stub.write_text(text[: match.end()] + "\nendmodule\n")
        stubs.append(stub)
    return stubs


def side_list(unit_dir, side, work):
    """File list of one side without the RAM wrappers and macro tiling."""
    lines = (unit_dir / side / "files.f").read_text().split()
    kept = [
        line
        for line in lines
        if pathlib.Path(line).stem not in BOXES and not re.search(r"chl_sram_\dp_(tile|array)", line)
    ]
    out = work / f"{side}.f"
    out.write_text("\n".join(kept) + "\n")
    return out


def plant(unit_dir, probe):
    """Copy the new side with one textual change, for a run that must fail."""
    name, before, after = probe.split(":", 2)
    lines = (unit_dir / "new" / "files.f").read_text().split()
    probe_dir = unit_dir / "new_probe"
    listed = []
    changed = 0
    for line in lines:
        text = (ROOT / line).read_text()
        if pathlib.Path(line).name == name:
            changed = text.count(before)
            text = text.replace(before, after, 1)
        target = probe_dir / pathlib.Path(line).relative_to((unit_dir / "new").relative_to(ROOT))
        target.parent.mkdir(parents=True, exist_ok=True)
        target.write_text(text)
        listed.append(str(target.relative_to(ROOT)))
    if not changed:
        sys.exit(f"open-equiv: probe text not found in {name}")
    (probe_dir / "files.f").write_text("\n".join(listed) + "\n")
    print(f"open-equiv: probe planted in {name}: {before!r} to {after!r}")
    return "new_probe"


def yosys_script(settings, size, work, old_list, new_list, stubs):
    top = settings["top"]
    old_top = "old_" + top
    parameters = " ".join(f"-G {parameter}" for parameter in settings[size])
    boxed = " ".join(f"--blackboxed-module {box}" for box in BOXES)
    selection = " ".join(f"{module}/t:{box}" for module in (old_top, top) for box in BOXES)
    rel = lambda path: str(path.relative_to(ROOT))  # noqa: E731
    lines = [
        f"read_slang --top {old_top} --top {top} {parameters} {boxed} --allow-toplevel-iface-ports "
        f"-f {rel(old_list)} -f {rel(new_list)} " + " ".join(rel(stub) for stub in stubs),
        "read_verilog -sv -lib " + " ".join(rel(stub) for stub in stubs),
        "proc",
        # Keep both tops through flatten
        "setattr -mod -unset top",
        "flatten",
        "memory -nomap",
        "memory_map",
        "opt_clean",
        f"expose -evert {selection}",
        "opt_clean",
    ]
    lines += [
        f"miter -equiv -flatten {old_top} {top} miter",
        "hierarchy -top miter",
        "async2sync",
        # Leave merging to ABC, because opt on the whole miter of the boxcar search ran for over 25 minutes
        "techmap",
        "opt_clean",
        "dffunmap",
        "aigmap",
        "setundef -undriven -zero",
        "setundef -zero",
        "setundef -init -zero",
        "stat",
        f"write_aiger -zinit {rel(work / 'miter.aig')}",
    ]
    return "\n".join(lines) + "\n"


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("unit")
    parser.add_argument("size", choices=["reduced", "full"])
    parser.add_argument("--build", default="build/split_equiv")
    parser.add_argument("--timeout", type=int, default=1800, help="seconds for each step")
    parser.add_argument("--engine", default="dprove", help="ABC command on the miter")
    parser.add_argument("--probe", metavar="FILE:FROM:TO",
                        help="plant a difference in a copy of the new side, which must then be disproved")
    args = parser.parse_args()

    units = extract.read_units()
    if args.unit not in units:
        sys.exit(f"open-equiv: unknown unit {args.unit}")
    settings = units[args.unit]
    unit_dir = ROOT / args.build / args.unit
    if not (unit_dir / "old" / "files.f").exists():
        sys.exit(f"open-equiv: {args.unit} not extracted")
    work = unit_dir / f"open_{args.size}{'_probe' if args.probe else ''}"
    work.mkdir(parents=True, exist_ok=True)
    new_side = "new"
    if args.probe:
        new_side = plant(unit_dir, args.probe)

    # Prefix the old side's names, so that both sides load together
    renamed = unit_dir / "old_renamed" / "files.f"
    status = run(
        ["python3", str(HERE / "rename.py"), str((unit_dir / "old" / "files.f").relative_to(ROOT)),
         str(renamed.relative_to(ROOT)), "--keep", *BOXES],
        work / "rename.log",
        args.timeout,
    )
    if status != 0:
        sys.exit(f"open-equiv: renaming failed, see {work / 'rename.log'}")
    old_list = work / "old.f"
    old_list.write_text(
        "\n".join(line for line in renamed.read_text().split() if not re.search(r"chl_sram_\dp_(tile|array)", line))
        + "\n"
    )
    new_list = side_list(unit_dir, new_side, work)
    stubs = write_stubs(work)

    # Build the miter
    script = work / "miter.ys"
    script.write_text(yosys_script(settings, args.size, work, old_list, new_list, stubs))
    print(f"open-equiv: {args.unit} {args.size}, building the miter in {work}", flush=True)
    start = time.time()
    status = run(["yosys", "-q", "-l", str(work / "miter.log"), str(script)], work / "miter.out", args.timeout)
    if status != 0:
        print(f"open-equiv: {args.unit} {args.size} NO ANSWER, miter build "
              f"{'timed out' if status is None else 'failed'}, see {work / 'miter.log'}")
        return 2
    build_seconds = time.time() - start
    print(f"open-equiv: miter built in {build_seconds:.0f} s", flush=True)

    # Prove the miter output is never 1 from the all-zero start
    start = time.time()
    abc_log = work / "abc.log"
    status = run(
        ["yosys-abc", "-c", f"read_aiger {work / 'miter.aig'}; print_stats; {args.engine}"],
        abc_log,
        args.timeout,
    )
    seconds = time.time() - start
    text = abc_log.read_text()
    stats = re.search(r"i/o =\s*(\d+)/\s*(\d+)\s+lat =\s*(\d+)\s+and =\s*(\d+)", text)
    size = f"{stats.group(1)} inputs, {stats.group(3)} latches, {stats.group(4)} ANDs" if stats else "no statistics"
    failure = re.search(r"Output \d+ of miter .* was asserted in frame (\d+)", text)
    if status is None:
        verdict, code = "NO ANSWER (time-out)", 2
    elif failure or re.search(r"^Networks are not equivalent|^SATISFIABLE", text, re.M):
        where = f" in frame {failure.group(1)}" if failure else ""
        verdict, code = f"DISPROVED{where}, see {abc_log}", 1
    elif status == 0 and re.search(r"^Networks are equivalent\.|^UNSATISFIABLE", text, re.M):
        verdict, code = "PROVED", 0
    else:
        verdict, code = f"NO ANSWER (undecided), see {abc_log}", 2
    print(f"open-equiv: {args.unit} {args.size} {verdict}, {args.engine} on {size}, "
          f"{seconds:.0f} s after {build_seconds:.0f} s of miter build")
    return code


if __name__ == "__main__":
    sys.exit(main())
