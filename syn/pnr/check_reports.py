#!/usr/bin/env python3
# ============================================================================
# check_reports.py : pass or fail one unit's layout reports
# ============================================================================

import json
import re
import sys
from pathlib import Path

CORNERS = ("WC", "BC")
SLACK = re.compile(r"^\s*(-?\d+(?:\.\d+)?)\s+slack \((MET|VIOLATED)\)")
UNROUTED = re.compile(r"^unrouted (\d+)$")
COUNT = re.compile(r"^(\w+) (\d+)$")
DRC_ENTRY = re.compile(r"^\s*violation type", re.IGNORECASE)
LIMIT_KINDS = {"max slew": "slew", "max capacitance": "cap", "max fanout": "fanout"}
LIMIT_HEADER = re.compile(r"^Pin\s+Limit\s+(Slew|Cap|Fanout)\s+Slack$")
LIMIT_ROW = re.compile(r"^\S+(?:\s+-?\d+(?:\.\d+)?){3} \((MET|VIOLATED)\)$")


def sections(text):
    found = {}
    title = None
    for line in text.splitlines():
        if line.startswith("== "):
            title = line[3:].strip()
            found[title] = []
        elif title is not None:
            found[title].append(line)
    return found


def limit_rows(lines):
    """Verdicts of a limit report by kind, or None where a line is not understood."""
    rows = {}
    kind = None
    for line in lines:
        text = line.strip()
        if text in LIMIT_KINDS:
            kind = LIMIT_KINDS[text]
            rows[kind] = []
            continue
        if not text or (kind and (set(text) == {"-"} or LIMIT_HEADER.match(text))):
            continue
        match = LIMIT_ROW.match(text)
        if not match or kind is None:
            return None
        rows[kind].append(match.group(1))
    return rows


def main():
    if len(sys.argv) not in (3, 4):
        sys.exit("usage: check_reports.py UNIT REPORTS_DIR [FINAL_METRICS_JSON]")
    unit, reports = sys.argv[1], Path(sys.argv[2])
    faults = []
    figures = {}

    # Size of the layout, for the summary only
    if len(sys.argv) == 4:
        metrics = json.loads(Path(sys.argv[3]).read_text())
        figures["cells"] = metrics["finish__design__instance__count__stdcell"]
        figures["macros"] = metrics["finish__design__instance__count__macros"]
        figures["die_um2"] = round(metrics["finish__design__die__area"])

    # Reports of the flow
    signoff = reports / "6_signoff.rpt"
    drc = reports / "5_route_drc.rpt"
    for path in (reports / "6_finish.rpt", signoff, drc):
        if not path.is_file():
            faults.append(f"missing report {path.name}")
    if faults:
        report(unit, figures, faults)

    found = sections(signoff.read_text())

    # Slack by corner
    for corner in CORNERS:
        for check in ("setup", "hold"):
            title = f"{check} {corner}"
            if title not in found:
                faults.append(f"missing section '{title}'")
                continue
            slacks = [float(m.group(1)) for m in map(SLACK.match, found[title]) if m]
            if not slacks:
                faults.append(f"no slack in section '{title}'")
                continue
            figures[title] = min(slacks)
            if figures[title] < 0:
                faults.append(f"negative {check} slack at {corner}: {figures[title]:.2f} ps")

    # Clock gates and latches. A gate cell is the one latch that the design
    # may hold, and every other one fails the unit.
    counts = {}
    for title in ("clock gates", "latches"):
        for line in found.get(title, []):
            match = COUNT.match(line)
            if match:
                counts[match.group(1)] = int(match.group(2))
            elif line.strip() and not line.startswith("  "):
                faults.append(f"unparsed line in section '{title}'")
    if any(key not in counts for key in ("gates", "enables", "clock_faults", "latches")):
        faults.append("missing or unparsed sections 'clock gates' and 'latches'")
    else:
        figures["gates"] = counts["gates"]
        figures["latches"] = counts["latches"]
        if counts["latches"]:
            faults.append(f"{counts['latches']} latches other than clock gates")
        if counts["clock_faults"]:
            faults.append(f"{counts['clock_faults']} clock gates whose output is not on their input clock")
        if counts["gates"] and not counts["enables"]:
            faults.append("clock gates without a timed enable")
        for corner in CORNERS if counts["enables"] else ():
            for check in ("setup", "hold"):
                title = f"gate {check} {corner}"
                slacks = [float(m.group(1)) for m in map(SLACK.match, found.get(title, [])) if m]
                if not slacks:
                    faults.append(f"no slack in section '{title}'")
                    continue
                figures[title] = min(slacks)
                if figures[title] < 0:
                    faults.append(f"negative clock gating {check} slack at {corner}: {figures[title]:.2f} ps")

    # Unrouted nets
    lines = found.get("unrouted nets")
    counts = [int(m.group(1)) for m in map(UNROUTED.match, lines or []) if m]
    if lines is None or len(counts) != 1:
        faults.append("missing or unparsed section 'unrouted nets'")
    else:
        figures["unrouted"] = counts[0]
        if counts[0]:
            faults.append(f"{counts[0]} unrouted nets")

    # Slew, load and fanout limits by corner. The libraries and constraints
    # may set no fanout limit, and then the worst section has no fanout rows.
    for corner in CORNERS:
        worst, violations = (limit_rows(found[title]) if title in found else None
                             for title in (f"limits {corner}", f"limit violations {corner}"))
        if worst is None or violations is None:
            faults.append(f"missing or unparsed limit sections at {corner}")
            continue
        for kind in LIMIT_KINDS.values():
            count = violations.get(kind, []).count("VIOLATED")
            if kind not in worst:
                if kind != "fanout" or count:
                    faults.append(f"no {kind} limit checked at {corner}")
                figures[f"{kind} {corner}"] = "no_limit"
                continue
            figures[f"{kind} {corner}"] = count
            if count != len(violations.get(kind, [])) or (count == 0) != (worst[kind] == ["MET"]):
                faults.append(f"{kind} limit reports disagree at {corner}")
            elif count:
                faults.append(f"{count} {kind} limit violations at {corner}")

    # Router DRC
    drc_text = drc.read_text()
    figures["drc"] = sum(1 for line in drc_text.splitlines() if DRC_ENTRY.match(line))
    if drc_text.strip() and not figures["drc"]:
        faults.append("unparsed router DRC report")
    elif figures["drc"]:
        faults.append(f"{figures['drc']} router DRC violations")

    report(unit, figures, faults)


def report(unit, figures, faults):
    shown = " ".join(
        f"{key.replace(' ', '_')}={value:.2f}" if isinstance(value, float) else f"{key.replace(' ', '_')}={value}"
        for key, value in figures.items())
    print(f"{unit}: {'PASS' if not faults else 'FAIL'} {shown}")
    for fault in faults:
        print(f"  {fault}")
    sys.exit(1 if faults else 0)


if __name__ == "__main__":
    main()
