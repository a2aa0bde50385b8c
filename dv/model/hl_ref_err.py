import collections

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
    "inject": {"cycle", "bank", "target", "bits"},
    "errlog": {"cycle", "bank", "type", "set", "way", "macro", "overflow"},
}
TEXT_FIELDS = {"target"}
TARGETS = ("tag", "data")

# operations that look up every way of their set
FINDERS = ("read", "write", "fill", "maint")

# ERR_INFO.TYPE of tag and data errors, by target and bits
ERROR_TYPES = {("tag", 1): 1, ("tag", 2): 2, ("data", 1): 3, ("data", 2): 4}
ALL_WAYS = (1 << 16) - 1

# Data operations leave the tag pipeline in decision order through a queue of eight, so a
# data write decided this many cycles before an arm can still be the first one loaded after it.
ARM_LOOKBACK = 128
# the arm is in place this many cycles after its inject record, the APB write included
ARM_DELAY = 16
# A partial write hit writes its macros in s4, three cycles after it issues, while a full write
# writes them as it issues, so a full write decided up to this many cycles after the first write
# known to follow the arm can still reach the macros before it.
LATE_WRITE_LAG = 4
# most combinations of unresolved injections tried at one counter check
COMBINATIONS = 4096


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


class Tally:
    """Errors counted, lines poisoned, errors the log may name and internal operations owed."""

    def __init__(self):
        self.corrected = 0
        self.uncorrectable = 0
        self.poisoned = set()
        # Lines of a failing way wait for a poison record of that set and way, because a line that
        # leaves the way before it is left out of the poison.
        self.awaiting = {}
        # [cycle, type, bank, set, ways, macro, claimed], with macro 0 for tag errors
        self.events = []
        # (op, bank, line, way): scrub_data or poison records owed and seen
        self.owed = collections.Counter()
        self.seen = collections.Counter()
        # (bank, line, way): macros of the data scrubs owed, in the order they are admitted
        self.scrub_macros = collections.defaultdict(collections.deque)

    def count(self, bits, number):
        if bits == 1:
            self.corrected += number
        else:
            self.uncorrectable += number

    def event(self, cycle, error_type, bank_id, set_index, ways, macro):
        self.events.append([cycle, error_type, bank_id, set_index, ways, macro, False])

    def matching_event(self, record):
        for event in self.events:
            cycle, error_type, bank_id, set_index, ways, macro, claimed = event
            if claimed or cycle > record["cycle"] or error_type != record["type"]:
                continue
            if bank_id != record["bank"] or set_index != record["set"]:
                continue
            if not (ways >> record["way"]) & 1:
                continue
            if macro != record["macro"]:
                continue
            return event
        return None

    def unpaid(self):
        return {key: self.owed[key] - self.seen[key] for key in self.owed
                if self.owed[key] != self.seen[key]}


class Hypothesis(Tally):
    """One write that may have taken an armed data injection, and the errors that then follow."""

    def __init__(self, cycle, line_addr, fault):
        super().__init__()
        self.cycle = cycle
        self.line_addr = line_addr
        self.fault = fault


class Injection:
    """An armed injection whose write is not known, located by the errors it gives."""

    def __init__(self, record):
        self.cycle = record["cycle"]
        self.bank_id = record["bank"]
        self.target = record["target"]
        self.bits = record["bits"]
        self.hypotheses = []
        self.window_open = True
        self.first_after = None
        self.resolved = False


class ErrorReplay(Tally):
    """Injected faults, the errors their finders must report and the two error counters."""

    def __init__(self, model, mismatch, log_error):
        super().__init__()
        self.model = model
        self.mismatch = mismatch
        self.log_error = log_error
        self.tracking = False
        # set by inject records, whose faults are located from the errors they give
        self.loaded = False
        self.tag_faults = {}
        self.data_faults = {}
        self.injections = []
        # recent operations of each bank, where the write that took an arm may already be
        self.history = collections.defaultdict(collections.deque)
        # sets with an uncorrectable tag error reported and their invalidating scrub still due
        self.tag_error_open = {}
        # corrected tag errors in the log ahead of their scrub
        self.tag_entries_early = collections.Counter()
        model.stats.update(faults=0, error_count_checks=0, errors_corrected=0,
                           errors_uncorrectable=0, poison_checks=0)

    def count(self, bits, number):
        super().count(bits, number)
        if bits == 1:
            self.model.stats["errors_corrected"] += number
        else:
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
        self.injections = [injection for injection in self.injections
                           if injection.bank_id != bank_id]
        self.history[bank_id].clear()
        self.tag_error_open = {key: ways for key, ways in self.tag_error_open.items()
                               if key[0] != bank_id}
        self.scrub_macros = collections.defaultdict(
            collections.deque, {key: macros for key, macros in self.scrub_macros.items()
                                if key[0] != bank_id})
        for tally in self.hypotheses():
            tally.corrected = tally.uncorrectable = 0

    def register_write(self, record):
        for tally in [self] + self.hypotheses():
            if record["addr"] == REG_ERR_CORRECTED:
                tally.corrected = 0
            elif record["addr"] == REG_ERR_UNCORRECTABLE:
                tally.uncorrectable = 0

    def pending(self, bank_id=None, target=None, bits=None):
        return [injection for injection in self.injections if not injection.resolved and
                (bank_id is None or injection.bank_id == bank_id) and
                (target is None or injection.target == target) and
                (bits is None or injection.bits == bits)]

    def hypotheses(self):
        return [hypothesis for injection in self.pending() for hypothesis in injection.hypotheses]

    # records of the testbench

    def apply_record(self, record):
        if record.kind == "errcnt":
            self.check_counts(record)
            return
        if record.kind == "inject":
            self.arm(record)
            return
        if record.kind == "errlog":
            self.check_entry(record)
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

    def expect_injections(self):
        # a log with inject records is checked this way from its start
        if not self.loaded:
            self.model.stats.update(injections=0, injections_located=0, hypotheses=0,
                                    log_entries=0, log_overflows=0, owed_checks=0,
                                    tag_error_repeats=0)
        self.tracking = self.loaded = True

    def arm(self, record):
        if record["target"] not in TARGETS or record["bits"] not in (1, 2) or \
                not 0 <= record["bank"] < len(self.model.banks):
            raise self.log_error("line %d: injection target, bits or bank out of range"
                                 % record.lineno)
        self.expect_injections()
        self.model.stats["injections"] += 1
        injection = Injection(record)
        self.injections.append(injection)
        if injection.target == "data":
            for old in self.history[injection.bank_id]:
                if old["cycle"] >= injection.cycle - ARM_LOOKBACK:
                    self.add_candidate(injection, old)

    # the write that took a data injection

    def written_macros(self, record):
        op = record["op"]
        if op == "fill" and record["result"] != "tag_error" and record["placed"] and \
                not record.get("zero", 0):
            return slot_macros(record.get("class", CLASS_64), record.get("slot", 0))
        if op == "write" and record["result"] == "hit" and not record.get("extract", 0):
            wmask = record["wmask"]
            touched = {macro for macro in range(MACROS)
                       if (wmask >> (MACRO_BYTES * macro)) & MACRO_MASK}
            return touched & slot_macros(record.get("class", CLASS_64), record.get("slot", 0))
        return set()

    def add_candidate(self, injection, record):
        macros = self.written_macros(record)
        if not macros:
            return
        set_index = self.model.split(record)[3]
        fault = DataFault(set_index, record["way"], macros, injection.bits)
        hypothesis = Hypothesis(record["cycle"], record["line"], fault)
        bank = self.model.banks[injection.bank_id]
        for later in self.history[injection.bank_id]:
            if later.lineno > record.lineno:
                self.advance(hypothesis, bank, later)
        injection.hypotheses.append(hypothesis)
        self.model.stats["hypotheses"] += 1
        if injection.first_after is None and record["cycle"] >= injection.cycle + ARM_DELAY:
            injection.first_after = record["cycle"]
        if injection.first_after is not None and \
                record["cycle"] >= injection.first_after + LATE_WRITE_LAG:
            injection.window_open = False

    def advance(self, tally, bank, record):
        # One operation against one hypothesis. Its poison is followed after the fault has left
        # the array, because lines of the way still wait for their poison record.
        if tally.fault is None and not tally.poisoned and not tally.awaiting:
            return
        if record["op"] == "poison":
            self.poison_record(tally, bank, record)
            return
        if record["op"] not in FINDERS or (record["op"] == "maint" and record["mnt"] == "clear"):
            return
        set_index = record["set"] if record["op"] == "maint" else self.model.split(record)[3]
        self.poison_flags(bank, record, set_index, [tally])
        if tally.fault is None:
            return
        if not self.data_finder(tally, bank, tally.fault, tally.line_addr, record, set_index):
            tally.fault = None

    def resolve(self, injection, hypothesis):
        injection.resolved = True
        injection.hypotheses = [hypothesis]
        self.model.stats["injections_located"] += 1
        self.count(1, hypothesis.corrected)
        self.count(2, hypothesis.uncorrectable)
        self.poisoned |= hypothesis.poisoned
        self.awaiting.update(hypothesis.awaiting)
        self.events += hypothesis.events
        self.owed += hypothesis.owed
        self.seen += hypothesis.seen
        for key, macros in hypothesis.scrub_macros.items():
            self.scrub_macros[key].extend(macros)
        if hypothesis.fault is not None:
            self.data_faults[(injection.bank_id, hypothesis.line_addr)] = hypothesis.fault

    def keep(self, injection, hypotheses, why):
        if not hypotheses:
            raise self.mismatch("no write of bank %d after the %s injection armed at cycle %d "
                                "%s" % (injection.bank_id, injection.target, injection.cycle, why))
        injection.hypotheses = hypotheses
        if len(hypotheses) == 1 and not injection.window_open:
            self.resolve(injection, hypotheses[0])

    # error log entries and counters

    def check_entry(self, record):
        self.model.stats["log_entries"] += 1
        self.model.stats["log_overflows"] += record["overflow"]
        error_type = record["type"]
        if error_type not in ERROR_TYPES.values():
            raise self.mismatch("error log entry of type %d, where only tag and data errors "
                                "were injected" % error_type)
        if error_type in (1, 2) and record["macro"] != 0:
            raise self.mismatch("tag error entry with MACRO %d" % record["macro"])
        event = self.matching_event(record)
        if event is not None:
            event[6] = True
            return
        if error_type == 1 and self.pending(record["bank"], "tag", 1):
            # reported before the scrub that locates it
            self.tag_entries_early[(record["bank"], record["set"])] += 1
            return
        for injection in self.pending(record["bank"], "data", error_type - 2):
            matches = []
            for hypothesis in injection.hypotheses:
                event = hypothesis.matching_event(record)
                if event is not None:
                    event[6] = True
                    matches.append(hypothesis)
            if matches:
                self.keep(injection, matches, "matches the error log entry")
                return
        raise self.mismatch("error log entry type %d, bank %d, set %d, way %d, macro %d matches "
                            "no error the model found" % (error_type, record["bank"],
                                                           record["set"], record["way"],
                                                           record["macro"]))

    def check_counts(self, record):
        self.model.stats["error_count_checks"] += 1
        logged = (record["corrected"], record["uncorrectable"])
        if self.loaded:
            self.settle()
        injections = [injection for injection in self.pending(target="data")
                      if injection.hypotheses]
        options = {(self.corrected, self.uncorrectable): None}
        for injection in injections:
            choices = {(h.corrected, h.uncorrectable) for h in injection.hypotheses}
            options = {(a + c, u + v): None for a, u in options for c, v in choices}
            if len(options) > COMBINATIONS:
                raise self.mismatch("more than %d outcomes of the unresolved injections"
                                    % COMBINATIONS)
        if logged not in options:
            expected = (self.corrected, self.uncorrectable)
            text = ("error counters read %d corrected and %d uncorrectable, model counts %d and %d"
                    % (logged + expected))
            if injections:
                text += (" and %d unresolved injections add none of the differences"
                         % len(injections))
            if self.model.stats.get("tag_error_repeats"):
                text += (", counting %d repeated reports of uncorrectable tag errors ahead of "
                         "their scrubs" % self.model.stats["tag_error_repeats"])
            raise self.mismatch(text)
        kept = []
        for index, injection in enumerate(injections):
            others = {(self.corrected, self.uncorrectable)}
            for other in injections[:index] + injections[index + 1:]:
                choices = {(h.corrected, h.uncorrectable) for h in other.hypotheses}
                others = {(a + c, u + v) for a, u in others for c, v in choices}
            kept.append([h for h in injection.hypotheses
                         if (logged[0] - h.corrected, logged[1] - h.uncorrectable) in others])
        for injection, hypotheses in zip(injections, kept):
            self.keep(injection, hypotheses, "gives the counts read")

    def settle(self):
        # With no request in flight every error found has had its scrub or poison operation.
        for key, difference in sorted(self.unpaid().items()):
            op, bank_id, line_addr, way = key
            raise self.mismatch("%d %s operations owed in bank %d for line 0x%09x in way %d and "
                                "%d logged" % (self.owed[key], op, bank_id, line_addr, way,
                                               self.seen[key]))
        for key in self.tag_error_open:
            raise self.mismatch("uncorrectable tag error in set %d of bank %d without its scrub"
                                % (key[1], key[0]))
        for key, number in self.tag_entries_early.items():
            if number:
                raise self.mismatch("corrected tag error logged in set %d of bank %d without a "
                                    "tag scrub there" % (key[1], key[0]))
        for injection in self.pending(target="data"):
            injection.window_open = False
            kept = [h for h in injection.hypotheses if not h.unpaid()]
            if injection.hypotheses and not kept:
                hypothesis = injection.hypotheses[0]
                key = sorted(hypothesis.unpaid())[0]
                op, bank_id, line_addr, way = key
                raise self.mismatch("%d %s operations owed in bank %d for line 0x%09x in way %d "
                                    "and %d logged, or more under another write that may have "
                                    "taken the injection armed at cycle %d"
                                    % (hypothesis.owed[key], op, bank_id, line_addr, way,
                                       hypothesis.seen[key], injection.cycle))
            self.keep(injection, kept, "owes no scrub or poison operation that was not logged")
        self.model.stats["owed_checks"] += 1

    # operations, before the model applies them

    def before_op(self, bank, record):
        op = record["op"]
        result = record["result"]
        if self.loaded:
            self.note_op(bank, record)
        elif op == "scrub_data":
            self.scrubbed(self, bank, record)
        if op == "poison":
            self.poison_record(self, bank, record)
            return
        if op == "maint" and record["mnt"] == "clear":
            return
        if op not in FINDERS:
            return
        set_index = record["set"] if op == "maint" else self.model.split(record)[3]
        if not 0 <= set_index < self.model.num_sets:
            return
        self.poison_flags(bank, record, set_index, [self])
        if result == "tag_error":
            self.count(2, 1)
            self.event(record["cycle"], 2, bank.bank_id, set_index, record["inval"], 0)
        self.tag_finder(bank, record, set_index)
        for key in [key for key in self.data_faults if key[0] == bank.bank_id]:
            if not self.data_finder(self, bank, self.data_faults[key], key[1], record, set_index):
                del self.data_faults[key]

    def note_op(self, bank, record):
        # injections of unknown place: their candidate writes, hypotheses and internal operations
        op = record["op"]
        for injection in self.pending(bank.bank_id, "data"):
            for hypothesis in injection.hypotheses:
                self.advance(hypothesis, bank, record)
            if injection.window_open:
                self.add_candidate(injection, record)
        if op in ("scrub_data", "poison"):
            self.internal_op(bank, record)
        elif op == "scrub_tag":
            self.tag_scrub(bank, record)
        history = self.history[bank.bank_id]
        history.append(record)
        while history and history[0]["cycle"] < record["cycle"] - ARM_LOOKBACK:
            history.popleft()

    def internal_op(self, bank, record):
        key = (record["op"], bank.bank_id, record["line"], record["way"])
        if self.owed[key] > self.seen[key]:
            self.seen[key] += 1
            self.scrubbed(self, bank, record)
            return
        for injection in self.pending(bank.bank_id, "data"):
            matches = [h for h in injection.hypotheses if h.owed[key] > h.seen[key]]
            if matches:
                for hypothesis in matches:
                    hypothesis.seen[key] += 1
                    self.scrubbed(hypothesis, bank, record)
                self.keep(injection, matches, "explains it")
                return
        raise self.mismatch("%s of line 0x%09x in way %d, which no error found there owes"
                            % (record["op"], record["line"], record["way"]))

    def scrubbed(self, tally, bank, record):
        # A corrected macro stays in error until a data scrub of it passes the tag pipeline, so
        # every finder decided before that finds it again and owes a scrub of its own.
        if record["op"] != "scrub_data":
            return
        macros = tally.scrub_macros.get((bank.bank_id, record["line"], record["way"]))
        if not macros:
            return
        macro = macros.popleft()
        if isinstance(tally, Hypothesis):
            fault = tally.fault if tally.line_addr == record["line"] else None
        else:
            fault = self.data_faults.get((bank.bank_id, record["line"]))
        if fault is None or fault.bits != 1 or fault.way != record["way"]:
            return
        fault.macros.discard(macro)
        if fault.macros:
            return
        if isinstance(tally, Hypothesis):
            tally.fault = None
        else:
            del self.data_faults[(bank.bank_id, record["line"])]

    def tag_scrub(self, bank, record):
        set_index = (record["line"] >> 2 >> 2) & (self.model.num_sets - 1)
        key = (bank.bank_id, set_index)
        if key in self.tag_error_open:
            del self.tag_error_open[key]
            return
        if record["result"] != "none":
            raise self.mismatch("tag scrub of set %d finds an uncorrectable error that no "
                                "request reported" % set_index)
        injections = self.pending(bank.bank_id, "tag", 1)
        if not injections:
            raise self.mismatch("tag scrub of set %d without a corrected tag error to rewrite"
                                % set_index)
        injections[0].resolved = True
        self.model.stats["injections_located"] += 1
        self.count(1, 1)
        if self.tag_entries_early[key]:
            self.tag_entries_early[key] -= 1
        else:
            self.event(record["cycle"], 1, bank.bank_id, set_index, ALL_WAYS, 0)

    def tag_finder(self, bank, record, set_index):
        fault = self.tag_faults.pop((bank.bank_id, set_index), None)
        tag_error = record["result"] == "tag_error"
        if fault is None:
            if tag_error and self.loaded:
                self.loaded_tag_error(bank, record, set_index)
            elif tag_error and self.tracking:
                raise self.mismatch("tag error in set %d, where no uncorrectable fault is "
                                    "outstanding" % set_index)
            return
        if fault.bits == 1:
            if tag_error:
                raise self.mismatch("tag error in set %d, whose fault is correctable"
                                    % set_index)
            self.count(1, 1)
            self.event(record["cycle"], 1, bank.bank_id, set_index, 1 << fault.way, 0)
            return
        if not tag_error or not (record["inval"] >> fault.way) & 1:
            raise self.mismatch("uncorrectable tag fault in way %d of set %d not reported by "
                                "the first operation on the set" % (fault.way, set_index))

    def loaded_tag_error(self, bank, record, set_index):
        # every operation that meets the error before its scrub reports it
        key = (bank.bank_id, set_index)
        if key in self.tag_error_open:
            self.model.stats["tag_error_repeats"] += 1
            if record["inval"] != self.tag_error_open[key]:
                raise self.mismatch("tag error in set %d invalidates ways 0x%04x, earlier "
                                    "reports 0x%04x" % (set_index, record["inval"],
                                                        self.tag_error_open[key]))
            return
        injections = self.pending(bank.bank_id, "tag", 2)
        if not injections or not record["inval"]:
            raise self.mismatch("tag error in set %d, where no uncorrectable injection is "
                                "outstanding" % set_index)
        injections[0].resolved = True
        self.model.stats["injections_located"] += 1
        self.tag_error_open[key] = record["inval"]

    def poison_way(self, tally, bank, fault, extracted=None):
        # An uncorrectable error poisons every data line of its way, and no zero line. An extracted
        # line takes the poison of its own failing read at once.
        way = bank.ways[fault.set_index][fault.way]
        for line in range(LINES_PER_SB):
            if way is not None and (way.valid >> line) & 1:
                key = (bank.bank_id, way.sb_addr * LINES_PER_SB + line)
                if key not in tally.poisoned:
                    tally.awaiting[key] = (fault.set_index, fault.way)
        if extracted is not None:
            tally.awaiting.pop((bank.bank_id, extracted), None)
            tally.poisoned.add((bank.bank_id, extracted))

    def poison_record(self, tally, bank, record):
        # the poison operation marks the waiting lines that its way still holds
        place = (self.model.split(record)[3], record["way"])
        for key in [key for key in tally.awaiting if key[0] == bank.bank_id]:
            if tally.awaiting[key] == place and bank.resident.get(key[1]) == place[1]:
                del tally.awaiting[key]
                tally.poisoned.add(key)

    @staticmethod
    def clear_poison(tallies, key):
        for tally in tallies:
            tally.poisoned.discard(key)
            tally.awaiting.pop(key, None)

    def poison_flags(self, bank, record, set_index, tallies):
        op = record["op"]
        if op == "fill":
            key = (bank.bank_id, record["line"])
            for tally in tallies:
                tally.awaiting.pop(key, None)
            if self in tallies and key in self.poisoned:
                self.model.stats["poison_checks"] += 1
                if not record["poison"]:
                    raise self.mismatch("fill of poisoned line 0x%09x without its poison"
                                        % record["line"])
            if record["victim"]:
                for line in range(LINES_PER_SB):
                    if (record["victim_lines"] | record["victim_zero"]) >> line & 1:
                        self.clear_poison(
                            tallies, (bank.bank_id, record["victim_sb"] * LINES_PER_SB + line))
        elif op == "write" and record["result"] == "hit" and record["wmask"] == FULL_MASK:
            self.clear_poison(tallies, (bank.bank_id, record["line"]))
        elif op == "write" and record["result"] == "hit" and record["extract"]:
            # a partial write keeps the poison, but a line that leaves its way waits for none
            for tally in tallies:
                tally.awaiting.pop((bank.bank_id, record["line"]), None)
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
                        self.clear_poison(
                            tallies, (bank.bank_id, way.sb_addr * LINES_PER_SB + line))

    def found(self, tally, bank, fault, record, macros, owes):
        # the errors of the macros read, and the scrub or poison operation the finder then owes
        tally.count(fault.bits, len(macros))
        error_type = 3 if fault.bits == 1 else 4
        for macro in sorted(macros):
            tally.event(record["cycle"], error_type, bank.bank_id, fault.set_index,
                        1 << fault.way, macro)
        if owes and macros:
            if fault.bits == 1:
                tally.owed[("scrub_data", bank.bank_id, record["line"], fault.way)] += len(macros)
                tally.scrub_macros[(bank.bank_id, record["line"], fault.way)].extend(
                    sorted(macros))
            else:
                tally.owed[("poison", bank.bank_id, record["line"], fault.way)] += 1

    def data_finder(self, tally, bank, fault, line_addr, record, set_index):
        # False once the fault has left the array
        op = record["op"]
        if set_index != fault.set_index:
            return True
        if record["result"] == "tag_error":
            return not (record["inval"] >> fault.way) & 1
        if op == "read":
            if record["result"] == "hit" and record["line"] == line_addr:
                self.found(tally, bank, fault, record, fault.macros, True)
                if fault.bits == 2:
                    self.poison_way(tally, bank, fault)
        elif op == "write":
            if record["result"] == "hit" and record["line"] == line_addr:
                return self.write_hit(tally, bank, fault, record)
        elif op == "fill":
            line_bit = 1 << (line_addr & 3)
            if record["victim"] and record["way"] == fault.way and \
                    record["victim_sb"] == line_addr >> 2 and record["victim_lines"] & line_bit:
                if record["victim_dirty"] & line_bit:
                    self.written_back(tally, bank, fault, line_addr, record)
                return False
        elif op == "maint":
            line_bit = 1 << (line_addr & 3)
            if record["way"] == fault.way and record["line"] >> 2 == line_addr >> 2:
                if record["wb"] & line_bit:
                    self.written_back(tally, bank, fault, line_addr, record)
                    if fault.bits == 1:
                        return False
                if record["drop"] & line_bit:
                    return False
        return True

    def written_back(self, tally, bank, fault, line_addr, record):
        # Memory takes the line as read, so an uncorrectable macro leaves its data unknown. Under
        # an unresolved injection this is done for every write that may have taken it.
        self.found(tally, bank, fault, record, fault.macros, False)
        if fault.bits == 2:
            self.model.forget(line_addr)

    def write_hit(self, tally, bank, fault, record):
        wmask = record["wmask"]
        if record["extract"]:
            # the old data is read unless the write covers the whole line, and the line leaves
            if wmask != FULL_MASK:
                self.found(tally, bank, fault, record, fault.macros, True)
                if fault.bits == 2:
                    self.poison_way(tally, bank, fault, record["line"])
            return False
        fields = [(wmask >> (MACRO_BYTES * macro)) & MACRO_MASK for macro in range(MACROS)]
        partial = {macro for macro in range(MACROS) if 0 < fields[macro] < MACRO_MASK}
        whole = {macro for macro in range(MACROS) if fields[macro] == MACRO_MASK}
        found = fault.macros & partial
        self.found(tally, bank, fault, record, found, True)
        if fault.bits == 2 and found:
            self.poison_way(tally, bank, fault)
            # an uncorrectable read of a partial write stops the whole write
            return True
        fault.macros = fault.macros - whole
        if fault.bits == 1:
            fault.macros = fault.macros - found
        return bool(fault.macros)
