#!/usr/bin/env python3
"""Prefix the module, interface and package names of one side's sources."""

import argparse
import pathlib
import re
import sys

DECLARATION = re.compile(r"^\s*(?:module|interface|package)\s+(?:automatic\s+|static\s+)?(\w+)", re.M)


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("file_list", help="the side's files.f")
    parser.add_argument("out_list", help="file list of the renamed copy")
    parser.add_argument("--prefix", default="old_")
    parser.add_argument("--keep", nargs="*", default=[], help="names left as they are (black boxes)")
    args = parser.parse_args()

    sources = [pathlib.Path(line) for line in pathlib.Path(args.file_list).read_text().split()]
    texts = {source: source.read_text() for source in sources}

    # Collect the declared names
    names = set()
    for text in texts.values():
        names.update(DECLARATION.findall(text))
    names -= set(args.keep)
    if not names:
        sys.exit("rename: no declarations found")
    pattern = re.compile(r"\b(" + "|".join(sorted(names, key=len, reverse=True)) + r")\b")

    # Write the renamed copy beside the side's folder
    out_list = pathlib.Path(args.out_list)
    out_dir = out_list.parent
    listed = []
    for source in sources:
        declared = set(DECLARATION.findall(texts[source]))
        if declared and declared <= set(args.keep):
            continue
        target = out_dir / source.name
        target.parent.mkdir(parents=True, exist_ok=True)
        target.write_text(pattern.sub(lambda match: args.prefix + match.group(1), texts[source]))
        listed.append(str(target))
    out_list.write_text("\n".join(listed) + "\n")
    print(f"rename: {len(names)} names prefixed with {args.prefix} in {len(listed)} files, {len(args.keep)} kept")


if __name__ == "__main__":
    main()
