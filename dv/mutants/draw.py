#!/usr/bin/env python3
"""Mutant line draw"""

import argparse
import hashlib
import os
import random
import re
import subprocess
import sys
import tempfile

from table import HEADER, read_rows, write_rows

REPO = os.path.dirname(os.path.dirname(os.path.dirname(os.path.abspath(__file__))))
TABLE = os.path.join(REPO, "dv", "mutants", "mutants.txt")
SEED_TEXT = "chilwa-sps mutant draw"

# Name parts that mark FSM states, handshakes, counters and ring positions
CONTROL_PARTS = {
    "state", "valid", "ready", "req", "ack", "grant", "busy", "done", "start", "started",
    "finished", "formed", "count", "cnt", "ptr", "full", "empty", "pending", "idle", "last",
    "first", "enable", "en", "wait", "fire", "push", "pop", "commit", "accept", "issue",
    "retire", "stall", "phase", "slot", "slots", "head", "credit", "swap", "owned", "flight",
    "release", "claim", "timeout", "timer", "wrap", "tag", "step", "bank", "sel", "select",
    "run", "quarantine", "age", "watchdog", "active", "access", "half", "drain", "psel",
    "penable", "pwrite",
}

SKIP_LINES = (
    re.compile(r"^\s*(module|endmodule|import|export|input|output|inout|localparam|parameter|"
               r"typedef|logic|wire|reg|bit|int|integer|genvar|function|endfunction|task|"
               r"endtask|for|foreach|generate|endgenerate|initial|always\w*|assert|assume|"
               r"cover|case|casez|unique|priority|endcase|default)\b"),
    re.compile(r"^\s*(end|begin|else)(\s+(else|begin)|\s*:\s*\w+)*\s*$"),
    re.compile(r"^\s*[`(*]"),
    re.compile(r"\bunused\b|\$(display|error|fatal|warning|info|finish|stop|write)\b"),
    re.compile(r"\bfor\s*\("),
    re.compile(r"^\s*\.[A-Z][A-Z0-9_]*\s*\("),
    # A reset polarity fault fails every test at once and says nothing about the tests
    re.compile(r"\brst_n\b"),
)


def unit_files():
    """Synthesizable unit files, keyed by the unit whose testbench covers them."""
    rtl = os.path.join(REPO, "rtl")
    names = sorted(os.listdir(rtl))
    files = {}
    for name in names:
        if not re.fullmatch(r"chl_\w+\.sv", name):
            continue
        stem = name[len("chl_"):-len(".sv")]
        if stem in ("pkg", "top") or stem.endswith("_pkg") or stem.endswith("_if"):
            continue
        if stem.startswith(("ram_", "sram_")):
            continue
        unit = test_unit("rtl/" + name, stem.split("_")[0])
        files.setdefault(unit, []).append("rtl/" + name)
    return files


def test_unit(path, prefix):
    """The unit testbench that reads a file: its own prefix first, else any files.f naming it."""
    if os.path.exists(os.path.join(REPO, "dv", prefix, "files.f")):
        return prefix
    for unit in sorted(os.listdir(os.path.join(REPO, "dv"))):
        listing = os.path.join(REPO, "dv", unit, "files.f")
        if unit in ("top", "model", "env") or not os.path.exists(listing):
            continue
        with open(listing) as handle:
            if path in (line.strip() for line in handle):
                return unit
    return prefix


def code_lines(path):
    """Line number and text with comments removed, block comments and pragmas blanked."""
    result = []
    in_block = False
    with open(os.path.join(REPO, path)) as handle:
        for number, text in enumerate(handle, 1):
            text = text.rstrip("\n")
            code = ""
            index = 0
            while index < len(text):
                if in_block:
                    end = text.find("*/", index)
                    if end < 0:
                        index = len(text)
                    else:
                        in_block = False
                        index = end + 2
                    continue
                if text.startswith("/*", index):
                    in_block = True
                    index += 2
                    continue
                if text.startswith("//", index):
                    break
                code += text[index]
                index += 1
            result.append((number, text, code))
    return result


def masked(code):
    """Positions that must not be mutated: strings, range selects and cast widths."""
    blocked = [False] * len(code)

    for match in re.finditer(r'"[^"]*"', code):
        for index in range(match.start(), match.end()):
            blocked[index] = True

    # Part selects and declared ranges change widths, not behaviour
    stack = []
    for index, char in enumerate(code):
        if char in "[(":
            stack.append((char, index))
        elif char in "])" and stack:
            opening, start = stack.pop()
            inner = code[start + 1:index]
            cast_width = char == ")" and code[index + 1:index + 2] == "'"
            if (opening == "[" and ":" in inner) or cast_width:
                for position in range(start, index + 1):
                    blocked[position] = True
    return blocked


def statement_start(code, position):
    """True when no assignment precedes position in the statement, so `<=` there is an NBA."""
    depth = 0
    before = code[:position]
    for index, char in enumerate(before):
        if char in "([{":
            depth += 1
        elif char in ")]}":
            depth -= 1
    if depth > 0:
        return False
    stripped = re.sub(r"[<>!=]=|==", "", before)
    return "=" not in stripped and "?" not in before


def sites(code):
    """Every (operator, start, end, replacement) that applies to one line of code.

    The operators, in the order their sites are listed: eq-ne, lt-le, gt-ge, and-or, add-sub,
    drop-not, bit-flip, const-inc, const-dec and if-invert.
    """
    blocked = masked(code)
    found = []

    def add(operator, start, end, replacement):
        if not any(blocked[start:end]):
            found.append((operator, start, end, replacement))

    for match in re.finditer(r"(?<![=!<>])==(?!=)", code):
        add("eq-ne", match.start(), match.end(), "!=")
    for match in re.finditer(r"!=(?!=)", code):
        add("eq-ne", match.start(), match.end(), "==")

    for match in re.finditer(r"(?<![<=])<=", code):
        if not statement_start(code, match.start()):
            add("lt-le", match.start(), match.end(), "<")
    for match in re.finditer(r"(?<![<])<(?![<=])", code):
        add("lt-le", match.start(), match.end(), "<=")
    for match in re.finditer(r"(?<![>=-])>=", code):
        add("gt-ge", match.start(), match.end(), ">")
    for match in re.finditer(r"(?<![>=-])>(?![>=])", code):
        add("gt-ge", match.start(), match.end(), ">=")

    for match in re.finditer(r"&&", code):
        add("and-or", match.start(), match.end(), "||")
    for match in re.finditer(r"\|\|", code):
        add("and-or", match.start(), match.end(), "&&")

    # Binary + and - only: an operand must stand before the sign
    for match in re.finditer(r"(?<=[\w)\]'])\s*([+-])(?![+\-:=>])", code):
        sign = match.start(1)
        add("add-sub", sign, sign + 1, "-" if match.group(1) == "+" else "+")

    for match in re.finditer(r"~(?![&|^])|!(?!=)", code):
        add("drop-not", match.start(), match.end(), "")

    for match in re.finditer(r"1'b([01])", code):
        add("bit-flip", match.start(), match.end(), "1'b" + ("0" if match.group(1) == "1" else "1"))

    # Decimal constants, sized or plain, but not the widths of sized literals. Array indices
    # are left alone because a pipeline index moved by one mostly falls outside its array.
    depth = 0
    in_index = []
    for char in code:
        depth += char == "["
        depth -= char == "]"
        in_index.append(depth > 0)
    for match in re.finditer(r"(?<![\w'$.])(\d+)'d(\d+)\b|(?<![\w'$.])(\d+)(?![\w'.])", code):
        if match.group(1):
            width, value = int(match.group(1)), int(match.group(2))
            start = match.start(2)
        else:
            width, value = 32, int(match.group(3))
            start = match.start(3)
        end = match.end()
        if width == 1 or in_index[start]:
            continue
        if value + 1 < 2 ** width:
            add("const-inc", start, end, str(value + 1))
        if value > 0:
            add("const-dec", start, end, str(value - 1))

    # Invert a whole if condition that closes on the same line
    for match in re.finditer(r"\bif\s*\(", code):
        depth = 0
        for index in range(match.end() - 1, len(code)):
            if code[index] == "(":
                depth += 1
            elif code[index] == ")":
                depth -= 1
                if depth == 0:
                    inner = code[match.end():index]
                    add("if-invert", match.end(), index, "!(" + inner + ")")
                    break
    return found


def candidate(code):
    """True for a statement line that holds at least one mutation site."""
    if not code.strip() or any(pattern.search(code) for pattern in SKIP_LINES):
        return False
    return bool(sites(code))


def line_class(code):
    if re.search(r"\bif\s*\(", code):
        return "control"

    # A register that adds to or subtracts from itself is a counter
    counter = re.match(r"\s*([\w.]+)\s*<?=\s*\1\s*[+-]", code)
    if counter:
        return "control"

    parts = set()
    for name in re.findall(r"[A-Za-z_]\w*", code):
        parts.update(name.lower().split("_"))
    return "control" if parts & CONTROL_PARTS else "data"


def random_bytes(label, size=1 << 20):
    """A fixed byte stream for shuf, so the same tree always gives the same draw."""
    return hashlib.shake_256((SEED_TEXT + " " + label).encode()).digest(size)


def shares(weights, total):
    """Split total in proportion to weights by the largest remainder."""
    whole = sum(weights.values())
    exact = {key: total * value / whole for key, value in weights.items()}
    result = {key: int(value) for key, value in exact.items()}
    spare = total - sum(result.values())
    for key in sorted(exact, key=lambda key: (result[key] - exact[key], key))[:spare]:
        result[key] += 1
    return result


def main():
    parser = argparse.ArgumentParser(description="Append drawn mutant rows to the table.")
    parser.add_argument("units", nargs="*", help="units to draw from (default: units with no rows)")
    parser.add_argument("--count", type=int, default=30, help="rows to add")
    parser.add_argument("--table", default=TABLE)
    parser.add_argument("--dry-run", action="store_true", help="print the rows, leave the table")
    parser.add_argument("--control", type=int, default=None,
                        help="control rows among them, to replace a deleted row in kind (default: half)")
    args = parser.parse_args()

    rows = read_rows(args.table) if os.path.exists(args.table) else []
    files = unit_files()
    drawn_units = {row["test"] for row in rows}
    units = args.units or [unit for unit in sorted(files) if unit not in drawn_units]
    missing = [unit for unit in units if unit not in files]
    if missing:
        sys.exit(f"draw: no RTL files for {' '.join(missing)}")
    if not units:
        sys.exit("draw: every unit already has rows; name the units to draw more")

    # Collect candidate lines per unit and class
    taken = {(row["file"], int(row["line"])) for row in rows}
    pool = {}
    sizes = {}
    for unit in units:
        sizes[unit] = 0
        for path in files[unit]:
            for number, _, code in code_lines(path):
                if code.strip():
                    sizes[unit] += 1
                if (path, number) not in taken and candidate(code):
                    pool[f"{path}:{number}"] = (unit, line_class(code), code)
    print(f"draw: {len(pool)} candidate lines in {len(units)} units: " +
          ", ".join(f"{unit} {sizes[unit]} lines" for unit in units))

    # Split the rows by unit size, then each unit's rows between control and data
    quota = shares(sizes, args.count)
    control_total = args.count // 2 if args.control is None else args.control
    wanted = {}
    odd_turn = 0
    for unit in units:
        control = quota[unit] // 2
        if quota[unit] % 2:
            control += odd_turn
            odd_turn ^= 1
        wanted[(unit, "control")] = control
        wanted[(unit, "data")] = quota[unit] - control
    shortfall = control_total - sum(wanted[(unit, "control")] for unit in units)
    for unit in units:
        if shortfall == 0:
            break
        step = 1 if shortfall > 0 else -1
        source, target = ("data", "control") if step > 0 else ("control", "data")
        if wanted[(unit, source)] > 0:
            wanted[(unit, source)] -= 1
            wanted[(unit, target)] += 1
            shortfall -= step

    # Shuffle every candidate line once with a fixed random source
    label = f"from {len(rows) + 1}"
    listing = "\n".join(sorted(pool)) + "\n"
    with tempfile.NamedTemporaryFile(prefix="mutant-draw-") as source:
        source.write(random_bytes(label))
        source.flush()
        shuffled = subprocess.run(
            ["shuf", f"--random-source={source.name}"],
            input=listing.encode(),
            stdout=subprocess.PIPE,
            check=True,
        ).stdout.decode().split()

    # Take lines in shuffled order until each unit and class is full
    chosen = []
    filled = {key: 0 for key in wanted}
    for key in shuffled:
        unit, kind, _ = pool[key]
        if filled[(unit, kind)] < wanted[(unit, kind)]:
            filled[(unit, kind)] += 1
            chosen.append(key)
    for (unit, kind), count in wanted.items():
        if filled[(unit, kind)] < count:
            print(f"draw: {unit} has only {filled[(unit, kind)]} {kind} lines of {count} wanted")

    # Pick each line's fault from its sites
    picker = random.Random(random_bytes(label, 64))
    next_id = 1 + max((int(row["id"][1:]) for row in rows), default=0)
    new_rows = []
    for key in chosen:
        path, number = key.rsplit(":", 1)
        unit, kind, code = pool[key]
        text = next(text for line, text, _ in code_lines(path) if line == int(number))
        operator, start, end, replacement = picker.choice(sites(code))
        old = text.strip()
        indent = len(text) - len(text.lstrip())
        new = (text[:start] + replacement + text[end:])[indent:].rstrip()
        new_rows.append({
            "id": f"m{next_id:03d}",
            "file": path,
            "line": number,
            "class": kind,
            "operator": operator,
            "old": old,
            "new": new,
            "test": unit,
            "status": "not-run",
            "waiver": "-",
        })
        next_id += 1

    for row in new_rows:
        print(f"{row['id']}  {row['test']:7} {row['class']:7} {row['file']}:{row['line']}  "
              f"{row['operator']}")
    kinds = [row["class"] for row in new_rows]
    print(f"draw: {len(new_rows)} rows, {kinds.count('control')} control, {kinds.count('data')} data")
    if not args.dry_run:
        write_rows(args.table, rows + new_rows, header=HEADER)
        print(f"draw: table has {len(rows) + len(new_rows)} rows")
    return 0 if len(new_rows) == args.count else 1


if __name__ == "__main__":
    sys.exit(main())
