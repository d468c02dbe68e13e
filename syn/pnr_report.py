#!/usr/bin/env python3
"""Layout summary from the OpenROAD flow."""

import argparse
import glob
import json
import os
import re
import sys

from synth_report import ReportError, parse_paths, read_lines

STAGES = (
    ("1_synth.odb", "synthesis"),
    ("2_floorplan.odb", "floorplan"),
    ("3_place.odb", "placement"),
    ("4_cts.odb", "clock tree"),
    ("5_1_grt.odb", "global route"),
    ("5_route.odb", "detailed route"),
    ("6_final.odb", "finish"),
)
CORNERS = ("slow", "fast")
VIOLATIONS = re.compile(r"Number of violations = (\d+)")


def last_stage(results):
    reached = "none"
    for file_name, stage in STAGES:
        if os.path.isfile(os.path.join(results, file_name)):
            reached = stage
    return reached


STAGE_METRICS = (
    ("timing__setup__ws", "setup slack"),
    ("timing__hold__ws", "hold slack"),
    ("design__instance__count", "instances"),
    ("design__instance__utilization", "utilization"),
    ("route__wirelength", "wire length"),
    ("route__drc_errors", "DRC"),
)
PROGRESS = re.compile(r"Completing (\d+)% with (\d+) violations")
ELAPSED = re.compile(r"^Elapsed time: ([0-9:.]+)")


def print_stages(logs):
    """Print the figures of every step the flow has finished so far."""
    print("Figures of the finished steps (worst corner):")
    for path in sorted(glob.glob(os.path.join(logs, "*.json"))):
        with open(path, encoding="utf-8") as handle:
            try:
                metrics = json.load(handle)
            except json.JSONDecodeError:
                continue
        found = []
        for suffix, label in STAGE_METRICS:
            keys = [key for key in metrics if key.endswith("__" + suffix)]
            if keys:
                found.append(f"{label} {metrics[keys[0]]}")
        if found:
            print(f"  {os.path.basename(path)[:-5]:<24} {', '.join(found)}")

    # Show the run time of every step
    times = []
    for path in sorted(glob.glob(os.path.join(logs, "[0-9]_*.log"))):
        for line in read_lines(path):
            match = ELAPSED.match(line)
            if match:
                times.append(f"{os.path.basename(path)[:-4]} {match.group(1)}")
    if times:
        print("  run times (elapsed): " + ", ".join(times))

    # Show the global router's overflow per layer
    path = os.path.join(logs, "5_1_grt.log")
    if os.path.isfile(path):
        lines = read_lines(path)
        starts = [index for index, line in enumerate(lines) if "Final congestion report" in line]
        if starts:
            print("  global route, final congestion (resource, demand, usage, overflow H / V / total):")
            for line in lines[starts[-1] + 1:]:
                if line.startswith(("Metal", "TopMetal", "Total")):
                    print(f"    {line}")
                elif line.startswith("[INFO GRT-0018]"):
                    break

    # Show how far the detailed router got
    for name in ("5_2_route.log", "5_2_route.tmp.log"):
        path = os.path.join(logs, name)
        if os.path.isfile(path):
            text = "\n".join(read_lines(path))
            steps = PROGRESS.findall(text)
            counts = VIOLATIONS.findall(text)
            if steps:
                print(f"  detailed route: {len(counts)} iterations finished,"
                      f" last step at {steps[-1][0]}% with {steps[-1][1]} violations")
            break


def route_violations(logs):
    counts = VIOLATIONS.findall("\n".join(read_lines(os.path.join(logs, "5_2_route.log"))))
    if not counts:
        raise ReportError("no violation count in the detailed route log")
    return counts[-1]


def check_log(path):
    values = {}
    for line in read_lines(path):
        fields = line.split()
        if not fields or not fields[0].startswith("TKN_"):
            continue
        values[fields[0]] = fields[1:]
    for key in ("TKN_PARASITICS", "TKN_NETS", "TKN_INSTANCES", "TKN_DONE"):
        if key not in values:
            raise ReportError(f"{path}: no {key} line")
    if values["TKN_PARASITICS"] != ["extracted"]:
        raise ReportError("no extracted parasitics")
    return int(values["TKN_NETS"][0]), int(values["TKN_NETS"][1]), values["TKN_INSTANCES"][0]


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--block", required=True)
    parser.add_argument("--results", required=True)
    parser.add_argument("--logs", required=True)
    parser.add_argument("--reports", required=True)
    parser.add_argument("--flow-failed", action="store_true")
    args = parser.parse_args()

    stage = last_stage(args.results)
    print(f"== pnr {args.block} on IHP SG13G2 at 80 MHz, last stage reached: {stage} ==")
    print_stages(args.logs)
    if args.flow_failed:
        print(f"pnr {args.block}: FAIL (flow stopped after {stage})")
        print("0 passed, 1 failed")
        return 1

    try:
        nets, unrouted, instances = check_log(os.path.join(args.reports, "check.log"))
        drc = route_violations(args.logs)
        slacks = {}
        for kind in ("setup", "hold"):
            for corner in CORNERS:
                paths = parse_paths(os.path.join(args.reports, f"{kind}_{corner}.rpt"))
                if not paths or any(path["corner"] != corner for path in paths):
                    raise ReportError(f"no {kind} path at the {corner} corner")
                slacks[(kind, corner)] = min(paths, key=lambda path: float(path["slack"]))
    except ReportError as error:
        print(f"pnr {args.block}: FAIL ({error})")
        print("0 passed, 1 failed")
        return 1

    passed = 0
    failed = 0

    def check(name, ok, detail):
        nonlocal passed, failed
        print(f"  {'PASS' if ok else 'FAIL'}  {name}: {detail}")
        if ok:
            passed += 1
        else:
            failed += 1

    print(f"Instances: {instances}, signal nets: {nets}")
    print("Checks:")
    check("every net routed", unrouted == 0, f"{unrouted} of {nets} nets without wires")
    check("router DRC", drc == "0", f"{drc} violations")
    for kind in ("setup", "hold"):
        for corner in CORNERS:
            path = slacks[(kind, corner)]
            check(f"{kind} at the {corner} corner", float(path["slack"]) >= 0.0,
                  f"worst slack {path['slack']} ns, {path['start']} -> {path['end']}")
    print(f"{passed} passed, {failed} failed")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
