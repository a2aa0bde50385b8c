import os
import sys
import tempfile
import unittest
from unittest import mock

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))

import hl_milp as opt

# lines 0x100 to 0x103 share superblock 0x40, lines 0x200 to 0x203 superblock 0x80
SB_A = 0x100
SB_B = 0x200


def events(*items):
    """Accesses as (line, class), or (line, class, "hit"); ("fill", line) for a fill."""
    result = []
    for item in items:
        if item[0] == "fill":
            result.append(opt.Fill(item[1]))
        else:
            result.append(opt.Access(item[0], item[1], len(item) > 2))
    return result


def loop(lines, classes, passes):
    return events(*[(line, data_class) for _ in range(passes)
                    for line, data_class in zip(lines, classes)])


class Intervals(unittest.TestCase):
    def test_previous_access(self):
        found = opt.intervals(events((SB_A, "raw"), (SB_B, "raw"), (SB_A, "raw")))
        self.assertEqual(found, [opt.Interval(0, 2, SB_A, "raw")])

    def test_later_fill(self):
        found = opt.intervals(events((SB_A, "raw"), (SB_B, "raw"), ("fill", SB_A),
                                     (SB_A, "raw")))
        self.assertEqual(found, [opt.Interval(2, 3, SB_A, "raw")])

    def test_fill_before_access(self):
        found = opt.intervals(events(("fill", SB_A), (SB_A, "raw"), (SB_A, "raw")))
        self.assertEqual(found, [opt.Interval(1, 2, SB_A, "raw")])

    def test_smaller_class(self):
        found = opt.intervals(events((SB_A, "raw"), (SB_A, "4x")))
        self.assertEqual(found[0].data_class, "4x")

    def test_dominated_time_points(self):
        found = opt.intervals(loop([SB_A, SB_B], ["raw", "raw"], 2))
        self.assertEqual(opt.active_sets(found), [frozenset({0, 1})])


class Uncompressed(unittest.TestCase):
    def test_alternating_one_way(self):
        self.assertEqual(opt.optimal_hits(loop([SB_A, SB_B], ["raw"] * 2, 2), 1)[0], 1)

    def test_alternating_two_ways(self):
        self.assertEqual(opt.optimal_hits(loop([SB_A, SB_B], ["raw"] * 2, 2), 2)[0], 2)

    def test_raw_lines_of_one_superblock(self):
        trace = loop([SB_A, SB_A + 1], ["raw"] * 2, 2)
        self.assertEqual(opt.optimal_hits(trace, 1)[0], 1)

    def test_loop_of_three_in_two_ways(self):
        # six reuses, at most two of the three crossing intervals at every time
        lines = [SB_A, SB_B, SB_B + 4]
        self.assertEqual(opt.optimal_hits(loop(lines, ["raw"] * 3, 3), 2)[0], 4)

    def test_belady(self):
        # A B C B D A C C B at two ways: B, C, C, one of A or B
        trace = events(*[(SB_A + (ord(name) - ord("A")) * 4, "raw") for name in "ABCBDACCB"])
        self.assertEqual(opt.optimal_hits(trace, 1)[0], 2)
        self.assertEqual(opt.optimal_hits(trace, 2)[0], 4)

    def test_no_reuse(self):
        self.assertEqual(opt.optimal_hits(events((SB_A, "raw"), (SB_B, "raw")), 1), (0, 0))


class Compressed(unittest.TestCase):
    def test_two_2x_lines_share_a_way(self):
        # A B C A B C with one way: B and C together give two hits, A alone one
        trace = loop([SB_B, SB_A, SB_A + 1], ["raw", "2x", "2x"], 2)
        self.assertEqual(opt.optimal_hits(trace, 1)[0], 2)

    def test_two_superblocks_do_not_share(self):
        trace = loop([SB_B, SB_A, SB_B + 1], ["raw", "2x", "2x"], 2)
        self.assertEqual(opt.optimal_hits(trace, 1)[0], 1)

    def test_two_classes_do_not_share(self):
        trace = loop([SB_A, SB_A + 1], ["4x", "2x"], 2)
        self.assertEqual(opt.optimal_hits(trace, 1)[0], 1)
        self.assertEqual(opt.optimal_hits(trace, 2)[0], 2)

    def test_four_4x_lines_in_one_way(self):
        lines = [SB_A, SB_A + 1, SB_A + 2, SB_A + 3]
        self.assertEqual(opt.optimal_hits(loop(lines, ["4x"] * 4, 3), 1)[0], 8)

    def test_three_2x_lines_need_two_ways(self):
        lines = [SB_A, SB_A + 1, SB_A + 2]
        self.assertEqual(opt.optimal_hits(loop(lines, ["2x"] * 3, 2), 1)[0], 2)
        self.assertEqual(opt.optimal_hits(loop(lines, ["2x"] * 3, 2), 2)[0], 3)

    def test_raw_lines_over_compressed(self):
        # A B C C C C A B with one way: the three hits of C beat A and B together
        trace = events((SB_A, "2x"), (SB_A + 1, "2x"), *[(SB_B, "raw")] * 4,
                       (SB_A, "2x"), (SB_A + 1, "2x"))
        self.assertEqual(opt.optimal_hits(trace, 1)[0], 3)


class ZeroLines(unittest.TestCase):
    def test_zero_line_needs_a_way(self):
        trace = loop([SB_A, SB_B], ["zero", "raw"], 2)
        self.assertEqual(opt.optimal_hits(trace, 1)[0], 1)

    def test_zero_line_rides_on_a_data_way(self):
        trace = loop([SB_A, SB_A + 1], ["zero", "raw"], 2)
        self.assertEqual(opt.optimal_hits(trace, 1)[0], 2)

    def test_zero_lines_share_a_tag(self):
        lines = [SB_A, SB_A + 1, SB_A + 2, SB_A + 3]
        self.assertEqual(opt.optimal_hits(loop(lines, ["zero"] * 4, 2), 1)[0], 4)

    def test_zero_lines_of_two_superblocks(self):
        trace = loop([SB_A, SB_B], ["zero", "zero"], 2)
        self.assertEqual(opt.optimal_hits(trace, 1)[0], 1)
        self.assertEqual(opt.optimal_hits(trace, 2)[0], 2)

    def test_zero_line_with_compressed_lines(self):
        # two 4x lines and a zero line of one superblock fit one way, a raw line does not
        trace = loop([SB_A, SB_A + 1, SB_A + 2, SB_B], ["4x", "4x", "zero", "raw"], 2)
        self.assertEqual(opt.optimal_hits(trace, 1)[0], 3)
        self.assertEqual(opt.optimal_hits(trace, 2)[0], 4)


class FillDelay(unittest.TestCase):
    def test_late_fill_frees_the_way(self):
        # Y misses and fills, X misses, Y hits before X fills, then X hits
        trace = events((SB_A, "raw"), ("fill", SB_A), (SB_B, "raw"), (SB_A, "raw", "hit"),
                       ("fill", SB_B), (SB_B, "raw", "hit"))
        self.assertEqual(opt.optimal_hits(trace, 1)[0], 2)
        self.assertTrue(opt.hits_fit(trace, 1))

    def test_without_fills(self):
        trace = events((SB_A, "raw"), (SB_B, "raw"), (SB_A, "raw"), (SB_B, "raw"))
        self.assertEqual(opt.optimal_hits(trace, 1)[0], 1)


class HardwareHits(unittest.TestCase):
    def test_hits_that_fit(self):
        trace = events((SB_A, "2x"), (SB_A + 1, "2x"), (SB_A, "2x", "hit"),
                       (SB_A + 1, "2x", "hit"))
        self.assertTrue(opt.hits_fit(trace, 1))

    def test_hits_beyond_the_ways(self):
        trace = events((SB_A, "raw"), (SB_B, "raw"), (SB_A, "raw", "hit"), (SB_B, "raw", "hit"))
        self.assertFalse(opt.hits_fit(trace, 1))

    def test_hit_on_first_access(self):
        self.assertFalse(opt.hits_fit(events((SB_A, "raw", "hit")), 1))


class Solver(unittest.TestCase):
    def test_time_limit_fails(self):
        limited = mock.Mock(status=1, x=None, fun=None, mip_dual_bound=None,
                            message="Time limit reached.")
        with mock.patch.object(opt, "milp", return_value=limited):
            with self.assertRaises(opt.SolveError):
                opt.optimal_hits(loop([SB_A, SB_B], ["raw"] * 2, 2), 1)

    def test_gap_fails(self):
        open_gap = mock.Mock(status=0, x=[1.0], fun=-1.0, mip_dual_bound=-2.0, message="")
        with mock.patch.object(opt, "milp", return_value=open_gap):
            with self.assertRaises(opt.SolveError):
                opt.optimal_hits(loop([SB_A, SB_B], ["raw"] * 2, 2), 1)

    def test_undecided_fit_fails(self):
        limited = mock.Mock(status=1, x=None, message="Time limit reached.")
        trace = events((SB_A, "raw"), (SB_A, "raw", "hit"))
        with mock.patch.object(opt, "milp", return_value=limited):
            with self.assertRaises(opt.SolveError):
                opt.hits_fit(trace, 1)


class OperationLog(unittest.TestCase):
    def log(self, text):
        handle = tempfile.NamedTemporaryFile("w", suffix=".txt", delete=False)
        handle.write(text)
        handle.close()
        self.addCleanup(os.remove, handle.name)
        return handle.name

    def test_set_traces(self):
        path = self.log(
            "reset cycle=0 bank=0 sets=2 ways=4\n"
            "op cycle=5 bank=0 op=read line=0x000000010 port=0 index=0x00 result=miss way=0 "
            "alloc=0xffff\n"
            "duel cycle=6 bank=0 comp=1 miss_c=0 miss_n=0 hit_c=0 hit_n=0 macro_c=0 macro_n=0\n"
            "op cycle=9 bank=0 op=fill line=0x000000010 port=0 index=0x00 result=none way=0 "
            "placed=1 alloc=0xffff dirty=0 poison=0 victim=0 comp=1 zdet=1 class=1 slot=0 zero=0\n"
            "op cycle=12 bank=1 op=read line=0x000000010 port=0 index=0x01 result=hit way=0 "
            "alloc=0xffff class=1 slot=0\n")
        traces, ways = opt.set_traces(path, {0x10: "2x"})
        self.assertEqual(ways, 4)
        self.assertEqual(traces[(0, 1)], [opt.Access(0x10, "2x", False), opt.Fill(0x10)])
        self.assertEqual(traces[(1, 1)], [opt.Access(0x10, "2x", True)])

    def test_smaller_placed_class_refused(self):
        path = self.log(
            "reset cycle=0 bank=0 sets=2 ways=4\n"
            "op cycle=9 bank=0 op=fill line=0x000000010 port=0 index=0x00 result=none way=0 "
            "placed=1 alloc=0xffff dirty=0 poison=0 victim=0 comp=1 zdet=1 class=2 slot=0 zero=0\n")
        with self.assertRaises(opt.TraceError):
            opt.set_traces(path, {0x10: "2x"})

    def test_other_operations_refused(self):
        path = self.log(
            "reset cycle=0 bank=0 sets=2 ways=4\n"
            "op cycle=52 bank=0 op=maint line=0x000000010 port=0 index=0x00 result=hit way=0 "
            "mnt=cinv set=0 wb=0x0 drop=0x5 repeat=0\n")
        with self.assertRaises(opt.TraceError):
            opt.set_traces(path, {0x10: "2x"})

    def test_line_outside_the_trace_refused(self):
        path = self.log(
            "reset cycle=0 bank=0 sets=2 ways=4\n"
            "op cycle=5 bank=0 op=read line=0x000000010 port=0 index=0x00 result=miss way=0 "
            "alloc=0xffff\n")
        with self.assertRaises(opt.TraceError):
            opt.set_traces(path, {})

    def test_events_file(self):
        trace = events((SB_A, "4x"), ("fill", SB_A), (SB_A, "4x", "hit"))
        path = self.log("")
        opt.write_events(path, trace)
        self.assertEqual(opt.read_events(path), trace)


if __name__ == "__main__":
    unittest.main()
