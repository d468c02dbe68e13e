#!/usr/bin/env python3
"""Layout summary of every block from the OpenROAD flow."""

import argparse
import glob
import json
import os
import re
import sys
import time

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
LATENCY_TOLERANCE = 0.2
VIOLATIONS = re.compile(r"Number of violations = (\d+)")
PROGRESS = re.compile(r"Completing (\d+)% with (\d+) violations")
ELAPSED = re.compile(r"^Elapsed time: (?:(\d+):)?(\d+):(\d+(?:\.\d+)?)")
ENDPOINT = re.compile(r"^\S+.*\s(-?\d+\.\d+)\s+\((VIOLATED|MET)\)\s*$")
END_HEADER = re.compile(r"^(\S+ group \S+|Required\s+Actual|Endpoint\s.*Slack|No paths found\.)$")
STAGE_METRICS = (
    ("timing__setup__ws", "setup"),
    ("timing__hold__ws", "hold"),
    ("design__instance__count", "instances"),
    ("route__drc_errors", "DRC"),
)


def last_stage(results):
    reached = "none"
    for file_name, stage in STAGES:
        if os.path.isfile(os.path.join(results, file_name)):
            reached = stage
    return reached


def run_time(logs):
    """Return the elapsed seconds of every flow step that has finished."""
    seconds = 0.0
    for path in glob.glob(os.path.join(logs, "*.log")):
        for line in read_lines(path):
            match = ELAPSED.match(line)
            if match:
                hours, minutes, rest = match.groups()
                seconds += int(hours or 0) * 3600 + int(minutes) * 60 + float(rest)
    return seconds


def wall_time(reports):
    """Return the wall-clock minutes from the start of a run to its end, or to now."""
    times = []
    for name in ("started", "finished"):
        path = os.path.join(reports, name)
        if os.path.isfile(path):
            times.append(float(read_lines(path)[0]))
    if not times:
        return None
    end = times[1] if len(times) > 1 else time.time()
    return (end - times[0]) / 60


def print_stages(logs):
    """Print the figures of every step the flow has finished so far."""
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
            print(f"    {os.path.basename(path)[:-5]:<24} {', '.join(found)}")

    # Show how far the detailed router got
    for name in ("5_2_route.log", "5_2_route.tmp.log"):
        path = os.path.join(logs, name)
        if os.path.isfile(path):
            text = "\n".join(read_lines(path))
            steps = PROGRESS.findall(text)
            counts = VIOLATIONS.findall(text)
            if steps or counts:
                last = f", last step at {steps[-1][0]}% with {steps[-1][1]} violations" if steps else ""
                print(f"    detailed route: {len(counts)} iterations finished{last}")
            break


def route_violations(logs):
    counts = VIOLATIONS.findall("\n".join(read_lines(os.path.join(logs, "5_2_route.log"))))
    if not counts:
        raise ReportError("no violation count in the detailed route log")
    return int(counts[-1])


def total_negative(path):
    """Sum the slack of every failing endpoint in an end-format report."""
    total = 0.0
    for line in read_lines(path):
        text = line.strip()
        if not text or set(text) <= {"-"} or END_HEADER.match(text):
            continue
        match = ENDPOINT.match(text)
        if not match:
            raise ReportError(f"{path}: unparsed line '{text}'")
        total += min(0.0, float(match.group(1)))
    return total


def check_log(path):
    values = {}
    port_paths = []
    for line in read_lines(path):
        fields = line.split()
        if not fields or not fields[0].startswith("TKN_"):
            continue
        if fields[0] == "TKN_PORT_PATH":
            if len(fields) != 5:
                raise ReportError(f"{path}: unparsed line '{line.strip()}'")
            port_paths.append({"input": fields[1], "output": fields[2],
                               "setup": float(fields[3]),
                               "hold": None if fields[4] == "none" else float(fields[4])})
        else:
            values[fields[0]] = fields[1:]
    for key in ("TKN_PARASITICS", "TKN_INSERTION", "TKN_REFERENCE_PIN", "TKN_PORT_PATHS_DONE",
                "TKN_NETS", "TKN_INSTANCES", "TKN_AREA", "TKN_DONE"):
        if key not in values:
            raise ReportError(f"{path}: no {key} line")
    if values["TKN_PARASITICS"] != ["extracted"]:
        raise ReportError("no extracted parasitics")
    if int(values["TKN_PORT_PATHS_DONE"][0]) != len(port_paths):
        raise ReportError(f"{path}: {len(port_paths)} input-to-output paths listed, "
                          f"{values['TKN_PORT_PATHS_DONE'][0]} counted")
    if values["TKN_REFERENCE_PIN"] == ["none"]:
        raise ReportError("the final constraints name no reference pin for the port delays")
    insertion = values["TKN_INSERTION"]
    if insertion[0] == "none" or len(insertion) != 8:
        raise ReportError("no clock arrival at the register clock pins at both corners")
    reference = values.get("TKN_REFERENCE", ["none"])
    if reference[0] == "none" or len(reference) != 8:
        raise ReportError("no clock arrival at the reference pin of the port delays")
    return {
        "reference_pin": values["TKN_REFERENCE_PIN"][0],
        "reference": {"slow": float(reference[1]), "fast": float(reference[4])},
        "insertion": {"slow": tuple(float(value) for value in insertion[0:3]),
                      "fast": tuple(float(value) for value in insertion[3:6])},
        "clock_pins": int(insertion[6]),
        "port_paths": port_paths,
        "nets": int(values["TKN_NETS"][0]),
        "unrouted": int(values["TKN_NETS"][1]),
        "cells": int(values["TKN_INSTANCES"][0]),
        "macros": int(values["TKN_INSTANCES"][2]),
        "cell_area": float(values["TKN_AREA"][0]) / 1e6,
        "macro_area": float(values["TKN_AREA"][1]) / 1e6,
        "die_area": float(values["TKN_AREA"][2]) / 1e6,
    }


def finished_block(reports, logs):
    """Read the checks of a finished layout and return its figures."""
    figures = check_log(os.path.join(reports, "check.log"))
    figures["drc"] = route_violations(logs)
    for kind in ("setup", "hold"):
        for corner in CORNERS:
            paths = parse_paths(os.path.join(reports, f"{kind}_{corner}.rpt"))
            if not paths or any(path["corner"] != corner for path in paths):
                raise ReportError(f"no {kind} path at the {corner} corner")
            worst = min(paths, key=lambda path: float(path["slack"]))
            figures[(kind, corner)] = worst
            figures[(kind, corner, "tns")] = total_negative(
                os.path.join(reports, f"{kind}_{corner}_failing.rpt"))
    return figures


def report_block(block, work, reports_root, variant):
    """Print one block and return its table row and whether it passed."""
    results = os.path.join(work, "results", "ihp-sg13g2", block, variant)
    logs = os.path.join(work, "logs", "ihp-sg13g2", block, variant)
    reports = os.path.join(reports_root, block, variant)
    stage = last_stage(results)
    minutes = run_time(logs) / 60
    wall = wall_time(reports)
    row = {"block": block, "stage": stage, "minutes": minutes, "wall": wall}
    since = "" if wall is None else f", {wall:.0f} min since the run started"
    print(f"pnr {block}: last stage reached {stage}, {minutes:.0f} min in the flow steps{since}")
    if not os.path.isdir(logs):
        print(f"pnr {block}: FAIL (not run)")
        row["result"] = "not run"
        return row, False
    if stage != "finish":
        print_stages(logs)
        print(f"pnr {block}: FAIL (flow stopped after {stage})")
        row["result"] = f"stopped after {stage}"
        return row, False
    try:
        figures = finished_block(reports, logs)
    except ReportError as error:
        print(f"pnr {block}: FAIL ({error})")
        row["result"] = "report missing"
        return row, False
    row.update(figures)

    # Check every figure of the finished layout
    misses = []

    def check(name, ok, detail):
        print(f"    {'PASS' if ok else 'FAIL'}  {name}: {detail}")
        if not ok:
            misses.append(name)

    print(f"    {figures['cells']} cells ({figures['cell_area']:.3f} mm2), "
          f"{figures['macros']} macros ({figures['macro_area']:.3f} mm2), die {figures['die_area']:.3f} mm2")
    check("every net routed", figures["unrouted"] == 0,
          f"{figures['unrouted']} of {figures['nets']} nets without wires")
    check("router DRC", figures["drc"] == 0, f"{figures['drc']} violations")
    for kind in ("setup", "hold"):
        for corner in CORNERS:
            path = figures[(kind, corner)]
            tns = figures[(kind, corner, "tns")]
            check(f"{kind} at the {corner} corner", float(path["slack"]) >= 0.0,
                  f"worst slack {path['slack']} ns, total {tns:.3f} ns, {path['start']} -> {path['end']}")

    # Clock insertion delay of the block against that of the reference flop
    for corner in CORNERS:
        low, mean, high = figures["insertion"][corner]
        ref = figures["reference"][corner]
        note = ""
        if abs(mean - ref) > LATENCY_TOLERANCE:
            note = (f"; the reference differs from the mean by {ref - mean:+.3f} ns, more than"
                    f" {LATENCY_TOLERANCE} ns")
        print(f"    clock insertion delay at {figures['clock_pins']} register clock pins, {corner} corner:"
              f" min {low:.3f}, mean {mean:.3f}, max {high:.3f} ns; reference flop {ref:.3f} ns{note}")

    # Input-to-output paths through logic alone
    for path in figures["port_paths"]:
        hold = "none" if path["hold"] is None else f"{path['hold']:.3f}"
        print(f"    input-to-output path {path['input']} -> {path['output']}:"
              f" setup slack {path['setup']:.3f} ns slow, hold slack {hold} ns fast")
    failing = [path for path in figures["port_paths"]
               if path["setup"] < 0.0 or (path["hold"] is not None and path["hold"] < 0.0)]
    check("input-to-output paths", not failing,
          f"{len(figures['port_paths'])} port pairs, {len(failing)} with negative slack")
    row["result"] = "PASS" if not misses else "FAIL"
    return row, not misses


def duration(row):
    wall = "" if row["wall"] is None else f" / {row['wall']:.0f}"
    return f"{row['minutes']:.0f}{wall}"


def print_table(rows):
    print("| Block | Stage | Nets (unrouted) | DRC | Setup WNS / TNS slow (ns) | Hold WNS fast (ns)"
          " | Clock insertion min / mean / max slow, fast; reference slow, fast (ns) | Input-to-output paths"
          " | Cells | Cell area (mm2) | Macros | Steps / wall time (min) | Result |")
    print("|---|---|---|---|---|---|---|---|---|---|---|---|---|")
    for row in rows:
        if "nets" in row:
            setup = row[("setup", "slow")]["slack"]
            tns = row[("setup", "slow", "tns")]
            hold = row[("hold", "fast")]["slack"]
            slow = "/".join(f"{value:.3f}" for value in row["insertion"]["slow"])
            fast = "/".join(f"{value:.3f}" for value in row["insertion"]["fast"])
            ref = row["reference"]
            ports = row["port_paths"]
            worst = ""
            if ports:
                worst_setup = min(path["setup"] for path in ports)
                holds = [path["hold"] for path in ports if path["hold"] is not None]
                worst_hold = f"{min(holds):.3f}" if holds else "none"
                worst = f", worst {worst_setup:.3f} / {worst_hold}"
            print(f"| `{row['block']}` | {row['stage']} | {row['nets']:,} ({row['unrouted']}) | {row['drc']}"
                  f" | {setup} / {tns:.3f} | {hold}"
                  f" | {slow}, {fast}; {ref['slow']:.3f}, {ref['fast']:.3f}"
                  f" | {len(ports)}{worst} | {row['cells']:,} | {row['cell_area']:.3f}"
                  f" | {row['macros']} | {duration(row)} | {row['result']} |")
        else:
            print(f"| `{row['block']}` | {row['stage']} | | | | | | | | | | {duration(row)}"
                  f" | {row['result']} |")


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--blocks", required=True, help="blocks to report, separated by spaces")
    parser.add_argument("--work", required=True, help="work folder of the flow")
    parser.add_argument("--reports", required=True, help="folder of the per-block check reports")
    parser.add_argument("--variant", default="pnr")
    args = parser.parse_args()

    blocks = args.blocks.split()
    if not blocks:
        print("pnr: FAIL (no block given)")
        return 1
    print("== pnr on IHP SG13G2 at 80 MHz ==")
    rows = []
    passed = 0
    for block in blocks:
        row, ok = report_block(block, args.work, args.reports, args.variant)
        rows.append(row)
        passed += ok
    print_table(rows)
    print(f"{passed} passed, {len(blocks) - passed} failed")
    return 0 if passed == len(blocks) else 1


if __name__ == "__main__":
    sys.exit(main())
