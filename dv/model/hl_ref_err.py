LINES_PER_SB = 4
MACROS = 4
MACRO_BYTES = 16
MACRO_MASK = (1 << MACRO_BYTES) - 1
FULL_MASK = (1 << (MACROS * MACRO_BYTES)) - 1

CLASS_64 = 0
CLASS_32 = 1
CLASS_16 = 2
CLASS_ZERO = 3

REG_ERR_CORRECTED = 0x064
REG_ERR_UNCORRECTABLE = 0x068

RECORD_FIELDS = {
    "fault": {"cycle", "bank", "line", "target", "bits"},
    "errcnt": {"cycle", "bank", "corrected", "uncorrectable"},
}
TEXT_FIELDS = {"target"}
TARGETS = ("tag", "data")

# operations that look up every way of their set
FINDERS = ("read", "write", "fill", "maint")


def slot_macros(line_class, slot):
    if line_class == CLASS_64:
        return {0, 1, 2, 3}
    if line_class == CLASS_32:
        return {2 * slot, 2 * slot + 1}
    return {slot}


class TagFault:
    def __init__(self, way, bits):
        self.way = way
        self.bits = bits


class DataFault:
    def __init__(self, set_index, way, macros, bits):
        self.set_index = set_index
        self.way = way
        self.macros = macros
        self.bits = bits


class ErrorReplay:
    """Injected faults, the errors their finders must report and the two error counters."""

    def __init__(self, model, mismatch, log_error):
        self.model = model
        self.mismatch = mismatch
        self.log_error = log_error
        self.tracking = False
        self.corrected = 0
        self.uncorrectable = 0
        self.tag_faults = {}
        self.data_faults = {}
        # lines poisoned by a found fault, whose refills must carry the poison
        self.poisoned = set()
        # Lines of a failing way wait for a poison record of that set and way, because a line that
        # leaves the way before it is left out of the poison.
        self.awaiting = {}
        model.stats.update(faults=0, error_count_checks=0, errors_corrected=0,
                           errors_uncorrectable=0, poison_checks=0)

    def count(self, bits, number):
        if bits == 1:
            self.corrected += number
            self.model.stats["errors_corrected"] += number
        else:
            self.uncorrectable += number
            self.model.stats["errors_uncorrectable"] += number

    def reset(self, bank_id):
        # a reset of the block clears the counters with every other register
        self.corrected = self.uncorrectable = 0
        self.tag_faults = {key: fault for key, fault in self.tag_faults.items()
                           if key[0] != bank_id}
        self.data_faults = {key: fault for key, fault in self.data_faults.items()
                            if key[0] != bank_id}
        self.poisoned = {key for key in self.poisoned if key[0] != bank_id}
        self.awaiting = {key: place for key, place in self.awaiting.items() if key[0] != bank_id}

    def register_write(self, record):
        if record["addr"] == REG_ERR_CORRECTED:
            self.corrected = 0
        elif record["addr"] == REG_ERR_UNCORRECTABLE:
            self.uncorrectable = 0

    # records of the testbench

    def apply_record(self, record):
        if record.kind == "errcnt":
            self.model.stats["error_count_checks"] += 1
            logged = (record["corrected"], record["uncorrectable"])
            expected = (self.corrected, self.uncorrectable)
            if logged != expected:
                raise self.mismatch("error counters read %d corrected and %d uncorrectable, "
                                    "model counts %d and %d" % (logged + expected))
            return
        self.place_fault(record)

    def place_fault(self, record):
        if record["target"] not in TARGETS or record["bits"] not in (1, 2):
            raise self.log_error("line %d: fault target or bits out of range" % record.lineno)
        self.tracking = True
        self.model.stats["faults"] += 1
        bank = self.model.banks[record["bank"]]
        line_addr, sb_addr, line, set_index = self.model.split(record)
        way_index = bank.resident.get(line_addr)
        if way_index is None:
            raise self.mismatch("fault on line 0x%09x, which the model does not hold" % line_addr)
        way = bank.ways[set_index][way_index]
        if record["target"] == "tag":
            self.tag_faults[(bank.bank_id, set_index)] = TagFault(way_index, record["bits"])
            return
        line_class, slot = way.line_state(line)
        if line_class == CLASS_ZERO:
            raise self.mismatch("data fault on zero line 0x%09x, which has no data write"
                                % line_addr)
        self.data_faults[(bank.bank_id, line_addr)] = DataFault(
            set_index, way_index, slot_macros(line_class, slot), record["bits"])

    # operations, before the model applies them

    def before_op(self, bank, record):
        op = record["op"]
        result = record["result"]
        if op == "poison":
            self.poison_record(bank, record)
            return
        if op == "maint" and record["mnt"] == "clear":
            return
        if op not in FINDERS:
            return
        set_index = record["set"] if op == "maint" else self.model.split(record)[3]
        if not 0 <= set_index < self.model.num_sets:
            return
        self.poison_flags(bank, record, set_index)
        if result == "tag_error":
            self.uncorrectable += 1
            self.model.stats["errors_uncorrectable"] += 1
        self.tag_finder(bank, record, set_index)
        for key in [key for key in self.data_faults if key[0] == bank.bank_id]:
            self.data_finder(key, record, set_index)

    def tag_finder(self, bank, record, set_index):
        fault = self.tag_faults.pop((bank.bank_id, set_index), None)
        tag_error = record["result"] == "tag_error"
        if fault is None:
            if tag_error and self.tracking:
                raise self.mismatch("tag error in set %d, where no uncorrectable fault is "
                                    "outstanding" % set_index)
            return
        if fault.bits == 1:
            if tag_error:
                raise self.mismatch("tag error in set %d, whose fault is correctable"
                                    % set_index)
            self.count(1, 1)
            return
        if not tag_error or not (record["inval"] >> fault.way) & 1:
            raise self.mismatch("uncorrectable tag fault in way %d of set %d not reported by "
                                "the first operation on the set" % (fault.way, set_index))

    def poison_way(self, bank, fault, extracted=None):
        # An uncorrectable error poisons every data line of its way, and no zero line. An extracted
        # line takes the poison of its own failing read at once.
        way = bank.ways[fault.set_index][fault.way]
        for line in range(LINES_PER_SB):
            if way is not None and (way.valid >> line) & 1:
                key = (bank.bank_id, way.sb_addr * LINES_PER_SB + line)
                if key not in self.poisoned:
                    self.awaiting[key] = (fault.set_index, fault.way)
        if extracted is not None:
            self.awaiting.pop((bank.bank_id, extracted), None)
            self.poisoned.add((bank.bank_id, extracted))

    def poison_record(self, bank, record):
        # the poison operation marks the waiting lines that its way still holds
        place = (self.model.split(record)[3], record["way"])
        for key in [key for key in self.awaiting if key[0] == bank.bank_id]:
            if self.awaiting[key] == place and bank.resident.get(key[1]) == place[1]:
                del self.awaiting[key]
                self.poisoned.add(key)

    def clear_poison(self, key):
        self.poisoned.discard(key)
        self.awaiting.pop(key, None)

    def poison_flags(self, bank, record, set_index):
        op = record["op"]
        if op == "fill":
            key = (bank.bank_id, record["line"])
            self.awaiting.pop(key, None)
            if key in self.poisoned:
                self.model.stats["poison_checks"] += 1
                if not record["poison"]:
                    raise self.mismatch("fill of poisoned line 0x%09x without its poison"
                                        % record["line"])
            if record["victim"]:
                for line in range(LINES_PER_SB):
                    if (record["victim_lines"] | record["victim_zero"]) >> line & 1:
                        self.clear_poison(
                            (bank.bank_id, record["victim_sb"] * LINES_PER_SB + line))
        elif op == "write" and record["result"] == "hit" and record["wmask"] == FULL_MASK:
            self.clear_poison((bank.bank_id, record["line"]))
        elif op == "write" and record["result"] == "hit" and record["extract"]:
            # a partial write keeps the poison, but a line that leaves its way waits for none
            self.awaiting.pop((bank.bank_id, record["line"]), None)
        elif record["result"] == "tag_error" or op == "maint":
            ways = bank.ways[set_index]
            mask = record.get("inval", 0) if record["result"] == "tag_error" else 0
            for way_index, way in enumerate(ways):
                if way is None:
                    continue
                lines = way.resident() if (mask >> way_index) & 1 else 0
                if op == "maint" and way_index == record["way"] and \
                        record["line"] >> 2 == way.sb_addr:
                    lines |= record["drop"]
                for line in range(LINES_PER_SB):
                    if (lines >> line) & 1:
                        self.clear_poison((bank.bank_id, way.sb_addr * LINES_PER_SB + line))

    def data_finder(self, key, record, set_index):
        fault = self.data_faults[key]
        line_addr = key[1]
        op = record["op"]
        if set_index != fault.set_index:
            return
        if record["result"] == "tag_error":
            if (record["inval"] >> fault.way) & 1:
                del self.data_faults[key]
            return
        if op == "read":
            if record["result"] == "hit" and record["line"] == line_addr:
                self.count(fault.bits, len(fault.macros))
                if fault.bits == 1:
                    del self.data_faults[key]
                else:
                    self.poison_way(self.model.banks[key[0]], fault)
        elif op == "write":
            if record["result"] == "hit" and record["line"] == line_addr:
                self.write_hit(key, fault, record)
        elif op == "fill":
            line_bit = 1 << (line_addr & 3)
            if record["victim"] and record["way"] == fault.way and \
                    record["victim_sb"] == line_addr >> 2 and record["victim_lines"] & line_bit:
                if record["victim_dirty"] & line_bit:
                    self.count(fault.bits, len(fault.macros))
                del self.data_faults[key]
        elif op == "maint":
            line_bit = 1 << (line_addr & 3)
            if record["way"] == fault.way and record["line"] >> 2 == line_addr >> 2:
                if record["wb"] & line_bit:
                    self.count(fault.bits, len(fault.macros))
                    if fault.bits == 1:
                        del self.data_faults[key]
                if record["drop"] & line_bit:
                    self.data_faults.pop(key, None)

    def write_hit(self, key, fault, record):
        wmask = record["wmask"]
        bank = self.model.banks[key[0]]
        if record["extract"]:
            # the old data is read unless the write covers the whole line, and the line leaves
            if wmask != FULL_MASK:
                self.count(fault.bits, len(fault.macros))
                if fault.bits == 2:
                    self.poison_way(bank, fault, key[1])
            del self.data_faults[key]
            return
        fields = [(wmask >> (MACRO_BYTES * macro)) & MACRO_MASK for macro in range(MACROS)]
        partial = {macro for macro in range(MACROS) if 0 < fields[macro] < MACRO_MASK}
        whole = {macro for macro in range(MACROS) if fields[macro] == MACRO_MASK}
        found = fault.macros & partial
        self.count(fault.bits, len(found))
        if fault.bits == 2 and found:
            self.poison_way(bank, fault)
            # an uncorrectable read of a partial write stops the whole write
            return
        fault.macros -= whole
        if fault.bits == 1:
            fault.macros -= found
        if not fault.macros:
            del self.data_faults[key]
