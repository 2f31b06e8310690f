#!/usr/bin/env python3
# ============================================================================
# report.py : line, branch and cover-point report of merged coverage
# ============================================================================
"""Reads the merged coverage data, prints the figures of rtl/ and every cover
point, and fails under the targets, on a bin never hit, on a bin count that
its run could not have sampled, or on data that is missing or cannot be
parsed."""

import argparse
import fnmatch
import glob
import os
import re
import sys

LINE_TARGET = 90.0
BRANCH_TARGET = 90.0
HOLES_PER_UNIT = 4

# Cover property of the top-level testbench that counts the clock edges of
# its run. A bin is sampled at most once per edge.
CYCLE_POINT = "run_cycles"


def fail(message):
    print("coverage: " + message, file=sys.stderr)
    sys.exit(1)


# ----------------------------------------------------------------------------
# Input files
# ----------------------------------------------------------------------------
def read_exclusions(path):
    exclusions = []
    with open(path) as handle:
        for number, text in enumerate(handle, 1):
            text = text.strip()
            if not text or text.startswith("#"):
                continue
            fields = text.split(None, 1)
            if len(fields) < 2 or len(fields[1].strip()) < 10:
                fail("%s:%d: every exclusion needs a reason" % (path, number))
            match = re.fullmatch(r"(rtl/[^:\s]+)(?::(\d+)-(\d+)|:(\w+)\(\))?", fields[0])
            if not match:
                fail("%s:%d: cannot parse %r" % (path, number, fields[0]))
            first = int(match.group(2)) if match.group(2) else None
            last = int(match.group(3)) if match.group(3) else None
            if match.group(4):
                first, last = function_lines(match.group(1), match.group(4), path, number)
            exclusions.append({"pattern": match.group(1), "first": first, "last": last,
                               "function": match.group(4),
                               "reason": fields[1].strip(), "used": 0})
    return exclusions


def function_lines(source, name, path, number):
    """First and last line of function NAME in SOURCE."""
    try:
        lines = open(source).read().split("\n")
    except OSError:
        fail("%s:%d: %s cannot be read" % (path, number, source))
    for index, text in enumerate(lines):
        if re.match(r"\s*function\b.*\b%s\s*\(" % re.escape(name), text):
            for end in range(index, len(lines)):
                if re.match(r"\s*endfunction\b", lines[end]):
                    return index + 1, end + 1
    fail("%s:%d: function %s not found in %s" % (path, number, name, source))


def read_bench_points(path):
    """Bench lines that stand for cover points of the test plan. Each line
    names a bench file, the text of one if statement in it and the point."""
    entries = []
    if not os.path.isfile(path):
        fail("bench point list %s missing" % path)
    with open(path) as handle:
        for number, text in enumerate(handle, 1):
            text = text.strip()
            if not text or text.startswith("#"):
                continue
            fields = [field.strip() for field in text.split(" | ")]
            if len(fields) != 3 or not all(fields):
                fail("%s:%d: cannot parse the line" % (path, number))
            source, statement, name = fields
            try:
                lines = open(source).read().split("\n")
            except OSError:
                fail("%s:%d: %s cannot be read" % (path, number, source))
            found = [index + 1 for index, line in enumerate(lines) if line.strip() == statement]
            if len(found) != 1:
                fail("%s:%d: %d lines of %s hold %r" % (path, number, len(found), source, statement))
            entries.append({"source": source, "line": found[0], "name": name, "count": 0,
                            "arms": 0})
    return entries


def parse_key(key):
    fields = {}
    for item in key.split("\x01")[1:]:
        if "\x02" not in item:
            return None
        name, value = item.split("\x02", 1)
        fields[name] = value
    return fields


def read_points(path, wanted=None):
    """Points of a coverage file, or only those whose line passes WANTED."""
    points = []
    with open(path, errors="replace") as handle:
        header = handle.readline()
        if not header.startswith("# SystemC::Coverage-3"):
            fail("%s has no coverage header" % path)
        for number, text in enumerate(handle, 2):
            if wanted is not None and not wanted(text):
                continue
            match = re.fullmatch(r"C '(.*)' (\d+)\n?", text)
            if not match:
                fail("%s:%d: cannot parse the line" % (path, number))
            fields = parse_key(match.group(1))
            if fields is None or "t" not in fields:
                fail("%s:%d: cannot parse the point" % (path, number))
            fields["count"] = int(match.group(2))
            points.append(fields)
    return points


def bounded_bins(path):
    """Problems of one run's coverage file: a covergroup bin counted more often
    than the run had clock edges, or bins with no edge count to hold them to."""
    cycles = None
    counts = []
    for point in read_points(path, lambda text: "covergroup" in text or CYCLE_POINT in text):
        if point["t"] == "user" and point.get("o") == CYCLE_POINT:
            cycles = point["count"]
        elif point["t"] == "covergroup":
            counts.append((point.get("h", "?"), point["count"]))
    if not counts:
        return []
    name = os.path.basename(path)
    if cycles is None:
        return ["%s holds %d covergroup bins and no cycle count" % (name, len(counts))]
    return ["%s: bin %s counts %d in a run of %d cycles" % (name, bin_name, count, cycles)
            for bin_name, count in counts if count > cycles]


def tree_path(name, folder):
    """Path from FOLDER of the tree on, or None for files outside it."""
    parts = os.path.normpath(name).split(os.sep)
    if folder not in parts:
        return None
    index = len(parts) - 1 - parts[::-1].index(folder)
    return "/".join(parts[index:])


def line_list(text, default):
    lines = set()
    for item in (text or default).split(","):
        if not item:
            continue
        if "-" in item:
            first, last = item.split("-")
            lines.update(range(int(first), int(last) + 1))
        else:
            lines.add(int(item))
    return lines


def unit_of(path):
    name = os.path.basename(path)[:-3]
    parts = name.split("_")
    return parts[1] if len(parts) > 1 and parts[0] == "scw" else name


def ranges(lines):
    result = []
    for line in sorted(lines):
        if result and line == result[-1][1] + 1:
            result[-1][1] = line
        else:
            result.append([line, line])
    return result


# ----------------------------------------------------------------------------
# Report
# ----------------------------------------------------------------------------
def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("merged")
    parser.add_argument("--data", required=True)
    parser.add_argument("--expect", default="")
    parser.add_argument("--exclusions", required=True)
    parser.add_argument("--report", required=True)
    parser.add_argument("--bench-points",
                        default=os.path.join(os.path.dirname(os.path.abspath(__file__)),
                                             "bench_points.txt"))
    args = parser.parse_args()

    # Every bench must have written data
    for program in args.expect.split():
        if not glob.glob(os.path.join(args.data, program + "-*.dat")):
            fail("no coverage data from %s in %s" % (program, args.data))
    if not os.path.isfile(args.merged):
        fail("merged data %s missing" % args.merged)

    exclusions = read_exclusions(args.exclusions)
    bench_points = read_bench_points(args.bench_points)
    points = read_points(args.merged)

    # Bin counts of each run against its own cycle count
    unbounded = []
    runs = sorted(glob.glob(os.path.join(args.data, "*.dat")))
    if not runs:
        fail("no coverage file in %s" % args.data)
    for path in runs:
        unbounded += bounded_bins(path)

    # Gather points of rtl/ and cover points
    line_hits = {}
    branches = {}
    bins = {}
    special = {}
    covers = {}
    for point in points:
        kind = point["t"]
        if kind == "covergroup":
            name = point.get("h", "?")
            if point.get("bin_type") in ("ignore", "illegal"):
                name += " (%s)" % point["bin_type"]
                special[name] = special.get(name, 0) + point["count"]
            else:
                bins[name] = bins.get(name, 0) + point["count"]
            continue
        if kind == "user" and point.get("o") == CYCLE_POINT:
            continue
        if kind == "user":
            name = "%s:%s" % (tree_path(point.get("f", "?"), "dv") or point.get("f", "?"),
                              point.get("l", "?"))
            covers[name] = covers.get(name, 0) + point["count"]
            continue
        if kind not in ("line", "branch"):
            fail("unexpected point type %r" % kind)
        # A bench built in its own folder names its files without a folder
        if kind == "branch" and point.get("o") in ("if", "cond_then"):
            name = point.get("f", "")
            bench = tree_path(name, "dv")
            for entry in bench_points:
                same = bench == entry["source"] if bench else entry["source"].endswith("/" + name)
                if same and int(point["l"]) == entry["line"]:
                    entry["count"] += point["count"]
                    entry["arms"] += 1
        path = tree_path(point.get("f", ""), "rtl")
        if path is None:
            continue
        line = int(point["l"])
        excluded = False
        for exclusion in exclusions:
            if fnmatch.fnmatch(path, exclusion["pattern"]) and (
                    exclusion["first"] is None or exclusion["first"] <= line <= exclusion["last"]):
                exclusion["used"] += 1
                excluded = True
        if excluded:
            continue
        if kind == "line":
            for number in line_list(point.get("S"), point["l"]):
                key = (path, number)
                line_hits[key] = line_hits.get(key, 0) + point["count"]
        if kind == "branch" or point.get("o") == "case":
            key = (path, line, point.get("n"), point.get("o"))
            branches[key] = branches.get(key, 0) + point["count"]

    for entry in bench_points:
        if entry["arms"] == 0:
            fail("no branch of %s:%d in the data" % (entry["source"], entry["line"]))
    for exclusion in exclusions:
        if exclusion["used"] == 0:
            fail("exclusion %s matches nothing" % exclusion["pattern"])
    if not line_hits:
        fail("no line of rtl/ in the data")

    # Figures per file
    files = sorted({path for path, _ in line_hits} | {key[0] for key in branches})
    rows = []
    missed = {}
    for path in files:
        lines = [count for (name, _), count in line_hits.items() if name == path]
        arms = [count for key, count in branches.items() if key[0] == path]
        rows.append((path, sum(1 for c in lines if c), len(lines),
                     sum(1 for c in arms if c), len(arms)))
        missed[path] = {number for (name, number), count in line_hits.items()
                        if name == path and count == 0}
        missed[path] |= {key[1] for key, count in branches.items() if key[0] == path and count == 0}

    def percent(hit, total):
        return 100.0 * hit / total if total else 100.0

    out = []
    out.append("Line and branch coverage of rtl/")
    out.append("")
    out.append("%-28s %6s %6s %7s %8s %6s %7s" % ("file", "lines", "hit", "%", "branches", "hit", "%"))
    for path, lhit, ltotal, bhit, btotal in rows:
        out.append("%-28s %6d %6d %6.1f%% %8d %6d %6.1f%%" % (
            os.path.basename(path), ltotal, lhit, percent(lhit, ltotal), btotal, bhit,
            percent(bhit, btotal)))
    line_hit = sum(row[1] for row in rows)
    line_total = sum(row[2] for row in rows)
    branch_hit = sum(row[3] for row in rows)
    branch_total = sum(row[4] for row in rows)
    line_percent = percent(line_hit, line_total)
    branch_percent = percent(branch_hit, branch_total)
    out.append("%-28s %6d %6d %6.1f%% %8d %6d %6.1f%%" % (
        "total", line_total, line_hit, line_percent, branch_total, branch_hit, branch_percent))

    # Exclusions
    out.append("")
    out.append("Exclusions")
    for exclusion in exclusions:
        where = exclusion["pattern"]
        if exclusion["function"]:
            where += ":%s()" % exclusion["function"]
        elif exclusion["first"] is not None:
            where += ":%d-%d" % (exclusion["first"], exclusion["last"])
        out.append("  %-44s %5d points  %s" % (where, exclusion["used"], exclusion["reason"]))

    # Largest holes by unit
    out.append("")
    out.append("Largest holes by unit (missed lines and branch arms)")
    units = {}
    for path, lines in missed.items():
        for first, last in ranges(lines):
            units.setdefault(unit_of(path), []).append((last - first + 1, path, first, last))
    for unit in sorted(units, key=lambda u: -sum(h[0] for h in units[u])):
        holes = sorted(units[unit], key=lambda h: (-h[0], h[1], h[2]))
        total = sum(h[0] for h in holes)
        listed = ", ".join("%s:%d-%d" % (os.path.basename(p), a, b) if a != b else
                           "%s:%d" % (os.path.basename(p), a) for _, p, a, b in holes[:HOLES_PER_UNIT])
        out.append("  %-8s %4d lines  %s" % (unit, total, listed))

    # Cover points
    out.append("")
    out.append("Cover points")
    for name in sorted(bins):
        out.append("  %-60s %10d%s" % (name, bins[name], "" if bins[name] else "  NEVER HIT"))
    for name in sorted(special):
        illegal = name.endswith("(illegal)") and special[name]
        out.append("  %-60s %10d%s" % (name, special[name], "  ILLEGAL BIN HIT" if illegal else ""))
    for name in sorted(covers):
        out.append("  cover property %-45s %10d%s" % (name, covers[name],
                                                        "" if covers[name] else "  NEVER HIT"))
    for entry in bench_points:
        where = "%s:%d" % (os.path.basename(entry["source"]), entry["line"])
        out.append("  bench %-54s %10d%s" % ("%s (%s)" % (entry["name"], where), entry["count"],
                                             "" if entry["count"] else "  NEVER HIT"))

    # Verdict
    problems = []
    if line_percent < LINE_TARGET:
        problems.append("lines %.1f%% under %.0f%%" % (line_percent, LINE_TARGET))
    if branch_percent < BRANCH_TARGET:
        problems.append("branches %.1f%% under %.0f%%" % (branch_percent, BRANCH_TARGET))
    if not bins:
        problems.append("no covergroup bin in the data")
    never = [name for name in bins if not bins[name]] + [name for name in covers if not covers[name]]
    never += [entry["name"] for entry in bench_points if not entry["count"]]
    if never:
        problems.append("%d cover points never hit" % len(never))
    illegal = [name for name in special if name.endswith("(illegal)") and special[name]]
    if illegal:
        problems.append("%d illegal bins hit" % len(illegal))
    if unbounded:
        out.append("")
        out.append("Bin counts that their run cannot have sampled")
        out.extend("  " + text for text in unbounded)
        problems.append("%d bin counts above their run's cycle count or without one" %
                        len(unbounded))
    out.append("")
    out.append("lines %.1f%%, branches %.1f%%, %d cover points, %d never hit" % (
        line_percent, branch_percent, len(bins) + len(covers) + len(bench_points), len(never)))
    out.append("FAIL: " + "; ".join(problems) if problems else "PASS")

    with open(args.report, "w") as handle:
        handle.write("\n".join(out) + "\n")
    print("\n".join(out))
    sys.exit(1 if problems else 0)


if __name__ == "__main__":
    main()
