# ============================================================================
# sum_units.py : lane totals from the synthesis summaries of its units
# ============================================================================
import argparse
import os
import re
import sys

FIELDS = ("cells", "registers", "macros", "clock_gates", "latches", "area_um2", "setup_slack_ps")
NO_PATH = "none (no timed path)"


class SummaryError(Exception):
    pass


def read_summary(folder):
    path = os.path.join(folder, "summary.txt")
    if not os.path.isfile(path):
        raise SummaryError(f"{path}: missing")
    values = {}
    with open(path) as summary:
        for number, line in enumerate(summary, 1):
            line = line.rstrip("\n")
            if not line.strip():
                continue
            match = re.match(r"^(\S+)\s+(.*\S)\s*$", line)
            if not match:
                raise SummaryError(f"{path}:{number}: unparsed line '{line}'")
            values[match.group(1)] = match.group(2)
    unit = {"folder": folder, "top": values.get("top", "?"),
            "parameters": values.get("parameters", "?")}
    for field in FIELDS:
        if field not in values:
            raise SummaryError(f"{path}: no {field}")
        text = values[field]
        if field == "setup_slack_ps" and text == NO_PATH:
            unit[field] = None
            continue
        try:
            unit[field] = float(text.replace(",", ""))
        except ValueError:
            raise SummaryError(f"{path}: {field} '{text}' is not a number")
    return unit


def parse_part(text):
    match = re.match(r"^(\d+)x(.+)$", text)
    if not match or int(match.group(1)) < 1:
        raise SummaryError(f"'{text}' is not COUNTxFOLDER")
    return int(match.group(1)), match.group(2)


def main():
    parser = argparse.ArgumentParser(description="Adds up unit summaries given as COUNTxFOLDER.")
    parser.add_argument("--out", required=True)
    parser.add_argument("--max-unit", type=int)
    parser.add_argument("--min-slack", type=float)
    parser.add_argument("parts", nargs="+")
    args = parser.parse_args()

    try:
        parts = [parse_part(text) for text in args.parts]
        units = [(count, read_summary(folder)) for count, folder in parts]
    except SummaryError as error:
        print(f"sum_units: {error}", file=sys.stderr)
        return 1

    totals = dict.fromkeys(("cells", "registers", "macros", "clock_gates", "area_um2"), 0.0)
    worst = None
    worst_unit = ""
    failures = []
    rows = []
    for count, unit in units:
        name = os.path.basename(os.path.normpath(unit["folder"]))
        for field in totals:
            totals[field] += count * unit[field]
        slack = unit["setup_slack_ps"]
        if slack is not None and (worst is None or slack < worst):
            worst = slack
            worst_unit = name
        if unit["latches"]:
            failures.append(f"{name}: {unit['latches']:.0f} latches")
        if args.max_unit is not None and unit["cells"] > args.max_unit:
            failures.append(f"{name}: {unit['cells']:,.0f} cells, budget {args.max_unit:,}")
        slack_text = "none" if slack is None else f"{slack:.1f}"
        rows.append(f"{name:<28} {count:>5} {unit['cells']:>12,.0f} {unit['registers']:>10,.0f} "
                    f"{unit['macros']:>6,.0f} {unit['clock_gates']:>6,.0f} {unit['area_um2']:>12,.0f} "
                    f"{slack_text:>10}")

    if args.min_slack is not None and (worst is None or worst < args.min_slack):
        failures.append(f"worst setup slack {worst} ps in {worst_unit}, "
                        f"required at least {args.min_slack}")

    lines = [f"{'unit':<28} {'count':>5} {'cells':>12} {'registers':>10} {'macros':>6} "
             f"{'gates':>6} {'area_um2':>12} {'slack_ps':>10}"]
    lines += rows
    lines.append(f"{'total':<28} {'':>5} {totals['cells']:>12,.0f} {totals['registers']:>10,.0f} "
                 f"{totals['macros']:>6,.0f} {totals['clock_gates']:>6,.0f} {totals['area_um2']:>12,.0f} "
                 f"{'none' if worst is None else f'{worst:.1f}':>10}")
    lines.append(f"worst slack in {worst_unit or 'no unit'}")
    lines += [f"failed: {failure}" for failure in failures]

    os.makedirs(os.path.dirname(args.out) or ".", exist_ok=True)
    with open(args.out, "w") as out:
        out.write("\n".join(lines) + "\n")
    print("\n".join(lines))
    return 1 if failures else 0


if __name__ == "__main__":
    sys.exit(main())
