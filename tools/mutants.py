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

# Rows per unit as (control, data), 30 in all and 15 of each class
SHARES = {
    "reg": (2, 2),
    "ing": (1, 1),
    "cbm": (1, 1),
    "bfd": (1, 2),
    "sfb": (1, 1),
    "lsd": (2, 1),
    "cnu": (1, 2),
    "rrs": (2, 1),
    "rlt": (1, 1),
    "out": (1, 1),
    "enc": (1, 1),
    "common": (1, 1),
}

# Operators in their fixed order
OPERATORS = [
    "invert_condition",
    "swap_and_or",
    "eq_ne",
    "relational",
    "increment",
    "constant_flip",
    "reset_value_flip",
    "drop_or_term",
    "swap_mux_arms",
    "invert_value",
]

# Names of control state: handshakes, counters, pointers, owners and states
CONTROL_WORDS = {
    "state", "fsm", "count", "cnt", "ptr", "head", "tail", "beat", "iter",
    "index", "idx", "busy", "valid", "ready", "done", "owner", "fill",
    "pending", "credit", "phase", "grant", "req", "ack", "take", "free",
    "start", "stop", "en", "enable", "open", "hold", "cycle", "timer", "wait",
    "mode", "sel", "slot", "step", "outq", "halt", "drain", "inflight", "left",
    "remain", "retry",
}

# Common unit: the sub-test of unit_common that exercises each file
COMMON_TESTS = {
    "tkn_fifo.v": "fifo",
    "tkn_rot.v": "rot",
    "tkn_scr_lfsr.v": "lfsr",
    "tkn_crc32.v": "crc",
    "tkn_ram_1p.v": "ram",
    "tkn_ram_1r1w.v": "ram",
    "tkn_ram_1p_macro.v": "ram_synth",
    "tkn_ram_2p_macro.v": "ram_synth",
    "tkn_rst_sync.v": "rst_sync",
}

KEYWORDS = {
    "assign", "always", "begin", "end", "if", "else", "case", "casez",
    "casex", "endcase", "default", "for", "while", "wire", "reg", "integer",
    "localparam", "parameter", "genvar", "generate", "endgenerate", "input",
    "output", "inout", "function", "endfunction", "task", "endtask",
    "module", "endmodule", "initial", "posedge", "negedge", "or", "signed",
}


def log(message):
    print(message, flush=True)


def fail(message):
    print(f"mutants: {message}", file=sys.stderr, flush=True)
    sys.exit(1)


# Tokens


TOKEN_RE = re.compile(
    r"""
    (?P<space>\s+)
  | (?P<number>(?:\d[\d_]*)?\s*'[sS]?[bBoOdDhH]\s*[0-9a-fA-FxXzZ_?]+|\d[\d_]*(?:\.\d+)?)
  | (?P<name>[A-Za-z_$`][\w$]*)
  | (?P<op><<<|>>>|===|!==|==|!=|<=|>=|&&|\|\||<<|>>|\+:|-:|~&|~\||~\^|\^~|\*\*|[-+*/%<>!~&|^?:;,.=(){}\[\]@#])
    """,
    re.VERBOSE,
)


class Token:
    def __init__(self, kind, text, start, end):
        self.kind = kind
        self.text = text
        self.start = start
        self.end = end

    def __repr__(self):
        return f"{self.kind}:{self.text}"


def tokenize(text):
    tokens = []
    position = 0
    while position < len(text):
        match = TOKEN_RE.match(text, position)
        if not match:
            return None
        kind = match.lastgroup
        if kind != "space":
            tokens.append(Token(kind, match.group(), match.start(), match.end()))
        position = match.end()
    return tokens


OPEN = {"(": ")", "[": "]", "{": "}"}
CLOSE = {")", "]", "}"}


def depths(tokens):
    """Bracket depth before each token, or None when unbalanced."""
    result = []
    stack = []
    for token in tokens:
        if token.text in CLOSE:
            if not stack or OPEN[stack[-1]] != token.text:
                return None
            stack.pop()
            result.append(len(stack))
            continue
        result.append(len(stack))
        if token.text in OPEN:
            stack.append(token.text)
    if stack:
        return None
    return result


def match_close(tokens, index):
    """Index of the bracket closing the one at index."""
    level = 0
    for position in range(index, len(tokens)):
        text = tokens[position].text
        if text in OPEN:
            level += 1
        elif text in CLOSE:
            level -= 1
            if level == 0:
                return position
    return None


def is_operand_end(token):
    return token.kind in ("name", "number") or token.text in CLOSE


LITERAL_RE = re.compile(r"^(\d*)\s*'([sS]?)([bBdDhHoO])\s*([0-9a-fA-F_]+)$")


def literal_value(text):
    match = LITERAL_RE.match(text)
    if not match:
        return None
    digits = match.group(4).replace("_", "")
    base = {"b": 2, "o": 8, "d": 10, "h": 16}[match.group(3).lower()]
    try:
        return int(digits, base)
    except ValueError:
        return None


def flip_literal(text):
    """Turn a sized literal of value 0 into 1 and of value 1 into 0."""
    match = LITERAL_RE.match(text)
    value = literal_value(text)
    if value not in (0, 1):
        return None
    width, signed, base, digits = match.groups()
    new_digits = "1" if value == 0 else "0"
    if base.lower() == "b" and len(digits.replace("_", "")) > 1:
        new_digits = digits.replace("_", "")[:-1] + new_digits
    return f"{width}'{signed}{base}{new_digits}"


def is_one(token):
    if token.kind != "number":
        return False
    if token.text.isdigit():
        return int(token.text) == 1
    return literal_value(token.text) == 1


# Source scanning


class Line:
    def __init__(self, path, number, text):
        self.path = path
        self.number = number
        self.text = text
        self.code = ""
        self.procedural = False
        self.reset = False
        self.condition = None
        self.excluded = False


def strip_comments(lines):
    """Code of every line with comments removed."""
    in_block = False
    for line in lines:
        text = line.text
        code = ""
        position = 0
        while position < len(text):
            if in_block:
                close = text.find("*/", position)
                if close < 0:
                    position = len(text)
                else:
                    in_block = False
                    position = close + 2
                continue
            slash = text.find("/", position)
            if slash < 0 or slash + 1 >= len(text):
                code += text[position:]
                break
            if text[slash + 1] == "/":
                code += text[position:slash]
                break
            if text[slash + 1] == "*":
                code += text[position:slash]
                in_block = True
                position = slash + 2
                continue
            code += text[position:slash + 1]
            position = slash + 1
        line.code = code.rstrip()


def scan_file(path):
    with open(path, encoding="utf-8") as handle:
        texts = handle.read().split("\n")
    if texts and texts[-1] == "":
        texts.pop()
    lines = [Line(path, number + 1, text) for number, text in enumerate(texts)]
    strip_comments(lines)

    # Constant functions feed parameters, and so do the functions they call,
    # so their bodies are not logic
    bodies = {}
    returns_integer = set()
    current = None
    for line in lines:
        match = re.match(r"\s*function\s+(?:automatic\s+)?(integer\s+|\[[^\]]*\]\s*)?(\w+)", line.code)
        if match:
            current = match.group(2)
            bodies[current] = ""
            if match.group(1) and "integer" in match.group(1):
                returns_integer.add(current)
        elif re.match(r"\s*endfunction\b", line.code):
            current = None
        elif current:
            bodies[current] += " " + line.code
    parameter_text = " ".join(l.code for l in lines if re.search(r"\b(localparam|parameter)\b", l.code))

    def calls(text, name):
        return re.search(r"\b" + re.escape(name) + r"\s*\(", text) is not None

    constant_functions = {name for name in bodies if name in returns_integer or calls(parameter_text, name)}
    grown = True
    while grown:
        grown = False
        for name in bodies:
            if name not in constant_functions and any(calls(bodies[caller], name) for caller in constant_functions):
                constant_functions.add(name)
                grown = True

    conditions = []
    procedural = False
    proc_kind = None
    depth = 0
    begin_tags = []
    function_excluded = False
    for line in lines:
        code = line.code.strip()

        # Conditional compilation
        directive = re.match(r"`(ifdef|ifndef|else|elsif|endif)\b\s*(\w*)", code)
        if directive:
            word, macro = directive.groups()
            if word in ("ifdef", "ifndef"):
                conditions.append(macro if word == "ifdef" else "!" + macro)
            elif word == "else" and conditions:
                last = conditions.pop()
                conditions.append(last[1:] if last.startswith("!") else "!" + last)
            elif word == "elsif" and conditions:
                conditions.pop()
                conditions.append(macro)
            elif word == "endif" and conditions:
                conditions.pop()
            line.excluded = True
            continue
        line.condition = conditions[-1] if len(conditions) == 1 else (None if not conditions else "nested")

        # Procedural regions
        if not procedural:
            function = re.match(r"function\s+(?:automatic\s+)?(?:integer\s+|\[[^\]]*\]\s*)?(\w+)", code)
            if re.match(r"always\b", code):
                procedural = True
                proc_kind = "always"
                depth = 0
                begin_tags = []
            elif function:
                procedural = True
                proc_kind = "function"
                function_excluded = function.group(1) in constant_functions
                line.excluded = True
                continue
            elif re.match(r"(initial|task)\b", code):
                procedural = True
                proc_kind = "initial"
                depth = 0
                begin_tags = []
        if not procedural:
            continue

        if proc_kind == "function":
            if re.match(r"endfunction\b", code):
                procedural = False
                line.excluded = True
                continue
            line.procedural = True
            line.excluded = function_excluded
            continue

        line.procedural = True
        line.excluded = proc_kind == "initial"
        line.reset = "reset" in (begin_tags[:-1] if code.startswith("end") else begin_tags)
        is_reset_if = re.search(r"\bif\s*\(\s*[!~]\s*rst_n\w*\s*\)", code) is not None
        for word in re.findall(r"\b(begin|end)\b", code):
            if word == "begin":
                begin_tags.append("reset" if is_reset_if else None)
                depth += 1
            else:
                if begin_tags:
                    begin_tags.pop()
                depth -= 1
        if is_reset_if:
            line.excluded = True
        if depth <= 0 and (re.search(r"\bend\b", code) or (code.endswith(";") and "begin" not in code)):
            if not re.match(r"always\b", code) or code.endswith(";"):
                procedural = False
    return lines


# Declarations


def declared_widths(paths):
    """Map each declared name to (one_bit, is_memory)."""
    names = {}
    declaration = re.compile(
        r"^\s*(?:(?:input|output|inout)\s+)?(wire|reg|logic)?\s*(signed\s+)?(\[[^\]]*\])?\s*"
        r"([A-Za-z_]\w*)\s*(\[[^\]]*\])?\s*(?:[,;=)]|$)"
    )
    for path in paths:
        with open(path, encoding="utf-8") as handle:
            for text in handle:
                code = text.split("//")[0]
                stripped = code.strip()
                if not re.match(r"(input|output|inout|wire|reg|logic)\b", stripped):
                    continue
                match = declaration.match(code)
                if not match:
                    continue
                _, _, packed, name, unpacked = match.groups()
                names[name] = (packed is None, unpacked is not None)
    return names


def sized_constants(paths):
    """Names of localparams declared with a range."""
    names = set()
    for path in paths:
        with open(path, encoding="utf-8") as handle:
            for text in handle:
                match = re.match(r"\s*localparam\s+\[[^\]]*\]\s*(\w+)\s*=", text)
                if match:
                    names.add(match.group(1))
    return names


# Statements


class Statement:
    """A candidate line: an assignment or an if condition on one line."""

    def __init__(self, line, tokens, kind, span, lhs_tokens=None):
        self.line = line
        self.tokens = tokens
        self.kind = kind
        self.span = span
        self.lhs_tokens = lhs_tokens or []
        self.one_bit = False
        self.lhs_base = ""
        self.control = False


def parse_statement(line):
    code = line.code
    if not code.strip() or line.excluded:
        return None
    tokens = tokenize(code)
    if not tokens or depths(tokens) is None:
        return None

    # Conditions of if and else-if lines
    position = 0
    while position < len(tokens) and tokens[position].text in ("end", "else"):
        position += 1
    if position < len(tokens) and tokens[position].text == "if" and line.procedural:
        if position + 1 >= len(tokens) or tokens[position + 1].text != "(":
            return None
        close = match_close(tokens, position + 1)
        rest = [token.text for token in tokens[close + 1:]]
        if rest not in ([], ["begin"]) and not (len(rest) == 3 and rest[0] == "begin" and rest[1] == ":"):
            return None
        return Statement(line, tokens, "condition", (position + 2, close))

    # Assignments, with an optional case label in front
    start = 0
    if not line.procedural:
        if tokens[0].text != "assign":
            return None
        start = 1
    else:
        colon = None
        level = 0
        for index, token in enumerate(tokens):
            if token.text in OPEN:
                level += 1
            elif token.text in CLOSE:
                level -= 1
            elif token.text == ":" and level == 0:
                colon = index
                break
            elif token.text in ("=", "<=", "?"):
                break
        if colon is not None:
            start = colon + 1
    if start >= len(tokens) or tokens[-1].text != ";":
        return None
    first = tokens[start]
    if first.kind != "name" or first.text in KEYWORDS:
        if first.text != "{":
            return None
    end = start
    if first.text == "{":
        end = match_close(tokens, start) + 1
    else:
        end = start + 1
        while end < len(tokens) and tokens[end].text in ("[", "."):
            if tokens[end].text == "[":
                end = match_close(tokens, end) + 1
            else:
                end += 2
    if end >= len(tokens) or tokens[end].text not in ("=", "<="):
        return None
    if line.procedural is False and tokens[end].text != "=":
        return None
    if end + 1 >= len(tokens) - 1:
        return None
    statement = Statement(line, tokens, "assignment", (end + 1, len(tokens) - 1), tokens[start:end])
    return statement


def classify(statement, widths):
    if statement.kind == "condition":
        statement.control = True
        return
    lhs = statement.lhs_tokens
    base = lhs[0].text if lhs[0].kind == "name" else ""
    statement.lhs_base = base
    one_bit = False
    if base in widths:
        scalar, memory = widths[base]
        selects = [token for token in lhs[1:]]
        if not selects:
            one_bit = scalar
        elif lhs[1].text == "[" and match_close(lhs, 1) == len(lhs) - 1:
            inner = [token.text for token in lhs[2:-1]]
            if not any(text in (":", "+:", "-:") for text in inner) and not memory:
                one_bit = True
    statement.one_bit = one_bit
    scalar = base in widths and widths[base][0]
    words = set(re.sub(r"_(q|d|s\d|next|r)$", "", base).split("_"))
    first, last = statement.span
    rhs = [token.text for token in statement.tokens[first:last]]
    counter = base in rhs and ("+" in rhs or "-" in rhs)
    statement.control = scalar or counter or bool(words & CONTROL_WORDS)


# Operators. Each returns the new line text or None where it does not apply.


def splice(text, edits):
    for start, end, new in sorted(edits, reverse=True):
        text = text[:start] + new + text[end:]
    return text


def span_text(statement, first, last):
    tokens = statement.tokens
    return statement.line.code[tokens[first].start:tokens[last - 1].end]


def replace_span(statement, first, last, new):
    tokens = statement.tokens
    return splice(statement.line.text, [(tokens[first].start, tokens[last - 1].end, new)])


def width_context(statement):
    """Indices of the span's tokens inside selects or replication counts."""
    first, last = statement.span
    tokens = statement.tokens
    inside = set()
    for index in range(first, last):
        text = tokens[index].text
        if text == "[":
            inside.update(range(index, match_close(tokens, index) + 1))
        elif text == "{":
            position = index + 1
            while position < last and tokens[position].text not in ("{", ",", "}"):
                if tokens[position].text in ("(", "["):
                    position = match_close(tokens, position)
                position += 1
            if position < last and tokens[position].text == "{" and position > index + 1:
                inside.update(range(index + 1, position))
    return inside


def top_level(statement):
    """Indices of the span's tokens at bracket depth zero within the span."""
    first, last = statement.span
    result = []
    level = 0
    for index in range(first, last):
        text = statement.tokens[index].text
        if text in CLOSE:
            level -= 1
        if level == 0:
            result.append(index)
        if text in OPEN:
            level += 1
    return result


def is_literal_span(statement):
    first, last = statement.span
    return all(token.kind == "number" or token.text in ("{", "}", ",") or token.kind == "name" and token.text.isupper()
               for token in statement.tokens[first:last])


def is_primary(statement, first, last):
    """Whether tokens first to last form one name, select, call or group."""
    tokens = statement.tokens
    if tokens[first].text in ("(", "{"):
        return match_close(tokens, first) == last - 1
    if tokens[first].kind != "name":
        return False
    end = first + 1
    while end < last and tokens[end].text in ("[", "("):
        end = match_close(tokens, end) + 1
    return end == last


def negate(statement, first, last, operator):
    text = span_text(statement, first, last)
    if is_primary(statement, first, last):
        return replace_span(statement, first, last, operator + text)
    return replace_span(statement, first, last, operator + "(" + text + ")")


def op_invert_condition(statement, context):
    first, last = statement.span
    tokens = statement.tokens
    if statement.kind == "assignment":
        if not statement.one_bit or statement.line.reset or is_literal_span(statement):
            return None
    if tokens[first].text == "!" and first + 1 < last:
        inner = tokens[first + 1]
        end = first + 2
        if inner.kind == "name":
            while end < last and tokens[end].text == "[":
                end = match_close(tokens, end) + 1
        elif inner.text == "(":
            end = match_close(tokens, first + 1) + 1
        else:
            end = None
        if end == last:
            return replace_span(statement, first, last, span_text(statement, first + 1, last))
    return negate(statement, first, last, "!")


def op_swap_and_or(statement, context):
    first, last = statement.span
    tokens = statement.tokens
    for index in range(first, last):
        if tokens[index].text in ("&&", "||"):
            new = "||" if tokens[index].text == "&&" else "&&"
            return splice(statement.line.text, [(tokens[index].start, tokens[index].end, new)])
    for index in range(first + 1, last):
        if tokens[index].text in ("&", "|") and is_operand_end(tokens[index - 1]):
            new = "|" if tokens[index].text == "&" else "&"
            return splice(statement.line.text, [(tokens[index].start, tokens[index].end, new)])
    return None


def op_eq_ne(statement, context):
    first, last = statement.span
    tokens = statement.tokens
    skip = width_context(statement)
    for index in range(first, last):
        if index in skip:
            continue
        if tokens[index].text in ("==", "!="):
            new = "!=" if tokens[index].text == "==" else "=="
            return splice(statement.line.text, [(tokens[index].start, tokens[index].end, new)])
    return None


def op_relational(statement, context):
    first, last = statement.span
    tokens = statement.tokens
    swap = {"<": "<=", "<=": "<", ">": ">=", ">=": ">"}
    skip = width_context(statement)
    for index in range(first + 1, last):
        if index in skip:
            continue
        if tokens[index].text in swap and is_operand_end(tokens[index - 1]):
            return splice(statement.line.text, [(tokens[index].start, tokens[index].end, swap[tokens[index].text])])
    return None


def op_increment(statement, context):
    first, last = statement.span
    tokens = statement.tokens
    skip = width_context(statement)
    for index in range(first + 1, last - 1):
        if index in skip:
            continue
        if tokens[index].text in ("+", "-") and is_operand_end(tokens[index - 1]) and is_one(tokens[index + 1]):
            if index + 2 < last and tokens[index + 2].text in ("[", "{", "("):
                continue
            new = "-" if tokens[index].text == "+" else "+"
            return splice(statement.line.text, [(tokens[index].start, tokens[index].end, new)])
    return None


def flippable_literal(statement):
    """First sized 0 or 1 literal outside selects and replication counts."""
    first, last = statement.span
    tokens = statement.tokens
    skip = width_context(statement)
    for index in range(first, last):
        token = tokens[index]
        if index in skip:
            continue
        if token.kind == "number" and "'" in token.text:
            if index + 1 < last and tokens[index + 1].text == "{":
                continue
            if flip_literal(token.text) is not None:
                return index
    return None


def op_constant_flip(statement, context):
    if statement.line.reset:
        return None
    index = flippable_literal(statement)
    if index is None:
        return None
    token = statement.tokens[index]
    return splice(statement.line.text, [(token.start, token.end, flip_literal(token.text))])


def op_reset_value_flip(statement, context):
    if not statement.line.reset or statement.kind != "assignment":
        return None
    first, last = statement.span
    index = flippable_literal(statement)
    if index is not None:
        token = statement.tokens[index]
        return splice(statement.line.text, [(token.start, token.end, flip_literal(token.text))])
    if last - first == 1 and statement.tokens[first].text in context["sized_constants"]:
        name = statement.tokens[first].text
        return replace_span(statement, first, last, "~" + name)
    return None


def op_drop_or_term(statement, context):
    first, last = statement.span
    tokens = statement.tokens
    level_zero = top_level(statement)
    texts = [tokens[index].text for index in level_zero]
    if "?" in texts:
        return None
    ors = [index for index in level_zero if tokens[index].text == "||"]
    if not ors:
        if "&&" in texts or "||" in texts:
            return None
        if statement.kind == "assignment" and not statement.one_bit:
            return None
        ors = [index for index in level_zero
               if tokens[index].text == "|" and index > first and is_operand_end(tokens[index - 1])]
    if not ors:
        return None
    cut = ors[-1]
    return splice(statement.line.text, [(tokens[cut - 1].end, tokens[last - 1].end, "")])


def op_swap_mux_arms(statement, context):
    if statement.kind != "assignment":
        return None
    first, last = statement.span
    tokens = statement.tokens
    level_zero = top_level(statement)
    question = next((index for index in level_zero if tokens[index].text == "?"), None)
    if question is None:
        return None
    nesting = 0
    colon = None
    for index in level_zero:
        if index <= question:
            continue
        if tokens[index].text == "?":
            nesting += 1
        elif tokens[index].text == ":":
            if nesting == 0:
                colon = index
                break
            nesting -= 1
    if colon is None or colon + 1 >= last:
        return None
    true_arm = span_text(statement, question + 1, colon)
    false_arm = span_text(statement, colon + 1, last)
    if "?" in false_arm or true_arm.strip() == false_arm.strip():
        return None
    return splice(statement.line.text, [
        (tokens[question + 1].start, tokens[colon - 1].end, false_arm),
        (tokens[colon + 1].start, tokens[last - 1].end, true_arm),
    ])


def op_invert_value(statement, context):
    if statement.kind != "assignment" or statement.one_bit or statement.line.reset:
        return None
    first, last = statement.span
    if is_literal_span(statement):
        return None
    return negate(statement, first, last, "~")


OPERATOR_FUNCTIONS = {
    "invert_condition": op_invert_condition,
    "swap_and_or": op_swap_and_or,
    "eq_ne": op_eq_ne,
    "relational": op_relational,
    "increment": op_increment,
    "constant_flip": op_constant_flip,
    "reset_value_flip": op_reset_value_flip,
    "drop_or_term": op_drop_or_term,
    "swap_mux_arms": op_swap_mux_arms,
    "invert_value": op_invert_value,
}


# Units


def unit_files(unit):
    if unit == "common":
        list_file = "rtl/common.f"
    else:
        list_file = f"rtl/{unit}/{unit}.f"
    if not os.path.exists(list_file):
        fail(f"unit {unit} has no file list {list_file}")
    with open(list_file, encoding="utf-8") as handle:
        files = [entry.strip() for entry in handle if entry.strip() and not entry.startswith(("+", "-", "//"))]
    return sorted(files)


def unit_test(unit, line):
    if unit == "common":
        name = os.path.basename(line.path)
        test = COMMON_TESTS.get(name)
        if test is None:
            return None
        if test == "ram" and line.condition == "TKN_SYNTH":
            test = "ram_synth"
        return f"test-unit_common-{test}"
    if line.condition is not None and line.condition != "!TKN_SYNTH":
        return None
    return f"test-unit_{unit}"


def candidates(unit):
    files = unit_files(unit)
    context = {
        "sized_constants": sized_constants(files + ["rtl/include/tkn_defs.vh"]),
    }
    widths = declared_widths(files)
    result = []
    for path in files:
        for line in scan_file(path):
            if line.condition not in (None, "TKN_SYNTH", "!TKN_SYNTH"):
                continue
            statement = parse_statement(line)
            if statement is None:
                continue
            classify(statement, widths)
            if statement.lhs_base.endswith("_unused"):
                continue
            mutants = {}
            for name in OPERATORS:
                new = OPERATOR_FUNCTIONS[name](statement, context)
                if new is not None and new != line.text and "\n" not in new:
                    mutants[name] = new
            test = unit_test(unit, line)
            if mutants and test:
                result.append((statement, mutants, test))
    return result


# Random draws with GNU shuf


def random_source(label):
    """Deterministic bytes for shuf, made from the committed seed and a label."""
    with open(SEED, encoding="utf-8") as handle:
        seed = handle.read().strip()
    if not seed:
        fail(f"{SEED} is empty")
    handle = tempfile.NamedTemporaryFile(prefix="mutants_", delete=False)
    for block in range(2048):
        handle.write(hashlib.sha256(f"{seed}:{label}:{block}".encode()).digest())
    handle.close()
    return handle.name


def shuf_pick(items, count, label):
    if count <= 0:
        return []
    if len(items) < count:
        fail(f"{label}: {len(items)} candidates for {count} rows")
    source = random_source(label)
    try:
        result = subprocess.run(
            ["shuf", "-n", str(count), f"--random-source={source}"],
            input="\n".join(items) + "\n",
            capture_output=True,
            text=True,
            check=True,
        )
    finally:
        os.unlink(source)
    return result.stdout.split("\n")[:count]


# Table


HEADER = """\
# Mutant table. Every row is a deliberate test bug: a one-line fault that is
# applied only to a copy of the RTL under the build folder, never to the
# design itself. Rows are drawn by tools/mutants.py and run by make mutants.
# A row leaves the table only when it does not build or its line is gone.
"""


def read_table():
    rows = []
    if not os.path.exists(TABLE):
        return rows
    with open(TABLE, encoding="utf-8") as handle:
        for number, text in enumerate(handle, 1):
            text = text.rstrip("\n")
            if not text or text.startswith("#"):
                continue
            fields = text.split("\t")
            if fields == COLUMNS:
                continue
            if len(fields) != len(COLUMNS):
                fail(f"{TABLE}:{number}: {len(fields)} fields, expected {len(COLUMNS)}")
            rows.append(dict(zip(COLUMNS, fields)))
    return rows


def write_table(rows):
    os.makedirs(os.path.dirname(TABLE), exist_ok=True)
    with open(TABLE, "w", encoding="utf-8") as handle:
        handle.write(HEADER)
        handle.write("\t".join(COLUMNS) + "\n")
        for row in rows:
            handle.write("\t".join(str(row[column]) for column in COLUMNS) + "\n")


def draw(units):
    rows = read_table()
    drawn = {row["unit"] for row in rows}
    next_id = max((int(row["id"][1:]) for row in rows), default=0) + 1
    for unit in units:
        if unit not in SHARES:
            fail(f"unknown unit {unit}")
        if unit in drawn:
            fail(f"unit {unit} is already drawn, and a unit is drawn only once")
        pool = candidates(unit)
        log(f"[mutants] draw {unit}: {len(pool)} candidate lines")
        for class_name, count in zip(("control", "data"), SHARES[unit]):
            entries = {f"{s.line.path}:{s.line.number}": (s, m, t) for s, m, t in pool
                       if s.control == (class_name == "control")}
            keys = sorted(entries, key=lambda key: (key.split(":")[0], int(key.split(":")[1])))
            for key in shuf_pick(keys, count, f"{unit}:{class_name}"):
                statement, mutants, test = entries[key]
                names = [name for name in OPERATORS if name in mutants]
                operator = shuf_pick(names, 1, f"{unit}:{key}:operator")[0]
                row = {
                    "id": f"M{next_id:02d}",
                    "unit": unit,
                    "file": statement.line.path,
                    "line": statement.line.number,
                    "class": class_name,
                    "operator": operator,
                    "old": statement.line.text.strip(),
                    "new": mutants[operator].strip(),
                    "test": test,
                }
                if "\t" in row["old"] or "\t" in row["new"]:
                    fail(f"{key}: a tab in the line cannot go into the table")
                log(f"[mutants] {row['id']} {key} {class_name} {operator}")
                rows.append(row)
                next_id += 1
    write_table(rows)
    log(f"[mutants] {len(rows)} rows in {TABLE}")


# Applying and running


def locate(row, root="."):
    """Line index of the row's old text, and a note when it moved."""
    path = os.path.join(root, row["file"])
    if not os.path.exists(path):
        return None, None, "its file is gone"
    with open(path, encoding="utf-8") as handle:
        texts = handle.read().split("\n")
    index = int(row["line"]) - 1
    if 0 <= index < len(texts) and texts[index].strip() == row["old"]:
        return texts, index, ""
    matches = [number for number, text in enumerate(texts) if text.strip() == row["old"]]
    if len(matches) == 1:
        return texts, matches[0], f"line moved to {matches[0] + 1}"
    return None, None, "its line is gone"


def apply_row(row, root):
    texts, index, note = locate(row, root)
    if texts is None:
        return False, note
    indent = texts[index][:len(texts[index]) - len(texts[index].lstrip())]
    texts[index] = indent + row["new"]
    with open(os.path.join(root, row["file"]), "w", encoding="utf-8") as handle:
        handle.write("\n".join(texts))
    return True, note


def check(units):
    rows = [row for row in read_table() if not units or row["unit"] in units]
    failed = 0
    for row in rows:
        texts, index, note = locate(row)
        if texts is None:
            log(f"[mutants] {row['id']} FAIL {row['file']}:{row['line']} {note}")
            failed += 1
        elif note:
            log(f"[mutants] {row['id']} ok, {note}")
        else:
            log(f"[mutants] {row['id']} ok")
    log(f"{len(rows) - failed} passed, {failed} failed")
    return failed == 0


COPY_ITEMS = ["Makefile", "rtl", "dv", "sw", "tools/run_tests.sh"]


def copy_tree(destination):
    if os.path.exists(destination):
        shutil.rmtree(destination)
    os.makedirs(destination)
    for item in COPY_ITEMS:
        if not os.path.exists(item):
            continue
        target = os.path.join(destination, item)
        if os.path.isdir(item):
            shutil.copytree(item, target)
        else:
            os.makedirs(os.path.dirname(target) or destination, exist_ok=True)
            shutil.copy2(item, target)


def built_simulator(root):
    """Whether the test's build produced an executable."""
    build = os.path.join(root, "build")
    for folder, _, files in os.walk(build):
        for name in files:
            path = os.path.join(folder, name)
            if os.access(path, os.X_OK) and not name.endswith((".o", ".a", ".so", ".sh", ".py", ".pl")):
                return True
    return False


FAILURE_RE = re.compile(r"(%Error|%Fatal|FAIL|[Ff]ailed|[Mm]ismatch|[Ww]atchdog|[Tt]ime-?out|Assertion)")


def run_row(row, build, timeout, make, variables, equivalent):
    root = os.path.join(build, row["id"])
    copy_tree(root)
    applied, note = apply_row(row, root)
    if not applied:
        return "not run", f"{note}, so the row must leave the table", 0
    log_path = os.path.join(root, "mutant.log")
    start = time.time()
    with open(log_path, "w", encoding="utf-8") as output:
        environment = {name: value for name, value in os.environ.items()
                       if name not in ("MAKEFLAGS", "MFLAGS", "MAKELEVEL", "MAKEOVERRIDES")}
        process = subprocess.Popen(
            [make, "-C", root, "--no-print-directory", "BUILD=build", "JOBS=1"] + variables + [row["test"]],
            stdout=output,
            env=environment,
            stderr=subprocess.STDOUT,
            start_new_session=True,
        )
        try:
            status = process.wait(timeout=timeout)
        except subprocess.TimeoutExpired:
            os.killpg(process.pid, signal.SIGKILL)
            process.wait()
            return "not run", f"wall-clock limit of {timeout} s reached", time.time() - start
    elapsed = time.time() - start
    with open(log_path, encoding="utf-8", errors="replace") as handle:
        text = handle.read()
    moved = f" ({note})" if note else ""
    if status == 0 and row["id"] in equivalent:
        try:
            options = equivalent[row["id"]]
            proved, proof_note = prove_row(row, [item for item in options if "=" in item],
                                           [item for item in options if "=" not in item],
                                           os.path.join(root, "prove"), timeout)
        except ProofError as error:
            proved, proof_note = False, str(error)
        elapsed = time.time() - start
        if proved:
            return "equivalent", f"{row['test']} passed, {proof_note}{moved}", elapsed
        return "survived", f"{row['test']} passed, {proof_note}{moved}", elapsed
    if status == 0:
        return "survived", f"{row['test']} passed{moved}", elapsed
    if not built_simulator(root):
        return "not run", f"build error, see {log_path}", elapsed
    if re.search(r"Segmentation fault|core dumped|Killed", text):
        return "not run", f"simulator crashed, see {log_path}", elapsed
    reason = next((line.strip() for line in text.split("\n") if FAILURE_RE.search(line)
                   and not line.startswith(("verilator", "make"))), "test failed")
    return "killed", reason[:120] + moved, elapsed


def run(units, build, jobs, timeout, make, variables, equivalent, waived=()):
    rows = [row for row in read_table() if row["unit"] in units]
    skipped = [row for row in read_table() if row["unit"] not in units]
    for row in skipped:
        log(f"[mutants] {row['id']} skipped, unit {row['unit']} is not in MUTANT_UNITS")
    if not rows:
        log("[mutants] FAIL no rows to run")
        log("0 passed, 1 failed")
        return False
    os.makedirs(build, exist_ok=True)
    build = os.path.abspath(build)
    start = time.time()
    lock = threading.Lock()
    results = {}

    def task(row):
        with lock:
            log(f"[mutants] {row['id']} RUN  {row['file']}:{row['line']} {row['operator']} -> {row['test']}")
        outcome, reason, elapsed = run_row(row, build, timeout, make, variables, equivalent)
        with lock:
            log(f"[mutants] {row['id']} {outcome.upper()} ({elapsed:.0f} s) {reason}")
        results[row["id"]] = (outcome, reason)

    with concurrent.futures.ThreadPoolExecutor(max_workers=jobs) as pool:
        list(pool.map(task, rows))

    killed = [row for row in rows if results[row["id"]][0] == "killed"]
    proved = [row for row in rows if results[row["id"]][0] == "equivalent"]
    survived = [row for row in rows if results[row["id"]][0] == "survived"
                and row["id"] not in waived]
    excused = [row for row in rows if results[row["id"]][0] == "survived" and row["id"] in waived]
    not_run = [row for row in rows if results[row["id"]][0] == "not run"]
    log(f"[mutants] {len(killed)} killed, {len(proved)} proved equivalent, {len(survived)} survived, "
        f"{len(excused)} waived, {len(not_run)} not run of {len(rows)} rows in "
        f"{time.time() - start:.0f} s")
    for row in survived:
        log(f"[mutants] survivor {row['id']} {row['file']}:{row['line']}: {row['new']}")
    for row in excused:
        log(f"[mutants] waived survivor {row['id']} {row['file']}:{row['line']}: {row['new']}")
    for row in not_run:
        log(f"[mutants] not run {row['id']}: {results[row['id']][1]}")
    log(f"{len(killed) + len(proved)} passed, {len(survived) + len(not_run)} failed, "
        f"{len(excused)} skipped")
    return not survived and not not_run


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


def prove_row(row, qualified, differ, work, timeout):
    """Check a survivor for equivalence in a miter, as mcy does.

    Both versions start with equal registers, are reset in the first cycle
    and then see the same inputs. Every output must match, except that an
    output or register named in qualified is compared only while the gold
    version's qualifying signal is high. Every register other than the
    mutated one and those named in differ must match as well, which makes
    the property nearly inductive. Returns whether the proof passed and a
    note.
    """
    if os.path.exists(work):
        shutil.rmtree(work)
    os.makedirs(work)
    gate_file = os.path.join(work, "gate.v")
    shutil.copy2(row["file"], gate_file)
    applied, note = apply_row(dict(row, file="gate.v"), work)
    if not applied:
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
        handle.write("[options]\nmode prove\ndepth 4\n\n[engines]\nabc pdr\nsmtbmc bitwuzla\n\n[script]\n")
        handle.write(f"read_slang -I {include} {' '.join(sources)} --top mutant_miter\n")
        handle.write("prep -flatten -top mutant_miter\nmemory_map\nopt -full\ntechmap\nopt -fast\n")
        handle.write("setundef -undriven -zero\nsetundef -zero\n")
    try:
        result = subprocess.run(["sby", "-f", "-d", os.path.join(work, "sby"), os.path.join(work, "miter.sby")],
                                capture_output=True, text=True, timeout=timeout,
                                env=dict(os.environ, TMPDIR="/tmp"), start_new_session=True)
        output = result.stdout + result.stderr
        status = result.returncode
    except subprocess.TimeoutExpired as expired:
        output = (expired.stdout or b"").decode(errors="replace") if isinstance(expired.stdout, bytes) else ""
        status = None
    with open(os.path.join(work, "sby.log"), "w", encoding="utf-8") as handle:
        handle.write(output)
    if status == 0 and "DONE (PASS" in output:
        return True, f"proved equivalent by {module} miter, qualified outputs: {qualified or 'none'}"
    if status is None:
        return False, f"proof undecided at the {timeout} s limit, see {work}"
    if "DONE (FAIL" in output:
        return False, f"not equivalent, counterexample in {work}/sby"
    return False, f"proof did not run, see {work}/sby.log"


def prove(row_id, qualified, differ, timeout):
    rows = {row["id"]: row for row in read_table()}
    if row_id not in rows:
        fail(f"no row {row_id}")
    work = os.path.abspath(os.path.join("build", "mutants", "prove", row_id))
    log(f"[mutants] {row_id}: proving against its mutant, qualified outputs: {qualified or 'none'}")
    start = time.time()
    try:
        proved, note = prove_row(rows[row_id], qualified, differ, work, timeout)
    except ProofError as error:
        proved, note = False, str(error)
    log(f"[mutants] {row_id} {'EQUIVALENT' if proved else 'FAIL'} ({time.time() - start:.0f} s) {note}")
    log(f"{int(proved)} passed, {int(not proved)} failed")
    return proved


def main():
    parser = argparse.ArgumentParser(description="Draw, check and run the mutant table")
    commands = parser.add_subparsers(dest="command", required=True)
    listing = commands.add_parser("candidates")
    listing.add_argument("unit")
    drawing = commands.add_parser("draw")
    drawing.add_argument("units", nargs="+")
    checking = commands.add_parser("check")
    checking.add_argument("units", nargs="*")
    running = commands.add_parser("run")
    running.add_argument("--units", required=True)
    running.add_argument("--build", default="build/mutants")
    running.add_argument("--jobs", type=int, default=2)
    running.add_argument("--timeout", type=int, default=900)
    running.add_argument("--make", default="make")
    running.add_argument("--equivalent", default="", metavar="ID[:OUTPUT=VALID,REGISTER,...] ...",
                         help="rows to prove equivalent when they survive")
    running.add_argument("--waived", default="", metavar="ID ...",
                         help="survivors waived with a reason in doc/mutants.rst, at most two")
    running.add_argument("variables", nargs="*", help="NAME=VALUE passed to each test's make")
    proving = commands.add_parser("prove")
    proving.add_argument("id")
    proving.add_argument("--qualify", action="append", default=[], metavar="OUTPUT=VALID")
    proving.add_argument("--differ", action="append", default=[], metavar="REGISTER")
    proving.add_argument("--timeout", type=int, default=1800)
    arguments = parser.parse_args()

    if arguments.command == "candidates":
        for statement, mutants, test in candidates(arguments.unit):
            kind = "control" if statement.control else "data"
            log(f"{statement.line.path}:{statement.line.number} {kind} {' '.join(mutants)} {test}")
            log(f"    {statement.line.text.strip()}")
        return 0
    if arguments.command == "draw":
        draw(arguments.units)
        return 0
    if arguments.command == "prove":
        return 0 if prove(arguments.id, arguments.qualify, arguments.differ, arguments.timeout) else 1
    if arguments.command == "check":
        return 0 if check(arguments.units) else 1
    waived = set(arguments.waived.split())
    if len(waived) > 2:
        log("[mutants] FAIL more than two waived rows")
        log("0 passed, 1 failed")
        return 1
    equivalent = {}
    for entry in arguments.equivalent.split():
        row_id, _, qualified = entry.partition(":")
        equivalent[row_id] = [item for item in qualified.split(",") if item]
    return 0 if run(arguments.units.split(), arguments.build, arguments.jobs, arguments.timeout,
                    arguments.make, arguments.variables, equivalent, waived) else 1


if __name__ == "__main__":
    sys.exit(main())
