# ============================================================================
# refresh.py : follow mutant rows to their lines and retire lost rows
# ============================================================================
import collections
import difflib
import subprocess
import sys

table_path, removed_path = sys.argv[1], sys.argv[2]
results_path = sys.argv[3] if len(sys.argv) > 3 else ""


def read(path):
    lines = open(path).read().rstrip("\n").split("\n")
    header = lines[0].split("\t")
    rows = []
    for number, text in enumerate(lines[1:], 2):
        fields = text.split("\t")
        if len(fields) != len(header):
            sys.exit("%s:%d: %d columns, expected %d" % (path, number, len(fields), len(header)))
        rows.append(dict(zip(header, fields)))
    return header, rows


def write(path, header, rows):
    with open(path, "w") as handle:
        handle.write("\t".join(header) + "\n")
        for row in rows:
            handle.write("\t".join(row[name] for name in header) + "\n")


# Where the unchanged lines of a file went since the table was last committed.
# A drawn text can occur on several lines, and a block inserted in front of
# the drawn line can put another copy nearer to the old line number.
def table_revision():
    result = subprocess.run(["git", "log", "-1", "--format=%H", "--", "mutants.tsv"],
                            capture_output=True, text=True)
    return result.stdout.strip()


def mapped_line(revision, path, line, current):
    if not revision:
        return None
    result = subprocess.run(["git", "show", "%s:%s" % (revision, path)], cwd="../..",
                            capture_output=True, text=True)
    if result.returncode != 0:
        return None
    before = [text.strip() for text in result.stdout.split("\n")]
    matcher = difflib.SequenceMatcher(None, before, current, autojunk=False)
    for tag, first, last, start, _ in matcher.get_opcodes():
        if tag == "equal" and first <= line - 1 < last:
            return start + line - first
    return None


revision = table_revision()
table_header, table = read(table_path)
removed_header, removed = read(removed_path)

# Rows that run.sh reported as not built
not_built = {}
if results_path:
    for text in open(results_path):
        fields = text.split()
        if len(fields) > 1 and fields[0] == "broken" and "build error" in text:
            not_built[fields[1]] = "does not build" + (" (lint)" if "make lint" in text else "")

kept = []
lost = collections.Counter()
for row in table:
    reason = None
    try:
        source = [line.strip() for line in open("../../" + row["file"]).read().split("\n")]
    except OSError:
        source = []
    places = [index + 1 for index, text in enumerate(source) if text == row["text"]]
    if row["id"] in not_built:
        reason = not_built[row["id"]]
    elif not places or row["old"] not in row["text"]:
        reason = "line gone"
    else:
        line = int(row["line"])
        nearest = mapped_line(revision, row["file"], line, source) if len(places) > 1 else None
        if nearest not in places:
            nearest = min(places, key=lambda place: (abs(place - line), place))
        if nearest != line:
            print("moved %s %s:%d to line %d" % (row["id"], row["file"], line, nearest), file=sys.stderr)
            row["line"] = str(nearest)
    if reason:
        print("removed %s %s:%s, %s" % (row["id"], row["file"], row["line"], reason), file=sys.stderr)
        entry = dict(row)
        entry["reason"] = reason
        removed.append(entry)
        lost[(row["unit"], row["class"])] += 1
    else:
        kept.append(row)

write(table_path, table_header, kept)
write(removed_path, removed_header, removed)
for (unit, kind), count in sorted(lost.items()):
    print("%s %s %d" % (unit, kind, count))
