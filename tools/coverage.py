#!/usr/bin/env python3
# Coverage report

import argparse
import fnmatch
import re
import sys
from collections import defaultdict

FIELD = re.compile(r"\x01([^\x02]+)\x02([^\x01]*)")
POINT = re.compile(r"^C '(.*)' (\d+)$")
PLAN_POINT = re.compile(r"``(cov_[A-Za-z0-9_*]+)``")


def parse_args():
    parser = argparse.ArgumentParser(description="Report merged Verilator coverage per RTL unit")
    parser.add_argument("data", help="merged data file written by verilator_coverage --write")
    parser.add_argument("--exclusions", required=True)
    parser.add_argument("--plan", required=True)
    parser.add_argument("--min-line", type=float, required=True)
    parser.add_argument("--min-branch", type=float, required=True)
    return parser.parse_args()


def expand_lines(spec, line):
    if not spec:
        return [line]
    lines = []
    for part in spec.split(","):
        first, _, last = part.partition("-")
        lines.extend(range(int(first), int(last or first) + 1))
    return lines


# Read the merged points: lines and branches of the RTL, and every user point
def read_points(path):
    lines = defaultdict(int)
    branches = defaultdict(int)
    users = defaultdict(int)
    errors = []
    with open(path, encoding="latin-1") as data:
        for number, text in enumerate(data, 1):
            text = text.rstrip("\n")
            if not text or text.startswith("#"):
                continue
            match = POINT.match(text)
            if not match:
                errors.append(f"{path}:{number}: unparsed line")
                continue
            fields = dict(FIELD.findall(match.group(1)))
            count = int(match.group(2))
            kind = fields.get("t", "")
            source = fields.get("f", "")
            line = int(fields.get("l", "0"))
            if kind == "user":
                users[(fields.get("o", ""), source)] += count
            elif not source.startswith("rtl/"):
                continue
            elif kind in ("line", "branch"):
                # A line counts as hit when any block or branch holding it was
                # hit, as in verilator_coverage --write-info
                for covered in expand_lines(fields.get("S", ""), line):
                    key = (source, covered)
                    lines[key] = max(lines[key], count)
                if kind == "branch":
                    branches[(source, line, fields.get("n", ""), fields.get("o", ""))] += count
            else:
                errors.append(f"{path}:{number}: unexpected point type '{kind}'")
    return lines, branches, users, errors


# Lines of a source that hold a fragment, or, for "first ... last", every
# line from one holding the first fragment to the next one holding the last,
# at most RANGE_LINES further down
RANGE_LINES = 60


def matching_lines(lines, fragment):
    first, _, last = fragment.partition(" ... ")
    found = []
    start = None
    for number, line in enumerate(lines, 1):
        if start is not None and number - start > RANGE_LINES:
            start = None
        if start is None and first in line:
            start = number
        if start is not None and (last or first) in line:
            found.extend(range(start, number + 1))
            start = None
    return found


# Each exclusion names a file, a piece of one or more of its lines and a reason
def read_exclusions(path):
    excluded = set()
    errors = []
    with open(path) as table:
        for number, text in enumerate(table, 1):
            text = text.strip()
            if not text or text.startswith("#"):
                continue
            parts = [part.strip() for part in text.split("|")]
            if len(parts) != 3 or not all(parts):
                errors.append(f"{path}:{number}: expected 'file | source text | reason'")
                continue
            source, fragment, _ = parts
            try:
                with open(source) as rtl:
                    found = matching_lines(rtl.readlines(), fragment)
            except OSError as error:
                errors.append(f"{path}:{number}: {error}")
                continue
            if not found:
                errors.append(f"{path}:{number}: '{fragment}' is no longer in {source}")
            else:
                print(f"coverage: excluded {source} lines {found[0]} to {found[-1]} ({len(found)} lines)")
            excluded.update((source, n) for n in found)
    return excluded, errors


def percent(hit, total):
    return 100.0 * hit / total if total else 100.0


def main():
    args = parse_args()
    lines, branches, users, errors = read_points(args.data)
    excluded, exclusion_errors = read_exclusions(args.exclusions)
    errors += exclusion_errors
    if not lines or not branches:
        errors.append(f"{args.data}: no line or branch points of the RTL")

    # Sum lines and branches per unit, the folder under rtl/
    totals = defaultdict(lambda: [0, 0, 0, 0])
    dropped = 0
    for (source, line), count in lines.items():
        if (source, line) in excluded:
            dropped += 1
            continue
        unit = totals[source.split("/")[1]]
        unit[0] += count > 0
        unit[1] += 1
    for (source, line, _, _), count in branches.items():
        if (source, line) in excluded:
            dropped += 1
            continue
        unit = totals[source.split("/")[1]]
        unit[2] += count > 0
        unit[3] += 1

    print(f"{'Unit':<8} {'Lines':>15} {'%':>7} {'Branches':>15} {'%':>7}")
    design = [0, 0, 0, 0]
    for name in sorted(totals):
        unit = totals[name]
        design = [a + b for a, b in zip(design, unit)]
        print(f"{name:<8} {unit[0]:>7}/{unit[1]:<7} {percent(unit[0], unit[1]):>6.1f}% "
              f"{unit[2]:>7}/{unit[3]:<7} {percent(unit[2], unit[3]):>6.1f}%")
    line_pct = percent(design[0], design[1])
    branch_pct = percent(design[2], design[3])
    print(f"{'design':<8} {design[0]:>7}/{design[1]:<7} {line_pct:>6.1f}% "
          f"{design[2]:>7}/{design[3]:<7} {branch_pct:>6.1f}%")
    print(f"coverage: {len(excluded)} excluded lines, {dropped} points dropped by them")
    if line_pct < args.min_line:
        errors.append(f"line coverage {line_pct:.1f}% is below {args.min_line:g}%")
    if branch_pct < args.min_branch:
        errors.append(f"branch coverage {branch_pct:.1f}% is below {args.min_branch:g}%")

    # Check the test plan's cover points, and list other cover points never hit
    with open(args.plan) as plan:
        planned = set(PLAN_POINT.findall(plan.read()))
    exact = {name for name in planned if "*" not in name}
    patterns = planned - exact
    counts = defaultdict(int)
    for (name, _), count in users.items():
        counts[name] += count
    plan_hit = 0
    for name in sorted(counts):
        if name.startswith("cov_"):
            if name not in exact and not any(fnmatch.fnmatchcase(name, p) for p in patterns):
                errors.append(f"cover point {name} is not in the test plan")
            elif counts[name] == 0:
                errors.append(f"cover point {name} was never hit")
            else:
                plan_hit += 1
        elif counts[name] == 0:
            print(f"coverage: checker cover point {name} was never hit")
    for name in sorted(exact - set(counts)):
        errors.append(f"cover point {name} of the test plan is not in the coverage data")
    print(f"coverage: {plan_hit} test-plan cover points hit, "
          f"{sum(1 for name in counts if name.startswith('cov_'))} in the data")

    for error in errors:
        print(f"coverage: FAIL {error}")
    print(f"coverage: {'FAILED' if errors else 'PASSED'}")
    return 1 if errors else 0


if __name__ == "__main__":
    sys.exit(main())
