#!/usr/bin/env python3

import argparse
import json
import sys

import hl_pred_model as pred

FULL_SETS = 1024
NUM_BANKS = 4
NUM_WAYS = 16
LINES_PER_SB = 4
WORD_COUNT = 16
MASK64 = (1 << 64) - 1

KINDS = ("loop", "scan_loop", "chase")
CLASSES = ("raw", "2x", "4x", "zero")
CLASS_LINES = {"raw": 1, "2x": 2, "4x": 4}
CLASS_UNITS = {"raw": 4, "2x": 2, "4x": 1, "zero": 0}
RRPV_MAX = 7
RRPV_INSERT = 6
RRPV_HIT = 0

FIELDS = {"name", "kind", "footprint_lines", "stride_lines", "loops", "mix", "write_percent",
          "seed"}
SCAN_FIELDS = {"scan_per_loop"}

LOOP_SIGNATURE = 0x1000
SCAN_SIGNATURE = 0x2000
CHASE_SIGNATURE = 0x3000
LOOP_PHASES = 4


class SettingsError(Exception):
    pass


# deterministic random numbers

def mix64(value):
    value = (value + 0x9E3779B97F4A7C15) & MASK64
    value = ((value ^ (value >> 30)) * 0xBF58476D1CE4E5B9) & MASK64
    value = ((value ^ (value >> 27)) * 0x94D049BB133111EB) & MASK64
    return value ^ (value >> 31)


class Random:
    def __init__(self, seed):
        self.state = mix64(seed)

    def next(self):
        self.state = (self.state + 0x9E3779B97F4A7C15) & MASK64
        return mix64(self.state)

    def below(self, limit):
        return self.next() % limit

    def shuffle(self, items):
        for index in range(len(items) - 1, 0, -1):
            other = self.below(index + 1)
            items[index], items[other] = items[other], items[index]


# settings

def load(path):
    with open(path) as handle:
        settings = json.load(handle)
    keys = set(settings)
    required = FIELDS | (SCAN_FIELDS if settings.get("kind") == "scan_loop" else set())
    if keys != required:
        raise SettingsError("%s: fields %s, expected %s" % (path, sorted(keys), sorted(required)))
    if settings["kind"] not in KINDS:
        raise SettingsError("%s: unknown kind %s" % (path, settings["kind"]))
    mix = settings["mix"]
    if set(mix) != set(CLASSES) or sum(mix.values()) != 100:
        raise SettingsError("%s: mix must give %s summing to 100" % (path, "/".join(CLASSES)))
    for key in ("footprint_lines", "stride_lines", "loops"):
        if settings[key] < 1:
            raise SettingsError("%s: %s below 1" % (path, key))
    return settings


def scaled(lines, sets):
    return max(1, lines * sets // FULL_SETS)


def base_line(settings):
    # superblock aligned and above 1 GiB, so the region signature has address bits
    # set
    return (1 << 24) | ((mix64(settings["seed"]) & 0xFFFF) << 8)


# compressibility

def line_class(settings, line_addr):
    draw = mix64(settings["seed"] * 0x10001 + line_addr) % 100
    for name in CLASSES:
        if draw < settings["mix"][name]:
            return name
        draw -= settings["mix"][name]
    return CLASSES[-1]


def word_code_bits(words, index):
    word = words[index]
    if word == 0:
        return 2
    earlier = words[:index]
    if word in earlier:
        return 6
    if word < 0x100 or (word >= 0xFFFFFF80):
        return 12
    if any(other >> 8 == word >> 8 for other in earlier):
        return 15
    if any(other >> 16 == word >> 16 for other in earlier):
        return 23
    return 35


def payload_bits(words):
    return sum(word_code_bits(words, index) for index in range(WORD_COUNT))


def stored_class(words):
    if not any(words):
        return "zero"
    length = payload_bits(words)
    if length <= 128:
        return "4x"
    if length <= 256:
        return "2x"
    return "raw"


def line_words(settings, line_addr):
    wanted = line_class(settings, line_addr)
    if wanted == "zero":
        return [0] * WORD_COUNT
    random = Random(settings["seed"] ^ (line_addr << 8))
    while True:
        if wanted == "raw":
            words = [random.next() & 0xFFFFFFFF for _ in range(WORD_COUNT)]
        else:
            wide = 1 + random.below(2) if wanted == "2x" else 0
            small = (4 + random.below(4)) if wanted == "2x" else (2 + random.below(5))
            words = [random.next() & 0xFFFFFFFF for _ in range(wide)]
            words += [1 + random.below(0x7F) for _ in range(small)]
            words += [0] * (WORD_COUNT - len(words))
            random.shuffle(words)
        if stored_class(words) == wanted:
            return words


def line_bytes(settings, line_addr):
    return b"".join(word.to_bytes(4, "little") for word in line_words(settings, line_addr))


# access trace

def loop_lines(settings, sets, base):
    count = scaled(settings["footprint_lines"], sets)
    return [base + index * settings["stride_lines"] for index in range(count)]


def trace(settings, sets):
    random = Random(settings["seed"])
    base = base_line(settings)
    signature_salt = (settings["seed"] & 0xF) << 8
    writes = settings["write_percent"]
    lines = loop_lines(settings, sets, base)
    kind = settings["kind"]
    if kind == "chase":
        random.shuffle(lines)
    scan_next = base + len(lines) * settings["stride_lines"] + (1 << 20)
    scan_share = settings.get("scan_per_loop", 0)
    scan_owed = 0.0
    for _ in range(settings["loops"]):
        for position, line_addr in enumerate(lines):
            if kind == "chase":
                signature = CHASE_SIGNATURE | signature_salt | (line_addr & 0x3)
            else:
                phase = position * LOOP_PHASES // len(lines)
                signature = LOOP_SIGNATURE | signature_salt | phase
            write = random.below(100) < writes
            yield line_addr, write, signature
            scan_owed += scan_share
            while scan_owed >= 1.0:
                scan_owed -= 1.0
                yield scan_next, False, SCAN_SIGNATURE | signature_salt
                scan_next += 1


def write_trace(settings, sets, out):
    for line_addr, write, signature in trace(settings, sets):
        out.write("%09x %s %04x %s\n" % (line_addr, "w" if write else "r", signature,
                                         line_class(settings, line_addr)))


# idealized cache for the estimate

def bank_of(sb_addr):
    bank = 0
    for field in range(16):
        bank ^= (sb_addr >> (2 * field)) & 3
    return bank


class Way:
    def __init__(self):
        self.sb_addr = None
        self.lines = {}
        self.size = None

    def remove(self, line):
        del self.lines[line]
        if all(slot is None for slot, _ in self.lines.values()):
            self.size = None

    def holds(self, sb_addr):
        return self.sb_addr == sb_addr and bool(self.lines)

    def keep(self):
        return sum(RRPV_MAX - rrpv for _, rrpv in self.lines.values())


class Cache:
    def __init__(self, sets, compress, predict=False):
        self.sets = sets
        self.compress = compress
        self.predictors = [pred.Predictor(sets, NUM_WAYS) for _ in range(NUM_BANKS)] if predict else None
        self.rows = {}
        self.hits = 0
        self.accesses = 0

    def row(self, sb_addr):
        key = (bank_of(sb_addr), (sb_addr >> 2) % self.sets)
        if key not in self.rows:
            self.rows[key] = [Way() for _ in range(NUM_WAYS)]
        return self.rows[key]

    def stored(self, data_class):
        if data_class == "zero":
            return "zero"
        return data_class if self.compress else "raw"

    def access(self, line_addr, write, data_class, signature=0):
        sb_addr = line_addr >> 2
        line = line_addr & 3
        row = self.row(sb_addr)
        size = self.stored(data_class)
        insert, promote = RRPV_INSERT, RRPV_HIT
        predictor = None
        if self.predictors is not None:
            predictor = self.predictors[bank_of(sb_addr)]
            insert, promote = predictor.lookup(signature)
            if not pred.is_sampled((sb_addr >> 2) % self.sets):
                predictor = None
        self.accesses += 1
        for way in row:
            if way.holds(sb_addr) and line in way.lines:
                self.hits += 1
                slot, _ = way.lines[line]
                if predictor is not None:
                    held = "zero" if slot is None else way.size
                    predictor.access(line_addr, signature, 1, CLASS_UNITS[held])
                if write and (slot is None or way.size != "raw"):
                    way.remove(line)
                    self.place(row, sb_addr, line, size, insert)
                    if predictor is not None:
                        predictor.fill(line_addr, CLASS_UNITS[size])
                else:
                    way.lines[line] = (slot, promote)
                return True
        if predictor is not None:
            predictor.access(line_addr, signature, 0, 0)
        self.place(row, sb_addr, line, size, insert)
        if predictor is not None:
            predictor.fill(line_addr, CLASS_UNITS[size])
        return False

    def candidates(self, row, sb_addr, size):
        for number, way in enumerate(row):
            if size != "zero":
                if way.holds(sb_addr) and way.size == size:
                    used = {slot: line for line, (slot, _) in way.lines.items() if slot is not None}
                    for slot in range(CLASS_LINES[size]):
                        if slot in used:
                            cost = RRPV_MAX - way.lines[used[slot]][1]
                            yield cost, number, slot, (way, "slot", slot, used[slot])
                        else:
                            yield 0, number, slot, (way, "slot", slot, None)
                if not way.lines or (way.holds(sb_addr) and way.size is None):
                    yield 0, number, LINES_PER_SB, (way, "free", 0, None)
            yield way.keep(), number, LINES_PER_SB + 1, (way, "empty", 0, None)

    def place(self, row, sb_addr, line, size, insert=RRPV_INSERT):
        if size == "zero":
            for way in row:
                if way.holds(sb_addr):
                    way.lines[line] = (None, insert)
                    return
        best = min(self.candidates(row, sb_addr, size), key=lambda item: item[:3])
        way, action, slot, victim = best[3]
        evicted = []
        if action == "slot" and victim is not None:
            evicted.append((way, victim))
        elif action == "empty":
            evicted.extend((way, other) for other in way.lines)
        if evicted:
            highest = max(rrpv for other in row for _, rrpv in other.lines.values())
            if highest < RRPV_MAX:
                gone = {(id(owner), other) for owner, other in evicted}
                for other in row:
                    for key, (old_slot, rrpv) in other.lines.items():
                        if (id(other), key) not in gone:
                            other.lines[key] = (old_slot, rrpv + RRPV_MAX - highest)
            for owner, other in evicted:
                owner.remove(other)
        if not way.lines:
            way.sb_addr = sb_addr
        if size == "zero":
            way.lines[line] = (None, insert)
        else:
            way.size = size
            way.lines[line] = (slot, insert)


def estimate(settings, sets, predict=False):
    rates = []
    for compress in (False, True):
        cache = Cache(sets, compress, predict)
        classes = {}
        for line_addr, write, signature in trace(settings, sets):
            if line_addr not in classes:
                classes[line_addr] = line_class(settings, line_addr)
            cache.access(line_addr, write, classes[line_addr], signature)
        rates.append(100.0 * cache.hits / cache.accesses)
    return rates


# command line

def main(argv=None):
    parser = argparse.ArgumentParser(description="synthetic workload traces and hit-rate estimates")
    commands = parser.add_subparsers(dest="command", required=True)
    trace_command = commands.add_parser("trace", help="write the access trace of one workload")
    trace_command.add_argument("settings")
    trace_command.add_argument("--sets", type=int, default=FULL_SETS, help="sets per bank")
    trace_command.add_argument("--out", default="-")
    estimate_command = commands.add_parser("estimate", help="idealized hit rates")
    estimate_command.add_argument("settings", nargs="+")
    estimate_command.add_argument("--sets", type=int, default=64, help="sets per bank")
    estimate_command.add_argument("--gain", type=float, default=4.0,
                                  help="mean gain in points the set must show")
    estimate_command.add_argument("--predictor", action="store_true",
                                  help="also run with the signature predictor model")
    args = parser.parse_args(argv)

    if args.command == "trace":
        settings = load(args.settings)
        if args.out == "-":
            write_trace(settings, args.sets, sys.stdout)
        else:
            with open(args.out, "w") as handle:
                write_trace(settings, args.sets, handle)
        return 0

    print("model estimate, not a hardware figure: idealized 16-way cache at %d sets per bank "
          "(%d lines), all accesses counted" % (args.sets, args.sets * NUM_BANKS * NUM_WAYS))
    print("compression off and on, with plain SRRIP%s" % (
        " and with the signature predictor" if args.predictor else ""))
    header = ["off %", "on %", "gain"] + (["pred off", "pred on", "gain"] if args.predictor else [])
    print("%-20s %-10s %8s" % ("workload", "kind", "lines") + "".join(" %8s" % item for item in header))
    gains = []
    for path in args.settings:
        settings = load(path)
        off, on = estimate(settings, args.sets)
        figures = [off, on, on - off]
        if args.predictor:
            predicted_off, predicted_on = estimate(settings, args.sets, predict=True)
            figures += [predicted_off, predicted_on, predicted_on - predicted_off]
        gains.append(figures)
        print("%-20s %-10s %8d" % (settings["name"], settings["kind"],
                                   scaled(settings["footprint_lines"], args.sets))
              + "".join(" %8.1f" % item for item in figures))
    means = [sum(column) / len(gains) for column in zip(*gains)]
    print("%-40s" % "mean" + "".join(" %8.1f" % item for item in means))
    print("mean SRRIP gain %.2f points over %d workloads, target %.1f" % (means[2], len(gains),
                                                                         args.gain))
    return 0 if means[2] >= args.gain else 1


if __name__ == "__main__":
    sys.exit(main())
