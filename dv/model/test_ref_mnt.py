import io
import os
import sys
import tempfile
import unittest

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))

import hl_ref_mnt as mnt
import hl_refmodel as ref

CASE = os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "tests", "cases",
                    "refmodel_maint.oplog")


def case_text():
    with open(CASE) as handle:
        return handle.read()


def record(cycle, line, result, way, mnt, wb=0, drop=0, set_index=0, repeat=0, extra=""):
    return ("op cycle=%d bank=0 op=maint line=0x%09x port=0 index=0x00 result=%s way=%d%s "
            "mnt=%s set=%d wb=0x%x drop=0x%x repeat=%d\n"
            % (cycle, line, result, way, extra, mnt, set_index, wb, drop, repeat))


class MaintenanceCase(unittest.TestCase):
    def setUp(self):
        self.folder = tempfile.TemporaryDirectory()

    def tearDown(self):
        self.folder.cleanup()

    def replay(self, text, shadow=None):
        path = os.path.join(self.folder.name, "test.log")
        with open(path, "w") as handle:
            handle.write(text)
        shadow_path = None
        if shadow is not None:
            shadow_path = os.path.join(self.folder.name, "test.shadow")
            with open(shadow_path, "w") as handle:
                handle.write(shadow)
        return ref.run(path, 2, 4, shadow_path, out=io.StringIO(), predictor=False)

    def changed(self, old, new, pattern):
        text = case_text()
        self.assertEqual(text.count(old), 1, old)
        with self.assertRaisesRegex(ref.Mismatch, pattern):
            self.replay(text.replace(old, new))

    def log_error(self, text, pattern):
        with self.assertRaisesRegex(ref.LogError, pattern):
            self.replay(text)

    # the hand-made log as it stands

    def test_case_passes(self):
        model = self.replay(case_text())
        expected = dict(maint_ops=12, maint_hits=6, maint_writebacks=7, maint_drops=6,
                        maint_dirty_drops=1, maint_repeats=2, tag_errors=1)
        for key, value in expected.items():
            self.assertEqual(model.stats[key], value, key)

    def test_invalidate_returns_memory_copy(self):
        model = self.replay(case_text())
        data, known = model.line_data(0x028)
        written = 0x11
        expected = (ref.memory_line(0x028) & ~ref.expand_mask(0xFF)) | written
        self.assertEqual(known, ref.FULL_MASK)
        self.assertEqual(data, expected)

    def test_shadow_follows_invalidate(self):
        expected = (ref.memory_line(0x028) & ~ref.expand_mask(0xFF)) | 0x11
        self.replay(case_text(), shadow="line=0x000000028 data=0x%0128x\n" % expected)
        lost = (expected & ~ref.expand_mask(0xF0)) | 0xAABBCCDD00000000
        with self.assertRaisesRegex(ref.Mismatch, "shadow line 0x000000028 byte 4"):
            self.replay(case_text(), shadow="line=0x000000028 data=0x%0128x\n" % lost)

    def test_clean_and_invalidate_keeps_data(self):
        model = self.replay(case_text())
        data, known = model.line_data(0x06D)
        self.assertEqual(known, ref.FULL_MASK)
        self.assertEqual(data & 0xFFFFFFFFFFFFFFFF, 0x22)
        self.assertNotIn(0x06D, model.banks[0].resident)

    def test_passes_keep_data(self):
        model = self.replay(case_text())
        self.assertEqual(model.line_data(0x088)[0] & 0xFFFF, 0x7744)
        self.assertEqual(model.line_data(0x089)[0] & 0xFFFF, 0x6655)

    # wrong outcomes in the log

    def test_clean_without_write_back(self):
        self.changed("result=hit way=0 mnt=clean set=0 wb=0x1",
                     "result=hit way=0 mnt=clean set=0 wb=0x0", "model expects way=0 wb=0x1")

    def test_clean_drops_nothing(self):
        self.changed("mnt=clean set=0 wb=0x1 drop=0x0 repeat=0\nop cycle=101",
                     "mnt=clean set=0 wb=0x1 drop=0x1 repeat=0\nop cycle=101",
                     "model expects way=0 wb=0x1 drop=0x0")

    def test_invalidate_drops_every_way(self):
        self.changed("mnt=inv set=0 wb=0x0 drop=0x3", "mnt=inv set=0 wb=0x0 drop=0x1",
                     "model expects way=0 wb=0x0 drop=0x3")

    def test_invalidate_writes_nothing_back(self):
        self.changed("mnt=inv set=0 wb=0x0 drop=0x3", "mnt=inv set=0 wb=0x1 drop=0x3",
                     "model expects way=0 wb=0x0 drop=0x3")

    def test_invalidate_logs_lowest_way(self):
        self.changed("result=hit way=0 mnt=inv", "result=hit way=1 mnt=inv",
                     "model expects way=0")

    def test_clean_after_clean_finds_nothing_dirty(self):
        self.changed("result=none way=2 mnt=cinv set=0 wb=0x0 drop=0x1",
                     "result=none way=2 mnt=cinv set=0 wb=0x1 drop=0x1",
                     "model expects way=2 wb=0x0")

    def test_hit_on_absent_superblock(self):
        self.changed("result=miss way=0 mnt=cinv", "result=hit way=0 mnt=cinv",
                     "logged hit, model does not hold superblock 0x0000001b")

    def test_miss_on_resident_superblock(self):
        self.changed("result=hit way=0 mnt=clean", "result=miss way=0 mnt=clean",
                     "logged miss, model holds superblock 0x0000000a")

    def test_set_and_way_on_empty_way(self):
        self.changed("result=none way=3 mnt=inv set=0 wb=0x0 drop=0x0",
                     "result=none way=3 mnt=inv set=0 wb=0x0 drop=0x1",
                     "model expects way=3 wb=0x0 drop=0x0")

    def test_set_and_way_line(self):
        self.changed("line=0x000000044 port=0 index=0x00 result=none way=2 mnt=cinv",
                     "line=0x000000048 port=0 index=0x00 result=none way=2 mnt=cinv",
                     "model expects 0x000000044")

    def test_empty_way_logs_line_zero(self):
        self.changed("line=0x000000000 port=0 index=0x00 result=none way=3 mnt=inv",
                     "line=0x000000028 port=0 index=0x00 result=none way=3 mnt=inv",
                     "model expects 0x000000000")

    def test_tag_error_goes_on(self):
        self.changed("inval=0x0001 mnt=cinv set=0 wb=0x2 drop=0x2",
                     "inval=0x0001 mnt=cinv set=0 wb=0x0 drop=0x2", "model expects way=1 wb=0x2")

    def test_one_way_per_pass(self):
        self.changed("way=1 mnt=clean set=0 wb=0x1 drop=0x0 repeat=1",
                     "way=1 mnt=clean set=0 wb=0x3 drop=0x0 repeat=0",
                     "model expects way=1 wb=0x1 drop=0x0 repeat=1")

    def test_repeat_missing(self):
        self.changed("way=1 mnt=cinv set=0 wb=0x1 drop=0x1 repeat=1",
                     "way=1 mnt=cinv set=0 wb=0x1 drop=0x1 repeat=0", "repeat=1")

    def test_clean_and_invalidate_keeps_dirty_way(self):
        self.changed("way=1 mnt=cinv set=0 wb=0x1 drop=0x1 repeat=1",
                     "way=1 mnt=cinv set=0 wb=0x1 drop=0x3 repeat=1",
                     "model expects way=1 wb=0x1 drop=0x1")

    def test_admitted_over_a_miss(self):
        text = case_text() + record(400, 0x088, "miss", 0, "clean")
        with self.assertRaisesRegex(ref.Mismatch, "miss of line 0x000000089 is outstanding"):
            self.replay(text)

    def test_set_admitted_over_a_miss(self):
        text = case_text() + record(400, 0x000, "none", 3, "clean")
        with self.assertRaisesRegex(ref.Mismatch, "miss of line 0x000000089 is outstanding"):
            self.replay(text)

    def test_clear_of_a_held_way(self):
        text = case_text().split("op cycle=200")[0]
        text += record(200, 0, "none", 0, "clear")
        with self.assertRaisesRegex(ref.Mismatch, "clear of way 0, which the model has holding"):
            self.replay(text)

    def test_clear_logs_nothing(self):
        self.changed("result=none way=3 mnt=clear set=0 wb=0x0 drop=0x0",
                     "result=none way=3 mnt=clear set=0 wb=0x0 drop=0x1", "clear must give")

    def test_range_not_line_zero(self):
        self.changed("line=0x00000006c port=0 index=0x00 result=miss",
                     "line=0x00000006d port=0 index=0x00 result=miss", "not line 0")

    def test_range_wrong_bank(self):
        self.changed("line=0x00000006c port=0 index=0x00 result=miss",
                     "line=0x000000070 port=0 index=0x00 result=miss", "folds to bank")

    def test_range_wrong_set(self):
        self.changed("result=miss way=0 mnt=cinv set=0", "result=miss way=0 mnt=cinv set=1",
                     "is in set 0, logged set 1")

    # records that cannot be read

    def test_unknown_kind(self):
        self.log_error(record(1, 0x028, "miss", 0, "flush"), "unknown maintenance kind")

    def test_set_out_of_range(self):
        self.log_error(record(1, 0x028, "miss", 0, "clean", set_index=2), "set 2 out of range")

    def test_mask_too_wide(self):
        self.log_error(record(1, 0x028, "miss", 0, "clean", wb=0x10), "wider than a superblock")

    def test_tag_error_needs_inval(self):
        self.log_error(record(1, 0x028, "tag_error", 0, "clean"), "missing inval")

    def test_repeat_flag(self):
        self.log_error(record(1, 0x028, "miss", 0, "clean", repeat=2), "repeat is not 0 or 1")

    def test_unexpected_field(self):
        self.log_error(record(1, 0x028, "miss", 0, "clean", extra=" alloc=0xffff"),
                       "unexpected alloc")


class AdmissionShare(unittest.TestCase):
    def setUp(self):
        self.folder = tempfile.TemporaryDirectory()

    def tearDown(self):
        self.folder.cleanup()

    def measure(self, spacing, request=None):
        log = os.path.join(self.folder.name, "test.log")
        windows = os.path.join(self.folder.name, "measure.txt")
        with open(log, "w") as handle:
            for bank in range(4):
                for count in range(5):
                    cycle = 100 + bank + count * spacing[bank]
                    if request is not None and (bank, count) == request[:2]:
                        handle.write("op cycle=%d bank=%d op=read line=0x%09x port=1 "
                                     "index=0x00 result=miss way=0 alloc=0xffff\n"
                                     % (cycle - 1, bank, request[2]))
                    handle.write(record(cycle, 0x10 * count, "none", 0, "clean",
                                        set_index=count).replace("bank=0", "bank=%d" % bank))
        with open(windows, "w") as handle:
            handle.write("MEASURE mnt_window start=90 end=400 ops_per_bank=5 cycles=310\n")
        out = io.StringIO()
        return mnt.admission_share(log, windows, out, 16), out.getvalue()

    def test_one_in_eight(self):
        passed, text = self.measure([1, 8, 4, 2])
        self.assertTrue(passed, text)
        self.assertIn("bank=1 ops=5 cycles=32 max_gap=8 per_8_cycles=1.00 gaps_over_8_unheld=0",
                      text)

    def test_starved_bank(self):
        passed, text = self.measure([1, 9, 4, 2])
        self.assertFalse(passed, text)
        self.assertIn("bank=1 ops=5 cycles=36 max_gap=9 per_8_cycles=0.89 gaps_over_8_unheld=4",
                      text)

    def test_held_by_a_request_of_its_set(self):
        passed, text = self.measure([1, 1, 12, 2], request=(2, 3, 0x030))
        self.assertFalse(passed, text)
        self.assertIn("bank=2 ops=5 cycles=48 max_gap=12 per_8_cycles=0.67 gaps_over_8_unheld=3",
                      text)

    def test_request_of_another_set_does_not_hold(self):
        passed, text = self.measure([1, 1, 12, 2], request=(2, 3, 0x040))
        self.assertIn("gaps_over_8_unheld=4", text)


if __name__ == "__main__":
    unittest.main()
