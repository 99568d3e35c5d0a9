#!/usr/bin/env python3
# ============================================================================
# report.py : Line, branch and cover point figures from a merged database
# ============================================================================
"""Reads a Verilator coverage database and prints per-unit figures.

A unit is one file under rtl/. Line points are the statement blocks that
Verilator instruments, reported as source lines: a source line is hit when
every line point that spans it was hit. Branch points are the two arms of
every if, case item and conditional operator. Points of one source location
are summed over every instance and every test before they are judged. Cover
points are the covergroup bins and cover properties of the bench.

The per-test databases are read and summed here rather than through the
merged database, because the merge of verilator_coverage folds every bin of
one coverpoint into a single point (they share file, line and column).

With a line map (--new-rtl) the K-best RTL is reported apart and checked
against the same target. Lane bins that the bench prints into the logs of
simulator runs (--bench-log) join the cover points, one hit per test.
"""

import argparse
import collections
import fnmatch
import hashlib
import os
import re
import sys

LINE_RE = re.compile(r"^C '(.*)' (\d+)\s*$")


# ============================================================================
# Database
# ============================================================================


def parse_database(path):
    points = []
    unparsed = 0
    with open(path, encoding="utf-8", errors="replace") as handle:
        for text in handle:
            if text.startswith("#") or not text.strip():
                continue
            match = LINE_RE.match(text)
            if not match:
                unparsed += 1
                continue
            fields = {}
            for item in match.group(1).split("\x01"):
                if not item:
                    continue
                if "\x02" not in item:
                    unparsed += 1
                    continue
                key, value = item.split("\x02", 1)
                fields[key] = value
            fields["count"] = int(match.group(2))
            points.append(fields)
    return points, unparsed


def rtl_path(name):
    """Repository-relative path of an RTL file, or None outside rtl/."""
    name = name.replace("\\", "/")
    index = name.rfind("rtl/")
    if index < 0 or (index > 0 and name[index - 1] != "/"):
        return None
    return name[index:]


def merge_points(points):
    """Sums the counts of one source location, or of one bin, over every
    instance and every database."""
    merged = collections.OrderedDict()
    for point in points:
        kind = point.get("t", "")
        key = (
            point.get("f", ""),
            int(point.get("l", "0")),
            point.get("n", "0"),
            kind,
            point.get("page", ""),
            point.get("o", ""),
            point.get("bin", ""),
            point.get("Cb", ""),
            "" if kind in ("line", "branch", "toggle", "expr") else point.get("h", ""),
        )
        if key in merged:
            merged[key]["count"] += point["count"]
        else:
            merged[key] = dict(point)
    return list(merged.values())


# ============================================================================
# Exclusions
# ============================================================================


class Exclusion:
    def __init__(self, number, path, kind, fragment, reason, instance=None):
        self.number = number
        self.path = path
        self.instance = instance
        self.kind = kind
        self.fragment = fragment
        self.reason = reason
        self.matched = 0
        self.hit = 0


def read_exclusions(path, errors):
    exclusions = []
    if not os.path.isfile(path):
        errors.append("exclusion file %s is missing" % path)
        return exclusions
    with open(path, encoding="utf-8") as handle:
        for number, text in enumerate(handle, 1):
            text = text.rstrip("\n")
            if not text.strip() or text.lstrip().startswith("#"):
                continue
            parts = [part.strip() for part in text.split(" | ")]
            if len(parts) != 4:
                errors.append("exclusion line %d has %d fields, 4 expected" % (number, len(parts)))
                continue
            file_name, kind, fragment, reason = parts
            # A file may name the instances it is limited to, as file:pattern
            # with a regular expression on the instance path
            instance = None
            if ":" in file_name:
                file_name, pattern = file_name.split(":", 1)
                try:
                    instance = re.compile(pattern)
                except re.error as problem:
                    errors.append("exclusion line %d: bad instance pattern (%s)" % (number, problem))
                    continue
            base, _, arm = kind.partition("/")
            if base not in ("line", "branch", "all", "cover"):
                errors.append("exclusion line %d: kind %s is not line, branch, all or cover" % (number, kind))
                continue
            if not fragment or not reason:
                errors.append("exclusion line %d has no source text or no reason" % number)
                continue
            exclusions.append(Exclusion(number, file_name, kind, fragment, reason, instance))
    return exclusions


class Sources:
    def __init__(self, root):
        self.root = root
        self.cache = {}

    def line(self, path, number):
        if path not in self.cache:
            try:
                with open(os.path.join(self.root, path), encoding="utf-8", errors="replace") as handle:
                    self.cache[path] = handle.read().split("\n")
            except OSError:
                self.cache[path] = []
        lines = self.cache[path]
        if 1 <= number <= len(lines):
            return lines[number - 1]
        return ""


def excluded_by(point, path, kind, exclusions, sources):
    text = sources.line(path, int(point.get("l", "0")))
    for exclusion in exclusions:
        if exclusion.path != path or exclusion.kind == "cover":
            continue
        base, _, arm = exclusion.kind.partition("/")
        if base != "all" and base != kind:
            continue
        if arm and arm != point.get("o", ""):
            continue
        if exclusion.instance is not None and not exclusion.instance.search(point.get("h", "")):
            continue
        if exclusion.fragment in text:
            exclusion.matched += 1
            if point["count"] > 0:
                exclusion.hit += 1
            return exclusion
    return None


# ============================================================================
# Cover bins from simulator logs
# ============================================================================

GROUP_RE = re.compile(r"^cover group: (\w+)\.(\w+), lanes 0 to (\d+)\s*$")
BIN_RE = re.compile(r"^cover bin: (\w+)\.(\w+)\.(\w+\[\d+\]) first hit\s*$")


def read_bench_logs(paths, errors):
    """Lane bins that the bench prints on a simulator build without a
    coverage database: a group line declares the bins, a bin line counts
    one test that hit the bin."""
    bins = collections.OrderedDict()
    for path in paths:
        declared = 0
        try:
            with open(path, encoding="utf-8", errors="replace") as handle:
                for text in handle:
                    match = GROUP_RE.match(text)
                    if match:
                        group, point, top = match.group(1), match.group(2), int(match.group(3))
                        for lane in range(top + 1):
                            bins.setdefault((group, "%s.%s.lane[%d]" % (group, point, lane)), 0)
                        declared += 1
                        continue
                    match = BIN_RE.match(text)
                    if match:
                        key = (match.group(1), "%s.%s.%s" % match.groups())
                        if key not in bins:
                            errors.append("bench log %s hits a bin it did not declare (%s)" % (path, key[1]))
                            continue
                        bins[key] += 1
        except OSError:
            errors.append("bench log %s is missing" % path)
            continue
        if declared == 0:
            errors.append("bench log %s declares no cover group" % path)
    points = []
    for (group, label), count in bins.items():
        points.append(
            {"page": "v_covergroup/__vlAnonCG_" + group, "h": "__vlAnonCG_" + label, "count": count, "t": "bench log"}
        )
    return points


# ============================================================================
# K-best RTL map
# ============================================================================


class NewRtl:
    """Lines counted as K-best RTL: whole files by pattern, and listed lines
    of shared units whose text must still have the recorded SHA-256."""

    def __init__(self):
        self.whole = []
        self.lines = {}

    def holds(self, path, number):
        if any(fnmatch.fnmatch(path, pattern) for pattern in self.whole):
            return True
        return number in self.lines.get(path, ())

    def covers(self, path):
        return path in self.lines or any(fnmatch.fnmatch(path, pattern) for pattern in self.whole)


def read_new_rtl(path, root, errors):
    new_rtl = NewRtl()
    if not os.path.isfile(path):
        errors.append("K-best line map %s is missing" % path)
        return new_rtl
    with open(path, encoding="utf-8") as handle:
        for number, text in enumerate(handle, 1):
            text = text.strip()
            if not text or text.startswith("#"):
                continue
            parts = [part.strip() for part in text.split(" | ")]
            if len(parts) != 3:
                errors.append("K-best map line %d has %d fields, 3 expected" % (number, len(parts)))
                continue
            file_name, digest, spans = parts
            if spans == "all":
                new_rtl.whole.append(file_name)
                continue
            try:
                with open(os.path.join(root, file_name), "rb") as source:
                    actual = hashlib.sha256(source.read()).hexdigest()
            except OSError:
                errors.append("K-best map line %d: %s is missing" % (number, file_name))
                continue
            if actual != digest:
                errors.append(
                    "K-best map line %d: %s changed since the map was written, run dv/coverage/new_rtl.py"
                    % (number, file_name)
                )
                continue
            numbers = set()
            try:
                for part in spans.split(","):
                    if part == "none":
                        continue
                    low, _, high = part.partition("-")
                    numbers.update(range(int(low), int(high or low) + 1))
            except ValueError:
                errors.append("K-best map line %d: line list not understood" % number)
                continue
            new_rtl.lines[file_name] = numbers
    if not new_rtl.whole and not new_rtl.lines:
        errors.append("K-best line map %s names no line" % path)
    return new_rtl


# ============================================================================
# Figures
# ============================================================================


def percent(hit, total):
    return 100.0 * hit / total if total else 100.0


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--data", nargs="+", required=True)
    parser.add_argument("--exclusions", required=True)
    parser.add_argument("--target", type=float, default=90.0)
    parser.add_argument("--summary", required=True)
    parser.add_argument("--misses", required=True)
    parser.add_argument("--root", default=".")
    parser.add_argument("--new-rtl", help="line map of the K-best RTL, reported apart")
    parser.add_argument("--bench-log", nargs="*", default=[], help="simulator logs with lane bins")
    args = parser.parse_args()

    out_lines = []

    def say(text=""):
        print(text)
        out_lines.append(text)

    passed = 0
    failed = 0

    def check(name, ok):
        nonlocal passed, failed
        if ok:
            passed += 1
        else:
            failed += 1
            say("FAIL %s" % name)

    errors = []
    points = []
    for path in args.data:
        if not os.path.isfile(path) or os.path.getsize(path) == 0:
            errors.append("coverage database %s is missing or empty" % path)
            continue
        found, unparsed = parse_database(path)
        if unparsed:
            errors.append("%d records of %s could not be parsed" % (unparsed, path))
        if not found:
            errors.append("coverage database %s holds no point" % path)
        points.extend(found)
    exclusions = read_exclusions(args.exclusions, errors)
    sources = Sources(args.root)
    new_rtl = read_new_rtl(args.new_rtl, args.root, errors) if args.new_rtl else None

    points = merge_points(points)

    # Per unit: source lines and branch points
    line_state = collections.defaultdict(dict)
    branch_total = collections.Counter()
    branch_hit = collections.Counter()
    new_branch_total = collections.Counter()
    new_branch_hit = collections.Counter()
    excluded = collections.Counter()
    misses = []
    cover = []
    for point in points:
        kind = point.get("t", "")
        path = rtl_path(point.get("f", ""))
        if path is None:
            if kind not in ("line", "branch", "toggle", "expr"):
                cover.append(point)
            continue
        if kind not in ("line", "branch"):
            if kind not in ("toggle", "expr"):
                cover.append(point)
            continue
        exclusion = excluded_by(point, path, kind, exclusions, sources)
        if exclusion is not None:
            excluded[(path, kind)] += 1
            continue
        hit = point["count"] > 0
        if kind == "branch":
            branch_total[path] += 1
            if hit:
                branch_hit[path] += 1
            else:
                misses.append((path, int(point.get("l", "0")), "branch", point.get("o", "")))
            if new_rtl is not None and new_rtl.holds(path, int(point.get("l", "0"))):
                new_branch_total[path] += 1
                if hit:
                    new_branch_hit[path] += 1
        else:
            spans = point.get("S", "") or point.get("l", "0")
            numbers = []
            for part in spans.split(","):
                part = part.strip()
                if not part:
                    continue
                if "-" in part:
                    low, high = part.split("-", 1)
                    numbers.extend(range(int(low), int(high) + 1))
                else:
                    numbers.append(int(part))
            for number in numbers:
                line_state[path][number] = line_state[path].get(number, True) and hit
            if not hit:
                misses.append((path, int(point.get("l", "0")), "line", point.get("o", "")))

    if args.bench_log:
        by_label = {(point.get("page", ""), point.get("h", "")): point for point in cover}
        for point in read_bench_logs(args.bench_log, errors):
            key = (point["page"], point["h"])
            if key in by_label:
                by_label[key]["count"] += point["count"]
            else:
                cover.append(point)
                by_label[key] = point

    units = sorted(set(line_state) | set(branch_total))
    if not units:
        errors.append("no line or branch point of rtl/ in the database")

    def table(rows):
        """Prints (name, line states, branches, branches hit) rows and a
        total, and returns the line and branch figures."""
        say("%-34s %8s %8s %7s   %8s %8s %7s" % ("unit", "lines", "hit", "%", "branches", "hit", "%"))
        sums = [0, 0, 0, 0]
        for name, states, branches, branches_hit in rows:
            lines = len(states)
            lines_hit = sum(1 for value in states.values() if value)
            for index, value in enumerate((lines, lines_hit, branches, branches_hit)):
                sums[index] += value
            say(
                "%-34s %8d %8d %6.1f%%   %8d %8d %6.1f%%"
                % (name, lines, lines_hit, percent(lines_hit, lines), branches, branches_hit,
                   percent(branches_hit, branches))
            )
        line_part = percent(sums[1], sums[0])
        branch_part = percent(sums[3], sums[2])
        say(
            "%-34s %8d %8d %6.1f%%   %8d %8d %6.1f%%"
            % ("total", sums[0], sums[1], line_part, sums[2], sums[3], branch_part)
        )
        return line_part, branch_part, sums[0]

    line_figure, branch_figure, _ = table(
        [(os.path.basename(unit), line_state[unit], branch_total[unit], branch_hit[unit]) for unit in units]
    )
    say("line coverage %.1f%%, branch coverage %.1f%%, target %.0f%%" % (line_figure, branch_figure, args.target))

    # K-best RTL apart: its own units whole, the shared units by their lines
    new_line_figure = new_branch_figure = None
    if new_rtl is not None:
        rows = []
        for unit in units:
            if not new_rtl.covers(unit):
                continue
            states = {number: value for number, value in line_state[unit].items() if new_rtl.holds(unit, number)}
            name = os.path.basename(unit)
            if unit in new_rtl.lines:
                name += ", K-best lines"
            if states or new_branch_total[unit]:
                rows.append((name, states, new_branch_total[unit], new_branch_hit[unit]))
        say()
        say("K-best RTL (%s)" % args.new_rtl)
        new_line_figure, new_branch_figure, new_lines = table(rows)
        if not rows or new_lines == 0:
            errors.append("no line point of the K-best RTL in the database")
        say(
            "K-best RTL line coverage %.1f%%, branch coverage %.1f%%, target %.0f%%"
            % (new_line_figure, new_branch_figure, args.target)
        )

    # Exclusions
    say()
    say("exclusions: %d entries, %d points excluded" % (len(exclusions), sum(excluded.values())))
    for exclusion in exclusions:
        if exclusion.kind == "cover":
            continue
        where = exclusion.path
        if exclusion.instance is not None:
            where += " in " + exclusion.instance.pattern
        say(
            "  line %d, %s %s: %d points, %d of them hit"
            % (exclusion.number, where, exclusion.kind, exclusion.matched, exclusion.hit)
        )
        if exclusion.matched == 0:
            errors.append("exclusion on line %d matches no point (%s)" % (exclusion.number, exclusion.fragment))

    # Cover points of the bench
    say()
    groups = collections.OrderedDict()
    for point in cover:
        name = point.get("page", "") or point.get("t", "")
        label = point.get("h", "") or point.get("o", "")
        if point.get("Cb"):
            label = "%s [%s]" % (label, point["Cb"])
        groups.setdefault(name, []).append((label, point["count"]))
    say("cover points: %d bins in %d groups" % (len(cover), len(groups)))
    if not cover:
        errors.append("no cover point in the database")
    # A bin that is never hit passes only when the exclusion file lists it
    # with its reason. A listed bin that was hit is shown, not failed,
    # because tests are added to the list while the entry stands.
    listed = [exclusion for exclusion in exclusions if exclusion.kind == "cover"]
    for name, bins in groups.items():
        unhit = [label for label, count in bins if count == 0]
        say("  %s: %d of %d bins hit" % (name, len(bins) - len(unhit), len(bins)))
        unlisted = 0
        for label, count in bins:
            reason = ""
            for exclusion in listed:
                if exclusion.path in name and exclusion.fragment in label:
                    exclusion.matched += 1
                    if count > 0:
                        exclusion.hit += 1
                    reason = exclusion.reason
                    break
            if count == 0 and reason:
                say("    %-60s %d  missed, listed: %s" % (label, count, reason))
            elif count == 0:
                unlisted += 1
                say("    %-60s %d  missed, no reason listed" % (label, count))
            elif reason:
                say("    %-60s %d  listed as missed but hit, the entry can go" % (label, count))
            else:
                say("    %-60s %d" % (label, count))
        check("cover group %s, %d bins never hit and not listed" % (name, unlisted), unlisted == 0)
    for exclusion in listed:
        if exclusion.matched == 0:
            errors.append("cover entry on line %d matches no bin (%s)" % (exclusion.number, exclusion.fragment))

    # Misses for the gap analysis
    with open(args.misses, "w", encoding="utf-8") as handle:
        for path, number, kind, comment in sorted(misses):
            handle.write("%s:%d %s %s : %s\n" % (path, number, kind, comment, sources.line(path, number).strip()))

    for error in errors:
        check(error, False)
    check("line coverage %.1f%% against %.0f%%" % (line_figure, args.target), bool(units) and line_figure >= args.target)
    check(
        "branch coverage %.1f%% against %.0f%%" % (branch_figure, args.target),
        bool(units) and branch_figure >= args.target,
    )
    if new_rtl is not None:
        check(
            "K-best RTL line coverage %.1f%% against %.0f%%" % (new_line_figure, args.target),
            new_line_figure >= args.target,
        )
        check(
            "K-best RTL branch coverage %.1f%% against %.0f%%" % (new_branch_figure, args.target),
            new_branch_figure >= args.target,
        )

    say("report: %d passed, %d failed" % (passed, failed))
    with open(args.summary, "w", encoding="utf-8") as handle:
        handle.write("\n".join(out_lines) + "\n")
    return 0 if failed == 0 else 1


if __name__ == "__main__":
    sys.exit(main())
