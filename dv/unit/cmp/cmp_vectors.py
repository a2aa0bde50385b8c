#!/usr/bin/env python3

import argparse
import os
import random
import sys

sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "..", "model"))

import hl_refmodel as ref

PAYLOAD_BITS = 256
PAYLOAD_MASK = (1 << PAYLOAD_BITS) - 1
MIX_LINES = 600
RANDOM_LINES = 2400


def unique_words(generator, count):
    # words that share no upper half with each other and are no byte code, so each codes raw
    uppers = generator.sample(range(0x0100, 0xFF00), count)
    return [(upper << 16) | generator.getrandbits(16) for upper in uppers]


def pad(words):
    return words + [0] * (ref.LINE_WORDS - len(words))


def crafted_lines(generator):
    lines = []

    # all zero, all raw, pattern lines
    lines.append([0] * 16)
    lines.append(unique_words(generator, 16))
    for line_addr in (0, 1, 0x123456789, (1 << 34) - 1):
        lines.append(ref.line_words(ref.pattern_line(line_addr)))

    # one raw word then matches, and alternating matches
    for _ in range(4):
        first, second = unique_words(generator, 2)
        lines.append([first] * 16)
        lines.append([first, second] * 8)
        lines.append([first, 0] * 8)

    # byte codes of both signs, and words one step outside them
    edges = [0x01, 0x7F, 0x80, 0xFF, 0xFFFFFF80, 0xFFFFFFFF, 0xFFFFFFC3, 0x100, 0xFFFFFF7F,
             0x7FFFFFFF, 0x80000000, 0x000001FF]
    lines.append(pad(edges))
    lines.append(pad(edges[::-1]))
    for _ in range(8):
        lines.append([generator.choice((generator.getrandbits(8),
                                        0xFFFFFF00 | generator.getrandbits(8)))
                      for _ in range(16)])

    # upper three and upper two against every earlier position
    for reference in range(15):
        base = unique_words(generator, 16)
        words = base[:reference + 1]
        while len(words) < 16:
            if len(words) % 2:
                words.append((base[reference] & 0xFFFFFF00) | generator.getrandbits(8))
            else:
                words.append((base[reference] & 0xFFFF0000) | generator.getrandbits(16))
        lines.append(words)

    # the lowest of several matching positions
    for _ in range(8):
        upper = generator.getrandbits(16) | 0x100
        words = [(upper << 16) | generator.getrandbits(16) for _ in range(16)]
        lines.append(words)
        words = [((upper << 16) | (generator.getrandbits(8) << 8) | 0x55) for _ in range(16)]
        lines.append(words)

    # lengths at the class bounds
    first = 0x81234567
    for kinds in ("zzzzzzzzzzzzttt", "zzzzzzzzzzzzbtr", "zzzzzzzzuurrrrr", "zzzzzzzmburrrrr"):
        words = [first]
        for count, kind in enumerate(kinds):
            words.append({
                "z": 0,
                "m": first,
                "b": 1 + count,
                "u": (first & 0xFFFFFF00) | (0x10 + count),
                "t": (first & 0xFFFF0000) | ((1 + count) << 8),
                "r": ((0x9000 + count) << 16) | 0x5555,
            }[kind])
        lines.append(words)
    return lines


def random_words(generator):
    # the share of raw words varies by line, so every class is drawn often
    raw_share = generator.choice((0.0, 0.1, 0.2, 0.4))
    words = []
    for index in range(ref.LINE_WORDS):
        kind = generator.choice(("zero", "match", "byte", "upper3", "upper2"))
        if index == 0 or generator.random() < raw_share:
            word = generator.getrandbits(32)
        elif kind == "zero":
            word = 0
        elif kind == "match":
            word = generator.choice(words)
        elif kind == "byte":
            word = generator.getrandbits(8)
            if generator.getrandbits(1):
                word |= 0xFFFFFF00
        elif kind == "upper3":
            word = (generator.choice(words) & 0xFFFFFF00) | generator.getrandbits(8)
        else:
            word = (generator.choice(words) & 0xFFFF0000) | generator.getrandbits(16)
        words.append(word)
    return words


def all_lines(seed):
    generator = random.Random(seed)
    lines = [ref.words_line(words) for words in crafted_lines(generator)]
    mix = (25, 25, 25, 25)
    for _ in range(MIX_LINES):
        lines.append(ref.memory_line(generator.getrandbits(34), mix))
    for _ in range(RANDOM_LINES):
        lines.append(ref.words_line(random_words(generator)))
    return lines, generator


def main(argv=None):
    parser = argparse.ArgumentParser(description="Write compressor and decompressor vectors.")
    parser.add_argument("--out", required=True)
    parser.add_argument("--seed", type=int, default=1)
    args = parser.parse_args(argv)

    lines, generator = all_lines(args.seed)
    os.makedirs(args.out, exist_ok=True)
    counts = dict.fromkeys(("64", "32", "16", "zero"), 0)
    cmp_in, cmp_out, dcmp_in, dcmp_out = [], [], [], []
    for line in lines:
        line_class, payload, length = ref.encode(line)
        for zero_enable in ((0, 1) if line == 0 else (generator.getrandbits(1),)):
            stored = ref.line_class(line, True, zero_enable)
            counts[{ref.CLASS_64: "64", ref.CLASS_32: "32", ref.CLASS_16: "16",
                    ref.CLASS_ZERO: "zero"}[stored]] += 1
            kept = payload if stored in (ref.CLASS_32, ref.CLASS_16) else 0
            cmp_in.append("%x%0128x" % (zero_enable, line))
            cmp_out.append("%x%064x" % (stored, kept & PAYLOAD_MASK))
        if line_class != ref.CLASS_64:
            if ref.decode(payload) != (line, length):
                raise SystemExit("encoder and decoder disagree on line 0x%0128x" % line)
            # a 16 B line stores payload bits [127:0] only, so half of them get noise above
            if line_class == ref.CLASS_16 and generator.getrandbits(1):
                payload |= generator.getrandbits(128) << 128
            dcmp_in.append("%064x" % payload)
            dcmp_out.append("%0128x" % line)

    for name, rows in (("cmp_in", cmp_in), ("cmp_out", cmp_out), ("dcmp_in", dcmp_in),
                       ("dcmp_out", dcmp_out), ("counts", ["%08x" % len(cmp_in),
                                                           "%08x" % len(dcmp_in)])):
        with open(os.path.join(args.out, name + ".hex"), "w") as handle:
            handle.write("\n".join(rows) + "\n")
    print("cmp vectors %d (64 B %d, 32 B %d, 16 B %d, zero %d), dcmp vectors %d"
          % (len(cmp_in), counts["64"], counts["32"], counts["16"], counts["zero"],
             len(dcmp_in)))
    return 0


if __name__ == "__main__":
    sys.exit(main())
