#!/usr/bin/env python3
"""Extract a refactored unit before and after its change."""

import argparse
import pathlib
import subprocess
import sys

HERE = pathlib.Path(__file__).resolve().parent
ROOT = HERE.parents[1]

# Macro tiling that synthesis adds to every unit
SRAM_SOURCES = [
    "rtl/chl_sram_pkg.sv",
    "rtl/chl_sram_2p_tile.sv",
    "rtl/chl_sram_1p_tile.sv",
    "rtl/chl_sram_2p_array.sv",
    "rtl/chl_sram_1p_array.sv",
]


def read_units():
    units = {}
    for line in (HERE / "units.txt").read_text().splitlines():
        line = line.split("#", 1)[0].strip()
        if not line:
            continue
        fields = line.split()
        if len(fields) != 7:
            sys.exit(f"extract: bad line in units.txt: {line}")
        name, change, top, file_list, wrapper, reduced, full = fields
        units[name] = {
            "change": change,
            "top": top,
            "file_list": file_list,
            "wrapper": None if wrapper == "-" else wrapper,
            "reduced": [] if reduced == "-" else reduced.split(","),
            "full": [] if full == "-" else full.split(","),
        }
    return units


def git_show(revision, path):
    result = subprocess.run(
        ["git", "-C", str(ROOT), "show", f"{revision}:{path}"],
        capture_output=True,
        text=True,
    )
    if result.returncode != 0:
        sys.exit(f"extract: git show {revision}:{path} failed: {result.stderr.strip()}")
    return result.stdout


def design_sources(list_text):
    """Keep the design sources of a test file list, packages first."""
    sources = []
    for line in list_text.splitlines():
        line = line.split("//", 1)[0].strip()
        if not line or line.startswith(("+", "-")):
            continue
        if line.startswith(("dv/", "rtl/chk/", "rtl/sram/")):
            continue
        if line not in sources:
            sources.append(line)
    for source in SRAM_SOURCES:
        if source not in sources:
            sources.append(source)
    packages = [source for source in sources if source.endswith("_pkg.sv")]
    return packages + [source for source in sources if source not in packages]


def extract(unit, settings, revision, side, out_dir):
    """Write one side's sources and file list, from a revision or the work tree."""
    side_dir = out_dir / side
    list_text = (
        (ROOT / settings["file_list"]).read_text()
        if revision is None
        else git_show(revision, settings["file_list"])
    )
    sources = design_sources(list_text)
    if settings["wrapper"]:
        sources.append(settings["wrapper"])

    # Copy every source, the wrapper always from the work tree
    listed = []
    for source in sources:
        if revision is None or source == settings["wrapper"]:
            text = (ROOT / source).read_text()
        else:
            text = git_show(revision, source)
        target = side_dir / source
        target.parent.mkdir(parents=True, exist_ok=True)
        target.write_text(text)
        listed.append(str(target.relative_to(ROOT)))

    (side_dir / "files.f").write_text("\n".join(listed) + "\n")
    where = "work tree" if revision is None else revision
    print(f"extract: {unit} {side} from {where}, {len(listed)} files")


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("unit")
    parser.add_argument("--build", default="build/split_equiv")
    parser.add_argument("--new", default=None, help="revision of the new side (default: work tree)")
    parser.add_argument("--field", help="print one field of the unit and stop")
    args = parser.parse_args()

    units = read_units()
    if args.unit not in units:
        sys.exit(f"extract: unknown unit {args.unit}; known: {' '.join(units)}")
    settings = units[args.unit]
    if args.field:
        value = settings[args.field]
        print(" ".join(value) if isinstance(value, list) else (value or ""))
        return

    out_dir = ROOT / args.build / args.unit
    before = f"{settings['change']}^"
    extract(args.unit, settings, before, "old", out_dir)
    extract(args.unit, settings, args.new, "new", out_dir)


if __name__ == "__main__":
    main()
