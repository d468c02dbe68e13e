#!/usr/bin/env python3
"""Synthesis summary from the Yosys and OpenSTA reports."""

import argparse
import os
import re
import sys

RAM_BUDGET_BITS = 344064
FLOP_ARRAY_LIMIT_BITS = 4096
SOFT0_AREA_SHARE_LIMIT = 0.40
DECODER_TOPS = ("tkn_top", "tkn_hdp", "tkn_bfd")

MACRO_NAME = re.compile(r"^RM_IHPSG13_(1P|2P)_(\d+)x(\d+)_")
SLACK_LINE = re.compile(r"^\s+(-?\d+\.\d+)\s+slack \((MET|VIOLATED)\)\s*$")


class ReportError(Exception):
    pass


def read_lines(path):
    if not os.path.isfile(path):
        raise ReportError(f"missing report {path}")
    with open(path, encoding="utf-8") as handle:
        return handle.read().splitlines()


def parse_paths(path):
    """Return (startpoint, endpoint, corner, slack text) for every path."""
    paths = []
    current = None
    for line in read_lines(path):
        if line.startswith("Startpoint: "):
            if current is not None:
                raise ReportError(f"{path}: path to {current['start']} has no slack")
            current = {"start": line.split()[1]}
        elif line.startswith("Endpoint: "):
            if current is None:
                raise ReportError(f"{path}: endpoint without a startpoint")
            current["end"] = line.split()[1]
        elif line.startswith("Corner: "):
            if current is None:
                raise ReportError(f"{path}: corner without a startpoint")
            current["corner"] = line.split()[1]
        elif "slack" in line and current is not None:
            match = SLACK_LINE.match(line)
            if not match:
                raise ReportError(f"{path}: unparsed slack line '{line.strip()}'")
            if "end" not in current or "corner" not in current:
                raise ReportError(f"{path}: path to {current['start']} is incomplete")
            current["slack"] = match.group(1)
            paths.append(current)
            current = None
    if current is not None:
        raise ReportError(f"{path}: last path has no slack")
    return paths


def parse_area(path):
    units = []
    rams = []
    macros = []
    for line in read_lines(path):
        # OpenSTA escapes brackets that are part of instance names
        fields = line.replace("\\[", "[").replace("\\]", "]").split()
        if fields and fields[0] == "TKN_AREA" and len(fields) == 8:
            units.append({
                "unit": fields[1],
                "module": fields[2],
                "area": fields[3],
                "cells": int(fields[4]),
                "registers": int(fields[5]),
                "macros": int(fields[6]),
                "macro_area": fields[7],
            })
        elif fields and fields[0] == "TKN_RAM" and len(fields) == 3:
            rams.append({"path": fields[1], "module": fields[2]})
        elif fields and fields[0] == "TKN_MACRO" and len(fields) == 3:
            macros.append({"path": fields[1], "cell": fields[2]})
        else:
            raise ReportError(f"{path}: unparsed line '{line}'")
    if not units:
        raise ReportError(f"{path}: no area lines")
    return units, rams, macros


def parse_unit_slack(path):
    rows = []
    for line in read_lines(path):
        fields = line.replace("\\[", "[").replace("\\]", "]").split()
        if len(fields) != 5 or fields[0] != "TKN_UNIT_SLACK" \
                or not re.match(r"^-?\d+\.\d{3}$", fields[2]):
            raise ReportError(f"{path}: unparsed line '{line}'")
        rows.append({"unit": fields[1], "slack": fields[2], "start": fields[3], "end": fields[4]})
    if not rows:
        raise ReportError(f"{path}: no paths")
    return rows


def parse_failing(path):
    """Return the failing setup endpoints grouped by start and end unit."""
    rows = []
    lines = read_lines(path)
    if not lines or lines[-1] != "TKN_FAIL_DONE":
        raise ReportError(f"{path}: incomplete")
    for line in lines[:-1]:
        fields = line.replace("\\[", "[").replace("\\]", "]").split()
        if len(fields) != 8 or fields[0] != "TKN_FAIL":
            raise ReportError(f"{path}: unparsed line '{line}'")
        rows.append({"from": fields[1], "to": fields[2], "count": int(fields[3]),
                     "tns": float(fields[4]), "slack": fields[5], "start": fields[6],
                     "end": fields[7]})
    return sorted(rows, key=lambda row: float(row["slack"]))


def parse_through(path):
    """Return the input-to-output paths through logic alone."""
    rows = []
    lines = read_lines(path)
    if not lines or not re.match(r"^TKN_THROUGH_DONE [1-9]\d* cells cut$", lines[-1]):
        raise ReportError(f"{path}: incomplete, or no flop was cut")
    for line in lines[:-1]:
        fields = line.replace("\\[", "[").replace("\\]", "]").split()
        if len(fields) != 4 or fields[0] != "TKN_THROUGH" \
                or not re.match(r"^-?\d+\.\d{3}$", fields[3]):
            raise ReportError(f"{path}: unparsed line '{line}'")
        rows.append({"start": fields[1], "end": fields[2], "arrival": fields[3]})
    return rows


def parse_hold_repair(path):
    """Return the slacks around the hold repair and the buffers it inserted."""
    slacks = {}
    buffers = []
    lines = read_lines(path)
    if not lines or lines[-1] != "TKN_HOLD_DONE":
        raise ReportError(f"{path}: incomplete")
    for line in lines[:-1]:
        fields = line.split()
        if len(fields) == 4 and fields[0] == "TKN_HOLD_SLACK" \
                and fields[1] in ("before", "after"):
            slacks[fields[1]] = {"hold": fields[2], "setup": fields[3]}
        elif len(fields) == 4 and fields[0] == "TKN_HOLD_BUFFER":
            buffers.append({"cell": fields[1], "count": int(fields[2]), "area": float(fields[3])})
        else:
            raise ReportError(f"{path}: unparsed line '{line}'")
    if set(slacks) != {"before", "after"}:
        raise ReportError(f"{path}: slacks before or after repair missing")
    return slacks, buffers


def parse_declared(path):
    arrays = []
    for line in read_lines(path):
        fields = line.split()
        if len(fields) != 5 or fields[0] != "TKN_DECL":
            raise ReportError(f"{path}: unparsed line '{line}'")
        arrays.append({
            "module": fields[1],
            "array": fields[2],
            "depth": int(fields[3]),
            "width": int(fields[4]),
        })
    return arrays


def parse_yosys_area(path, top):
    pattern = re.compile(r"^\s*Chip area for top module '\\" + re.escape(top) + r"': (\S+)$")
    for line in read_lines(path):
        match = pattern.match(line)
        if match:
            return match.group(1)
    raise ReportError(f"{path}: no chip area line for {top}")


def check_sta_log(path):
    lines = read_lines(path)
    if "TKN_PROGRESS done" not in lines:
        raise ReportError(f"{path}: OpenSTA did not finish")
    for line in lines:
        if line.startswith("Error") or line.startswith("Warning"):
            raise ReportError(f"{path}: {line}")


def macro_capacity(cell):
    match = MACRO_NAME.match(cell)
    if not match:
        raise ReportError(f"unknown macro {cell}")
    return int(match.group(2)) * int(match.group(3))


def print_paths(title, paths):
    print(f"{title}:")
    print(f"  {'slack':>8}  startpoint -> endpoint")
    for path in paths:
        print(f"  {path['slack']:>8}  {path['start']} -> {path['end']}")


def print_failing(title, rows):
    print(f"{title}:")
    if not rows:
        print("  none")
    for row in rows:
        print(f"  {row['from']:<22} -> {row['to']:<22} {row['count']:>6} endpoints,"
              f" total {row['tns']:.3f} ns, worst {row['slack']}  {row['start']} -> {row['end']}")


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--name", required=True)
    parser.add_argument("--top", required=True)
    parser.add_argument("--reports", required=True)
    parser.add_argument("--stat", required=True)
    parser.add_argument("--base", help="report folder of the default build, for the area share")
    parser.add_argument("--units", default="", help="unit modules that the build must hold")
    parser.add_argument("--absent", default="", help="unit modules that the build must not hold")
    args = parser.parse_args()

    passed = 0
    failed = 0

    def check(name, ok, detail):
        nonlocal passed, failed
        print(f"  {'PASS' if ok else 'FAIL'}  {name}: {detail}")
        if ok:
            passed += 1
        else:
            failed += 1

    try:
        check_sta_log(os.path.join(args.reports, "sta.log"))
        setup = parse_paths(os.path.join(args.reports, "setup_slow.rpt"))
        hold = parse_paths(os.path.join(args.reports, "hold_fast.rpt"))
        reset = parse_paths(os.path.join(args.reports, "reset_slow.rpt"))
        unit_slack = parse_unit_slack(os.path.join(args.reports, "unit_slack.txt"))
        unit_hold = parse_unit_slack(os.path.join(args.reports, "unit_hold.txt"))
        through = parse_through(os.path.join(args.reports, "input_output.txt"))
        failing = parse_failing(os.path.join(args.reports, "setup_failing.txt"))
        hold_failing = parse_failing(os.path.join(args.reports, "hold_failing.txt"))
        repair, buffers = parse_hold_repair(os.path.join(args.reports, "hold_repair.txt"))
        if not setup or not hold:
            raise ReportError("no timed paths")
        if any(path["corner"] != "slow" for path in setup):
            raise ReportError("setup paths not at the slow corner")
        if any(path["corner"] != "fast" for path in hold):
            raise ReportError("hold paths not at the fast corner")

        loop = []
        loop_depth = None
        if args.top in DECODER_TOPS:
            loop = parse_paths(os.path.join(args.reports, "bfd_loop.rpt"))
            if [path["corner"] for path in loop] != ["slow", "fast"]:
                raise ReportError("syndrome loop report lacks a slow setup and a fast hold path")
            depth_lines = read_lines(os.path.join(args.reports, "bfd_loop_depth.txt"))
            if len(depth_lines) != 1 or not re.match(r"^TKN_LOOP_DEPTH \d+$", depth_lines[0]):
                raise ReportError("unparsed syndrome loop depth")
            loop_depth = depth_lines[0].split()[1]

        units, rams, macros = parse_area(os.path.join(args.reports, "area.txt"))
        declared = parse_declared(os.path.join(args.reports, "ram_decl.txt"))
        yosys_area = parse_yosys_area(args.stat, args.top)

        # Join every RAM wrapper with its declared array and its macros
        declared_by_module = {array["module"]: array for array in declared}
        ram_rows = []
        claimed = set()
        for ram in sorted(rams, key=lambda item: item["module"]):
            array = declared_by_module.get(ram["module"])
            if array is None:
                raise ReportError(f"no declared size for {ram['module']}")
            own = [macro for macro in macros if macro["path"].startswith(ram["path"] + "/")]
            if not own:
                raise ReportError(f"no macros under {ram['path']}")
            claimed.update(macro["path"] for macro in own)
            kinds = {}
            for macro in own:
                kinds[macro["cell"]] = kinds.get(macro["cell"], 0) + 1
            ram_rows.append({
                "name": ram["module"].split("$", 1)[1],
                "depth": array["depth"],
                "width": array["width"],
                "bits": array["depth"] * array["width"],
                "macros": kinds,
                "capacity": sum(macro_capacity(macro["cell"]) for macro in own),
            })
        stray = [macro["path"] for macro in macros if macro["path"] not in claimed]
        if stray:
            raise ReportError(f"macros outside the RAM wrappers: {', '.join(stray)}")
        wrapper_modules = {ram["module"] for ram in rams}
        missing = [array["module"] for array in declared
                   if re.match(r"^tkn_ram_(1r1w|1p)\$", array["module"])
                   and array["module"] not in wrapper_modules]
        if missing:
            raise ReportError(f"RAM wrappers missing from the netlist: {', '.join(missing)}")
        flop_arrays = [array for array in declared
                       if not re.match(r"^tkn_ram_(1r1w|1p)\$", array["module"])]

        # Every unit of the build must be in the netlist, and no removed one
        modules = [unit["module"] for unit in units]
        for module in args.units.split():
            if module not in modules:
                raise ReportError(f"unit {module} missing from the netlist")
        for module in args.absent.split():
            if module in modules:
                raise ReportError(f"unit {module} is in a build that removes it")

        if args.units and not ram_rows:
            raise ReportError("no RAM wrappers in the netlist")

        base_units = None
        if args.base:
            base_units, _, _ = parse_area(os.path.join(args.base, "area.txt"))
    except ReportError as error:
        print(f"synth {args.name}: FAIL ({error})")
        print("0 passed, 1 failed")
        return 1

    print(f"== synth {args.name}: {args.top} on IHP SG13G2 at 80 MHz,"
          " cell delays without wire parasitics ==")

    # Timing
    print_paths("Worst setup paths, slow corner (1.08 V, 125 C)", setup)
    print("Worst setup slack per unit, slow corner:")
    for row in unit_slack:
        print(f"  {row['unit']:<22} {row['slack']:>8}  {row['start']} -> {row['end']}")
    print("Worst hold slack per unit, fast corner, ideal clock after hold repair:")
    for row in unit_hold:
        print(f"  {row['unit']:<22} {row['slack']:>8}  {row['start']} -> {row['end']}")
    print_failing("Failing setup endpoints by start and end unit, slow corner", failing)
    print_paths("Worst hold paths, fast corner (1.32 V, -40 C), ideal clock after hold repair",
                hold)
    print_failing("Failing hold endpoints by start and end unit, fast corner", hold_failing)
    buffer_count = sum(row["count"] for row in buffers)
    buffer_area = sum(row["area"] for row in buffers)
    print("Hold repair in OpenROAD (worst hold slack at the fast corner, setup at the slow):")
    for stage in ("before", "after"):
        print(f"  {stage:<6}  hold {repair[stage]['hold']:>8}  setup {repair[stage]['setup']:>8}")
    for row in buffers:
        print(f"  {row['count']:>8} x {row['cell']:<24} {row['area']:>12.3f} um2")
    print(f"  {buffer_count:>8} hold buffers {'':<15} {buffer_area:>12.3f} um2")
    print("Input ports that reach an output port through logic alone"
          " (worst start per output, arrival at the slow corner in ns):")
    if not through:
        print("  none")
    for row in through:
        print(f"  {row['arrival']:>8}  {row['start']} -> {row['end']}")
    if reset:
        print("Reset tree, unbuffered until placement and timed by make pnr:")
        print(f"  worst setup slack {reset[0]['slack']}  {reset[0]['start']} -> {reset[0]['end']}")
    if loop:
        print("BF syndrome loop (row register to row register):")
        print(f"  setup, slow: slack {loop[0]['slack']}  {loop[0]['start']} -> {loop[0]['end']}"
              f", {loop_depth} cells deep")
        print(f"  hold, fast:  slack {loop[1]['slack']}  {loop[1]['start']} -> {loop[1]['end']}")
    else:
        print("BF syndrome loop: not in this block")

    # Area
    total_area = sum(float(unit["area"]) for unit in units)
    total_macro_area = sum(float(unit["macro_area"]) for unit in units)
    print("Area per unit, standard cells and SRAM macros apart (um2):")
    print(f"  {'instance':<22} {'module':<10} {'area':>14} {'cells':>8} {'registers':>10}"
          f" {'macros':>7} {'macro area':>14}")
    for unit in units:
        print(f"  {unit['unit']:<22} {unit['module']:<10} {unit['area']:>14} {unit['cells']:>8}"
              f" {unit['registers']:>10} {unit['macros']:>7} {unit['macro_area']:>14}")
    print(f"  {'total':<22} {'':<10} {total_area:>14.3f} {sum(u['cells'] for u in units):>8}"
          f" {sum(u['registers'] for u in units):>10} {sum(u['macros'] for u in units):>7}"
          f" {total_macro_area:>14.3f}")
    print(f"  Yosys chip area with macros: {yosys_area}, with the hold buffers:"
          f" {float(yosys_area) + buffer_area:.3f}")

    # RAM
    total_bits = sum(row["bits"] for row in ram_rows)
    total_capacity = sum(row["capacity"] for row in ram_rows)
    print("RAM behind the wrappers (declared depth x width, macros and their capacity):")
    for row in ram_rows:
        macro_text = ", ".join(f"{count} x {cell}" for cell, count in sorted(row["macros"].items()))
        print(f"  {row['name']:<44} {row['depth']:>5} x {row['width']:<4} = {row['bits']:>7}"
              f"  {macro_text}  capacity {row['capacity']}")
    print(f"  total declared {total_bits} bits of the {RAM_BUDGET_BITS}-bit budget,"
          f" macro capacity {total_capacity} bits")
    largest = max(flop_arrays, key=lambda array: array["depth"] * array["width"], default=None)
    if largest is not None:
        print(f"  {len(flop_arrays)} flop arrays outside the wrappers, largest"
              f" {largest['module']}.{largest['array']} {largest['depth']} x {largest['width']}")

    # Checks
    print("Checks:")
    check("setup at the slow corner", float(setup[0]["slack"]) >= 0.0,
          f"worst slack {setup[0]['slack']} ns")
    check("hold at the fast corner, ideal clock, after hold repair",
          float(hold[0]["slack"]) >= 0.0,
          f"worst slack {hold[0]['slack']} ns with {buffer_count} hold buffers,"
          f" {repair['before']['hold']} ns without")
    check("no input reaches an output through logic alone", not through,
          f"{len(through)} outputs reached")
    summed = total_area + total_macro_area
    expected = float(yosys_area) + buffer_area
    check("unit areas add up to the Yosys chip area and the hold buffers",
          abs(summed - expected) <= 0.001 * expected,
          f"{summed:.3f} against {expected:.3f} um2")
    check("declared RAM within budget", total_bits <= RAM_BUDGET_BITS,
          f"{total_bits} of {RAM_BUDGET_BITS} bits")
    oversized = [array for array in flop_arrays
                 if array["depth"] * array["width"] > FLOP_ARRAY_LIMIT_BITS]
    check("flop arrays outside the wrappers", not oversized,
          f"{len(oversized)} over {FLOP_ARRAY_LIMIT_BITS} bits")

    # Area share of this build against the default build
    if base_units is not None:
        base_area = sum(float(unit["area"]) for unit in base_units)
        share = total_area / base_area
        print(f"Standard-cell area: {args.name} {total_area:.3f} um2,"
              f" default {base_area:.3f} um2, share {share:.4f}")
        base_by_unit = {unit["unit"]: float(unit["area"]) for unit in base_units}
        print(f"Largest contributors of the {args.name} build (standard cells, um2):")
        print(f"  {'instance':<22} {'module':<10} {args.name:>12} {'share':>7} {'default':>12}")
        for unit in sorted(units, key=lambda item: float(item["area"]), reverse=True):
            base_text = f"{base_by_unit[unit['unit']]:.3f}" if unit["unit"] in base_by_unit else "-"
            print(f"  {unit['unit']:<22} {unit['module']:<10} {float(unit['area']):>12.3f}"
                  f" {float(unit['area']) / total_area:>7.1%} {base_text:>12}")
        check("TKN_SOFT=0 area share", share <= SOFT0_AREA_SHARE_LIMIT,
              f"{share:.4f} against at most {SOFT0_AREA_SHARE_LIMIT:.2f}")

    print(f"{passed} passed, {failed} failed")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
