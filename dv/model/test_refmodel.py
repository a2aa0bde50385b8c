import io
import os
import sys
import tempfile
import unittest

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))

import hl_refmodel as ref

CASES = os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "tests", "cases")
CASE_LOGS = ("refmodel_placement.oplog", "refmodel_dirty.oplog", "refmodel_errors.oplog",
             "refmodel_no_alloc.oplog")


def case_text(name):
    with open(os.path.join(CASES, name)) as handle:
        return handle.read()


class LogFiles(unittest.TestCase):
    def setUp(self):
        self.folder = tempfile.TemporaryDirectory()

    def tearDown(self):
        self.folder.cleanup()

    def write(self, name, text):
        path = os.path.join(self.folder.name, name)
        with open(path, "w") as handle:
            handle.write(text)
        return path

    def replay(self, text, sets=2, ways=4, shadow=None):
        path = self.write("test.log", text)
        shadow_path = self.write("test.shadow", shadow) if shadow is not None else None
        return ref.run(path, sets, ways, shadow_path, out=io.StringIO())

    def replace_line(self, text, old, new):
        self.assertEqual(text.count(old), 1, old)
        return text.replace(old, new)


class AddressMapping(unittest.TestCase):
    def test_memory_pattern(self):
        self.assertEqual(ref.pattern_byte(0, 0), 0)
        self.assertEqual(ref.pattern_byte(0, 1), 37)
        self.assertEqual(ref.pattern_byte(0, 7), 259 - 256)
        self.assertEqual(ref.pattern_byte(1, 0), 0xDF)
        self.assertEqual(ref.memory_line(1) & 0xFF, 0xDF)
        self.assertEqual((ref.memory_line(1) >> 8) & 0xFF, (0xDF + 37) & 0xFF)

    def test_bank_fold(self):
        self.assertEqual(ref.bank_of(0), 0)
        self.assertEqual(ref.bank_of(0b0110), 3)
        self.assertEqual(ref.bank_of(0xA), 0)
        self.assertEqual(ref.bank_of(3 << 30), 3)
        for base in range(0, 4096, 4):
            banks = {ref.bank_of(base + step) for step in range(4)}
            self.assertEqual(banks, {0, 1, 2, 3}, base)
        for shift in range(31):
            banks = {ref.bank_of(count << shift) for count in range(4)}
            self.assertEqual(banks, {0, 1, 2, 3}, shift)

    def test_fold_carry(self):
        # a carry into the next field can cancel, so superblocks 7 and 8 share bank 2
        self.assertEqual(ref.bank_of(7), 2)
        self.assertEqual(ref.bank_of(8), 2)

    def test_expand_mask(self):
        self.assertEqual(ref.expand_mask(0b101), 0xFF00FF)
        self.assertEqual(ref.expand_mask(ref.FULL_MASK), (1 << 512) - 1)


class CaseLogs(LogFiles):
    def test_cases_pass(self):
        for name in CASE_LOGS:
            with self.subTest(name=name):
                self.replay(case_text(name))

    def test_placement_stats(self):
        model = self.replay(case_text("refmodel_placement.oplog"))
        self.assertEqual(model.stats["victims"], 4)
        self.assertEqual(model.stats["hits"], 6)

    def test_dirty_stats(self):
        model = self.replay(case_text("refmodel_dirty.oplog"))
        self.assertEqual(model.stats["dirty_victims"], 3)


class WrongDecisions(LogFiles):
    def expect_mismatch(self, name, old, new, pattern):
        text = self.replace_line(case_text(name), old, new)
        with self.assertRaisesRegex(ref.Mismatch, pattern):
            self.replay(text)

    def test_tie_goes_to_lowest_way(self):
        self.expect_mismatch(
            "refmodel_placement.oplog",
            "cycle=160 bank=0 op=fill line=0x0a0 port=0 index=0x03 result=none way=1",
            "cycle=160 bank=0 op=fill line=0x0a0 port=0 index=0x03 result=none way=3",
            "model chooses way 1")

    def test_aging_decides_victim(self):
        self.expect_mismatch(
            "refmodel_placement.oplog",
            "cycle=230 bank=0 op=fill line=0x0cc port=1 index=0x03 result=none way=3 placed=1 "
            "alloc=0xffff dirty=0 poison=0 victim=1 victim_sb=0x00000022",
            "cycle=230 bank=0 op=fill line=0x0cc port=1 index=0x03 result=none way=1 placed=1 "
            "alloc=0xffff dirty=0 poison=0 victim=1 victim_sb=0x00000028",
            "model chooses way 3")

    def test_hit_on_missing_line(self):
        self.expect_mismatch(
            "refmodel_placement.oplog",
            "line=0x0a0 port=0 index=0x0a result=miss",
            "line=0x0a0 port=0 index=0x0a result=hit",
            "not resident")

    def test_miss_on_resident_line(self):
        self.expect_mismatch(
            "refmodel_placement.oplog",
            "line=0x028 port=0 index=0x06 result=hit way=0",
            "line=0x028 port=0 index=0x06 result=miss way=0",
            "model has line")

    def test_hit_in_wrong_way(self):
        self.expect_mismatch(
            "refmodel_placement.oplog",
            "line=0x028 port=0 index=0x06 result=hit way=0",
            "line=0x028 port=0 index=0x06 result=hit way=1",
            "model has the line in way 0")

    def test_victim_dirty_mask(self):
        self.expect_mismatch(
            "refmodel_dirty.oplog",
            "victim_sb=0x00000011 victim_lines=0x4 victim_dirty=0x4",
            "victim_sb=0x00000011 victim_lines=0x4 victim_dirty=0x0",
            "victim superblock")

    def test_victim_lines(self):
        self.expect_mismatch(
            "refmodel_dirty.oplog",
            "victim_sb=0x00000011 victim_lines=0x4 victim_dirty=0x4",
            "victim_sb=0x00000011 victim_lines=0x1 victim_dirty=0x4",
            "victim superblock")

    def test_missing_victim(self):
        self.expect_mismatch(
            "refmodel_dirty.oplog",
            "way=0 placed=1 alloc=0xffff dirty=0 poison=0 victim=1 victim_sb=0x0000000a "
            "victim_lines=0x1 victim_dirty=0x1",
            "way=0 placed=1 alloc=0xffff dirty=0 poison=0 victim=0",
            "no victim logged")

    def test_write_in_flight_dirties_fill(self):
        self.expect_mismatch(
            "refmodel_dirty.oplog",
            "line=0x046 port=1 index=0x00 result=none way=1 placed=1 alloc=0xffff dirty=1",
            "line=0x046 port=1 index=0x00 result=none way=1 placed=1 alloc=0xffff dirty=0",
            "fill dirty 0, model expects 1")

    def test_clean_fill_logged_dirty(self):
        self.expect_mismatch(
            "refmodel_dirty.oplog",
            "line=0x06c port=1 index=0x01 result=none way=2 placed=1 alloc=0xffff dirty=0",
            "line=0x06c port=1 index=0x01 result=none way=2 placed=1 alloc=0xffff dirty=1",
            "fill dirty 1, model expects 0")

    def test_failed_write_not_merged(self):
        self.expect_mismatch(
            "refmodel_errors.oplog",
            "line=0x06c port=0 index=0x06 result=none way=2 placed=1 alloc=0xffff dirty=0",
            "line=0x06c port=0 index=0x06 result=none way=2 placed=1 alloc=0xffff dirty=1",
            "fill dirty 1, model expects 0")

    def test_invalidated_way_misses(self):
        self.expect_mismatch(
            "refmodel_errors.oplog",
            "line=0x046 port=0 index=0x04 result=miss",
            "line=0x046 port=0 index=0x04 result=hit",
            "not resident")

    def test_empty_mask_not_placed(self):
        self.expect_mismatch(
            "refmodel_errors.oplog",
            "way=0 placed=0 alloc=0x0000",
            "way=0 placed=1 alloc=0x0000",
            "empty allocation mask")

    def test_mask_limits_choice(self):
        self.expect_mismatch(
            "refmodel_errors.oplog",
            "way=3 placed=1 alloc=0x0008",
            "way=3 placed=1 alloc=0x0004",
            "model chooses way 2")

    def test_fill_without_miss(self):
        text = case_text("refmodel_placement.oplog")
        text = self.replace_line(
            text, "op cycle=13 bank=0 op=read line=0x088 port=3 index=0x00 result=miss way=0 "
                  "alloc=0xffff\n", "")
        with self.assertRaisesRegex(ref.Mismatch, "without an outstanding miss"):
            self.replay(text)

    def test_wrong_bank(self):
        text = ("op cycle=1 bank=1 op=read line=0x028 port=0 index=0x00 result=miss way=0 "
                "alloc=0xffff\n")
        with self.assertRaisesRegex(ref.Mismatch, "folds to bank 0"):
            self.replay(text)

    def test_scrub_names_set_only(self):
        text = case_text("refmodel_errors.oplog")
        text += ("op cycle=900 bank=2 op=scrub_tag line=0x000000010 port=0 index=0x00 "
                 "result=tag_error way=0 inval=0x0002\n")
        text += ("op cycle=901 bank=2 op=read line=0x034 port=1 index=0x00 result=miss way=0 "
                 "alloc=0xffff\n")
        self.replay(text)

    def test_invalidate_without_error(self):
        text = ("op cycle=1 bank=0 op=read line=0x028 port=0 index=0x00 result=miss way=0 "
                "alloc=0xffff inval=0x1\n")
        with self.assertRaises(ref.LogError):
            self.replay(text)


class NoAllocation(LogFiles):
    def expect_mismatch(self, old, new, pattern):
        text = self.replace_line(case_text("refmodel_no_alloc.oplog"), old, new)
        with self.assertRaisesRegex(ref.Mismatch, pattern):
            self.replay(text)

    def test_case_stats(self):
        model = self.replay(case_text("refmodel_no_alloc.oplog"))
        self.assertEqual(model.stats["no_alloc_misses"], 5)
        self.assertEqual(model.stats["placed"], 5)

    def test_no_fill_after_empty_mask(self):
        text = self.replace_line(
            case_text("refmodel_no_alloc.oplog"),
            "op cycle=475 bank=0 op=read line=0x028 port=0 index=0x09 result=miss way=0 "
            "alloc=0x000f\n", "")
        text += ("op cycle=600 bank=0 op=fill line=0x028 port=1 index=0x00 result=none way=3 "
                 "placed=1 alloc=0x000f dirty=0 poison=0 victim=0\n")
        with self.assertRaisesRegex(ref.Mismatch, "empty allocation mask"):
            self.replay(text)

    def test_line_not_placed(self):
        self.expect_mismatch(
            "line=0x028 port=1 index=0x01 result=miss way=0",
            "line=0x028 port=1 index=0x01 result=hit way=0",
            "not resident")

    def test_joined_write_dirties_fill(self):
        self.expect_mismatch(
            "line=0x06c port=0 index=0x02 result=none way=0 placed=1 alloc=0x000f dirty=1",
            "line=0x06c port=0 index=0x02 result=none way=0 placed=1 alloc=0x000f dirty=0",
            "fill dirty 0, model expects 1")

    def test_write_without_mshr_reaches_memory(self):
        self.expect_mismatch(
            "line=0x046 port=0 index=0x03 result=none way=1 placed=1 alloc=0x000f dirty=0",
            "line=0x046 port=0 index=0x03 result=none way=1 placed=1 alloc=0x000f dirty=1",
            "fill dirty 1, model expects 0")

    def test_write_data_kept(self):
        model = self.replay(case_text("refmodel_no_alloc.oplog"))
        data, known = model.line_data(0x046)
        self.assertEqual(known, ref.FULL_MASK)
        self.assertEqual((data >> 32) & 0xFFFFFFFF, 0x5A5A5A5A)
        data, known = model.line_data(0x0A0)
        self.assertEqual(known, ref.FULL_MASK)
        self.assertEqual(data >> 504, 0x77)

    def test_empty_strobe_dirties(self):
        self.expect_mismatch(
            "line=0x088 port=0 index=0x42 result=none way=2 placed=1 alloc=0x000f dirty=1",
            "line=0x088 port=0 index=0x42 result=none way=2 placed=1 alloc=0x000f dirty=0",
            "fill dirty 0, model expects 1")

    def test_tag_error_fill_not_placed(self):
        self.expect_mismatch(
            "result=tag_error way=0 placed=0 alloc=0x000f dirty=1",
            "result=tag_error way=0 placed=1 alloc=0x000f dirty=1",
            "fill with a tag error")

    def test_tag_error_fill_keeps_dirty_check(self):
        self.expect_mismatch(
            "result=tag_error way=0 placed=0 alloc=0x000f dirty=1",
            "result=tag_error way=0 placed=0 alloc=0x000f dirty=0",
            "fill dirty 0, model expects 1")

    def test_tag_error_fill_closes_miss(self):
        self.expect_mismatch(
            "line=0x0a0 port=0 index=0x05 result=miss way=0",
            "line=0x0a0 port=0 index=0x05 result=hit way=0",
            "not resident")
        text = self.replace_line(
            case_text("refmodel_no_alloc.oplog"),
            "op cycle=400 bank=0 op=read line=0x0a0 port=0 index=0x05 result=miss way=0 "
            "alloc=0x000f\n", "")
        with self.assertRaisesRegex(ref.Mismatch, "without an outstanding miss"):
            self.replay(text)

    def test_scrub_uses_set_only(self):
        self.expect_mismatch(
            "op=scrub_tag line=0x000000020",
            "op=scrub_tag line=0x000000030",
            "model has line 0x000000046")

    def test_later_miss_may_take_new_mshr(self):
        # the empty-mask MSHR may still be open, so the write may join it or a new one
        text = ("op cycle=10 bank=0 op=read line=0x028 port=1 index=0x00 result=miss way=0 "
                "alloc=0x0000\n"
                "op cycle=11 bank=0 op=write line=0x028 port=0 index=0x40 result=miss way=0 "
                "alloc=0x000f wmask=0x1 wdata=0x1\n"
                "op cycle=12 bank=0 op=read line=0x028 port=0 index=0x00 result=miss way=0 "
                "alloc=0x000f\n")
        fill = ("op cycle=80 bank=0 op=fill line=0x028 port=0 index=0x00 result=none way=0 "
                "placed=1 alloc=0x000f dirty=%d poison=0 victim=0\n")
        for dirty in (0, 1):
            with self.subTest(dirty=dirty):
                self.replay(text + fill % dirty)

    def test_read_after_empty_mask_fills_clean(self):
        text = ("op cycle=10 bank=0 op=write line=0x028 port=1 index=0x40 result=miss way=0 "
                "alloc=0x0000 wmask=0x1 wdata=0x1\n"
                "op cycle=12 bank=0 op=read line=0x028 port=0 index=0x00 result=miss way=0 "
                "alloc=0x000f\n"
                "op cycle=80 bank=0 op=fill line=0x028 port=0 index=0x00 result=none way=0 "
                "placed=1 alloc=0x000f dirty=1 poison=0 victim=0\n")
        with self.assertRaisesRegex(ref.Mismatch, "fill dirty 1, model expects 0"):
            self.replay(text)

    def test_mask_above_ways_is_empty(self):
        text = ("op cycle=10 bank=0 op=read line=0x028 port=1 index=0x00 result=miss way=0 "
                "alloc=0x00f0\n"
                "op cycle=80 bank=0 op=fill line=0x028 port=1 index=0x00 result=none way=0 "
                "placed=0 alloc=0x00f0 dirty=0 poison=0 victim=0\n")
        with self.assertRaisesRegex(ref.Mismatch, "empty allocation mask"):
            self.replay(text)

    def test_request_needs_mask(self):
        text = "op cycle=1 bank=0 op=read line=0x028 port=0 index=0x00 result=miss way=0\n"
        with self.assertRaisesRegex(ref.LogError, "missing alloc"):
            self.replay(text)


class Reset(LogFiles):
    def test_reset_empties_bank(self):
        text = case_text("refmodel_placement.oplog")
        text += "reset cycle=500 bank=0\n"
        text += ("op cycle=600 bank=0 op=read line=0x028 port=0 index=0x00 result=miss way=0 "
                 "alloc=0xffff\n")
        self.replay(text)
        text += ("op cycle=601 bank=0 op=read line=0x06c port=0 index=0x00 result=hit way=2 "
                 "alloc=0xffff\n")
        with self.assertRaisesRegex(ref.Mismatch, "not resident"):
            self.replay(text)

    def test_reset_forgets_data(self):
        text = case_text("refmodel_dirty.oplog") + "reset cycle=900 bank=0\n"
        model = self.replay(text)
        self.assertEqual(model.line_data(0x028)[1], 0)
        self.assertEqual(model.line_data(0x000)[1], ref.FULL_MASK)


class Parsing(LogFiles):
    def expect_log_error(self, text, pattern):
        with self.assertRaisesRegex(ref.LogError, pattern):
            self.replay(text)

    def test_unknown_record(self):
        self.expect_log_error("pred cycle=1 bank=0 entry=3 value=2\n", "unknown record")

    def test_unknown_field(self):
        self.expect_log_error(
            "op cycle=1 bank=0 op=read line=0x028 port=0 index=0x00 result=miss way=0 "
            "alloc=0xffff class=1\n",
            "unexpected class")

    def test_missing_field(self):
        self.expect_log_error(
            "op cycle=1 bank=0 op=write line=0x028 port=0 index=0x00 result=miss way=0 "
            "alloc=0xffff\n",
            "missing wdata, wmask")

    def test_unknown_value(self):
        self.expect_log_error(
            "op cycle=1 bank=0 op=read line=0x0xx port=0 index=0x00 result=miss way=0 "
            "alloc=0xffff\n",
            "no number")

    def test_maintenance_not_built(self):
        self.expect_log_error(
            "op cycle=1 bank=0 op=maint line=0x028 port=0 index=0x00 result=none way=0\n",
            "not built")

    def test_cycle_order(self):
        self.expect_log_error(
            "op cycle=5 bank=0 op=read line=0x028 port=0 index=0x00 result=miss way=0 "
            "alloc=0xffff\n"
            "op cycle=4 bank=2 op=read line=0x01c port=0 index=0x00 result=miss way=0 "
            "alloc=0xffff\n",
            "after cycle")

    def test_one_operation_per_bank_and_cycle(self):
        self.expect_log_error(
            "op cycle=5 bank=0 op=read line=0x028 port=0 index=0x00 result=miss way=0 "
            "alloc=0xffff\n"
            "op cycle=5 bank=0 op=read line=0x06c port=0 index=0x00 result=miss way=0 "
            "alloc=0xffff\n",
            "logs twice")


class Shadow(LogFiles):
    def pattern_line(self, line_addr):
        data = 0
        for offset in range(64):
            value = (line_addr * 2654435761) % (1 << 32)
            value ^= value >> 15
            data |= ((value + 37 * offset) % 256) << (8 * offset)
        return data

    def shadow_text(self, lines, known=None):
        text = ""
        for line_addr, data in sorted(lines.items()):
            text += "line=0x%09x data=0x%0128x" % (line_addr, data)
            if known and line_addr in known:
                text += " known=0x%016x" % known[line_addr]
            text += "\n"
        return text

    def expected(self):
        full = 0x0123456789ABCDEF0123456789ABCDEF
        partial = 0xCAFEF00D << 32
        return {
            0x01C: full,
            0x034: partial | 0x1111,
            0x028: 0,
            0x06C: 0,
            0x000: self.pattern_line(0x000),
            0x123456789: self.pattern_line(0x123456789),
        }

    def test_shadow_agrees(self):
        model = self.replay(case_text("refmodel_errors.oplog"), shadow=self.shadow_text(self.expected()))
        shadow = {line: (data, ref.FULL_MASK) for line, data in self.expected().items()}
        self.assertEqual(model.compare_shadow(shadow), (4, 2))

    def test_shadow_unsettled_bytes(self):
        lines = self.expected()
        lines[0x01C] ^= 0xFF << (8 * 5)
        known = {0x01C: ref.FULL_MASK & ~(1 << 5)}
        self.replay(case_text("refmodel_errors.oplog"), shadow=self.shadow_text(lines, known))

    def test_shadow_byte_differs(self):
        lines = self.expected()
        lines[0x01C] ^= 1 << (8 * 5)
        with self.assertRaisesRegex(ref.Mismatch, "byte 5"):
            self.replay(case_text("refmodel_errors.oplog"), shadow=self.shadow_text(lines))

    def test_shadow_known_bytes_only(self):
        lines = self.expected()
        lines[0x034] ^= 1 << (8 * 4)
        with self.assertRaisesRegex(ref.Mismatch, "byte 4"):
            self.replay(case_text("refmodel_errors.oplog"), shadow=self.shadow_text(lines))

    def test_pattern_mismatch(self):
        lines = self.expected()
        lines[0x000] ^= 1 << 100
        with self.assertRaises(ref.Mismatch):
            self.replay(case_text("refmodel_errors.oplog"), shadow=self.shadow_text(lines))


class CommandLine(LogFiles):
    def test_exit_codes(self):
        good = os.path.join(CASES, "refmodel_placement.oplog")
        bad = self.write("bad.log", case_text("refmodel_placement.oplog").replace(
            "index=0x06 result=hit way=0", "index=0x06 result=hit way=2"))
        stdout, stderr = sys.stdout, sys.stderr
        sys.stdout = sys.stderr = io.StringIO()
        try:
            self.assertEqual(ref.main(["--log", good, "--sets", "2", "--ways", "4"]), 0)
            self.assertEqual(ref.main(["--log", bad, "--sets", "2", "--ways", "4"]), 1)
            self.assertEqual(ref.main(["--log", good, "--sets", "3", "--ways", "4"]), 1)
        finally:
            sys.stdout, sys.stderr = stdout, stderr


if __name__ == "__main__":
    unittest.main()
