LINES_PER_SB = 4

MAINT_FIELDS = {"mnt", "set", "wb", "drop"}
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
                           maint_dirty_drops=0)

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

    def targets(self, bank, record, sb_addr, skip):
        """Ways the operation acts on: the logged way by set and way, every way holding the
        superblock by range, as the lines of one superblock can sit in several ways."""
        ways = bank.ways[record["set"]]
        if sb_addr is None:
            way_index = record["way"]
            way = ways[way_index]
            if (skip >> way_index) & 1 or way is None or way.resident() == 0:
                return []
            return [way_index]
        return [way_index for way_index, way in enumerate(ways)
                if not (skip >> way_index) & 1 and way is not None and way.holds(sb_addr)]

    def apply(self, bank, record):
        self.check_fields(record)
        kind = record["mnt"]
        result = record["result"]
        self.model.stats["maint_ops"] += 1

        if kind == "clear" and result != "none":
            raise self.mismatch("clear gives result %s, expected none" % result)
        if result in ("hit", "miss"):
            sb_addr = self.range_address(bank, record)
            self.check_admission(bank, record, sb_addr)
        elif result == "none":
            sb_addr = None
            if kind != "clear":
                self.check_admission(bank, record, None)
        else:
            # after a tag error the logged superblock is the one acted on, if a way still holds it
            sb_addr = record["line"] >> 2

        skip = 0
        if result == "tag_error":
            self.model.stats["tag_errors"] += 1
            self.invalidate_ways(bank, record)
            skip = record["inval"]
        found = self.targets(bank, record, sb_addr, skip)

        if result == "hit" and not found:
            raise self.mismatch("range operation logged hit, model holds superblock 0x%08x "
                                "nowhere in set %d" % (sb_addr, record["set"]))
        if result == "miss" and found:
            raise self.mismatch("range operation logged miss, model holds superblock 0x%08x "
                                "in way %d" % (sb_addr, found[0]))
        if result == "hit":
            self.model.stats["maint_hits"] += 1
        if found and record["way"] not in found:
            raise self.mismatch("operation on way %d, model acts on ways %s"
                                % (record["way"], found))
        ways = bank.ways[record["set"]]
        if found and kind != "clear" and record["line"] != ways[found[0]].sb_addr * LINES_PER_SB:
            raise self.mismatch("logged line 0x%09x, way %d holds superblock 0x%08x"
                                % (record["line"], found[0], ways[found[0]].sb_addr))

        expected_wb = expected_drop = 0
        for way_index in found:
            way = ways[way_index]
            if kind in WRITES_BACK:
                expected_wb |= way.dirty
            if kind in DROPS:
                expected_drop |= way.resident()
        if (record["wb"], record["drop"]) != (expected_wb, expected_drop):
            raise self.mismatch("wb=0x%x drop=0x%x, model expects wb=0x%x drop=0x%x from ways %s"
                                % (record["wb"], record["drop"], expected_wb, expected_drop,
                                   found))
        self.model.stats["maint_writebacks"] += bin(expected_wb).count("1")
        self.model.stats["maint_drops"] += bin(expected_drop).count("1")
        for way_index in found:
            self.act(bank, record, way_index)

    def act(self, bank, record, way_index):
        kind = record["mnt"]
        way = bank.ways[record["set"]][way_index]
        resident = way.resident()

        # written-back lines are now memory's contents
        if kind in WRITES_BACK:
            for line in range(LINES_PER_SB):
                if (way.dirty >> line) & 1:
                    self.memory.pop(way.sb_addr * LINES_PER_SB + line, None)
        if kind == "clean":
            way.dirty = 0
            return

        # a dropped dirty line that was not written back reads memory's copy again
        for line in range(LINES_PER_SB):
            if not (resident >> line) & 1:
                continue
            line_addr = way.sb_addr * LINES_PER_SB + line
            if (way.dirty >> line) & 1 and kind != "cinv":
                self.model.stats["maint_dirty_drops"] += 1
                data, known = self.memory_data(line_addr)
                self.model.data[line_addr] = data
                self.model.known[line_addr] = known
            self.memory.pop(line_addr, None)
            del bank.resident[line_addr]
        bank.ways[record["set"]][way_index] = None
