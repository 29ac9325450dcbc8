"""Mutant table access"""

import os

COLUMNS = ("id", "file", "line", "class", "operator", "old", "new", "test", "status", "waiver")

HEADER = """\
# Mutation testing table. Every row is a deliberate one-line fault that dv/mutants/run.py
# applies to a copy of the RTL in the build folder and runs against the named unit test.
# The RTL itself never carries these faults.
#
# Rows are appended by dv/mutants/draw.py and are never redrawn. A row is removed only when
# its mutant does not build or its line is gone. The status column is written by run.py.
# A survivor that is proved equivalent, or one of at most two waived survivors, carries the
# proof or the reason in the waiver column, which is edited by hand.
#
# Columns are separated by tabs.
"""


def read_rows(path):
    rows = []
    with open(path) as handle:
        for number, text in enumerate(handle, 1):
            text = text.rstrip("\n")
            if not text.strip() or text.startswith("#"):
                continue
            fields = text.split("\t")
            if len(fields) != len(COLUMNS):
                raise ValueError(f"{path}:{number}: {len(fields)} columns, {len(COLUMNS)} expected")
            rows.append(dict(zip(COLUMNS, fields)))
    return rows


def header_lines(path):
    lines = []
    with open(path) as handle:
        for text in handle:
            if not text.startswith("#"):
                break
            lines.append(text)
    return "".join(lines)


def write_rows(path, rows, header=None):
    if header is None:
        header = header_lines(path)
    if not header.rstrip("\n").endswith("\t".join(COLUMNS)):
        header += "# " + "\t".join(COLUMNS) + "\n"
    with open(path + ".tmp", "w") as handle:
        handle.write(header)
        for row in rows:
            handle.write("\t".join(str(row[column]) for column in COLUMNS) + "\n")
    os.replace(path + ".tmp", path)


def set_status(path, row_id, status):
    """Rewrite one row's status, leaving every other field as it stands."""
    rows = read_rows(path)
    for row in rows:
        if row["id"] == row_id:
            row["status"] = status
    write_rows(path, rows)
