#!/usr/bin/env python3
# ============================================================================
# new_rtl.py : Writes the line map of the K-best RTL
# ============================================================================
"""Writes dv/coverage/new_rtl.txt, the lines that the coverage report counts
as K-best RTL.

Every line of the K-best units counts. In the shared units, the lines that
were added or changed since the base commit count, found by a diff that
ignores white space, so that realigned port lists stay out. Each mapped
file carries the SHA-256 of its text, and the report refuses a map whose
file has changed since, so the map must be written again after an edit of
a mapped unit.
"""

import argparse
import glob
import hashlib
import os
import re
import subprocess
import sys

# Last commit before the K-best mode
BASE = "002490c"

WHOLE = "rtl/sit_kbest*.sv"
SHARED = [
    "rtl/sit_sched.sv",
    "rtl/sit_sched_prepare.sv",
    "rtl/sit_ingress.sv",
    "rtl/sit_llr.sv",
    "rtl/sit_regs.sv",
]

HUNK_RE = re.compile(r"^@@ -\d+(?:,\d+)? \+(\d+)(?:,(\d+))? @@")


def changed_lines(base, path):
    diff = subprocess.run(
        ["git", "diff", "--no-color", "-w", "-U0", base, "--", path],
        check=True,
        capture_output=True,
        text=True,
    ).stdout
    numbers = []
    for text in diff.splitlines():
        match = HUNK_RE.match(text)
        if not match:
            continue
        first = int(match.group(1))
        count = 1 if match.group(2) is None else int(match.group(2))
        numbers.extend(range(first, first + count))
    return numbers


def ranges(numbers):
    parts = []
    start = previous = None
    for number in sorted(numbers):
        if previous is not None and number == previous + 1:
            previous = number
            continue
        if start is not None:
            parts.append(str(start) if start == previous else "%d-%d" % (start, previous))
        start = previous = number
    if start is not None:
        parts.append(str(start) if start == previous else "%d-%d" % (start, previous))
    return ",".join(parts) if parts else "none"


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--base", default=BASE)
    parser.add_argument("--out", default="dv/coverage/new_rtl.txt")
    args = parser.parse_args()
    os.chdir(os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", ".."))

    rule = "# " + "=" * 76
    lines = [
        rule,
        "# new_rtl.txt : Lines of the K-best RTL for the coverage report",
        rule,
        "# Written by dv/coverage/new_rtl.py from the difference to commit %s," % args.base,
        "# the last before the K-best mode. Write it again with that script after",
        "# any edit of a mapped unit, because the report refuses a changed file.",
        "#",
        "# file | SHA-256 of the file, or * | lines, or all",
        "",
        "%s | * | all" % WHOLE,
    ]
    for path in SHARED:
        if not os.path.isfile(path):
            print("new_rtl: %s is missing" % path, file=sys.stderr)
            return 1
        with open(path, "rb") as handle:
            digest = hashlib.sha256(handle.read()).hexdigest()
        lines.append("%s | %s | %s" % (path, digest, ranges(changed_lines(args.base, path))))
    if not glob.glob(WHOLE):
        print("new_rtl: no file matches %s" % WHOLE, file=sys.stderr)
        return 1
    with open(args.out, "w", encoding="utf-8") as handle:
        handle.write("\n".join(lines) + "\n")
    print("new_rtl: wrote %s" % args.out)
    return 0


if __name__ == "__main__":
    sys.exit(main())
