import collections
import os
import sys
import tempfile
import unittest

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))

import hl_ref_pf as pf

# Both traces are cut from the unit test at an enable, which loads the whole state:
#   make test-pf_unit SEED='1 +trace'
#   grep -E '^[0-9]+ (in|head|pf|dropped)' build/work/pf_unit/sim.log > build/pf.trace
#   awk '$1 >= 2381 && $1 < 3508' build/pf.trace > dv/tests/cases/pf/pf_unit_directed.trace
#   awk '$1 >= 277808 && $1 < 279692' build/pf.trace > dv/tests/cases/pf/pf_unit_random.trace
# and a first comment line naming the command.
CASES = os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "tests", "cases", "pf")
TRACES = ("pf_unit_directed.trace", "pf_unit_random.trace")

ACTIONS = ("queue", "shadow", "full", "nofilter")

SB = 0x10000


def line_of(superblock, index):
    return (superblock << 2) | index


def fields_of(words):
    fields = {}
    for word in words:
        key, _, value = word.partition("=")
        fields[key] = value
    return fields


class TraceError(Exception):
    pass


def parse_trace(path):
    """Cycles of the unit's trace, each as its inputs and its observed records."""
    cycles = collections.OrderedDict()
    regs = pf.Registers()
    with open(path) as handle:
        for number, text in enumerate(handle, 1):
            words = text.split()
            if not words or words[0].startswith("#"):
                continue
            try:
                cycle = int(words[0])
                kind = words[1]
            except (IndexError, ValueError):
                raise TraceError("line %d: not a trace line: %r" % (number, text))
            entry = cycles.setdefault(cycle, dict(inputs=None, reset=False, records=[],
                                                  dropped=0, head=None, fields={}))
            if entry["inputs"] is None:
                entry["inputs"] = pf.Inputs(regs=regs)
            inputs = entry["inputs"]
            fields = fields_of(words[2:] if kind != "in" else words[3:])
            try:
                if kind == "in":
                    what = words[2]
                    if what == "reset":
                        entry["reset"] = True
                    elif what == "regs":
                        regs = pf.Registers(int(fields["en"]), int(fields["mask"], 16),
                                            int(fields["degree"]), int(fields["issue"]),
                                            int(fields["room"]))
                        inputs.regs = regs
                    elif what == "trig":
                        inputs.trigger = (int(fields["line"], 16), int(fields["sig"], 16),
                                          int(fields["port"]), int(fields["cand"], 16),
                                          int(fields["room"]))
                    elif what == "op":
                        inputs.op = (int(fields["kind"]), int(fields["line"], 16))
                    elif what == "fill":
                        inputs.fill = (int(fields["placed"]), int(fields["line"], 16))
                    elif what == "rel":
                        inputs.release = int(fields["line"], 16)
                    elif what == "used":
                        inputs.used = int(fields["sig"], 16)
                    elif what == "late":
                        inputs.late = True
                    elif what == "unused":
                        inputs.unused = int(fields["count"])
                    elif what == "take":
                        inputs.take = True
                    elif what == "drop":
                        inputs.drop = True
                    else:
                        raise KeyError(what)
                elif kind == "head":
                    entry["head"] = (int(fields["line"], 16), int(fields["port"]))
                elif kind == "dropped":
                    entry["dropped"] = int(fields["count"])
                elif kind == "pft":
                    record = dict(line=int(fields["line"], 16), port=int(fields["port"]))
                    if fields["lost"] != "0":
                        entry["records"].append(("pft", dict(record, lost=1)))
                        continue
                    for key in ("entry", "value", "acc", "issue", "roomth", "degree", "room"):
                        record[key] = int(fields[key])
                    for key in ("cand", "held", "queue", "shadow"):
                        record[key] = int(fields[key], 16)
                    entry["records"].append(("pft", record))
                elif kind == "pftlost":
                    entry["records"].append(("pft", dict(line=int(fields["line"], 16),
                                                         port=int(fields["port"]), lost=1)))
                elif kind == "pfcand":
                    slot, _, valid = fields["slot"].partition("/")
                    entry["records"].append(("pfcand", dict(
                        line=int(fields["line"], 16), action=ACTIONS[int(fields["action"])],
                        slot=int(slot) if valid == "1" else None)))
                elif kind == "pfc":
                    entry["records"].append(("pfc", dict(entry=int(fields["entry"]),
                                                         value=int(fields["value"]),
                                                         delta=int(fields["delta"]))))
                elif kind == "pfdrop":
                    entry["records"].append(("pfdrop", dict(line=int(fields["line"], 16))))
                elif kind == "pfload":
                    entry["records"].append(("pfload", dict(value=int(fields["value"]))))
                elif kind == "pfflush":
                    entry["records"].append(("pfflush", dict(dropped=int(fields["dropped"]))))
                else:
                    raise KeyError(kind)
            except (KeyError, ValueError, IndexError) as error:
                raise TraceError("line %d: cannot read %r (%s)" % (number, text.strip(), error))
    return cycles


def replay(cycles, limit=20):
    """Step a model through the traced cycles and return the differences found."""
    model = pf.Prefetcher()
    differences = []
    checked = collections.Counter()
    previous = None
    regs = pf.Registers()
    for cycle, entry in cycles.items():
        # cycles without a line have no inputs and no records
        if previous is not None:
            for _ in range(cycle - previous - 1):
                model_records, dropped = model.step(pf.Inputs(regs=regs))
                if model_records or dropped:
                    differences.append((previous + 1, "records in an untraced cycle",
                                        model_records))
        previous = cycle
        if entry["reset"]:
            model.reset()
            continue
        inputs = entry["inputs"]
        regs = inputs.regs
        head = model.head()
        if (inputs.take or inputs.drop) and head != entry["head"]:
            differences.append((cycle, "head", head, entry["head"]))
        model_records, dropped = model.step(inputs)
        observed = entry["records"]
        checked.update(kind for kind, _ in observed)
        if sort_records(model_records) != sort_records(observed):
            differences.append((cycle, "records", model_records, observed))
        if dropped != entry["dropped"]:
            differences.append((cycle, "dropped", dropped, entry["dropped"]))
        if len(differences) >= limit:
            break
    return differences, checked


def sort_records(records):
    return sorted((kind, sorted(fields.items(), key=lambda item: item[0]))
                  for kind, fields in records)


class Bench:
    """Drives a model cycle by cycle and keeps its records."""

    def __init__(self, issue=4, room=2, degree=3):
        self.model = pf.Prefetcher()
        self.regs = pf.Registers(1, 0xF, degree, issue, room)
        self.records = []
        self.dropped = 0
        self.cycle = 0
        self.step()

    def step(self, **inputs):
        records, dropped = self.model.step(pf.Inputs(regs=self.regs, **inputs))
        self.records.extend((self.cycle, kind, fields) for kind, fields in records)
        self.dropped += dropped
        self.cycle += 1
        return records

    def steps(self, count):
        for _ in range(count):
            self.step()

    def set(self, **fields):
        values = dict(en=self.regs.en, port_mask=self.regs.port_mask, degree=self.regs.degree,
                      issue=self.regs.issue, room=self.regs.room)
        values.update(fields)
        self.regs = pf.Registers(**values)

    def trigger(self, line, signature=0x1234, port=0, cand=None, room=3, **inputs):
        if cand is None:
            cand = 0xF & ~(1 << (line & 3))
        return self.step(trigger=(line, signature, port, cand, room), **inputs)

    def of(self, kind):
        return [fields for _, record_kind, fields in self.records if record_kind == kind]

    def queue_lines(self):
        return [line for line, _ in self.model.queue]


class Order(unittest.TestCase):
    def test_nearest_first_with_degree(self):
        for degree, count in ((0, 1), (1, 1), (2, 2), (3, 3)):
            for demand, order in enumerate(((1, 2, 3), (2, 0, 3), (3, 1, 0), (2, 1, 0))):
                bench = Bench(issue=0, degree=degree)
                bench.trigger(line_of(SB, demand))
                bench.steps(5)
                expected = [line_of(SB, i) for i in order[:count]]
                self.assertEqual(bench.queue_lines(), expected, (degree, demand))
                self.assertEqual([c["action"] for c in bench.of("pfcand")], ["queue"] * count)

    def test_occupies_evaluation_for_n_plus_one_cycles(self):
        bench = Bench(issue=0)
        bench.trigger(line_of(SB, 0))
        bench.trigger(line_of(SB + 1, 0), port=1)
        bench.steps(8)
        evaluations = [cycle for cycle, kind, fields in bench.records if kind == "pft"]
        self.assertEqual(evaluations, [2, 6])


class Thresholds(unittest.TestCase):
    def evaluate(self, issue, room_th, room):
        bench = Bench(issue=issue, room=room_th)
        bench.trigger(line_of(SB, 0), room=room)
        bench.steps(5)
        pft = bench.of("pft")[0]
        return pft, [c["action"] for c in bench.of("pfcand")]

    def test_all_queued_at_issue_threshold(self):
        # counters load with ISSUE_TH, and A at 24 raises nothing
        pft, actions = self.evaluate(4, 2, 1)
        self.assertEqual((pft["value"], pft["issue"], pft["roomth"]), (4, 4, 2))
        self.assertEqual(actions, ["queue", "queue", "queue"])
        self.assertEqual((pft["queue"], pft["shadow"]), (0xE, 0))

    def test_room_count_splits(self):
        bench = Bench(issue=3, room=2)
        bench.set(issue=5)
        bench.trigger(line_of(SB, 0), room=2)
        bench.steps(5)
        pft = bench.of("pft")[0]
        self.assertEqual((pft["value"], pft["issue"], pft["roomth"]), (3, 5, 2))
        self.assertEqual([c["action"] for c in bench.of("pfcand")], ["queue", "queue", "shadow"])
        self.assertEqual((pft["queue"], pft["shadow"]), (0x6, 0x8))

    def test_below_room_threshold_all_shadow(self):
        bench = Bench(issue=1)
        bench.set(issue=5, room=2)
        bench.trigger(line_of(SB, 3), room=3)
        bench.steps(5)
        self.assertEqual([c["action"] for c in bench.of("pfcand")], ["shadow"] * 3)
        self.assertEqual(bench.queue_lines(), [])
        self.assertEqual([c["slot"] for c in bench.of("pfcand")], [0, 1, 2])
        self.assertTrue(all(entry.shadow for entry in bench.model.filter[:3]))

    def test_thresholds_saturate_at_seven(self):
        bench = Bench(issue=6, room=6)
        bench.model.accuracy = 3
        bench.trigger(line_of(SB, 0))
        bench.steps(2)
        pft = bench.of("pft")[0]
        self.assertEqual((pft["issue"], pft["roomth"], pft["acc"]), (7, 7, 3))


class Accuracy(unittest.TestCase):
    def raised(self, accuracy):
        bench = Bench(issue=1, room=0)
        bench.model.accuracy = accuracy
        bench.trigger(line_of(SB, 0))
        bench.steps(2)
        pft = bench.of("pft")[0]
        return pft["issue"] - 1, pft["roomth"]

    def test_bands(self):
        for accuracy, raise_by in ((31, 0), (16, 0), (15, 2), (8, 2), (7, 4), (0, 4)):
            self.assertEqual(self.raised(accuracy), (raise_by, raise_by), accuracy)

    def test_events_reach_evaluation_two_cycles_later(self):
        bench = Bench()
        bench.step(unused=4)
        bench.step(unused=4, late=True)
        bench.step(used=0x0101, unused=4)
        self.assertEqual(bench.model.accuracy, 24 - 4 - 3)
        bench.step()
        self.assertEqual(bench.model.accuracy, 24 - 4 - 3 - 3)

    def test_saturates(self):
        bench = Bench()
        bench.model.accuracy = 1
        bench.step(unused=4)
        bench.step(used=0x0101, late=True)
        self.assertEqual(bench.model.accuracy, 0)
        bench.step()
        self.assertEqual(bench.model.accuracy, 2)


class Filter(unittest.TestCase):
    def test_held_candidates_are_skipped(self):
        bench = Bench(issue=0)
        bench.trigger(line_of(SB, 0), cand=0x2)
        bench.steps(4)
        bench.trigger(line_of(SB, 3), cand=0x7)
        bench.steps(5)
        pft = bench.of("pft")[1]
        self.assertEqual((pft["held"], pft["queue"]), (0x2, 0x5))
        self.assertEqual([c["line"] for c in bench.of("pfcand")],
                         [line_of(SB, 1), line_of(SB, 2), line_of(SB, 0)])

    def test_demand_trains_and_removes(self):
        bench = Bench(issue=2, room=1)
        bench.set(issue=3)
        bench.trigger(line_of(SB, 0), cand=0x2, room=0)
        bench.steps(3)
        self.assertEqual(bench.model.filter[0].shadow, True)
        bench.step(op=(pf.KIND_DEMAND, line_of(SB, 1)))
        bench.step()
        self.assertEqual(bench.of("pfc"), [])
        records = bench.step()
        index = pf.signature_index(0x1234)
        self.assertEqual(records, [("pfc", dict(entry=index, value=3, delta=1))])
        self.assertIsNone(bench.model.filter[0])

    def test_same_cycle_sums_and_saturates(self):
        bench = Bench(issue=7)
        bench.trigger(line_of(SB, 0), cand=0x6, signature=0x0202)
        bench.steps(4)
        index = pf.signature_index(0x0202)
        bench.step(op=(pf.KIND_DEMAND, line_of(SB, 1)), used=0x0202)
        bench.step()
        records = bench.step()
        self.assertEqual(records, [("pfc", dict(entry=index, value=7, delta=2))])
        bench.step(fill=(0, line_of(SB, 2)), release=line_of(SB, 3))
        bench.step()
        records = bench.step()
        self.assertEqual(records, [("pfc", dict(entry=index, value=6, delta=-1))])

    def test_removal_without_training(self):
        bench = Bench(issue=0)
        bench.trigger(line_of(SB, 0), cand=0x2)
        bench.steps(3)
        bench.step(op=(pf.KIND_NO_MSHR, line_of(SB, 1)))
        bench.steps(3)
        self.assertEqual(bench.of("pfc"), [])
        self.assertEqual(bench.model.filter[0], None)

    def test_full_filter_replaces_shadow_from_pointer(self):
        bench = Bench(issue=0)
        bench.set(issue=7, room=7)
        for number in range(11):
            bench.trigger(line_of(SB + number, 0))
            bench.steps(3)
        bench.step()
        self.assertEqual(sum(entry is not None for entry in bench.model.filter), 32)
        self.assertEqual(bench.model.pointer, 1)
        records = bench.of("pfcand")
        self.assertEqual([r["slot"] for r in records[30:]], [30, 31, 0])
        self.assertEqual(bench.model.filter[0].line, line_of(SB + 10, 3))

    def test_prefetch_entries_are_never_replaced(self):
        bench = Bench(issue=0)
        for number in range(11):
            bench.trigger(line_of(SB + number, 0))
            bench.steps(3)
            for _ in range(3):
                bench.step(take=True)
        actions = [r["action"] for r in bench.of("pfcand")]
        self.assertEqual(actions[:32], ["queue"] * 32)
        self.assertEqual(actions[32], "nofilter")
        self.assertEqual(bench.of("pfcand")[32]["slot"], None)

    def test_f2_entry_is_not_taken(self):
        bench = Bench(issue=0)
        bench.set(issue=7, room=7)
        for number in range(11):
            bench.trigger(line_of(SB + number, 0), signature=0x0303)
            bench.steps(3)
        # the demand matches entry 1 in F1 in the evaluation cycle, and entry 1 is next in line
        bench.trigger(line_of(SB + 20, 0), cand=0x6, op=(pf.KIND_DEMAND, line_of(SB, 2)))
        bench.steps(4)
        slots = [r["slot"] for r in bench.of("pfcand")][-2:]
        self.assertEqual(slots, [2, 1])

    def test_replaced_shadow_trains_nothing(self):
        bench = Bench(issue=0)
        bench.set(issue=7, room=7)
        for number in range(11):
            bench.trigger(line_of(SB + number, 0), signature=0x0303)
            bench.steps(3)
        bench.trigger(line_of(SB + 30, 0), cand=0x2)
        # entry 1 is replaced in the cycle in which the demand on its old line is in F1
        bench.step(op=(pf.KIND_DEMAND, line_of(SB, 2)))
        bench.steps(3)
        self.assertEqual(bench.of("pfcand")[-1]["slot"], 1)
        self.assertEqual(bench.of("pfc"), [])
        self.assertEqual(bench.model.filter[1].line, line_of(SB + 30, 1))

    def test_f1_matches_same_cycle_insertion(self):
        bench = Bench(issue=0, room=0)
        bench.set(issue=7, room=7)
        bench.trigger(line_of(SB, 0), cand=0x2)
        bench.step()
        # the candidate is inserted in this cycle and the demand reaches F1 in it
        bench.step(op=(pf.KIND_DEMAND, line_of(SB, 1)))
        bench.step()
        self.assertEqual(bench.of("pfcand")[0]["slot"], 0)
        bench.steps(2)
        self.assertIsNone(bench.model.filter[0])
        self.assertEqual(bench.of("pfc")[0]["delta"], 1)

    def test_entry_freed_in_f2_is_not_held(self):
        bench = Bench(issue=0)
        bench.trigger(line_of(SB, 0), cand=0x2)
        bench.steps(3)
        bench.step(op=(pf.KIND_NO_MSHR, line_of(SB, 1)))
        # F2 removes the entry in the cycle of this evaluation
        bench.trigger(line_of(SB, 0), cand=0x2)
        bench.steps(3)
        self.assertEqual(bench.of("pft")[1]["held"], 0)
        self.assertEqual(bench.of("pfcand")[1]["slot"], 0)


class Queue(unittest.TestCase):
    def test_overflow_drops_as_full(self):
        bench = Bench(issue=0)
        for number in range(3):
            bench.trigger(line_of(SB + number, 0))
            bench.steps(3)
        bench.step()
        actions = [r["action"] for r in bench.of("pfcand")]
        self.assertEqual(actions, ["queue"] * 8 + ["full"])
        self.assertEqual(bench.dropped, 1)
        self.assertEqual(len(bench.model.queue), 8)

    def test_take_and_drop_pop_the_head(self):
        bench = Bench(issue=0)
        bench.trigger(line_of(SB, 0))
        bench.steps(4)
        self.assertEqual(bench.model.head(), (line_of(SB, 1), 0))
        bench.step(take=True)
        records = bench.step(drop=True)
        self.assertEqual(records, [("pfdrop", dict(line=line_of(SB, 2)))])
        self.assertEqual(bench.queue_lines(), [line_of(SB, 3)])
        bench.step()
        bench.step()
        self.assertIsNone(bench.model.filter[1])

    def test_push_waits_for_room_at_start_of_cycle(self):
        bench = Bench(issue=0)
        for number in range(2):
            bench.trigger(line_of(SB + number, 0))
            bench.steps(3)
        bench.trigger(line_of(SB + 2, 0), cand=0x6)
        bench.steps(2)
        bench.trigger(line_of(SB + 3, 0), cand=0x2)
        bench.step()
        self.assertEqual(len(bench.model.queue), 8)
        # the head leaves in the cycle of the push, but the queue was full at its start
        bench.step(take=True)
        self.assertEqual(bench.of("pfcand")[-1]["action"], "full")
        self.assertEqual(len(bench.model.queue), 7)


class Enable(unittest.TestCase):
    def test_load_on_rising_enable(self):
        bench = Bench(issue=5)
        self.assertEqual(bench.of("pfload"), [dict(value=5)])
        self.assertEqual(set(bench.model.counters), {5})
        bench.step(used=0x0101)
        bench.steps(3)
        bench.set(issue=2)
        bench.step()
        self.assertEqual(bench.of("pfload"), [dict(value=5)])
        self.assertEqual(bench.model.counters[0], 6)

    def test_disable_flushes_and_counts(self):
        bench = Bench(issue=0)
        bench.trigger(line_of(SB, 0))
        bench.steps(3)
        bench.set(en=0)
        records = bench.step()
        self.assertEqual(records, [("pfflush", dict(dropped=3))])
        self.assertEqual(bench.dropped, 3)
        self.assertFalse(bench.model.busy())
        self.assertEqual(bench.model.filter, [None] * 32)

    def test_single_event_gives_flush(self):
        line = line_of(SB, 1)
        cases = (("used", dict(used=0x0B0C)), ("late", dict(late=True)), ("unused", dict(unused=2)),
                 ("demand", dict(op=(pf.KIND_DEMAND, line))), ("fill", dict(fill=(0, line))),
                 ("release", dict(release=line)))
        for name, event in cases:
            with self.subTest(event=name):
                bench = Bench()
                bench.steps(9)
                bench.step(**event)
                bench.set(en=0)
                records = bench.step()
                self.assertEqual(records, [("pfflush", dict(dropped=0))])
                bench.steps(3)
                self.assertEqual(bench.of("pfc"), [])
                self.assertEqual(bench.dropped, 0)

    def test_used_event_in_f2_gives_no_flush(self):
        bench = Bench()
        bench.steps(9)
        bench.step(used=0x0B0C)
        bench.step()
        bench.set(en=0)
        records = bench.step()
        self.assertEqual([kind for kind, _ in records], ["pfc"])
        self.assertEqual(bench.dropped, 0)

    def test_disabled_takes_nothing(self):
        bench = Bench()
        bench.set(en=0)
        bench.step()
        bench.trigger(line_of(SB, 0))
        bench.step(used=0x0101, unused=2)
        bench.steps(3)
        self.assertEqual(bench.of("pft"), [])
        self.assertIsNone(bench.model.trigger)

    def test_trigger_in_first_enabled_cycle_is_kept(self):
        bench = Bench()
        bench.set(en=0)
        bench.step()
        bench.set(en=1, issue=0)
        bench.trigger(line_of(SB, 0))
        bench.step()
        self.assertEqual(len(bench.of("pft")), 1)

    def test_port_mask(self):
        bench = Bench()
        bench.set(port_mask=0x5)
        bench.trigger(line_of(SB, 0), port=1)
        bench.steps(2)
        self.assertEqual(bench.of("pft"), [])

    def test_lost_trigger(self):
        bench = Bench(issue=0)
        bench.trigger(line_of(SB, 0))
        bench.trigger(line_of(SB + 1, 0), port=1)
        bench.trigger(line_of(SB + 2, 0), port=2)
        bench.step()
        pfts = bench.of("pft")
        self.assertEqual(pfts[-1], dict(line=line_of(SB + 2, 0), port=2, lost=1))
        self.assertEqual(len(pfts), 2)


class UnitTrace(unittest.TestCase):
    def test_traces_replay(self):
        checked = collections.Counter()
        for name in TRACES:
            cycles = parse_trace(os.path.join(CASES, name))
            self.assertGreater(len(cycles), 500, name)
            differences, counts = replay(cycles)
            self.assertEqual(differences, [], name)
            checked.update(counts)
        for kind in ("pft", "pfcand", "pfc", "pfdrop", "pfload", "pfflush"):
            self.assertGreater(checked[kind], 0, kind)

    def test_unreadable_line_fails(self):
        with tempfile.TemporaryDirectory() as folder:
            path = os.path.join(folder, "bad.trace")
            with open(path, "w") as handle:
                handle.write("12 in regs en=1 mask=f degree=3 issue=4 room=2\n12 pfq line=4\n")
            with self.assertRaises(TraceError):
                parse_trace(path)


if __name__ == "__main__":
    unittest.main()
