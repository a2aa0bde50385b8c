import collections

COUNTERS = 256
COUNTER_MAX = 7
COUNTER_RESET = 4
ACCURACY_MAX = 31
ACCURACY_LOAD = 24
ENTRIES = 32
QUEUE_DEPTH = 8
LINES_PER_SB = 4

# op-way event kinds
KIND_DEMAND = 0
KIND_NO_MSHR = 1
KIND_PLACED = 2
KIND_NOT_PLACED = 3

OP_DELTAS = {KIND_DEMAND: 1, KIND_NO_MSHR: 0, KIND_PLACED: 0, KIND_NOT_PLACED: -1}

# candidate order per demand line, nearest first, the higher index first at equal distance
ORDERS = ((1, 2, 3), (2, 0, 3), (3, 1, 0), (2, 1, 0))

Entry = collections.namedtuple("Entry", "shadow line index")
Candidate = collections.namedtuple("Candidate", "line port index queue")


def signature_index(signature):
    return (signature & 0xFF) ^ ((signature >> 8) & 0xFF)


def clamp(value, high):
    return min(max(value, 0), high)


class Registers:
    def __init__(self, en=0, port_mask=0xF, degree=3, issue=4, room=2):
        self.en = en
        self.port_mask = port_mask
        self.degree = degree
        self.issue = issue
        self.room = room

    @classmethod
    def from_ctrl(cls, ctrl):
        return cls(ctrl & 1, (ctrl >> 4) & 0xF, (ctrl >> 8) & 3, (ctrl >> 12) & 7,
                   (ctrl >> 16) & 7)


class Inputs:
    """The inputs of one cycle, with the events of cycle 5 and the admission of cycle 0."""

    def __init__(self, regs=None, trigger=None, op=None, fill=None, release=None, used=None,
                 late=False, unused=0, take=False, drop=False):
        self.regs = regs if regs is not None else Registers()
        # (line, signature, port, cand, room)
        self.trigger = trigger
        # (kind, line)
        self.op = op
        # (placed, line)
        self.fill = fill
        self.release = release
        self.used = used
        self.late = late
        self.unused = unused
        self.take = take
        self.drop = drop


class Prefetcher:
    """One bank's prefetcher, stepped once per clock cycle."""

    def __init__(self):
        self.reset()

    def reset(self):
        self.counters = [COUNTER_RESET] * COUNTERS
        self.accuracy = ACCURACY_LOAD
        self.enabled = False
        self.clear()

    def clear(self):
        self.trigger = None
        self.lost = None
        self.candidates = []
        self.queue = []
        self.filter = [None] * ENTRIES
        self.pointer = 0
        self.accuracy_change = None
        # F1 holds (line, delta) per source and the used signature, F2 holds (entry, index, delta)
        self.f1_events = []
        self.f1_used = None
        self.f2_matches = []
        self.f2_used = None

    def holds_discarded(self):
        """The registers, but for the filter, whose content the disable throws away."""
        return bool(self.trigger or self.candidates or self.queue
                    or self.accuracy_change is not None or self.f1_events
                    or self.f1_used is not None)

    def busy(self):
        return (self.holds_discarded() or self.lost is not None or bool(self.f2_matches)
                or self.f2_used is not None)

    def head(self):
        """The queue head offered in this cycle, as (line, port), or None."""
        if not self.enabled or not self.queue:
            return None
        return self.queue[0]

    def thresholds(self, regs):
        if self.accuracy >= 16:
            raise_by = 0
        elif self.accuracy >= 8:
            raise_by = 2
        else:
            raise_by = 4
        return min(regs.issue + raise_by, COUNTER_MAX), min(regs.room + raise_by, COUNTER_MAX)

    def step(self, inputs):
        """Advance one cycle, returning its records in log order and the lines dropped in it."""
        regs = inputs.regs
        first_on = regs.en and not self.enabled
        first_off = self.enabled and not regs.en
        records = []
        dropped = 0

        if first_on:
            records.append(("pfload", dict(value=regs.issue)))
            self.load(inputs)
            return records, 0
        if not self.enabled:
            return records, 0
        if first_off:
            return self.disable_cycle(records)

        # evaluation, which reads the counters before this cycle's training
        freed = {entry for entry, _, _ in self.f2_matches}
        evaluated = False
        pft = None
        if self.trigger is not None and not self.candidates:
            pft = self.evaluate(regs, freed)
            evaluated = True
            records.append(("pft", pft))
        self.train(records)
        if self.lost is not None:
            line, port = self.lost
            records.append(("pft", dict(line=line, port=port, lost=1)))
            self.lost = None

        # candidate register
        inserted = None
        pushed = None
        if self.candidates:
            candidate = self.candidates.pop(0)
            slot = None
            if candidate.queue and len(self.queue) >= QUEUE_DEPTH:
                action = "full"
                dropped += 1
            else:
                slot = self.free_entry(freed)
                if slot is None:
                    action = "nofilter"
                    if candidate.queue:
                        dropped += 1
                else:
                    action = "queue" if candidate.queue else "shadow"
                    inserted = (slot, Entry(not candidate.queue, candidate.line, candidate.index))
                    if candidate.queue:
                        pushed = (candidate.line, candidate.port)
            records.append(("pfcand", dict(line=candidate.line, action=action, slot=slot)))
        if evaluated:
            self.candidates = pft.pop("selected")

        # F1 stage against the filter as it stands after this cycle's removals and insertion
        view = list(self.filter)
        for entry in freed:
            view[entry] = None
        if inserted is not None:
            view[inserted[0]] = inserted[1]
        matches = []
        for line, delta in self.f1_events:
            for entry in range(ENTRIES):
                if view[entry] is not None and view[entry].line == line:
                    matches.append((entry, view[entry].index, delta))
                    break
        used_index = None if self.f1_used is None else signature_index(self.f1_used)

        # admission
        head = self.head()
        if inputs.drop and head is not None:
            records.append(("pfdrop", dict(line=head[0])))
            dropped += 1

        # register updates
        for entry in freed:
            self.filter[entry] = None
        if inserted is not None:
            self.filter[inserted[0]] = inserted[1]
        if head is not None and (inputs.take or inputs.drop):
            self.queue.pop(0)
        if pushed is not None:
            self.queue.append(pushed)
        if self.accuracy_change is not None:
            self.accuracy = clamp(self.accuracy + self.accuracy_change, ACCURACY_MAX)
        if evaluated:
            self.trigger = None
        self.f2_matches = matches
        self.f2_used = used_index
        self.take_inputs(inputs, head)
        return self.ordered(records), dropped

    def load(self, inputs):
        self.counters = [inputs.regs.issue] * COUNTERS
        self.accuracy = ACCURACY_LOAD
        self.clear()
        self.enabled = True
        self.take_inputs(inputs, None)

    def disable_cycle(self, records):
        # F2 still trains in the first cycle with the enable clear
        self.train(records)
        # the lost register and F2 are not emptied unrecorded, so they give no pfflush
        discards = self.holds_discarded() or any(self.filter)
        dropped = len(self.queue) + sum(1 for candidate in self.candidates if candidate.queue)
        # the trigger in its register is lost and logged as such
        if self.trigger is not None:
            records.append(("pft", dict(line=self.trigger["line"], port=self.trigger["port"],
                                        lost=1)))
        if self.lost is not None:
            records.append(("pft", dict(line=self.lost[0], port=self.lost[1], lost=1)))
        if discards:
            records.append(("pfflush", dict(dropped=dropped)))
        self.clear()
        self.enabled = False
        return self.ordered(records), dropped

    def take_inputs(self, inputs, head):
        regs = inputs.regs
        if inputs.trigger is not None:
            line, signature, port, cand, room = inputs.trigger
            if (regs.port_mask >> port) & 1:
                if self.trigger is None:
                    self.trigger = dict(line=line, sig=signature, port=port, cand=cand, room=room)
                else:
                    self.lost = (line, port)
        events = []
        if inputs.op is not None:
            kind, line = inputs.op
            events.append((line, OP_DELTAS[kind]))
        if inputs.fill is not None:
            placed, line = inputs.fill
            events.append((line, 0 if placed else -1))
        if inputs.release is not None:
            events.append((inputs.release, -1))
        if inputs.drop and head is not None:
            events.append((head[0], 0))
        self.f1_events = events
        self.f1_used = inputs.used
        change = int(inputs.used is not None) + int(bool(inputs.late)) - inputs.unused
        active = inputs.used is not None or inputs.late or inputs.unused
        self.accuracy_change = change if active else None

    def train(self, records):
        deltas = collections.OrderedDict()
        for _, index, delta in self.f2_matches:
            if delta:
                deltas[index] = deltas.get(index, 0) + delta
        if self.f2_used is not None:
            deltas[self.f2_used] = deltas.get(self.f2_used, 0) + 1
        for index in sorted(deltas):
            value = clamp(self.counters[index] + deltas[index], COUNTER_MAX)
            self.counters[index] = value
            records.append(("pfc", dict(entry=index, value=value, delta=deltas[index])))

    def evaluate(self, regs, freed):
        trigger = self.trigger
        line = trigger["line"]
        demand = line & 3
        superblock = line >> 2
        index = signature_index(trigger["sig"])
        value = self.counters[index]
        issue, room_th = self.thresholds(regs)

        held = 0
        for entry in range(ENTRIES):
            item = self.filter[entry]
            if item is None or entry in freed or item.line >> 2 != superblock:
                continue
            held |= 1 << (item.line & 3)
        held &= trigger["cand"]

        listed = [i for i in ORDERS[demand] if (trigger["cand"] >> i) & 1 and not (held >> i) & 1]
        selected = listed[:max(regs.degree, 1)]
        if value >= issue:
            queued = len(selected)
        elif value >= room_th:
            queued = min(trigger["room"], len(selected))
        else:
            queued = 0

        candidates = []
        queue_mask = 0
        shadow_mask = 0
        for position, i in enumerate(selected):
            to_queue = position < queued
            if to_queue:
                queue_mask |= 1 << i
            else:
                shadow_mask |= 1 << i
            candidates.append(Candidate((superblock << 2) | i, trigger["port"], index, to_queue))
        return dict(line=line, port=trigger["port"], entry=index, value=value,
                    acc=self.accuracy, issue=issue, roomth=room_th, degree=regs.degree,
                    cand=trigger["cand"], room=trigger["room"], held=held, queue=queue_mask,
                    shadow=shadow_mask, selected=candidates)

    def free_entry(self, freed):
        for entry in range(ENTRIES):
            if self.filter[entry] is None:
                return entry
        for step in range(ENTRIES):
            entry = (self.pointer + step) % ENTRIES
            if self.filter[entry].shadow and entry not in freed:
                self.pointer = (entry + 1) % ENTRIES
                return entry
        return None

    @staticmethod
    def ordered(records):
        order = ("pfload", "pfflush", "pft", "pfcand", "pfdrop", "pfc")
        return sorted(records, key=lambda record: (order.index(record[0]),
                                                   record[1].get("lost", 0)))
