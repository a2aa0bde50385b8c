import io
import os
import random
import sys
import tempfile
import unittest

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))

import hl_refmodel as ref

FULL = (1 << 64) - 1
# line 0 of superblock 0 and line 0 of superblock 0x11, both in bank 0 and set 0
SB_A = 0x000000000
SB_B = 0x000000044


def small_line(value):
    # one raw word and fifteen zero words code to 16 B
    return value & 0xFFFFFFFF


def wide_line(seed):
    generator = random.Random(seed)
    return generator.getrandbits(512)


def write(cycle, line, result, wdata, wmask=FULL, way=0, line_class=None, slot=0, extract=None):
    text = ("op cycle=%d bank=0 op=write line=0x%09x port=0 index=0x00 result=%s way=%d"
            % (cycle, line, result, way))
    if result == "hit":
        text += " class=%d slot=%d extract=%d" % (line_class, slot, extract)
    return text + " alloc=0x000f wmask=0x%016x wdata=0x%0128x\n" % (wmask, wdata & ref.expand_mask(wmask))


def fill(cycle, line, way, line_class, slot, poison=0):
    return ("op cycle=%d bank=0 op=fill line=0x%09x port=0 index=0x00 result=none way=%d "
            "placed=1 alloc=0x000f dirty=1 poison=%d victim=0 comp=1 zdet=1 class=%d slot=%d "
            "zero=0\n" % (cycle, line, way, poison, line_class, slot))


def read(cycle, line, result, way=0, line_class=0, slot=0, inval=None):
    text = ("op cycle=%d bank=0 op=read line=0x%09x port=0 index=0x00 result=%s way=%d "
            "alloc=0x000f" % (cycle, line, result, way))
    if result == "hit":
        text += " class=%d slot=%d" % (line_class, slot)
    if inval is not None:
        text += " inval=0x%04x" % inval
    return text + "\n"


def poison(cycle, line, way=0):
    return ("op cycle=%d bank=0 op=poison line=0x%09x port=0 index=0x00 result=none way=%d\n"
            % (cycle, line, way))


def fault(cycle, line, target, bits):
    return "fault cycle=%d bank=0 line=0x%09x target=%s bits=%d\n" % (cycle, line, target, bits)


def errcnt(cycle, corrected, uncorrectable):
    return "errcnt cycle=%d bank=0 corrected=%d uncorrectable=%d\n" % (cycle, corrected,
                                                                        uncorrectable)


def two_small_lines():
    # lines 0 and 1 of superblock A, 16 B each, in slots 0 and 1 of way 0
    return (write(10, SB_A, "miss", small_line(0x11)) + fill(20, SB_A, 0, 2, 0) +
            write(30, SB_A + 1, "miss", small_line(0x22)) + fill(40, SB_A + 1, 0, 2, 1))


def one_wide_line():
    return write(10, SB_A, "miss", wide_line(1)) + fill(20, SB_A, 0, 0, 0)


class LogCase(unittest.TestCase):
    def setUp(self):
        self.folder = tempfile.TemporaryDirectory()

    def tearDown(self):
        self.folder.cleanup()

    def replay(self, text):
        path = os.path.join(self.folder.name, "test.log")
        with open(path, "w") as handle:
            handle.write("reset cycle=0 bank=0 sets=2 ways=4\n" + text)
        return ref.run(path, 2, 4, out=io.StringIO(), predictor=False)

    def mismatch(self, text, pattern):
        with self.assertRaisesRegex(ref.Mismatch, pattern):
            self.replay(text)


class ErrorCase(LogCase):
    def test_uncorrectable_data_counts_every_read(self):
        text = (two_small_lines() + fault(50, SB_A, "data", 2) +
                read(60, SB_A, "hit", 0, 2, 0) + read(70, SB_A, "hit", 0, 2, 0) +
                read(80, SB_A + 1, "hit", 0, 2, 1))
        model = self.replay(text + errcnt(90, 0, 2))
        self.assertEqual(model.stats["errors_uncorrectable"], 2)
        self.mismatch(text + errcnt(90, 0, 1), "model counts 0 and 2")

    def test_corrected_macros_of_a_wide_line(self):
        # four faulty macros, one read in part by a write in place and one written whole
        wmask = 0xFF | (0xFFFF << 16)
        text = (one_wide_line() + fault(30, SB_A, "data", 1) +
                write(40, SB_A, "hit", wide_line(2), wmask, 0, 0, 0, 0) +
                read(50, SB_A, "hit", 0, 0, 0) +
                "".join(internal(52 + i, "scrub_data", SB_A, 0) for i in range(3)) +
                read(60, SB_A, "hit", 0, 0, 0))
        self.replay(text + errcnt(70, 3, 0))
        self.mismatch(text + errcnt(70, 4, 0), "model counts 3 and 0")

    def test_corrected_until_scrubbed(self):
        # The second read is decided before the scrubs of the first and finds all four macros
        # again. The third comes after the scrubs of macros 0 and 1 and finds 2 and 3.
        scrubs = [internal(70 + i, "scrub_data", SB_A, 0) for i in range(2)]
        scrubs += [internal(75 + i, "scrub_data", SB_A, 0) for i in range(8)]
        text = (one_wide_line() + fault(30, SB_A, "data", 1) + read(60, SB_A, "hit", 0, 0, 0) +
                read(62, SB_A, "hit", 0, 0, 0) + "".join(scrubs[:2]) +
                read(73, SB_A, "hit", 0, 0, 0) + "".join(scrubs[2:]) +
                read(90, SB_A, "hit", 0, 0, 0))
        self.replay(text + errcnt(100, 10, 0))
        self.mismatch(text + errcnt(100, 4, 0), "model counts 10 and 0")

    def test_extraction_poisons_the_way(self):
        text = (two_small_lines() + fault(50, SB_A, "data", 2) +
                write(60, SB_A, "hit", small_line(0x33), 0xFF, 0, 2, 0, 1) +
                poison(65, SB_A) + fill(70, SB_A, 0, 2, 0, poison=1) +
                write(80, SB_A + 1, "hit", small_line(0x44), 0xF, 0, 2, 1, 1))
        model = self.replay(text + fill(90, SB_A + 1, 0, 2, 1, poison=1) + errcnt(100, 0, 1))
        self.assertEqual(model.stats["poison_checks"], 2)
        self.mismatch(text + fill(90, SB_A + 1, 0, 2, 1, poison=0), "without its poison")
        self.mismatch(two_small_lines() + fault(50, SB_A, "data", 2) +
                      write(60, SB_A, "hit", small_line(0x33), 0xFF, 0, 2, 0, 1) +
                      fill(70, SB_A, 0, 2, 0, poison=0), "without its poison")

    def test_sibling_extracted_before_the_poison(self):
        # the sibling leaves the way before the poison record and is left out of the poison
        text = (two_small_lines() + fault(50, SB_A, "data", 2) + read(60, SB_A, "hit", 0, 2, 0) +
                write(65, SB_A + 1, "hit", small_line(0x44), 0xF, 0, 2, 1, 1) +
                poison(70, SB_A) + fill(80, SB_A + 1, 0, 2, 1, poison=0))
        model = self.replay(text)
        self.assertIn((0, SB_A), model.errors.poisoned)
        self.assertNotIn((0, SB_A + 1), model.errors.poisoned)
        self.assertEqual(model.errors.awaiting, {})

    def test_partial_write_keeps_the_poison(self):
        # a partial write in place after the failing read, rewriting macro 0 whole
        text = (one_wide_line() + fault(30, SB_A, "data", 2) + read(40, SB_A, "hit", 0, 0, 0) +
                write(50, SB_A, "hit", wide_line(3), 0xFFFF, 0, 0, 0, 0) + poison(60, SB_A))
        model = self.replay(text)
        self.assertIn((0, SB_A), model.errors.poisoned)
        model = self.replay(text + write(70, SB_A, "hit", wide_line(4), FULL, 0, 0, 0, 0))
        self.assertNotIn((0, SB_A), model.errors.poisoned)

    def test_full_line_write_clears_poison(self):
        text = (two_small_lines() + fault(50, SB_A, "data", 2) + read(60, SB_A, "hit", 0, 2, 0) +
                write(70, SB_A + 1, "hit", small_line(0x55), FULL, 0, 2, 1, 1) +
                fill(80, SB_A + 1, 0, 2, 1, poison=0))
        self.replay(text)

    def test_uncorrectable_tag(self):
        text = one_wide_line() + fault(30, SB_A, "tag", 2)
        self.replay(text + read(40, SB_B, "tag_error", inval=0x1) + errcnt(50, 0, 1))
        self.mismatch(text + read(40, SB_B, "miss"), "not reported")
        self.mismatch(text + read(40, SB_B, "tag_error", inval=0x2), "not reported")

    def test_tag_error_without_fault(self):
        text = one_wide_line() + fault(30, SB_A, "data", 1)
        self.mismatch(text + read(40, SB_B, "tag_error", inval=0x1), "no uncorrectable fault")

    def test_corrected_tag_counts_once(self):
        text = (one_wide_line() + fault(30, SB_A, "tag", 1) + read(40, SB_A, "hit", 0, 0, 0) +
                read(50, SB_A, "hit", 0, 0, 0))
        self.replay(text + errcnt(60, 1, 0))
        self.mismatch(text + read(55, SB_B, "tag_error", inval=0x1), "correctable|no uncorrect")

    def test_counter_write_clears(self):
        text = (two_small_lines() + fault(50, SB_A, "data", 2) + read(60, SB_A, "hit", 0, 2, 0) +
                "reg cycle=70 bank=0 addr=0x068 data=0x00000000\n" +
                read(80, SB_A, "hit", 0, 2, 0))
        self.replay(text + errcnt(90, 0, 1))

    def test_fault_on_a_line_not_held(self):
        self.mismatch(fault(10, SB_A, "data", 2), "does not hold")


def inject(cycle, target, bits):
    return "inject cycle=%d bank=0 target=%s bits=%d\n" % (cycle, target, bits)


def errlog(cycle, error_type, set_index, way, macro, overflow=0):
    return ("errlog cycle=%d bank=0 type=%d set=%d way=%d macro=%d overflow=%d\n"
            % (cycle, error_type, set_index, way, macro, overflow))


def internal(cycle, op, line, way):
    return ("op cycle=%d bank=0 op=%s line=0x%09x port=0 index=0x00 result=none way=%d\n"
            % (cycle, op, line, way))


def tag_scrub(cycle, set_index, inval=None):
    text = ("op cycle=%d bank=0 op=scrub_tag line=0x%09x port=0 index=0x00 result=%s way=0"
            % (cycle, set_index << 4, "none" if inval is None else "tag_error"))
    return text + ("\n" if inval is None else " inval=0x%04x\n" % inval)


class InjectionCase(LogCase):
    def test_write_found_by_a_read(self):
        text = (write(10, SB_A, "miss", wide_line(1)) + inject(15, "data", 1) +
                fill(20, SB_A, 0, 0, 0) + read(60, SB_A, "hit", 0, 0, 0) +
                "".join(internal(70 + i, "scrub_data", SB_A, 0) for i in range(4)))
        model = self.replay(text + errcnt(100, 4, 0))
        self.assertEqual(model.stats["injections_located"], 1)
        self.mismatch(text + errcnt(100, 3, 0), "counters read 3 corrected")

    def test_two_reads_before_the_scrubs(self):
        # both reads find the four macros before the first scrub, so eight scrubs are owed
        text = (write(10, SB_A, "miss", wide_line(1)) + inject(15, "data", 1) +
                fill(20, SB_A, 0, 0, 0) + read(60, SB_A, "hit", 0, 0, 0) +
                read(64, SB_A, "hit", 0, 0, 0))
        scrubs = "".join(internal(73 + i, "scrub_data", SB_A, 0) for i in range(8))
        model = self.replay(text + scrubs + read(90, SB_A, "hit", 0, 0, 0) + errcnt(100, 8, 0))
        self.assertEqual(model.stats["injections_located"], 1)
        self.mismatch(text + scrubs[:scrubs.index("op cycle=77")] + errcnt(100, 8, 0),
                      "8 scrub_data operations owed")
        self.mismatch(text + scrubs + internal(81, "scrub_data", SB_A, 0),
                      "no error found there owes")

    def test_poison_operation_owed(self):
        text = (write(10, SB_A, "miss", wide_line(1)) + inject(15, "data", 2) +
                fill(20, SB_A, 0, 0, 0) + read(60, SB_A, "hit", 0, 0, 0))
        self.replay(text + internal(70, "poison", SB_A, 0) + errcnt(100, 0, 4))
        self.mismatch(text + errcnt(100, 0, 4), "1 poison operations owed")

    def test_scrub_picks_the_write(self):
        # the fills of both lines may have taken the flip, and the scrub names line 1
        text = (write(10, SB_A, "miss", small_line(0x11)) + inject(15, "data", 1) +
                fill(20, SB_A, 0, 2, 0) + write(30, SB_A + 1, "miss", small_line(0x22)) +
                fill(40, SB_A + 1, 0, 2, 1) + read(60, SB_A + 1, "hit", 0, 2, 1))
        model = self.replay(text + internal(70, "scrub_data", SB_A + 1, 0) + errcnt(100, 1, 0))
        self.assertEqual(model.stats["hypotheses"], 2)
        self.assertEqual(model.stats["injections_located"], 1)
        self.mismatch(text + internal(70, "scrub_data", SB_A, 0), "no error found there owes")

    def test_counts_pick_the_write(self):
        # neither line is read, so the counters alone say that no flip was found
        text = (write(10, SB_A, "miss", small_line(0x11)) + inject(15, "data", 1) +
                fill(20, SB_A, 0, 2, 0) + write(30, SB_A + 1, "miss", small_line(0x22)) +
                fill(40, SB_A + 1, 0, 2, 1))
        self.replay(text + errcnt(100, 0, 0))
        self.mismatch(text + errcnt(100, 1, 0), "add none of the differences")

    def test_log_entry_by_set_and_way(self):
        text = (write(10, SB_A, "miss", wide_line(1)) + inject(15, "data", 2) +
                fill(20, SB_A, 0, 0, 0) + read(60, SB_A, "hit", 0, 0, 0) +
                internal(70, "poison", SB_A, 0))
        model = self.replay(text + errlog(80, 4, 0, 0, 2, 1) + errlog(90, 4, 0, 0, 3))
        self.assertEqual(model.stats["log_overflows"], 1)
        self.mismatch(text + errlog(80, 4, 0, 1, 2), "matches no error")
        self.mismatch(text + errlog(80, 3, 0, 0, 2), "matches no error")
        self.mismatch(text + errlog(80, 5, 0, 0, 0), "type 5")

    def test_log_entry_picks_the_write(self):
        # both lines are read, and the entry names the macro of line 1
        text = (write(10, SB_A, "miss", small_line(0x11)) + inject(15, "data", 2) +
                fill(20, SB_A, 0, 2, 0) + write(30, SB_A + 1, "miss", small_line(0x22)) +
                fill(40, SB_A + 1, 0, 2, 1) + read(60, SB_A, "hit", 0, 2, 0) +
                read(61, SB_A + 1, "hit", 0, 2, 1) + errlog(65, 4, 0, 0, 1))
        self.replay(text + internal(70, "poison", SB_A + 1, 0) + errcnt(100, 0, 1))
        self.mismatch(text + internal(70, "poison", SB_A, 0), "no error found there owes")

    def test_sibling_leaves_before_the_poison(self):
        # line 1 leaves the way between the failing read of line 0 and its poison operation
        text = (write(10, SB_A, "miss", small_line(0x11)) + inject(15, "data", 2) +
                fill(20, SB_A, 0, 2, 0) + write(30, SB_A + 1, "miss", small_line(0x22)) +
                fill(40, SB_A + 1, 0, 2, 1) + read(60, SB_A, "hit", 0, 2, 0) +
                write(65, SB_A + 1, "hit", small_line(0x44), 0xF, 0, 2, 1, 1) +
                internal(70, "poison", SB_A, 0) + fill(80, SB_A + 1, 0, 2, 1, poison=0))
        model = self.replay(text + errcnt(100, 0, 1))
        self.assertEqual(model.stats["injections_located"], 1)
        self.assertIn((0, SB_A), model.errors.poisoned)
        self.assertNotIn((0, SB_A + 1), model.errors.poisoned)
        self.assertEqual(model.errors.awaiting, {})

    def test_uncorrectable_tag(self):
        text = one_wide_line() + inject(25, "tag", 2)
        reports = (read(40, SB_B, "tag_error", inval=0x1) +
                   read(41, SB_B + 1, "tag_error", inval=0x1))
        model = self.replay(text + reports + tag_scrub(46, 0, 0x1) + errlog(50, 2, 0, 0, 0) +
                            errcnt(100, 0, 2))
        self.assertEqual(model.stats["injections_located"], 1)
        self.assertEqual(model.stats["tag_error_repeats"], 1)
        self.mismatch(text + reports + tag_scrub(46, 0, 0x1) + errcnt(100, 0, 1),
                      "counting 1 repeated reports")
        self.mismatch(text + reports + errcnt(100, 0, 2), "without its scrub")
        self.mismatch(one_wide_line() + read(40, SB_B, "tag_error", inval=0x1) +
                      inject(45, "tag", 2), "no uncorrectable injection")

    def test_corrected_tag_located_by_its_scrub(self):
        text = one_wide_line() + inject(25, "tag", 1)
        self.replay(text + errlog(45, 1, 0, 0, 0) + tag_scrub(50, 0) + errcnt(100, 1, 0))
        self.mismatch(text + errlog(45, 1, 0, 0, 0) + errcnt(100, 0, 0), "without a tag scrub")
        self.mismatch(one_wide_line() + tag_scrub(50, 0) + inject(60, "tag", 1),
                      "without a corrected tag error")


def read_miss(cycle, line, alloc, join=None):
    text = ("op cycle=%d bank=0 op=read line=0x%09x port=0 index=0x00 result=miss way=0 "
            "alloc=0x%04x" % (cycle, line, alloc))
    return text + ("\n" if join is None else " join=%d\n" % join)


def memory_read(cycle, line, resp=0):
    return "mrd cycle=%d bank=0 line=0x%09x id=0x00 resp=%d\n" % (cycle, line, resp)


def clean_fill(cycle, line):
    return ("op cycle=%d bank=0 op=fill line=0x%09x port=0 index=0x00 result=none way=0 "
            "placed=1 alloc=0x000f dirty=0 poison=0 victim=0 comp=1 zdet=1 class=0 slot=0 "
            "zero=0\n" % (cycle, line))


class ReleaseCase(LogCase):
    def test_join_while_the_read_is_out(self):
        text = read_miss(10, SB_A, 0x0) + read_miss(20, SB_A, 0xF)
        self.mismatch(text + memory_read(60, SB_A) + clean_fill(80, SB_A), "empty allocation")

    def test_either_after_release(self):
        text = read_miss(10, SB_A, 0x0) + memory_read(60, SB_A) + read_miss(200, SB_A, 0xF)
        model = self.replay(text + memory_read(240, SB_A) + clean_fill(260, SB_A))
        self.assertEqual(model.stats["mshr_release_races"], 1)
        self.replay(text)

    def test_join_keeps_empty_mask(self):
        text = read_miss(10, SB_A, 0x0, join=0) + memory_read(60, SB_A) + \
            read_miss(200, SB_A, 0xF, join=1)
        model = self.replay(text)
        self.assertEqual(model.stats["mshr_joins"], 1)
        self.mismatch(text + clean_fill(260, SB_A), "empty allocation")

    def test_new_mshr_fills(self):
        text = read_miss(10, SB_A, 0x0, join=0) + memory_read(60, SB_A) + \
            read_miss(70, SB_A, 0xF, join=0)
        model = self.replay(text + memory_read(140, SB_A) + clean_fill(160, SB_A))
        self.assertEqual(model.stats["mshr_released"], 1)

    def test_new_mshr_beside_a_fill(self):
        text = read_miss(10, SB_A, 0xF, join=0) + read_miss(20, SB_A, 0xF, join=0)
        self.mismatch(text, "took a new MSHR")

    def test_join_without_mshr(self):
        self.mismatch(read_miss(10, SB_A, 0xF, join=1), "joined an MSHR")

    def test_reset_cuts_off_the_join(self):
        text = read_miss(10, SB_A, 0xF, join=0) + read_miss(20, SB_B, 0xF) + \
            "reset cycle=21 bank=0 sets=2 ways=4\n"
        self.replay(text)

    def test_join_field_on_every_miss(self):
        text = read_miss(10, SB_A, 0x0, join=0) + read_miss(20, SB_A, 0xF)
        with self.assertRaisesRegex(ref.LogError, "join field missing"):
            self.replay(text)

    def test_failed_read_leaves_without_fill(self):
        text = read_miss(10, SB_A, 0xF) + memory_read(60, SB_A, 2) + read_miss(90, SB_A, 0x0)
        self.mismatch(text + clean_fill(120, SB_A), "memory read failed")

    def test_new_mshr_before_the_read_returns(self):
        text = read_miss(10, SB_A, 0x0, join=0) + read_miss(20, SB_A, 0xF, join=0)
        self.mismatch(text + memory_read(60, SB_A), "before the R handshake")


def write_miss(cycle, line, wdata, wmask=FULL, alloc=0xF, join=None):
    text = ("op cycle=%d bank=0 op=write line=0x%09x port=1 index=0x00 result=miss way=0 "
            "alloc=0x%04x wmask=0x%016x wdata=0x%0128x"
            % (cycle, line, alloc, wmask, wdata & ref.expand_mask(wmask)))
    return text + ("\n" if join is None else " join=%d\n" % join)


def dirty_fill(cycle, line, poison):
    return ("op cycle=%d bank=0 op=fill line=0x%09x port=0 index=0x00 result=none way=0 "
            "placed=1 alloc=0x000f dirty=1 poison=%d victim=0 comp=1 zdet=1 class=0 slot=0 "
            "zero=0\n" % (cycle, line, poison))


class FailedReadCase(LogCase):
    def test_write_merged_before_the_failure(self):
        text = read_miss(10, SB_A, 0xF, join=0) + write_miss(30, SB_A, wide_line(2), 0xFF, join=1)
        text += memory_read(60, SB_A, 2)
        self.replay(text + dirty_fill(80, SB_A, 1))
        self.mismatch(text + dirty_fill(80, SB_A, 0), "without poison")

    def test_write_joins_after_the_failure(self):
        text = read_miss(10, SB_A, 0xF, join=0) + memory_read(60, SB_A, 2)
        text += write_miss(64, SB_A, wide_line(3), join=1)
        model = self.replay(text + dirty_fill(80, SB_A, 1))
        self.assertEqual(model.stats["failed_read_writes"], 1)
        self.assertEqual(model.line_data(SB_A), (wide_line(3), FULL))
        self.mismatch(text + dirty_fill(80, SB_A, 0), "without poison")
        self.mismatch(text + clean_fill(80, SB_A), "fill dirty 0")

    def test_partial_write_keeps_only_its_bytes(self):
        text = read_miss(10, SB_A, 0xF, join=0) + memory_read(60, SB_A, 3)
        model = self.replay(text + write_miss(64, SB_A, wide_line(4), 0xF0, join=1) +
                            dirty_fill(80, SB_A, 1))
        self.assertEqual(model.line_data(SB_A)[1], 0xF0)

    def test_read_that_joins_ends_with_it(self):
        text = read_miss(10, SB_A, 0xF, join=0) + memory_read(60, SB_A, 2)
        text += read_miss(64, SB_A, 0xF, join=1)
        self.replay(text)
        self.mismatch(text + clean_fill(80, SB_A), "memory read failed")

    def test_write_takes_a_new_mshr(self):
        text = read_miss(10, SB_A, 0xF, join=0) + memory_read(60, SB_A, 2)
        text += write_miss(75, SB_A, wide_line(5), join=0)
        model = self.replay(text + dirty_fill(90, SB_A, 0))
        self.assertEqual(model.stats["mshr_released"], 1)

    def test_write_before_the_failure_cannot_take_a_new_mshr(self):
        text = read_miss(10, SB_A, 0xF, join=0) + write_miss(30, SB_A, wide_line(6), join=0)
        self.mismatch(text, "outstanding that fills")

    def test_either_outcome_without_join(self):
        text = read_miss(10, SB_A, 0xF) + memory_read(60, SB_A, 2)
        text += write_miss(70, SB_A, wide_line(7))
        self.replay(text + dirty_fill(90, SB_A, 1))
        self.replay(text + dirty_fill(90, SB_A, 0))
        self.mismatch(text + clean_fill(90, SB_A), "fill dirty 0")

    def test_empty_mask_written_back_without_fill(self):
        text = read_miss(10, SB_A, 0x0, join=0) + memory_read(60, SB_A, 2)
        text += write_miss(64, SB_A, wide_line(8), 0xFF, alloc=0x0, join=1)
        model = self.replay(text + read_miss(200, SB_A, 0xF, join=0))
        self.assertEqual(model.stats["failed_read_writes"], 1)
        self.mismatch(text + dirty_fill(80, SB_A, 1), "empty allocation")


if __name__ == "__main__":
    unittest.main()
