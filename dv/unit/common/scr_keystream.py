#!/usr/bin/env python3
"""Write the scrambler keystream reference vectors.

The keystream is computed one step at a time from the definition in the
specification: a 31-bit Fibonacci LFSR with polynomial x^31 + x^28 + 1, seeded
with the codeword index, the row address and the tail 1011.
"""

import sys

WORDS = 1160
WORD_BITS = 16
SEEDS = [
    (5, 0x04A211),
    (0, 0x000000),
    (7, 0xFFFFFF),
    (2, 0x01F000),
]


def keystream_words(codeword, row, words):
    state = (codeword << 28) | (row << 4) | 0b1011
    result = []
    for _ in range(words):
        word = 0
        for position in range(WORD_BITS):
            output = (state >> 30) & 1
            feedback = output ^ ((state >> 27) & 1)
            state = ((state << 1) & 0x7FFFFFFF) | feedback
            word |= output << position
        result.append(word)
    return result


def main():
    out = sys.stdout
    out.write("// Scrambler keystream reference vectors\n")
    out.write("// Written by dv/unit/common/scr_keystream.py.\n")
    out.write("// Entry 0 is the number of seeds. Each seed then takes one entry\n")
    out.write("// {5'b0, codeword[2:0], row[23:0]} followed by %d keystream words,\n" % WORDS)
    out.write("// with keystream bit 16w+t in bit t of word w.\n")
    out.write("%08x\n" % len(SEEDS))
    for codeword, row in SEEDS:
        out.write("// codeword %d row 0x%06x\n" % (codeword, row))
        out.write("%08x\n" % ((codeword << 24) | row))
        for word in keystream_words(codeword, row, WORDS):
            out.write("%08x\n" % word)


if __name__ == "__main__":
    main()
