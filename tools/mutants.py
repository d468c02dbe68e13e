#!/usr/bin/env python3
# Mutant drawing and runs

import argparse
import concurrent.futures
import hashlib
import json
import os
import re
import shutil
import signal
import subprocess
import sys
import tempfile
import threading
import time

TABLE = "dv/mutants/mutants.tsv"
SEED = "dv/mutants/seed"
COLUMNS = ["id", "unit", "file", "line", "class", "operator", "old", "new", "test"]
COPY_ITEMS = ["Makefile", "rtl", "dv", "sw", "tools/run_tests.sh"]

# Rows per unit as (control, data), 30 in all and 15 of each class
SHARES = {
    "reg": (2, 2), "ing": (1, 1), "cbm": (1, 1), "bfd": (1, 2), "sfb": (1, 1),
    "lsd": (2, 1), "cnu": (1, 2), "rrs": (2, 1), "rlt": (1, 1), "out": (1, 1),
    "enc": (1, 1), "common": (1, 1),
}

# Sub-test of unit_common for each common file
COMMON_TESTS = {
    "tkn_fifo.v": "fifo", "tkn_rot.v": "rot", "tkn_scr_lfsr.v": "lfsr",
    "tkn_crc32.v": "crc", "tkn_ram_1p.v": "ram", "tkn_ram_1r1w.v": "ram",
    "tkn_rst_sync.v": "rst_sync",
}

# Units tested inside another unit's testbench, or by one build of several
UNIT_TESTS = {"lsd": "test-unit_lsd-rtl", "cnu": "test-unit_lsd-rtl"}

CONTROL_WORDS = re.compile(
    r"state|count|cnt|ptr|head|tail|beat|iter|idx|busy|valid|ready|done|owner|"
    r"pending|credit|phase|grant|req|take|free|start|stop|_en\b|enable|hold|wait|sel|slot|step|halt|drain")

ASSIGN_RE = re.compile(r"^(\s*)(?:(?:\w+|default)\s*:\s*)?(assign\s+)?([A-Za-z_]\w*)((?:\[[^\]]*\])*)\s*(<=|=)\s*(.+);\s*$")
IF_RE = re.compile(r"^(\s*)(?:end\s+)?(?:else\s+)?if\s*\((.+)\)\s*(begin)?\s*$")
DECL_RE = re.compile(r"^\s*(?:input|output|wire|reg)\b[^;]*?(\[[^\]]+\])?\s*([A-Za-z_]\w*)\s*(?:[;=,]|$)")
FAILURE_RE = re.compile(r"^\s*(?:\[[\w-]+\]\s*)?(?:FAIL|ERROR)\b|%Error|%Fatal|Assertion failed|[Ww]atchdog")


def log(message):
    print(message, flush=True)


def unit_files(unit):
    list_file = "rtl/common.f" if unit == "common" else f"rtl/{unit}/{unit}.f"
    with open(list_file, encoding="utf-8") as handle:
        return sorted(line.strip() for line in handle
                      if line.strip() and not line.startswith(("+", "-", "//")))


# Operators in their fixed order; each gets the expression text and returns
# the faulty one, or None where it does not apply


def first_swap(text, pairs):
    # Selects and replication counts are masked, so a fault keeps the widths
    masked = list(text)
    depth = 0
    for index, char in enumerate(text):
        depth += char in "[{"
        if depth:
            masked[index] = "#"
        depth -= char in "]}"
    match = re.search("|".join(re.escape(key) for key in pairs), "".join(masked))
    if match is None:
        return None
    return text[:match.start()] + pairs[match.group(0)] + text[match.end():]


def top_level_ternary(text):
    depth = 0
    marks = []
    for index, char in enumerate(text):
        depth += char in "([{"
        depth -= char in ")]}"
        if depth == 0 and char in "?:":
            marks.append((char, index))
    if [mark for mark, _ in marks] != ["?", ":"]:
        return None
    (_, question), (_, colon) = marks
    return f"{text[:question]}? {text[colon + 1:].strip()} : {text[question + 1:colon].strip()}"


OPERATORS = [
    ("invert_condition", lambda text, one_bit, reset: f"!({text})" if one_bit and not reset else None),
    ("swap_and_or", lambda text, one_bit, reset: first_swap(text, {"&&": "||", "||": "&&"})),
    ("eq_ne", lambda text, one_bit, reset: first_swap(text, {"==": "!=", "!=": "=="})),
    ("relational", lambda text, one_bit, reset: first_swap(text, {" <= ": " < ", " >= ": " > ",
                                                                  " < ": " <= ", " > ": " >= "})),
    ("increment", lambda text, one_bit, reset: first_swap(text, {"+ 1": "- 1", "- 1": "+ 1"})),
    ("reset_value_flip", lambda text, one_bit, reset: first_swap(text, {"1'b0": "1'b1", "1'b1": "1'b0",
                                                                        "'d0": "'d1"}) if reset else None),
    ("swap_mux_arms", lambda text, one_bit, reset: top_level_ternary(text)),
    ("invert_value", lambda text, one_bit, reset: f"~({text})" if not one_bit and not reset else None),
]


# Candidate lines: single-line assignments and if conditions, outside reset
# conditions, constant functions, generate conditions and synthesis-only
# code (except in rtl/common, whose synthesis view has its own test)


def candidates(unit):
    result = []
    for path in unit_files(unit):
        with open(path, encoding="utf-8") as handle:
            lines = handle.read().split("\n")
        widths = {}
        for text in lines:
            match = DECL_RE.match(text)
            if match:
                widths[match.group(2)] = match.group(1)
        conditions = []
        in_function = False
        reset_indent = None
        for number, text in enumerate(lines, 1):
            stripped = text.strip()
            if stripped.startswith(("`ifdef", "`ifndef")):
                conditions.append(stripped)
            elif stripped.startswith("`endif") and conditions:
                conditions.pop()
            in_function = (in_function or stripped.startswith("function")) and not stripped.startswith("endfunction")
            indent = len(text) - len(text.lstrip())
            if reset_indent is not None and indent <= reset_indent and stripped.startswith("end"):
                reset_indent = None
            if re.match(r"if\s*\(\s*!\s*rst_n", stripped):
                reset_indent = indent
                continue
            synth_only = any("TKN_SYNTH" in condition for condition in conditions)
            if in_function or (synth_only and unit != "common") or stripped.startswith("//"):
                continue
            test = UNIT_TESTS.get(unit, f"test-unit_{unit}")
            if unit == "common":
                sub = COMMON_TESTS.get(os.path.basename(path))
                if sub is None:
                    continue
                test = f"test-unit_common-{sub}{'_synth' if synth_only else ''}"
            found = IF_RE.match(text)
            if found and re.search(r"[a-z]", found.group(2)) and "generate" not in text:
                expression, one_bit, control, reset = found.group(2), True, True, False
            else:
                found = ASSIGN_RE.match(text)
                if found is None or found.group(3).endswith("_unused") or stripped.startswith(("for", "localparam")):
                    continue
                name, select, expression = found.group(3), found.group(4), found.group(6)
                range_text = widths.get(name)
                one_bit = (range_text is None and name in widths) or (select != "" and ":" not in select
                                                                      and "+:" not in select)
                reset = reset_indent is not None
                control = one_bit or bool(CONTROL_WORDS.search(name)) or re.search(rf"\b{name}\b\s*[-+]", expression)
            faults = {}
            for operator, function in OPERATORS:
                new_expression = function(expression, one_bit, reset)
                if new_expression and new_expression != expression:
                    faults[operator] = text.replace(expression, new_expression, 1).strip()
            if faults:
                result.append((path, number, "control" if control else "data", stripped, faults, test))
    return result


# Draws with GNU shuf, from a random source made of the committed seed


def shuf_pick(items, count, label):
    with open(SEED, encoding="utf-8") as handle:
        seed = handle.read().strip()
    with tempfile.NamedTemporaryFile(prefix="mutants_") as source:
        for block in range(2048):
            source.write(hashlib.sha256(f"{seed}:{label}:{block}".encode()).digest())
        source.flush()
        result = subprocess.run(["shuf", "-n", str(count), f"--random-source={source.name}"],
                                input="\n".join(items) + "\n", capture_output=True, text=True, check=True)
    picked = result.stdout.split("\n")[:count]
    if len(picked) < count or len(items) < count:
        sys.exit(f"mutants: {label}: {len(items)} candidates for {count} rows")
    return picked


def read_table():
    with open(TABLE, encoding="utf-8") as handle:
        lines = handle.read().split("\n")
    header = [line for line in lines if line.startswith("#")]
    rows = [dict(zip(COLUMNS, line.split("\t"))) for line in lines
            if line and not line.startswith("#") and line.split("\t") != COLUMNS]
    return header, rows


LEFT = "# Rows that left the table:"


def used_ids(header, rows):
    """Every id the table has given, so that no id is given twice."""
    ids = [int(row["id"][1:]) for row in rows]
    for line in header:
        if line.startswith(LEFT):
            ids += [int(item.strip()[1:]) for item in line[len(LEFT):].split(",") if item.strip()]
    return ids


def write_table(header, rows):
    with open(TABLE, "w", encoding="utf-8") as handle:
        handle.write("\n".join(header + ["\t".join(COLUMNS)]
                               + ["\t".join(row[column] for column in COLUMNS) for row in rows]) + "\n")


def draw(units):
    header, rows = read_table()
    next_id = max(used_ids(header, rows)) + 1
    for unit in units:
        if any(row["unit"] == unit for row in rows):
            sys.exit(f"mutants: unit {unit} is already drawn, and a unit is drawn only once")
        pool = candidates(unit)
        log(f"[mutants] draw {unit}: {len(pool)} candidate lines")
        for class_name, count in zip(("control", "data"), SHARES[unit]):
            entries = {f"{path}:{number}": (path, number, line, faults, test)
                       for path, number, kind, line, faults, test in pool if kind == class_name}
            for key in shuf_pick(sorted(entries), count, f"{unit}:{class_name}"):
                path, number, line, faults, test = entries[key]
                operator = shuf_pick(list(faults), 1, f"{unit}:{key}:operator")[0]
                rows.append(dict(id=f"M{next_id:02d}", unit=unit, file=path, line=str(number), test=test,
                                 operator=operator, old=line, new=faults[operator], **{"class": class_name}))
                log(f"[mutants] M{next_id:02d} {key} {class_name} {operator}")
                next_id += 1
    write_table(header, rows)


# Rows whose line is gone leave the table, and their unit draws replacements
# from its other candidate lines, with the first new row's id in the shuf
# label so that every later draw is a new one


def redraw(unit):
    header, rows = read_table()
    next_id = max(used_ids(header, rows)) + 1
    taken = {(row["file"], row["old"]) for row in rows} | {(row["file"], row["line"]) for row in rows}
    pool = [entry for entry in candidates(unit)
            if (entry[0], entry[3]) not in taken and (entry[0], str(entry[1])) not in taken]
    log(f"[mutants] redraw {unit}: {len(pool)} candidate lines not in the table")
    label = f"M{next_id:02d}"
    for class_name, count in zip(("control", "data"), SHARES[unit]):
        live = sum(1 for row in rows if row["unit"] == unit and row["class"] == class_name)
        if live >= count:
            continue
        entries = {f"{path}:{number}": (path, number, line, faults, test)
                   for path, number, kind, line, faults, test in pool if kind == class_name}
        for key in shuf_pick(sorted(entries), count - live, f"{unit}:{class_name}:{label}"):
            path, number, line, faults, test = entries[key]
            operator = shuf_pick(list(faults), 1, f"{unit}:{key}:operator")[0]
            rows.append(dict(id=f"M{next_id:02d}", unit=unit, file=path, line=str(number), test=test,
                             operator=operator, old=line, new=faults[operator], **{"class": class_name}))
            log(f"[mutants] M{next_id:02d} {key} {class_name} {operator}")
            next_id += 1
    write_table(header, rows)


def locate(row, root="."):
    """Line index of a row's old text, or the reason it cannot be applied."""
    path = os.path.join(root, row["file"])
    if not os.path.exists(path):
        return None, "its file is gone"
    with open(path, encoding="utf-8") as handle:
        lines = handle.read().split("\n")
    matches = [index for index, text in enumerate(lines) if text.strip() == row["old"]]
    index = int(row["line"]) - 1
    if index not in matches:
        if len(matches) != 1:
            return None, "its line is gone"
        index = matches[0]
    return index, None


def check(prune):
    header, rows = read_table()
    kept = []
    gone = 0
    for row in rows:
        index, note = locate(row)
        if note:
            gone += 1
            log(f"[mutants] {row['id']} {row['file']}:{row['line']} {note}"
                + (", removed from the table" if prune else ""))
            if prune:
                continue
        elif index != int(row["line"]) - 1:
            log(f"[mutants] {row['id']} {row['file']}:{row['line']} moved to line {index + 1}")
        kept.append(row)
    if prune and gone:
        left = sorted(set(used_ids(header, [])) | {int(row["id"][1:]) for row in rows if row not in kept})
        header = [line for line in header if not line.startswith(LEFT)]
        header.append(f"{LEFT} {', '.join(f'M{number:02d}' for number in left)}")
        write_table(header, kept)
    log(f"[mutants] {len(rows) - gone} of {len(rows)} rows in place")
    return gone == 0 or prune


# Runs: each row on its own copy of the sources, stopped at the first
# failing check of its test


def apply_row(row, root):
    index, note = locate(row, root)
    if note:
        return note
    path = os.path.join(root, row["file"])
    with open(path, encoding="utf-8") as handle:
        lines = handle.read().split("\n")
    lines[index] = lines[index][:len(lines[index]) - len(lines[index].lstrip())] + row["new"]
    with open(path, "w", encoding="utf-8") as handle:
        handle.write("\n".join(lines))
    return None


def built_simulator(root):
    return any(name == "sim" and os.access(os.path.join(folder, name), os.X_OK)
               for folder, _, names in os.walk(os.path.join(root, "build")) for name in names)


def run_row(row, build, timeout, make, variables, cache):
    root = os.path.join(build, row["id"])
    shutil.rmtree(root, ignore_errors=True)
    os.makedirs(os.path.join(root, "tools"))
    for item in COPY_ITEMS:
        (shutil.copytree if os.path.isdir(item) else shutil.copy2)(item, os.path.join(root, item))
    note = apply_row(row, root)
    if note:
        return "not run", f"{note}, so the row must leave the table"
    # Share the compiler cache of the tree, relative to the copy, so that only
    # the files that the change touches are compiled again
    environment = {name: value for name, value in os.environ.items() if not name.startswith(("MAKE", "MFLAGS"))}
    if cache:
        environment.update(CCACHE_DIR=cache, CCACHE_BASEDIR=root, CCACHE_NOHASHDIR="true")
    process = subprocess.Popen([make, "-C", root, "--no-print-directory", "BUILD=build"] + variables
                               + [row["test"]], stdout=subprocess.PIPE, stderr=subprocess.STDOUT, text=True,
                               errors="replace", env=environment, start_new_session=True)
    # Stop a row that prints nothing past the wall-clock limit as well
    timer = threading.Timer(timeout, os.killpg, (process.pid, signal.SIGKILL))
    timer.start()
    started = time.time()
    outcome = None
    with open(os.path.join(root, "mutant.log"), "w", encoding="utf-8") as output:
        for line in process.stdout:
            output.write(line)
            output.flush()
            if FAILURE_RE.search(line) and built_simulator(root):
                outcome = ("killed", line.strip()[:120])
                break
    timer.cancel()
    if outcome is None and time.time() - started >= timeout:
        outcome = ("not run", f"wall-clock limit of {timeout} s reached")
    if outcome is not None:
        try:
            os.killpg(process.pid, signal.SIGKILL)
        except ProcessLookupError:
            pass
        process.wait()
        return outcome
    status = process.wait()
    if status == 0:
        return "survived", f"{row['test']} passed"
    if not built_simulator(root):
        return "not run", f"build error, see {root}/mutant.log"
    return "killed", f"{row['test']} failed"


def run(units, selected, build, jobs, timeout, make, variables, equivalent, waived, cache):
    _, rows = read_table()
    rows = [row for row in rows if row["unit"] in units and (not selected or row["id"] in selected)]
    if not rows:
        log("[mutants] FAIL no rows to run")
        log("0 passed, 1 failed")
        return False
    build = os.path.abspath(build)
    start = time.time()

    def task(row):
        log(f"[mutants] {row['id']} RUN  {row['file']}:{row['line']} {row['operator']} -> {row['test']}")
        began = time.time()
        outcome, reason = run_row(row, build, timeout, make, variables, cache)
        if outcome == "survived" and row["id"] in equivalent:
            proved = prove(row, os.path.join(build, row["id"], "prove"), timeout, equivalent[row["id"]])
            outcome, reason = ("equivalent", "proved equivalent") if proved else (outcome, reason + ", proof failed")
        log(f"[mutants] {row['id']} {outcome.upper()} ({time.time() - began:.0f} s) {reason}")
        return outcome

    with concurrent.futures.ThreadPoolExecutor(max_workers=jobs) as pool:
        outcomes = dict(zip((row["id"] for row in rows), pool.map(task, rows)))
    counts = {name: sum(1 for row_id, outcome in outcomes.items() if outcome == name
                        and (name != "survived" or row_id not in waived))
              for name in ("killed", "equivalent", "survived", "not run")}
    excused = sum(1 for row_id, outcome in outcomes.items() if outcome == "survived" and row_id in waived)
    log(f"[mutants] {counts['killed']} killed, {counts['equivalent']} proved equivalent, "
        f"{counts['survived']} survived, {excused} waived, {counts['not run']} not run of {len(rows)} rows "
        f"in {time.time() - start:.0f} s")
    log(f"{counts['killed'] + counts['equivalent']} passed, {counts['survived'] + counts['not run']} failed")
    # A waived survivor run on its own fails, so that the runner lists it as known
    return counts["survived"] + counts["not run"] == 0 and not (selected and excused)


# Equivalence of a survivor in a miter, as mcy does


def module_ports(files, module, work):
    """Ports of a module as Yosys reads it, and its registers without reset."""
    script = (f"read_slang -I rtl/include {' '.join(files)} --top {module}; "
              f"prep -flatten -top {module}; write_json {work}/ports.json")
    result = subprocess.run(["yosys", "-q", "-p", script], capture_output=True, text=True,
                            env=dict(os.environ, TMPDIR="/tmp"))
    if result.returncode != 0:
        raise ProofError(f"Yosys could not read {module}: {result.stderr.strip()[-200:]}")
    with open(f"{work}/ports.json", encoding="utf-8") as handle:
        design = json.load(handle)[ "modules"][module]
    ports = [(name, port["direction"], len(port["bits"])) for name, port in design["ports"].items()]
    plain_bits = set()
    reset_bits = set()
    for cell in design["cells"].values():
        if re.fullmatch(r"\$(a|s|al)?dffe?|\$dffsre?|\$sdffce", cell["type"]):
            bits = {bit for bit in cell["connections"]["Q"] if isinstance(bit, int)}
            (plain_bits if cell["type"] in ("$dff", "$dffe") else reset_bits).update(bits)
    plain = []
    registers = {}
    for name, net in design["netnames"].items():
        if net["hide_name"] or not re.fullmatch(r"[A-Za-z_][\w.\[\]]*", name) or not net["bits"]:
            continue
        if all(bit in plain_bits for bit in net["bits"]):
            plain.append(name)
        if all(bit in plain_bits | reset_bits for bit in net["bits"]):
            registers[name] = set(net["bits"])
    return ports, sorted(plain), registers


class ProofError(Exception):
    pass


def prove_row(row, qualified, differ, work, timeout, invariants=(), depth=4, engines=("abc pdr", "smtbmc bitwuzla")):
    """Check a survivor for equivalence in a miter, as mcy does.

    Both versions start with equal registers, are reset in the first cycle
    and then see the same inputs. Every output must match, except that an
    output or register named in qualified is compared only while the gold
    version's qualifying signal is high. Every register other than the
    mutated one and those named in differ must match as well, which makes
    the property nearly inductive. The assertions of the invariants files,
    over u_gold and u_gate, are proved with them and strengthen the
    induction. Returns whether the proof passed and a note.
    """
    if os.path.exists(work):
        shutil.rmtree(work)
    os.makedirs(work)
    gate_file = os.path.join(work, "gate.v")
    shutil.copy2(row["file"], gate_file)
    note = apply_row(dict(row, file="gate.v"), work)
    if note:
        raise ProofError(note)
    with open(gate_file, encoding="utf-8") as handle:
        text = handle.read()
    module = re.search(r"^\s*module\s+(\w+)", text, re.MULTILINE).group(1)
    with open(gate_file, "w", encoding="utf-8") as handle:
        handle.write(re.sub(r"^(\s*module\s+)" + module + r"\b", r"\g<1>" + module + "_mutant", text, count=1,
                            flags=re.MULTILINE))
    files = unit_files("common") + (unit_files(row["unit"]) if row["unit"] != "common" else [])
    ports, plain, registers = module_ports(files, module, work)
    mutated = re.match(r"(?:\w+\s*:\s*)?(?:assign\s+)?([A-Za-z_]\w*)", row["old"]).group(1)
    qualify = dict(item.split("=", 1) for item in qualified)
    names = [port[0] for port in ports]
    for name, valid in qualify.items():
        if name not in names + list(registers) or valid not in names + list(registers):
            raise ProofError(f"{module} has no port or register {name} or {valid}")

    unknown = set(differ) - set(registers)
    if unknown:
        raise ProofError(f"{module} has no register {' '.join(sorted(unknown))}")

    # Registers that may differ, under any of their names
    differing_bits = set()
    for name in [mutated] + differ + list(qualify):
        differing_bits |= registers.get(name, set())
    compared = sorted(name for name, bits in registers.items() if not bits & differing_bits)

    # Miter of the two versions
    inputs = [port for port in ports if port[1] == "input"]
    outputs = [port for port in ports if port[1] == "output"]
    resets = [name for name, _, _ in inputs if name.startswith("rst_n")]
    if len(resets) != 1:
        raise ProofError(f"{module} has no single reset input")
    lines = ["module mutant_miter ("]
    lines.append(",\n".join(f"    input wire [{width - 1}:0] {name}" for name, _, width in inputs))
    lines.append(");")
    for name, _, width in outputs:
        lines.append(f"  wire [{width - 1}:0] gold_{name};")
        lines.append(f"  wire [{width - 1}:0] gate_{name};")
    for instance, suffix in (("gold", ""), ("gate", "_mutant")):
        connections = [f"      .{name}({name})" for name, _, _ in inputs]
        connections += [f"      .{name}({instance}_{name})" for name, _, _ in outputs]
        lines.append(f"  {module}{suffix} u_{instance} (")
        lines.append(",\n".join(connections))
        lines.append("  );")
    lines.append("  reg started = 1'b0;")
    lines.append("  always @(posedge clk) started <= 1'b1;")
    lines.append("  always @(*) begin")
    lines.append("    if (!started) begin")
    lines.append(f"      assume (!{resets[0]});")
    for name in plain:
        lines.append(f"      assume (u_gold.{name} == u_gate.{name});")
    lines.append("    end")
    lines.append("    if (started) begin")
    for name in compared:
        lines.append(f"      assert (u_gold.{name} == u_gate.{name});")
    for name, valid in qualify.items():
        if name in registers:
            valid_gold = f"gold_{valid}" if valid in names else f"u_gold.{valid}"
            lines.append(f"      assert (!{valid_gold} || u_gold.{name} == u_gate.{name});")
    for name, _, _ in outputs:
        if name in qualify:
            lines.append(f"      assert (!gold_{qualify[name]} || gold_{name} == gate_{name});")
        else:
            lines.append(f"      assert (gold_{name} == gate_{name});")
    for path in invariants:
        with open(path, encoding="utf-8") as handle:
            lines.extend(f"      {text}" if text else "" for text in handle.read().split("\n"))
    lines.append("    end")
    lines.append("  end")
    lines.append("endmodule")
    with open(os.path.join(work, "miter.sv"), "w", encoding="utf-8") as handle:
        handle.write("\n".join(lines) + "\n")

    # Prove with PDR and with k-induction. Undefined values become zero in
    # both versions alike, because they stand for one chip.
    sources = [os.path.abspath(path) for path in files] + [gate_file, os.path.join(work, "miter.sv")]
    include = os.path.abspath("rtl/include")
    with open(os.path.join(work, "miter.sby"), "w", encoding="utf-8") as handle:
        handle.write(f"[options]\nmode prove\ndepth {depth}\n\n[engines]\n" + "".join(f"{engine}\n" for engine in engines)
                     + "\n[script]\n")
        handle.write(f"read_slang -I {include} {' '.join(sources)} --top mutant_miter\n")
        handle.write("prep -flatten -top mutant_miter\nmemory_map\nopt -full\ntechmap\nopt -fast\n")
        handle.write("setundef -undriven -zero\nsetundef -zero\n")
    status, output = run_proof(["sby", "-f", "-d", os.path.join(work, "sby"), os.path.join(work, "miter.sby")],
                               timeout)
    with open(os.path.join(work, "sby.log"), "w", encoding="utf-8") as handle:
        handle.write(output)
    if status == 0 and "DONE (PASS" in output:
        return True, f"proved equivalent by {module} miter, qualified outputs: {qualified or 'none'}"
    if status is None:
        return False, f"proof undecided at the {timeout} s limit, see {work}"
    if "DONE (FAIL" in output:
        return False, f"not equivalent, counterexample in {work}/sby"
    return False, f"proof did not run, see {work}/sby.log"


def run_proof(command, timeout):
    """Run a proof in a session of its own and return its status (None at the
    time limit) and output. At the limit the whole session is killed, because
    SymbiYosys leaves its solvers running when only it is stopped."""
    process = subprocess.Popen(command, stdout=subprocess.PIPE, stderr=subprocess.STDOUT, text=True,
                               errors="replace", env=dict(os.environ, TMPDIR="/tmp"), start_new_session=True)
    try:
        output, _ = process.communicate(timeout=timeout)
        return process.returncode, output
    except subprocess.TimeoutExpired:
        os.killpg(process.pid, signal.SIGKILL)
        output, _ = process.communicate()
        return None, output


# Proof engines that a row may name, so that only the one that finishes runs
ENGINES = {"pdr": "abc pdr", "induction": "smtbmc bitwuzla"}


def prove_task(task, work, timeout):
    """Run a SymbiYosys task on the original design, for a row whose miter is
    too large to prove and whose equivalence follows from the task's
    properties, as doc/mutants.rst explains for that row."""
    status, output = run_proof(["sby", "-f", "-d", work, task], timeout)
    if status is None:
        return False, f"proof undecided at the {timeout} s limit, see {work}"
    if status == 0 and "DONE (PASS" in output:
        return True, f"proved equivalent by the properties of {task}"
    return False, f"{task} did not pass, see {work}"


def prove(row, work, timeout, options, **settings):
    tasks = [item[1:] for item in options if item.startswith("@")]
    invariants = [item[1:] for item in options if item.startswith("+")]
    names = [item for item in options if not item.startswith(("@", "+", "%"))]
    engines = [ENGINES[item[1:]] for item in options if item.startswith("%")]
    if engines:
        settings.setdefault("engines", engines)
    try:
        if tasks:
            proved, note = prove_task(tasks[0], work, timeout)
        else:
            proved, note = prove_row(row, [item for item in names if "=" in item],
                                     [item for item in names if "=" not in item], work, timeout,
                                     invariants, **settings)
    except ProofError as error:
        proved, note = False, str(error)
    log(f"[mutants] {row['id']}: {note}")
    return proved


def main():
    parser = argparse.ArgumentParser(description="Draw and run the mutant table")
    commands = parser.add_subparsers(dest="command", required=True)
    commands.add_parser("candidates").add_argument("unit")
    commands.add_parser("draw").add_argument("units", nargs="+")
    commands.add_parser("targets").add_argument("units", nargs="+")
    commands.add_parser("redraw").add_argument("unit")
    commands.add_parser("check").add_argument("--prune", action="store_true")
    miter = commands.add_parser("miter")
    miter.add_argument("row")
    miter.add_argument("--options", default="")
    miter.add_argument("--depth", type=int, default=4)
    miter.add_argument("--engine", action="append")
    miter.add_argument("--build", default="build/mutants")
    miter.add_argument("--timeout", type=int, default=3600)
    running = commands.add_parser("run")
    running.add_argument("--units", required=True)
    running.add_argument("--rows", default="")
    running.add_argument("--cache", default="")
    running.add_argument("--build", default="build/mutants")
    running.add_argument("--jobs", type=int, default=2)
    running.add_argument("--timeout", type=int, default=900)
    running.add_argument("--make", default="make")
    running.add_argument("--equivalent", default="")
    running.add_argument("--waived", default="")
    running.add_argument("variables", nargs="*")
    arguments = parser.parse_args()
    if arguments.command == "candidates":
        for path, number, kind, line, faults, test in candidates(arguments.unit):
            log(f"{path}:{number} {kind} {' '.join(faults)} {test}\n    {line}")
        return 0
    if arguments.command == "draw":
        draw(arguments.units)
        return 0
    if arguments.command == "redraw":
        redraw(arguments.unit)
        return 0
    if arguments.command == "check":
        return 0 if check(arguments.prune) else 1
    if arguments.command == "miter":
        # One row's miter alone, for proofs too long for a run
        _, rows = read_table()
        row = next(row for row in rows if row["id"] == arguments.row)
        started = time.time()
        proved = prove(row, os.path.join(os.path.abspath(arguments.build), row["id"], "miter"), arguments.timeout,
                       [item for item in arguments.options.split(",") if item], depth=arguments.depth,
                       engines=arguments.engine or ("abc pdr", "smtbmc bitwuzla"))
        log(f"[mutants] {row['id']} miter {'PASS' if proved else 'FAIL'} in {time.time() - started:.0f} s")
        return 0 if proved else 1
    if arguments.command == "targets":
        # One make target per row, started after the unit test that holds its test
        _, rows = read_table()
        print(" ".join(f"mutant-{row['id']}@{re.match(r'test-unit_[a-z]+', row['test']).group(0)}"
                       for row in rows if row["unit"] in arguments.units))
        return 0
    equivalent = {}
    for entry in arguments.equivalent.split():
        row_id, _, qualified = entry.partition(":")
        equivalent[row_id] = [item for item in qualified.split(",") if item]
    waived = set(arguments.waived.split())
    if len(waived) > 2:
        log("[mutants] FAIL more than two waived rows")
        log("0 passed, 1 failed")
        return 1
    return 0 if run(arguments.units.split(), arguments.rows.split(), arguments.build, arguments.jobs,
                    arguments.timeout, arguments.make, arguments.variables, equivalent, waived,
                    os.path.abspath(arguments.cache) if arguments.cache else "") else 1


if __name__ == "__main__":
    sys.exit(main())
