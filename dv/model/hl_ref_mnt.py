#!/usr/bin/env python3

import argparse
import sys

LINES_PER_SB = 4

MAINT_FIELDS = {"mnt", "set", "wb", "drop", "repeat"}
MAINT_KINDS = ("clean", "inv", "cinv", "clear")
WRITES_BACK = ("clean", "cinv")
DROPS = ("inv", "cinv", "clear")


class Maintenance:
    def __init__(self, model, mismatch, log_error):
        self.model = model
        self.mismatch = mismatch
        self.log_error = log_error
        # memory's copy of a line while the cache holds it dirty, taken at the write that dirtied it
        self.memory = {}
        model.stats.update(maint_ops=0, maint_hits=0, maint_writebacks=0, maint_drops=0,
                           maint_dirty_drops=0, maint_repeats=0)

    # memory image

    def dirty_in_cache(self, bank, line_addr):
        way_index = bank.resident.get(line_addr)
        if way_index is not None:
            set_index = (line_addr >> 4) & (self.model.num_sets - 1)
            way = bank.ways[set_index][way_index]
            if (way.dirty >> (line_addr & 3)) & 1:
                return True
        outcomes = bank.pending.get(line_addr, ())
        return any(outcome[0] == "fill" and outcome[1] for outcome in outcomes)

    def before_write(self, bank, line_addr):
        if not self.dirty_in_cache(bank, line_addr):
            self.memory[line_addr] = self.model.line_data(line_addr)

    def memory_data(self, line_addr):
        if line_addr in self.memory:
            return self.memory[line_addr]
        return self.model.line_data(line_addr)

    # replay

    def check_fields(self, record):
        kind = record["mnt"]
        if kind not in MAINT_KINDS:
            raise self.log_error("line %d: unknown maintenance kind %r" % (record.lineno, kind))
        if not 0 <= record["set"] < self.model.num_sets:
            raise self.log_error("line %d: set %d out of range" % (record.lineno, record["set"]))
        if record["way"] >= self.model.num_ways:
            raise self.log_error("line %d: way %d out of range" % (record.lineno, record["way"]))
        if record["line"] >> 34:
            raise self.log_error("line %d: line address wider than 34 bits" % record.lineno)
        if record["repeat"] not in (0, 1):
            raise self.log_error("line %d: repeat is not 0 or 1" % record.lineno)
        if record["wb"] >> LINES_PER_SB or record["drop"] >> LINES_PER_SB:
            raise self.log_error("line %d: wb or drop wider than a superblock" % record.lineno)
        if record["port"] != 0 or record["index"] != 0:
            raise self.mismatch("maintenance record with port %d index 0x%02x"
                                % (record["port"], record["index"]))

    def range_address(self, bank, record):
        line_addr = record["line"]
        sb_addr = line_addr >> 2
        if line_addr & 3:
            raise self.mismatch("range operation on line 0x%09x, not line 0 of its superblock"
                                % line_addr)
        from_bank = 0
        for field in range(16):
            from_bank ^= (sb_addr >> (2 * field)) & 3
        if from_bank != bank.bank_id:
            raise self.mismatch("superblock 0x%08x folds to bank %d, logged in bank %d"
                                % (sb_addr, from_bank, bank.bank_id))
        if (sb_addr >> 2) & (self.model.num_sets - 1) != record["set"]:
            raise self.mismatch("superblock 0x%08x is in set %d, logged set %d"
                                % (sb_addr, (sb_addr >> 2) & (self.model.num_sets - 1),
                                   record["set"]))
        return sb_addr

    def check_admission(self, bank, record, sb_addr):
        # a miss that will still fill must not be outstanding in the scope
        for line_addr, outcomes in bank.pending.items():
            if sb_addr is not None:
                inside = line_addr >> 2 == sb_addr
            else:
                inside = (line_addr >> 4) & (self.model.num_sets - 1) == record["set"]
            if inside and outcomes and all(outcome[0] == "fill" for outcome in outcomes):
                raise self.mismatch("maintenance admitted while a miss of line 0x%09x is "
                                    "outstanding" % line_addr)

    def invalidate_ways(self, bank, record):
        mask = record["inval"]
        if mask >> self.model.num_ways:
            raise self.mismatch("invalidated ways 0x%x beyond %d ways"
                                % (mask, self.model.num_ways))
        ways = bank.ways[record["set"]]
        for way_index in range(self.model.num_ways):
            way = ways[way_index]
            if not (mask >> way_index) & 1 or way is None:
                continue
            for line in range(LINES_PER_SB):
                if (way.resident() >> line) & 1:
                    line_addr = way.sb_addr * LINES_PER_SB + line
                    del bank.resident[line_addr]
                    if (way.dirty >> line) & 1:
                        self.model.forget(line_addr)
            ways[way_index] = None

    def range_effect(self, ways, kind, sb_addr, skip):
        """(way, wb, drop, repeat, {way: lines dropped}) of one pass over superblock S, which can
        sit in up to four ways. A pass writes back the dirty lines of one way only."""
        holding = [way_index for way_index, way in enumerate(ways)
                   if not (skip >> way_index) & 1 and way is not None and way.holds(sb_addr)]
        dirty = [way_index for way_index in holding if ways[way_index].dirty]
        written = dirty[0] if dirty and kind in WRITES_BACK else None
        wb = ways[written].dirty if written is not None else 0
        repeat = int(kind in WRITES_BACK and len(dirty) > 1)
        dropped = {}
        for way_index in holding:
            if kind == "inv" or (kind == "cinv" and (way_index == written or
                                                     way_index not in dirty)):
                dropped[way_index] = ways[way_index].resident()
        drop = 0
        for lines in dropped.values():
            drop |= lines
        way = written if written is not None else (holding[0] if holding else 0)
        return way, wb, drop, repeat, written, dropped, bool(holding)

    def way_effect(self, ways, kind, way_index, skip):
        way = ways[way_index]
        if (skip >> way_index) & 1 or way is None or way.resident() == 0:
            return way_index, 0, 0, 0, None, {}, False
        written = way_index if kind in WRITES_BACK else None
        wb = way.dirty if written is not None else 0
        dropped = {way_index: way.resident()} if kind in DROPS else {}
        drop = way.resident() if kind in DROPS else 0
        return way_index, wb, drop, 0, written, dropped, True

    def apply(self, bank, record):
        self.check_fields(record)
        kind = record["mnt"]
        result = record["result"]
        ways = bank.ways[record["set"]]
        self.model.stats["maint_ops"] += 1
        logged = (record["way"], record["wb"], record["drop"], record["repeat"])

        if kind == "clear":
            self.clear(bank, record)
            return
        if result in ("hit", "miss"):
            sb_addr = self.range_address(bank, record)
            self.check_admission(bank, record, sb_addr)
            effects = [self.range_effect(ways, kind, sb_addr, 0)]
            if effects[0][6] != (result == "hit"):
                raise self.mismatch("range operation logged %s, model %s superblock 0x%08x"
                                    % (result, "holds" if effects[0][6] else "does not hold",
                                       sb_addr))
        elif result == "none":
            self.check_admission(bank, record, None)
            effects = [self.way_effect(ways, kind, record["way"], 0)]
        else:
            # the record does not say whether it was a range or a set-and-way operation
            self.model.stats["tag_errors"] += 1
            self.invalidate_ways(bank, record)
            skip = record["inval"]
            effects = [self.way_effect(ways, kind, record["way"], skip)]
            if record["line"] & 3 == 0:
                effects.append(self.range_effect(ways, kind, record["line"] >> 2, skip))

        matching = [effect for effect in effects if effect[:4] == logged]
        if not matching:
            expected = effects[-1]
            raise self.mismatch("way=%d wb=0x%x drop=0x%x repeat=%d, model expects way=%d "
                                "wb=0x%x drop=0x%x repeat=%d" % (logged + expected[:4]))
        _, wb, drop, repeat, written, dropped, found = matching[0]
        if result == "none":
            held = ways[record["way"]]
            line = held.sb_addr * LINES_PER_SB if found else 0
            if record["line"] != line:
                raise self.mismatch("logged line 0x%09x, model expects 0x%09x for way %d"
                                    % (record["line"], line, record["way"]))
        if result == "hit":
            self.model.stats["maint_hits"] += 1
        self.model.stats["maint_repeats"] += repeat
        self.model.stats["maint_writebacks"] += bin(wb).count("1")
        self.model.stats["maint_drops"] += bin(drop).count("1")

        # written-back lines are now memory's contents
        if written is not None:
            way = ways[written]
            for line in range(LINES_PER_SB):
                if (way.dirty >> line) & 1:
                    self.memory.pop(way.sb_addr * LINES_PER_SB + line, None)
            way.dirty = 0
        for way_index in dropped:
            self.drop(bank, record["set"], way_index)

    def clear(self, bank, record):
        if (record["result"], record["line"], record["wb"], record["drop"], record["repeat"]) != \
                ("none", 0, 0, 0, 0):
            raise self.mismatch("clear must give result=none line=0 wb=0x0 drop=0x0 repeat=0")
        way = bank.ways[record["set"]][record["way"]]
        if way is not None and way.resident():
            raise self.mismatch("clear of way %d, which the model has holding superblock 0x%08x "
                                "lines 0x%x dirty 0x%x" % (record["way"], way.sb_addr,
                                                           way.resident(), way.dirty))
        bank.ways[record["set"]][record["way"]] = None

    def drop(self, bank, set_index, way_index):
        # a dropped dirty line that was not written back reads memory's copy again
        way = bank.ways[set_index][way_index]
        for line in range(LINES_PER_SB):
            if not (way.resident() >> line) & 1:
                continue
            line_addr = way.sb_addr * LINES_PER_SB + line
            if (way.dirty >> line) & 1:
                self.model.stats["maint_dirty_drops"] += 1
                data, known = self.memory_data(line_addr)
                self.model.data[line_addr] = data
                self.model.known[line_addr] = known
            self.memory.pop(line_addr, None)
            del bank.resident[line_addr]
        bank.ways[set_index][way_index] = None


# admission share under load, from the log and the command windows the testbench reports

SHARE_CYCLES = 8


def read_windows(path):
    windows = []
    with open(path) as handle:
        for text in handle:
            tokens = text.split()
            if len(tokens) < 2 or tokens[0] != "MEASURE" or tokens[1] != "mnt_window":
                continue
            fields = dict(token.split("=", 1) for token in tokens[2:] if "=" in token)
            windows.append((int(fields["start"]), int(fields["end"])))
    return windows


def read_ops(path):
    ops = []
    with open(path) as handle:
        for text in handle:
            if not text.startswith("op "):
                continue
            fields = dict(token.split("=", 1) for token in text.split()[1:] if "=" in token)
            ops.append(fields)
    return ops


def held(ops, bank, start, end, maint, num_sets):
    """True when a port request or fill of the operation's scope passed the tag pipeline of its
    bank between start and end, which keeps the operation from being admissible."""
    line = int(maint["line"], 16)
    by_range = maint["result"] in ("hit", "miss")
    for record in ops:
        cycle = int(record["cycle"])
        if cycle <= start or cycle >= end or record["bank"] != bank:
            continue
        if record["op"] not in ("read", "write", "fill"):
            continue
        other = int(record["line"], 16)
        if by_range and other >> 2 == line >> 2:
            return True
        if not by_range and (other >> 4) % num_sets == int(maint["set"]):
            return True
    return False


def admission_share(log_path, windows_path, out, num_sets):
    windows = read_windows(windows_path)
    if not windows:
        print("no mnt_window line in %s" % windows_path, file=out)
        return False
    ops = read_ops(log_path)
    passed = True
    for index, (start, end) in enumerate(windows):
        inside = [record for record in ops if start <= int(record["cycle"]) <= end]
        for bank in range(4):
            maint = [record for record in inside
                     if record["op"] == "maint" and record["bank"] == str(bank)]
            if len(maint) < 2:
                print("window %d bank %d: %d maintenance records, too few to measure"
                      % (index, bank, len(maint)), file=out)
                passed = False
                continue
            cycles = [int(record["cycle"]) for record in maint]
            span = cycles[-1] - cycles[0]
            gaps = [later - earlier for earlier, later in zip(cycles, cycles[1:])]
            late = 0
            for position, gap in enumerate(gaps):
                if gap > SHARE_CYCLES and not held(inside, str(bank), cycles[position],
                                                   cycles[position + 1], maint[position + 1],
                                                   num_sets):
                    late += 1
            share = (len(maint) - 1) * SHARE_CYCLES / span if span else float(SHARE_CYCLES)
            print("MEASURE mnt_admission window=%d bank=%d ops=%d cycles=%d max_gap=%d "
                  "per_%d_cycles=%.2f gaps_over_%d_unheld=%d limit=0"
                  % (index, bank, len(maint), span, max(gaps), SHARE_CYCLES, share,
                     SHARE_CYCLES, late), file=out)
            if late:
                passed = False
    return passed


def main(argv=None):
    parser = argparse.ArgumentParser(description="Admission share of maintenance operations.")
    parser.add_argument("--log", required=True)
    parser.add_argument("--windows", required=True)
    parser.add_argument("--sets", type=int, required=True)
    args = parser.parse_args(argv)
    try:
        passed = admission_share(args.log, args.windows, sys.stdout, args.sets)
    except (OSError, KeyError, ValueError) as error:
        print("admission share FAIL: %s" % error, file=sys.stderr)
        return 1
    print("admission share %s" % ("pass" if passed else "FAIL"))
    return 0 if passed else 1


if __name__ == "__main__":
    sys.exit(main())
