#!/usr/bin/env python3

import argparse
import io
import sys

import hl_pred_model as predictor_model
import hl_ref_pred as pred
import hl_refmodel as ref

# entries of port 0 and port 1 with SIG_SRC clear, AxREGION equal to the port and A[39:30] = 0
ENTRY_LOOP = predictor_model.signature_entry(0x0000)
ENTRY_STREAM = predictor_model.signature_entry((1 << 14) | (1 << 10))

SAMPLE_WINDOW = 128
SAMPLE_PLACES = 8
# samples of one sampled set leave the queue at most every four cycles
SAMPLE_SPACING = 4

DUEL_COMPS = {"duel-off": [1, 0], "duel-on": [0, 1], "duel-macros": [0, 1]}


class GoalFailed(Exception):
    pass


def need(condition, message):
    if not condition:
        raise GoalFailed(message)


def measure(sim_log, name):
    with open(sim_log) as handle:
        for text in handle:
            fields = text.split()
            if fields[:2] == ["MEASURE", name] and len(fields) >= 3:
                return int(fields[2])
    raise GoalFailed("no MEASURE %s line in %s" % (name, sim_log))


class Run:
    def __init__(self, args):
        self.model = ref.run(args.log, args.sets, args.ways, out=io.StringIO(), mix=args.mix)
        self.records = ref.read_log(args.log)
        self.num_sets = args.sets

    def kind(self, kind):
        return [record for record in self.records if record.kind == kind]

    def counter_values(self, bank, entry):
        return [record["value"] for record in self.kind("pred")
                if record["bank"] == bank and record["entry"] == entry]

    def rrpvs(self, bank, kind, entry, first=0, last=None):
        return [value for cycle, event_bank, event_kind, event_entry, value
                in self.model.pred.rrpv_events
                if event_bank == bank and event_kind == kind and event_entry == entry and
                first <= cycle and (last is None or cycle < last)]

    def last_reset(self):
        resets = self.kind("reset")
        return resets[-1]["cycle"] if resets else 0


def trained(run, entry, direction, limit, insertion):
    for bank in range(ref.NUM_BANKS):
        values = run.counter_values(bank, entry)
        need(values, "bank %d: no counter write of entry 0x%03x" % (bank, entry))
        steps = [direction * (later - earlier) for earlier, later in zip(values, values[1:])]
        need(min(steps, default=0) >= 0,
             "bank %d: entry 0x%03x written %s, not monotonic" % (bank, entry, values))
        need(values[-1] == limit, "bank %d: entry 0x%03x ends at %d, expected %d"
             % (bank, entry, values[-1], limit))
        inserted = run.rrpvs(bank, "insert", entry)
        need(len(inserted) >= 2 and inserted[0] == 6 and inserted[-1] == insertion,
             "bank %d: insertion RRPVs of entry 0x%03x are %s, expected 6 first and %d last"
             % (bank, entry, inserted, insertion))
    return "entry 0x%03x reached %d in every bank" % (entry, limit)


def sample_queue(run, sim_log):
    requests = measure(sim_log, "pred_sampled_requests")
    samples = run.model.stats["samples"]
    need(samples == requests, "the model took %d samples of %d sampled-set requests"
         % (samples, requests))
    need(run.model.stats["counter_writes_unlogged"] == 0, "counter writes missing at the end")
    cycles = sorted(record["cycle"] for record in run.kind("op")
                    if record["bank"] == 0 and record["op"] in ("read", "write") and
                    record["result"] in ("hit", "miss") and
                    predictor_model.is_sampled(predictor_model.set_of(record["line"],
                                                                      run.num_sets)))
    busiest = 0
    start = 0
    for end, cycle in enumerate(cycles):
        while cycles[start] <= cycle - SAMPLE_WINDOW:
            start += 1
        busiest = max(busiest, end - start + 1)
    bound = SAMPLE_PLACES + SAMPLE_WINDOW // SAMPLE_SPACING + 2
    need(busiest <= bound, "%d sampled requests in %d cycles, the queue allows %d"
         % (busiest, SAMPLE_WINDOW, bound))
    need(busiest * 4 >= 3 * (SAMPLE_WINDOW // SAMPLE_SPACING),
         "at most %d sampled requests in %d cycles, the sampler was never kept busy"
         % (busiest, SAMPLE_WINDOW))
    return "%d samples, at most %d in %d cycles" % (samples, busiest, SAMPLE_WINDOW)


def dueling(run, expected):
    for bank in range(ref.NUM_BANKS):
        comps = [record["comp"] for record in run.kind("duel") if record["bank"] == bank]
        need(comps == expected, "bank %d: decisions %s, expected %s" % (bank, comps, expected))
    return "decisions %s in every bank" % expected


def one_decision(run, after):
    for bank in range(ref.NUM_BANKS):
        decisions = [record["cycle"] for record in run.kind("duel") if record["bank"] == bank]
        need(len(decisions) == 1 and decisions[0] > after,
             "bank %d: decisions in cycles %s, expected one after cycle %d"
             % (bank, decisions, after))
    return "one decision in every bank after cycle %d" % after


def disable(run):
    writes = [record for record in run.kind("reg") if record["addr"] == pred.REG_CTRL]
    off = [record["cycle"] for record in writes if not (record["data"] >> 3) & 1]
    need(len(off) == 1, "expected one CTRL write that clears PRED_EN, found %d" % len(off))
    on = [record["cycle"] for record in writes if record["cycle"] > off[0]]
    need(on, "PRED_EN never set again")
    written = [record for record in run.kind("pred") if off[0] <= record["cycle"] < on[0]]
    need(not written, "counter write while PRED_EN was clear: %s" % (written[0].text
                                                                    if written else ""))
    for bank in range(ref.NUM_BANKS):
        for kind, trained_value, plain in (("insert", 7, 6), ("promote", 7, 0)):
            during = run.rrpvs(bank, kind, ENTRY_STREAM, off[0], on[0])
            after = run.rrpvs(bank, kind, ENTRY_STREAM, on[0])
            need(during and set(during) == {plain}, "bank %d: %s RRPVs %s with PRED_EN clear"
                 % (bank, kind, during))
            need(after and after[0] == trained_value,
                 "bank %d: %s RRPVs %s once PRED_EN is set again, expected %d first"
                 % (bank, kind, after, trained_value))
    return "no counter write and SRRIP values from cycle %d to %d" % (off[0], on[0])


def reset(run):
    last = run.last_reset()
    summary = one_decision(run, last)
    for bank in range(ref.NUM_BANKS):
        inserted = run.rrpvs(bank, "insert", ENTRY_LOOP, last)
        need(inserted and inserted[0] == 6, "bank %d: insertion RRPVs %s after the reset"
             % (bank, inserted))
    return summary


def check(goal, run, sim_log):
    if goal == "train-up":
        return trained(run, ENTRY_LOOP, 1, predictor_model.COUNTER_MAX, 0)
    if goal == "train-down":
        return trained(run, ENTRY_STREAM, -1, 0, 7)
    if goal == "sample-queue":
        return sample_queue(run, sim_log)
    if goal in DUEL_COMPS:
        return dueling(run, DUEL_COMPS[goal])
    if goal == "modes":
        writes = [record["cycle"] for record in run.kind("reg") if record["addr"] == pred.REG_CTRL]
        need(writes, "no CTRL write")
        return one_decision(run, writes[-1])
    if goal == "disable":
        return disable(run)
    if goal == "reset":
        return reset(run)
    raise GoalFailed("unknown goal %s" % goal)


def main(argv=None):
    parser = argparse.ArgumentParser(description="Goals of the predictor and dueling tests.")
    parser.add_argument("--goal", required=True)
    parser.add_argument("--log", required=True)
    parser.add_argument("--sim-log", required=True)
    parser.add_argument("--sets", type=int, required=True)
    parser.add_argument("--ways", type=int, required=True)
    parser.add_argument("--mix", help="memory contents mix R,H,Q,Z in percent")
    args = parser.parse_args(argv)
    try:
        args.mix = ref.parse_mix(args.mix) if args.mix is not None else None
        print("pred goal pass: " + check(args.goal, Run(args), args.sim_log))
    except (GoalFailed, ref.Mismatch, ref.LogError, ValueError, OSError) as error:
        print("pred goal FAIL: %s" % error, file=sys.stderr)
        return 1
    return 0


if __name__ == "__main__":
    sys.exit(main())
