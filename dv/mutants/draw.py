#!/usr/bin/env python3
# ============================================================================
# draw.py : Draws one-line RTL faults for the mutant table
# ============================================================================
"""Draw one-line faults from the RTL of the units.

Candidate lines are statements inside the logic of each unit (assertion
sections, declarations and comments are left out). Each line is classed as
control (conditions, handshakes, state updates) or data (arithmetic). Lines
are drawn with shuf from a fixed random source, and each drawn line takes the
first operator of the fixed list below that applies to it. Rows already in
the table are kept; a later draw only adds rows.

Usage: draw.py TABLE UNIT=COUNT_CONTROL:COUNT_DATA ...
"""

import csv
import os
import re
import subprocess
import sys

# Fixed list of fault operators, tried in order
OPERATORS = [
    ("eq-ne", r"==", "!="),
    ("ne-eq", r"!=", "=="),
    ("and-or", r"&&", "||"),
    ("or-and", r"\|\|", "&&"),
    ("lt-le", r"(?<![<=!])<(?![<=])", "<="),
    ("gt-ge", r"(?<![>=-])>(?![>=])", ">="),
    ("one-zero", r"1'b1", "1'b0"),
    ("zero-one", r"1'b0", "1'b1"),
    ("plus-minus", r"(?<=\w|\)|\]) \+ (?=\w|\()", " - "),
    ("minus-plus", r"(?<=\w|\)|\]) - (?=\w|\()", " + "),
    ("negate-if", r"\bif \(", "if (!"),
]

CONTROL = re.compile(r"\bif \(|==|!=|&&|\|\||1'b[01]|valid|ready|state")
DATA = re.compile(r"[-+*]|<<|>>")
SKIP = re.compile(
    r"^\s*(//|`|localparam|parameter|logic|input|output|typedef|import|module|"
    r"endmodule|function|endfunction|task|for \(genvar|assert|assume|cover|a_|c_)"
)


def unit_files(unit):
    names = sorted(f for f in os.listdir("rtl") if f == unit + ".sv" or f.startswith(unit + "_"))
    return [os.path.join("rtl", f) for f in names if f.endswith(".sv")]


def candidates(path):
    lines = open(path).read().split("\n")
    out = []
    in_asserts = False
    for number, text in enumerate(lines, 1):
        if re.search(r"//\s*Assertions", text):
            in_asserts = True
        if in_asserts or SKIP.search(text) or not text.strip():
            continue
        for name, pattern, replacement in OPERATORS:
            if re.search(pattern, text):
                kind = "control" if CONTROL.search(text) else ("data" if DATA.search(text) else "control")
                out.append((path, number, text, kind))
                break
    return out


def mutate(text):
    for name, pattern, replacement in OPERATORS:
        if re.search(pattern, text):
            return name, re.sub(pattern, replacement, text, count=1)
    return None, text


def shuf(items, count, seed):
    if not items or count <= 0:
        return []
    listing = "\n".join(str(index) for index in range(len(items))) + "\n"
    source = f"/tmp/sit_mutant_seed_{seed}"
    with open(source, "wb") as handle:
        handle.write((str(seed) * 4096).encode())
    result = subprocess.run(
        ["shuf", "-n", str(count), f"--random-source={source}"],
        input=listing, capture_output=True, text=True, check=True)
    return [items[int(index)] for index in result.stdout.split()]


def main():
    table = sys.argv[1]
    rows = []
    if os.path.exists(table):
        with open(table) as handle:
            rows = list(csv.DictReader(handle, delimiter="\t"))
    taken = {(row["file"], row["line"]) for row in rows}
    next_id = 1 + max([int(row["id"]) for row in rows] or [0])
    for request in sys.argv[2:]:
        unit, counts = request.split("=")
        control, data = (int(value) for value in counts.split(":"))
        pool = [item for path in unit_files(unit) for item in candidates(path)
                if (item[0], str(item[1])) not in taken]
        for kind, count in (("control", control), ("data", data)):
            picked = shuf([item for item in pool if item[3] == kind], count, next_id)
            for path, number, text, _ in picked:
                operator, new_text = mutate(text)
                rows.append({"id": str(next_id), "unit": unit, "file": path, "line": str(number),
                             "kind": kind, "operator": operator, "old": text.strip(),
                             "new": new_text.strip(), "test": "", "result": "not run"})
                next_id += 1
    fields = ["id", "unit", "file", "line", "kind", "operator", "old", "new", "test", "result"]
    with open(table, "w", newline="") as handle:
        writer = csv.DictWriter(handle, fieldnames=fields, delimiter="\t", lineterminator="\n")
        writer.writeheader()
        writer.writerows(rows)


if __name__ == "__main__":
    main()
