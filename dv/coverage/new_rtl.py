#!/usr/bin/env python3
# ============================================================================
# new_rtl.py : Writes the line map of the K-best RTL
# ============================================================================
"""Writes dv/coverage/new_rtl.txt, the lines that the coverage report counts
as K-best RTL.

Every line of the K-best units counts. In the shared units, a line counts
when the commit that last changed it, white space aside, came after the
base commit and is not one of the later commits outside the K-best mode.
The committed text of each unit is mapped, and each mapped file carries
its SHA-256, so the report refuses a map whose file has changed since,
and the map must be written again after an edit of a mapped unit.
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

# Later commits of the shared units outside the K-best mode: the release
# number of the version register, the per-engine copies of the load's level
# count and slot, the commit handoff ports, the commit hold at admission and
# the erasure queue
OUTSIDE = ["3152523", "244e518", "eac9911", "4e06c82", "b8cf30b"]

WHOLE = "rtl/sit_kbest*.sv"
SHARED = [
    "rtl/sit_sched.sv",
    "rtl/sit_sched_prepare.sv",
    "rtl/sit_ingress.sv",
    "rtl/sit_llr.sv",
    "rtl/sit_regs.sv",
]

def commits_since(base):
    listing = subprocess.run(
        ["git", "rev-list", "%s..HEAD" % base], check=True, capture_output=True, text=True
    ).stdout
    return {commit for commit in listing.split() if not any(commit.startswith(o) for o in OUTSIDE)}


def changed_lines(path, commits):
    blame = subprocess.run(
        ["git", "blame", "-w", "--porcelain", "HEAD", "--", path],
        check=True,
        capture_output=True,
        text=True,
    ).stdout
    numbers = []
    for text in blame.splitlines():
        fields = text.split()
        # Header of a line: commit, original line, final line[, group size]
        if len(fields) >= 3 and len(fields[0]) == 40 and fields[1].isdigit() and fields[2].isdigit():
            if fields[0] in commits:
                numbers.append(int(fields[2]))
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
        "# Written by dv/coverage/new_rtl.py from the commits after %s, the last" % args.base,
        "# before the K-best mode, without %s. Write it again with that" % ", ".join(OUTSIDE),
        "# script after any edit of a mapped unit, because the report refuses a",
        "# changed file.",
        "#",
        "# file | SHA-256 of the file, or * | lines, or all",
        "",
        "%s | * | all" % WHOLE,
    ]
    commits = commits_since(args.base)
    for path in SHARED:
        text = subprocess.run(["git", "show", "HEAD:" + path], check=True, capture_output=True).stdout
        digest = hashlib.sha256(text).hexdigest()
        lines.append("%s | %s | %s" % (path, digest, ranges(changed_lines(path, commits))))
    if not glob.glob(WHOLE):
        print("new_rtl: no file matches %s" % WHOLE, file=sys.stderr)
        return 1
    with open(args.out, "w", encoding="utf-8") as handle:
        handle.write("\n".join(lines) + "\n")
    print("new_rtl: wrote %s" % args.out)
    return 0


if __name__ == "__main__":
    sys.exit(main())
