#!/usr/bin/env python3

import argparse
import collections
import math
import os
import sys
import time

import numpy as np
from scipy.optimize import Bounds, LinearConstraint, milp
from scipy.sparse import coo_matrix

import hl_workload as work

CLASSES = ("raw", "2x", "4x", "zero")
LINES_PER_WAY = {"raw": 1, "2x": 2, "4x": 4}
UNITS = {"raw": 4, "2x": 2, "4x": 1, "zero": 0}
LOG_CLASSES = {"0": "raw", "1": "2x", "2": "4x", "3": "zero"}
TIME_LIMIT = 60.0

Access = collections.namedtuple("Access", "line data_class hit")
Fill = collections.namedtuple("Fill", "line")
Interval = collections.namedtuple("Interval", "start end line data_class")
Seen = collections.namedtuple("Seen", "time data_class")


class TraceError(Exception):
    pass


class SolveError(Exception):
    pass


# usage intervals

def intervals(events):
    # The interval starts at the later of the previous access and the latest fill,
    # because a line filled late leaves its way to others until then.
    found = []
    last_access = {}
    last_fill = {}
    for time_index, event in enumerate(events):
        if isinstance(event, Fill):
            last_fill[event.line] = time_index
            continue
        previous = last_access.get(event.line)
        if previous is not None:
            start = max(previous.time, last_fill.get(event.line, -1))
            # the smaller class, so that a changed line never tightens the bound
            data_class = min(previous.data_class, event.data_class, key=UNITS.get)
            found.append(Interval(start, time_index, event.line, data_class))
        last_access[event.line] = Seen(time_index, event.data_class)
    return found


def active_sets(found):
    # a set held within the next one gives no constraint of its own
    points = []
    for start in sorted({interval.start for interval in found}):
        active = frozenset(index for index, interval in enumerate(found)
                           if interval.start <= start < interval.end)
        if points and points[-1] <= active:
            points[-1] = active
        else:
            points.append(active)
    return points


# integer program

class Program:
    def __init__(self, found, ways):
        self.found = found
        self.ways = ways
        self.columns = len(found)
        self.upper = [1] * len(found)
        self.rows = []

    def variable(self, upper):
        self.upper.append(upper)
        self.columns += 1
        return self.columns - 1

    def row(self, terms, lower, upper):
        self.rows.append((terms, lower, upper))

    def build(self):
        for active in active_sets(self.found):
            self.constrain(active)
        return self

    def constrain(self, active):
        groups = collections.defaultdict(list)
        for index in sorted(active):
            interval = self.found[index]
            groups[(interval.line >> 2, interval.data_class)].append(index)
        ways_used = []
        holders = collections.defaultdict(list)

        # data ways
        for (superblock, data_class), members in sorted(groups.items()):
            if data_class == "zero":
                continue
            lines = LINES_PER_WAY[data_class]
            if lines == 1 or len(members) == 1:
                ways_used += members
                holders[superblock] += members
                continue
            way = self.variable(math.ceil(len(members) / lines))
            self.row([(index, 1) for index in members] + [(way, -lines)], -np.inf, 0)
            self.row([(index, -1) for index in members] + [(way, lines)], -np.inf, lines - 1)
            ways_used.append(way)
            holders[superblock].append(way)

        # Zero lines need a way tagged with their superblock, which a data way of
        # the superblock already gives.
        for (superblock, data_class), members in sorted(groups.items()):
            if data_class != "zero":
                continue
            tag_only = self.variable(1)
            ways_used.append(tag_only)
            for index in members:
                self.row([(index, 1), (tag_only, -1)]
                         + [(holder, -1) for holder in holders[superblock]], -np.inf, 0)

        self.row([(column, 1) for column in ways_used], -np.inf, self.ways)

    def solve(self, time_limit=TIME_LIMIT, fixed=None):
        cost = np.zeros(self.columns)
        lower = np.zeros(self.columns)
        upper = np.array(self.upper, dtype=float)
        if fixed is None:
            cost[:len(self.found)] = -1.0
        else:
            for index in range(len(self.found)):
                lower[index] = upper[index] = 1.0 if index in fixed else 0.0
        constraints = ()
        if self.rows:
            entries = [(row, column, coefficient)
                       for row, (terms, _, _) in enumerate(self.rows)
                       for column, coefficient in terms]
            rows, columns, values = zip(*entries)
            matrix = coo_matrix((values, (rows, columns)), shape=(len(self.rows), self.columns))
            constraints = LinearConstraint(matrix.tocsr(), [row[1] for row in self.rows],
                                           [row[2] for row in self.rows])
        result = milp(cost, integrality=np.ones(self.columns), bounds=Bounds(lower, upper),
                      constraints=constraints,
                      options={"time_limit": time_limit, "mip_rel_gap": 0.0})
        return result


def optimal_hits(events, ways, time_limit=TIME_LIMIT):
    found = intervals(events)
    if not found:
        return 0, 0
    program = Program(found, ways).build()
    result = program.solve(time_limit)
    if result.status != 0 or result.x is None:
        raise SolveError("no proven optimum: %s" % result.message)
    hits = int(round(-result.fun))
    # mip_rel_gap 0 leaves the bound at the optimum, checked here to be sure
    bound = getattr(result, "mip_dual_bound", None)
    if bound is not None and -bound > hits + 0.5:
        raise SolveError("bound %.3f above the solution %d" % (-bound, hits))
    return hits, program.columns


def hits_fit(events, ways, time_limit=TIME_LIMIT):
    found = intervals(events)
    ends = {interval.end: index for index, interval in enumerate(found)}
    fixed = set()
    for time_index, event in enumerate(events):
        if isinstance(event, Access) and event.hit:
            if time_index not in ends:
                return False
            fixed.add(ends[time_index])
    if not fixed:
        return True
    result = Program(found, ways).build().solve(time_limit, fixed)
    if result.status == 0:
        return True
    if result.status == 2:
        return False
    raise SolveError("feasibility undecided: %s" % result.message)


# per-set traces of an operation log

def set_traces(log_path, classes):
    traces = collections.defaultdict(list)
    sets = ways = None
    for kind, fields in work.log_records(log_path):
        if kind == "reset":
            sets, ways = int(fields["sets"]), int(fields["ways"])
            continue
        if kind != "op":
            continue
        if sets is None:
            raise TraceError("%s: op record before any reset record" % log_path)
        operation = fields.get("op")
        line = int(fields["line"], 16)
        key = (int(fields["bank"]), (line >> 4) % sets)
        if line not in classes:
            raise TraceError("%s: line %09x is not in the trace" % (log_path, line))
        data_class = classes[line]
        if operation in ("read", "write"):
            if fields.get("result") not in ("hit", "miss"):
                raise TraceError("%s: %s with result %s" % (log_path, operation,
                                                              fields.get("result")))
            traces[key].append(Access(line, data_class, fields["result"] == "hit"))
        elif operation == "fill":
            if fields.get("placed") != "1":
                continue
            placed = LOG_CLASSES.get(fields.get("class"))
            if placed is None:
                raise TraceError("%s: fill of %09x without a class" % (log_path, line))
            # a line stored smaller than its trace class would make the bound unsound
            if UNITS[placed] < UNITS[data_class]:
                raise TraceError("%s: line %09x of class %s placed as %s" % (
                    log_path, line, data_class, placed))
            traces[key].append(Fill(line))
        else:
            raise TraceError("%s: %s record in a workload run" % (log_path, operation))
    if sets is None:
        raise TraceError("%s: no reset record" % log_path)
    return traces, ways


def write_events(path, events):
    with open(path, "w") as handle:
        for event in events:
            if isinstance(event, Fill):
                handle.write("fill %09x\n" % event.line)
            else:
                handle.write("access %09x %s %s\n" % (event.line, event.data_class,
                                                      "hit" if event.hit else "miss"))


def read_events(path):
    events = []
    with open(path) as handle:
        for number, text in enumerate(handle, 1):
            words = text.split()
            if len(words) == 2 and words[0] == "fill":
                events.append(Fill(int(words[1], 16)))
            elif (len(words) == 4 and words[0] == "access" and words[2] in CLASSES
                  and words[3] in ("hit", "miss")):
                events.append(Access(int(words[1], 16), words[2], words[3] == "hit"))
            else:
                raise TraceError("%s:%d: cannot read line: %s" % (path, number, text.rstrip()))
    return events


def accesses(events):
    return sum(1 for event in events if isinstance(event, Access))


def hardware_hits(events):
    return sum(1 for event in events if isinstance(event, Access) and event.hit)


def chosen_sets(traces, count):
    ranked = sorted(traces, key=lambda key: (-accesses(traces[key]), -hardware_hits(traces[key]),
                                             key))
    return sorted(ranked[:count])


# command line

def run_check(args):
    failures = 0
    rows = []
    for run in args.runs:
        name = os.path.basename(os.path.normpath(run))
        try:
            classes = work.trace_classes(os.path.join(run, "trace.txt"))
            traces, ways = set_traces(os.path.join(run, "oplog.txt"), classes)
        except (OSError, work.RunError, TraceError) as error:
            print("FAIL  %s: cannot read the run: %s" % (name, error))
            failures += 1
            continue
        if not traces:
            print("FAIL  %s: no access in the log" % name)
            failures += 1
            continue
        for bank, set_index in chosen_sets(traces, args.per_run):
            events = traces[(bank, set_index)]
            write_events(os.path.join(run, "set_b%d_s%d.txt" % (bank, set_index)), events)
            hardware = hardware_hits(events)
            started = time.time()
            try:
                optimal, columns = optimal_hits(events, ways, args.time_limit)
                fits = hits_fit(events, ways, args.time_limit)
            except SolveError as error:
                print("FAIL  %s bank %d set %d: %s" % (name, bank, set_index, error))
                failures += 1
                continue
            seconds = time.time() - started
            verdict = "ok" if hardware <= optimal and fits else "FAIL"
            if verdict == "FAIL":
                failures += 1
            rows.append((name, bank, set_index, accesses(events), hardware, optimal, columns,
                         seconds, "yes" if fits else "no", verdict))
    print("%-22s %4s %4s %8s %8s %8s %8s %8s %5s" % ("workload", "bank", "set", "accesses",
                                                     "hw hits", "opt hits", "columns",
                                                     "solve s", "fits"))
    for row in rows:
        print("%-22s %4d %4d %8d %8d %8d %8d %8.1f %5s  %s" % row)
    if not rows and not failures:
        print("FAIL  no set was solved")
        return 1
    print("%d sets solved, %d failures" % (len(rows), failures))
    return 1 if failures else 0


def main(argv=None):
    parser = argparse.ArgumentParser(description="superblock-homogeneous optimal of one set")
    commands = parser.add_subparsers(dest="command", required=True)
    check_command = commands.add_parser("check", help="hardware hits against the optimal")
    check_command.add_argument("runs", nargs="+", help="run folders with trace.txt and oplog.txt")
    check_command.add_argument("--per-run", type=int, default=2, help="sets solved per run")
    check_command.add_argument("--time-limit", type=float, default=TIME_LIMIT,
                               help="seconds per solve")
    solve_command = commands.add_parser("solve", help="optimal hits of one per-set trace")
    solve_command.add_argument("events")
    solve_command.add_argument("--ways", type=int, default=work.NUM_WAYS)
    solve_command.add_argument("--time-limit", type=float, default=TIME_LIMIT)
    args = parser.parse_args(argv)

    if args.command == "check":
        return run_check(args)

    try:
        events = read_events(args.events)
        optimal, columns = optimal_hits(events, args.ways, args.time_limit)
    except (OSError, TraceError, SolveError) as error:
        print("FAIL  %s" % error)
        return 1
    print("accesses %d hardware hits %d optimal hits %d columns %d" % (
        accesses(events), hardware_hits(events), optimal, columns))
    return 0 if hardware_hits(events) <= optimal else 1


if __name__ == "__main__":
    sys.exit(main())
