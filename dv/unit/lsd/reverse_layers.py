#!/usr/bin/env python3
# Code include with every layer's edge order reversed
#
# Usage: reverse_layers.py INPUT OUTPUT
# The generated order reads the columns shared with the next layers last and
# writes them back last, so a layer's first reads wait on the scoreboard for
# the writes of the layer before the previous one. The code itself, the layer
# order and the column-to-layer masks are unchanged, so the reference model
# decodes the same code in the new edge order.

import re
import sys


def vector(text, name):
    match = re.search(r"localparam \[[^\]]*\] %s = \{(.*?)\};" % name, text, re.S)
    if not match:
        raise SystemExit("reverse_layers: %s not found" % name)
    items = re.findall(r"(\d+)'d(\d+)", match.group(1))
    width = int(items[0][0])
    return match, width, [int(value) for _, value in reversed(items)]


def render(width, values, per_line=16):
    items = ["%d'd%d" % (width, v) for v in reversed(values)]
    lines = []
    for k in range(0, len(items), per_line):
        tail = "," if k + per_line < len(items) else ""
        lines.append("    " + ", ".join(items[k:k + per_line]) + tail)
    return "\n" + "\n".join(lines) + "\n"


def main():
    if len(sys.argv) != 3:
        raise SystemExit("usage: reverse_layers.py INPUT OUTPUT")
    with open(sys.argv[1], encoding="ascii") as f:
        text = f.read()
    _, _, starts = vector(text, "TKN_CODE_LAYER_START")
    _, _, degrees = vector(text, "TKN_CODE_LAYER_DEG")
    for name in ("TKN_CODE_LAYER_EDGE_COL", "TKN_CODE_LAYER_EDGE_SHIFT"):
        match, width, values = vector(text, name)
        for start, degree in zip(starts, degrees):
            values[start:start + degree] = values[start:start + degree][::-1]
        text = text[:match.start(1)] + render(width, values) + text[match.end(1):]
    with open(sys.argv[2], "w", encoding="ascii", newline="\n") as f:
        f.write(text)
    print("reverse_layers: wrote %s with %d layers reversed" % (sys.argv[2], len(starts)))


if __name__ == "__main__":
    main()
