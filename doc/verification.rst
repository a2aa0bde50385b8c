=============================
Harstad-LLC verification
=============================

The block is checked against one transaction-level reference model, written
from the interface and microarchitecture specifications. Every bank's tag
pipeline writes its decisions to an operation log, and the model replays the
log and predicts every hit, miss, placement and victim. Two Murphi models check
the miss path and the tag pipeline for ownership, data, order and deadlock at
the smallest size at which requests collide.

Operation log
=============

Each bank's tag pipeline (``hl_tag``) shows the decision of every operation in
its write stage (cycle 5) on the signals below. Every admitted operation is
shown exactly once, in tag-pipeline order.

.. list-table::
   :header-rows: 1

   * - Signal
     - Width
     - Meaning
   * - ``log_valid``
     - 1
     - an operation leaves the decision this cycle
   * - ``log_op``
     - 3
     - ``HL_OP_*`` code
   * - ``log_line_addr``
     - 34
     - line of the request or fill, for scrub and poison a line whose set is
       the set concerned, for maintenance as the ``line`` field below
   * - ``log_port``, ``log_index``
     - 2, 7
     - port request, or for a fill the port whose partition mask applies
   * - ``log_result``
     - 2
     - ``HL_RESULT_*`` code, fills, scrubs and poison give NONE unless a tag
       error, which a fill can also meet
   * - ``log_way``
     - 4
     - hit way, or the way a fill was placed in
   * - ``log_placed``
     - 1
     - the fill was placed
   * - ``log_alloc_mask``
     - 16
     - effective allocation mask of the requesting port, for a request as
       sampled when it passes the tag pipeline and for a fill as used by the
       fill
   * - ``log_victim_valid``, ``log_victim_sb``
     - 1, 32
     - the fill evicted a way, and its superblock address with the bank bits
   * - ``log_victim_lines``, ``log_victim_dirty``
     - 4, 4
     - valid and dirty lines of the evicted way
   * - ``log_invalidate_ways``
     - 16
     - ways invalidated by an uncorrectable tag error
   * - ``log_fill_dirty``, ``log_fill_poison``
     - 1, 1
     - dirty and poison flags of the filled line
   * - ``log_wmask``, ``log_wdata``
     - 64, 512
     - byte mask and data of a write, 0 otherwise
   * - ``log_mnt``
     - 3
     - maintenance command, 1 clean, 2 invalidate, 3 clean-and-invalidate, 4
       clear
   * - ``log_set``
     - 10
     - set of a maintenance operation
   * - ``log_wb``, ``log_drop``
     - 4, 4
     - lines of the superblock written back and lines removed from the tags by
       a maintenance operation
   * - ``log_repeat``
     - 1
     - ``mnt_repeat`` of a maintenance operation

The checker ``hl_oplog`` is bound into every ``hl_tag`` instance by
``dv/checkers/hl_oplog_bind.sv``. It writes the log of all banks into the file
given by the plusarg ``+oplog=PATH``, and writes nothing when the plusarg is
absent. The logger runs in the simulator and in Verilator, and both give the
same file for the same run. Two more loggers in the same file add the
``pred`` records, bound into every ``hl_bank`` on the counter-write events of
its ``hl_pred``, and the ``duel`` records, bound into ``hl_pwr`` on its
decision outputs.

A fourth logger, ``hl_oplog_mshr``, is bound into every ``hl_mshr``. A miss
or an extraction reaches the MSHR stage (``mq_valid``) in the cycle after its
record, and the logger adds ``join`` to the oldest record of that line still
waiting for it. The flag is 0 when the stage took a new MSHR (``alloc``) and 1
when the request found the MSHR or the fill-buffer entry of its line. Records
are held for four cycles before they are written to leave room for the flag. An
MSHR request that finds no waiting record is reported as an error, and a record
still waiting after four cycles is written without the flag, which the model
refuses.

The checker ``hl_gate_chk`` is bound into every ``hl_cmp``, ``hl_dcmp`` and
``hl_pred``. At the end of a run it reports an error when the number of gated clock
edges differs from the number of cycles with the gate enabled, and prints the
fraction of unit cycles with a stopped clock per unit kind::

   MEASURE clock_gated_fraction cmp F (N of M unit cycles) dcmp F (...) pred F (...)

Records
-------

A record is one line of text. It starts with its kind, which is followed by
fields written as ``key=value`` and separated by single spaces. A number is
decimal, or hexadecimal with a ``0x`` prefix and as many digits as its signal
needs. Records appear in cycle order, and the records of one cycle in bank
order. The cycle count starts at 0 at the first clock edge of the simulation
and is not reset. ``pred`` and ``duel`` records are replayed in log order,
each applying to the later ``op`` records of its bank.

.. list-table::
   :header-rows: 1

   * - Kind
     - Written
     - Fields
   * - ``reset``
     - at the first clock edge of every reset, once per bank
     - ``cycle``, ``bank``, ``sets``, ``ways``
   * - ``op``
     - for every cycle with ``log_valid`` set outside reset
     - see below
   * - ``pred``
     - for every predictor counter write, ahead of the ``op`` record of the
       same bank and cycle
     - ``cycle``, ``bank``, ``entry`` (three hexadecimal digits) and ``value``
       (decimal)
   * - ``duel``
     - for every dueling decision, after the ``op`` record of the same bank
       and cycle
     - ``cycle``, ``bank``, ``comp``, ``miss_c``, ``miss_n``, ``hit_c``,
       ``hit_n``, ``macro_c`` and ``macro_n``, all decimal

.. list-table:: Fields of an ``op`` record
   :header-rows: 1

   * - Key
     - Present
     - Value
   * - ``cycle``, ``bank``
     - always
     - decimal
   * - ``op``
     - always
     - ``read``, ``write``, ``fill``, ``scrub_tag``, ``scrub_data``,
       ``poison`` or ``maint``
   * - ``line``
     - always
     - ``log_line_addr``, 9 hexadecimal digits
   * - ``port``, ``index``
     - always
     - decimal, hexadecimal
   * - ``result``
     - always
     - ``hit``, ``miss``, ``tag_error`` or ``none``
   * - ``way``
     - always
     - decimal
   * - ``alloc``
     - reads and writes
     - ``log_alloc_mask``, 4 hexadecimal digits
   * - ``placed``, ``alloc``, ``dirty``, ``poison``, ``victim``
     - fills
     - ``log_placed``, ``log_alloc_mask``, ``log_fill_dirty``,
       ``log_fill_poison``, ``log_victim_valid``
   * - ``comp``, ``zdet``
     - fills
     - 1 when the line is compressed (``CTRL.COMP_MODE`` 2, or mode 0 with
       the set's dueling choice) and when zero detection applies
       (``CTRL.ZERO_EN``), as taken at the decision of its miss or extraction
   * - ``class``, ``slot``
     - fills with ``placed=1``, reads and writes with ``result=hit``
     - class of the placed or hit line (0 64 B, 1 32 B, 2 16 B, 3 zero line)
       and its slot, decimal, where a 64 B line and a zero line give slot 0
   * - ``zero``
     - fills with ``placed=1``
     - 1 when the line is placed as a zero line, which then has ``class=3``
   * - ``extract``
     - writes with ``result=hit``
     - 1 when the write extracts a 16 B, 32 B or zero line, 0 for a write
       performed in place
   * - ``victim_sb``, ``victim_lines``, ``victim_dirty``, ``victim_zero``
     - fills with ``victim=1``
     - hexadecimal, the superblock of the way that gives up lines, and of its
       lines the evicted data lines, the evicted dirty lines (data or zero) and
       the evicted zero lines
   * - ``victim_slots``
     - fills with ``victim=1``
     - two hexadecimal digits, the slot of evicted data line ``i`` in bits
       ``[2i+1:2i]`` and 0 for every other line
   * - ``inval``
     - ``result=tag_error``
     - ``log_invalidate_ways``
   * - ``join``
     - reads and writes with ``result=miss``, writes with ``extract=1``
     - 1 when the request joined an MSHR or fill-buffer entry of its line, 0
       when it took a new MSHR
   * - ``wmask``, ``wdata``
     - writes
     - hexadecimal, byte 0 in the least significant bits, bytes outside the
       mask written as 0
   * - ``mnt``, ``set``
     - maintenance
     - ``clean``, ``inv``, ``cinv`` or ``clear``, and the set, decimal
   * - ``wb``, ``drop``
     - maintenance
     - one hexadecimal digit each, the lines of the superblock in ``line``
       written back and the lines removed from the tags
   * - ``repeat``
     - maintenance
     - 1 when the bank must admit the operation again

For example::

   reset cycle=0 bank=2 sets=2 ways=4
   op cycle=7 bank=0 op=fill line=0x000000028 port=0 index=0x00 result=none way=0 placed=1 alloc=0xffff dirty=0 poison=0 victim=0 comp=1 zdet=1 class=1 slot=0 zero=0
   op cycle=8 bank=0 op=read line=0x000000028 port=1 index=0x00 result=hit way=0 alloc=0xffff class=1 slot=0
   op cycle=9 bank=0 op=read line=0x000000046 port=0 index=0x00 result=tag_error way=0 alloc=0xffff inval=0x0002
   op cycle=40 bank=0 op=fill line=0x00000002a port=0 index=0x01 result=none way=0 placed=1 alloc=0xffff dirty=0 poison=0 victim=0 comp=1 zdet=1 class=1 slot=1 zero=0
   op cycle=52 bank=0 op=maint line=0x000000028 port=0 index=0x00 result=hit way=0 mnt=cinv set=0 wb=0x0 drop=0x5 repeat=0

A maintenance record has ``port=0`` and ``index=0x00``. For a range operation
``line`` is line 0 of its superblock, and ``result`` is ``hit`` when a readable
way holds the superblock and ``miss`` otherwise. For a set-and-way operation
``line`` is line 0 of the superblock its way held, or 0 when the way held no
line or was faulty, and ``result`` is ``none``. ``way`` is the way of a
set-and-way operation or clear, and for a range operation the way whose lines
are written back, else the lowest way holding the superblock, else 0. An
uncorrectable tag error gives ``result=tag_error`` with ``inval``, and the
lines lost with a faulty way are not counted in ``drop``. A clear has
``line=0x000000000``, ``result=none``, ``wb=0x0`` and ``drop=0x0`` whatever the
RAM held. The rules that give ``wb``, ``drop`` and ``repeat`` are those of
"Maintenance operations" in the microarchitecture specification, and the model
computes them from its own tag state.

Way power has no record of its own. A way is emptied by a clean-and-invalidate
of every set before it is switched off, and by a clear of every set before it
is switched on, and both appear as ``maint`` records.

``victim`` is 1 when the fill evicts at least one line, either the line in
the slot it takes or every resident line of the way it empties. A write hit
with ``extract=1`` takes the line out of its way, and the line returns by a
later fill record with ``dirty=1``, as after a write miss.

A build without compression leaves out ``comp``, ``zdet``, ``class``,
``slot``, ``zero``, ``extract``, ``victim_zero`` and ``victim_slots``
altogether. A reader takes such a log as one in which every fill has
``comp=0`` and ``zdet=0``, and refuses a log whose records carry those fields
in some records and not in others. The model reports the form it read as
``compression_fields`` in its summary.

A signal that is unknown in simulation is written with ``x`` or ``z`` digits,
which makes the record unreadable. A reader must refuse a record kind, a field or a value it does not
know, so that the log of a later build is never checked only in part.

Testbench records
-----------------

The top-level testbench adds records of its own to the same file, through the
logger's package, so that they keep the cycle order. They carry ``bank=0``,
except ``fault``, ``inject`` and ``errlog``, and apply to the whole block.

.. list-table::
   :header-rows: 1

   * - Kind
     - Written
     - Fields
   * - ``reg``
     - for every APB write that completes without ``PSLVERR``, in the cycle
       the write task returns
     - ``cycle``, ``bank``, ``addr`` (three hexadecimal digits) and ``data``
       (eight)
   * - ``lreq``
     - for every line request of a burst, in the cycle of its AR or AW
       handshake and in the order of the burst
     - ``cycle``, ``bank``, ``port``, ``write`` (0 or 1), ``line``, and the
       burst's AxREGION and AxUSER as ``region`` and ``user``
   * - ``mrd``
     - for every R handshake on a master port, by the memory model
     - ``cycle``, ``bank``, ``line``, ``id`` (the ARID) and ``resp``
   * - ``mwr``
     - for every AW handshake on a master port, by the memory model
     - ``cycle``, ``bank``, ``line`` and ``id`` (the AWID)
   * - ``fault``
     - once an armed injection has cleared ``INJ_CTRL.ARM``, by tests that
       know which fill took it
     - ``cycle``, ``bank`` (the injected bank), ``line``, ``target`` (``tag``
       or ``data``) and ``bits`` (1 or 2)
   * - ``errcnt``
     - when a test reads ``ERR_CORRECTED`` and ``ERR_UNCORRECTABLE`` with no
       request in flight
     - ``cycle``, ``bank``, ``corrected`` and ``uncorrectable`` (decimal)
   * - ``inject``
     - before the ``INJ_CTRL`` write of an injection whose write the test
       does not know
     - ``cycle``, ``bank`` (the injected bank), ``target`` and ``bits``
   * - ``errlog``
     - once a test has read an error log entry and cleared ``ERR_STATUS``
     - ``cycle``, ``bank`` (``ERR_INFO.BANK``), ``type``, ``set``, ``way``,
       ``macro`` and ``overflow`` (``ERR_STATUS.OVERFLOW`` read just before
       the clear), decimal

A burst makes one line request for each run of consecutive beats in one line
(interface specification, Bursts), so a WRAP burst that returns to its first
line names it twice. For example::

   reg cycle=75 bank=0 addr=0x008 data=0x00000004
   lreq cycle=80 bank=0 port=1 write=0 line=0x000012914 region=1 user=0x2914

Reference model
===============

``dv/model/hl_refmodel.py`` replays an operation log and needs Python 3 and
its standard library only::

   python3 dv/model/hl_refmodel.py --log PATH [--shadow SHADOW] [--mix R,H,Q,Z] [--no-predictor] --sets N --ways N

It keeps, for every bank, set and way, the superblock, the class of the data
lines, the valid, zero, dirty and poison bits and the slot of each line and
the RRPV of each line, for every line its outstanding miss and its data, and
for every bank the predictor and dueling state. Each bank is replayed in log
order. The model exits 0 and prints one summary
line (``refmodel pass: ...``) when the log agrees, and exits 1 with the first
mismatch, its line number and the record otherwise. A log it cannot read fails the same way.

The model applies the rules of the microarchitecture specification (Tag entry,
Placement and replacement) and the address mapping of the interface
specification. It checks the following.

.. list-table::
   :header-rows: 1

   * - Record
     - Check
   * - every record
     - cycles never decrease, one operation per bank and cycle, the line's
       bank fold equals the logged bank (scrub and poison records name only
       the set, because a tag in error gives no address), ``sets`` and
       ``ways`` of a reset record equal the model's
   * - read or write
     - ``hit`` exactly when the line is resident, in the way that holds it,
       with its ``class`` and ``slot``, ``miss`` exactly when it is not
   * - write hit
     - ``extract`` is 1 exactly when the line is a 16 B, 32 B or zero line
   * - fill
     - a miss that allocates can be outstanding for the line and the line is
       not resident, ``dirty`` is set exactly when a write missed on the line
       or was merged while it was in flight or extracted it, ``placed`` is 0
       exactly when the mask has no way below ``NUM_WAYS``, the class, ``zero``
       agreeing with it, the way and slot, and the victim superblock, lines,
       dirty mask, zero lines and slots
   * - fill with a tag error
     - the same miss and ``dirty`` checks, ``placed`` and ``victim`` are 0
   * - scrub and poison
     - result ``none`` unless a tag error
   * - tag error
     - ``inval`` appears only with ``result=tag_error``

A read or write hit sets the line's RRPV to the promotion value of its
signature (see Predictor and dueling), a write hit sets its dirty bit
even when no strobe is set, and a full-line write clears its poison bit. A tag
error is taken from the log as it stands: the operation is not performed and
the ways in ``inval`` are emptied. A fill that meets a tag error ends its miss
without placing the line, which is written back whole when dirty and dropped
when clean. A poison operation marks the logged line when it is still resident
in the logged way, also when the line is already poisoned.

Errors
------

``dv/model/hl_ref_err.py`` replays the ``fault`` records by the rules of the
interface specification (Error detection). A fault sits in the way that holds
its line when the record is read, in the tag entry of that way or in the
macros of the line's class and slot, and a data fault on a zero line is a
mismatch. The model then counts the errors that later records find:

* every read, write, fill or maintenance record with ``result=tag_error``
  counts one uncorrectable error, and once a ``fault`` record has been read a
  tag error in a set with no uncorrectable tag fault is a mismatch,
* the first read, write, fill or maintenance record of the set of a tag fault
  finds it. A correctable fault counts one corrected error, and an
  uncorrectable one must give ``result=tag_error`` with the fault's way in
  ``inval``,
* a data fault counts one error per faulty macro that a record reads: a read
  hit of the line, a write hit that extracts it without covering the whole
  line, a write in place on the macros it covers in part, a dirty victim and a
  maintenance write-back of the line,
* a macro written whole, an extraction, an eviction, a drop or the
  invalidation of the way removes the fault, and an uncorrectable fault found
  by a write in place blocks the whole write,
* a corrected macro stays in error until a ``scrub_data`` record of its line
  and way rewrites it, so a record decided before that finds it again. The
  scrubs owed by one finder remove its macros lowest first, in the order of
  the finders. A write in place corrects the macros it covers in part.

A maintenance write-back removes a corrected fault too, although its read
queues no scrub and the macro keeps its error while the line stays resident.
Whether a test reads such a line again was not checked, and the model was not
changed for it.

An uncorrectable data fault that a read hit, an extraction or a write in
place finds marks every data line of its way. A marked line is poisoned by the
next ``poison`` record of that set and way while the way still holds it, and a
line that leaves the way first is left out, as the interface allows. The line
that a failing extraction takes out is poisoned at once. A later fill of a
poisoned line must carry ``poison=1`` until a full-line write, an eviction, a
drop or a tag error removes the line's poison. A partial write removes
nothing. Each ``errcnt`` record must equal the
model's counts since the last reset or counter write. The summary adds
``faults``, ``error_count_checks``, ``errors_corrected``,
``errors_uncorrectable`` and ``poison_checks``.

``top_err_load`` arms its injections under load and logs ``inject`` records,
because it does not know which write takes each flip. A log with ``inject``
records is checked as follows from its first record.

A data injection may have gone into any data write of its bank decided from 128
cycles before its record (``ARM_LOOKBACK``) up to the first one decided 16
cycles or more after it (``ARM_DELAY``). Data operations leave the tag pipeline
in decision order through a queue of eight, and the arm is in place a few
cycles after the record. The data writes are placed fills of data lines and
write hits performed in place, on the macros of the line that their strobes
touch. The rewrite of a data scrub is not taken as a candidate, so a flip that
went into one would end in a mismatch. The model keeps one hypothesis for each
such write and replays the fault rules above on each, with its own counts,
marked and poisoned lines and errors. A hypothesis follows the ``poison``
records of its marked lines also after its fault has left the array, and a
resolved hypothesis hands its marked lines to the model. A hypothesis is
dropped when it cannot explain a ``scrub_data`` or ``poison`` record, an
``errlog`` record or the counters, or when it owes a scrub or poison operation
that never came. An injection is resolved once one hypothesis is left, and a
record that no hypothesis explains is a mismatch.

A tag injection is resolved by the first record that shows it. An
uncorrectable one is resolved by the first read, write, fill or maintenance
record of its bank with ``result=tag_error``. Every record of that set with
``result=tag_error`` counts one uncorrectable error until the ``scrub_tag``
record of the set, and must name the same ``inval``. A corrected one is
resolved by the next ``scrub_tag`` record of its bank with ``result=none``,
which counts one corrected error. A tag error or a tag scrub in a bank without
such an injection is a mismatch.

Every error that a read hit, a write hit or an extraction finds owes internal
operations, which name the line and way of the operation that found it. An
operation that finds an uncorrectable error owes one ``poison`` record, and
each corrected macro owes one ``scrub_data`` record. At every ``errcnt``
record, with no request in flight, the owed and the logged operations must be
equal and every uncorrectable tag error must have had its scrub. An
uncorrectable data error read by a dirty victim or a maintenance write-back
leaves the line's data unknown to the model, because memory takes the data as
read.

Each ``errlog`` record must match an error that the model found no later than
the record and that no earlier entry matched, by type, bank, set, way and
macro. A tag error matches any way of its ``inval``, a corrected tag error
found through its scrub matches any way, and tag errors have macro 0. Errors
that arrive while ``VALID`` is set are not logged, so the order and the number
of entries are not compared. The counters must equal the model's counts plus
the counts of one remaining hypothesis for each unresolved injection. The
summary adds ``injections``, ``injections_located``, ``hypotheses``,
``log_entries``, ``log_overflows``, ``owed_checks`` and
``tag_error_repeats``.

``+seed`` does not change the sequence of ``top_err_load`` in the simulator,
whose runs with ``+seed`` 1, 2 and 3 wrote the same log as with 6. The
simulator seed (``SEED`` of make) does. With simulator seeds 2 to 7, seed 3
failed in the model at a data scrub that no located fault owed (bank 2, way 1,
line ``0x03c000368``, cycle 17,233). The ``inject`` record of the bank 2 data
injection is at cycle 16,791 and its ``INJ_CTRL`` write returned at cycle
16,794. The fill of that line at cycle 16,845, the first data write of the
bank after the arm, took the flip into its four macros. Read hits of the line
at cycles 17,216 and 17,220 both found the four corrected errors before the
first scrub at cycle 17,229, so eight scrubs followed, and the counters read
at the end agree with a count of eight. The model had removed a corrected
fault at its first read. With the rule above the log passes, and
``top_err_load_2`` runs that case with ``SEED`` held at 3 (``LONG_TESTS``).
The runs at seeds 2 and 4 to 7 passed in the simulator and gave the same model
summary before and after the change. With the changed model ``top_err_load``,
``top_err_load_2``, ``top_err_random_1``, ``top_err_power``,
``top_cmp_ecc_4x_extract`` passed in the simulator, ``refmodel_unit`` passed,
and the logs of 13 tests with faults, injections or scrubs from an earlier CI
run of the same design and testbench gave the same summaries as before. The
Verilator forms were not run. The earlier failure with one more static process
gave the same mismatch, but its testbench was not run again, so its cause is
not confirmed.

``dv/model/test_ref_err.py`` builds small logs in the test. They cover an
uncorrectable data fault counted at every read hit, corrected faults in the
macros of a 64 B line read in part by a write in place, corrected faults found
again by reads before their scrubs, an extraction that poisons its way and a
sibling refill without its poison, a sibling that leaves the way before the
poison operation and is left out of it, a partial write in place that keeps
the poison, a full-line write that clears it, uncorrectable and corrected tag
faults, a tag error with no fault, a counter write, a flip of unknown place
found by a read and its scrubs, two reads of such a flip before its eight
scrubs, a missing poison operation, a sibling of unknown fault place that
leaves the way before the poison operation, a scrub or the counters choosing
between two fills, log entries by set, way and macro, a log entry choosing
between two fills, an uncorrectable tag error reported twice before its scrub,
a corrected tag error resolved by its scrub, and an MSHR of an empty mask
joined while its read is out, joined or replaced by ``join`` after its read,
taking either outcome in a log without ``join``, and one whose read failed.
The failed-read cases cover a write merged before the failure and after it,
whole and partial, which must give a dirty poisoned fill, a read that joins
after it and ends without a fill, a write that takes a new MSHR after the R, a
new MSHR refused before the R, both outcomes in a log without ``join``, and an
empty mask that keeps the line unfilled.

Compressed placement
--------------------

The model predicts the class of every placed fill with its own compressor
(see Compressor below) over its image of the line, which is the memory
contents with every write of the log merged in log order. Whether the line is
compressed and whether zero detection applies are the model's own choice at
the miss (see Predictor and dueling), which the fill's ``comp`` and ``zdet``
must equal. When any byte of the line is unknown the logged class is taken, and it
must still agree with ``comp`` and ``zdet``. Such fills are counted in the
summary as ``class_unknown``.

With the class known, the model lists the candidates of every way in the
allocation mask in the order of the microarchitecture specification (Placement
and replacement), takes the lowest cost, then the lowest way, then the earliest
candidate, and compares the way and slot with the log. A candidate that evicts
lines gives the expected victim fields, and the aging that follows uses the
highest RRPV of the set before the fill. The placed line then takes the
insertion value of the signature of its miss. A way whose valid lines have all left
has class 3 whatever its tag held before, and a way without a resident line is
free.

A write hit with ``extract=1`` removes the line from its way and opens a miss
for it as a write miss would, with the allocation mask of the write, so the
refill must be logged dirty.

Misses
------

A miss takes a new MSHR or joins the one outstanding for its line, and the
first miss decides whether the line is placed. When its ``alloc`` is 0, once
the bits at or above ``NUM_WAYS`` are dropped, no fill is logged for the MSHR.
Writes merged into it reach memory when the miss completes, so the model keeps
their bytes in its image of the line, and the line is not resident afterwards.
A later miss to the line joins such an MSHR whatever its own mask, and its
writes also go to memory.

The ``join`` field decides where a miss goes. A miss with ``join=1`` must find
a miss of its line outstanding in the model and keeps that MSHR's outcome, with
its own write merged. A miss with ``join=0`` takes a new MSHR and is placed by
its own mask, and the model refuses it while the outstanding miss of its line
is still to be filled. This happens only after an MSHR that leaves without a
fill: that of a miss with an empty mask, or of a miss that allocates and whose
memory read fails with no write merged. The interface specification states no
time by which such an MSHR has left (Misses to one line), so the log gives the
outcome. A miss with ``join=0`` logged before the ``mrd`` record of the
line's memory read is refused, because the MSHR is held until that R
handshake. Extractions and misses that write the whole line read no memory
and are not held to it. A log that gives ``join`` on some misses and not on
others is refused, except for a miss whose bank is reset within two cycles of
its record, before it reaches the MSHR stage.

A write merged into a miss that allocates, before its memory read fails or
after it (``join=1``), makes the fill dirty, and the fill must then carry
``poison=1``. The model keeps only the written bytes of a poisoned fill in its
image of the line. A read that joins after the failure ends with the MSHR, so
a fill of that line is refused. With an empty mask the line is not filled in
either case. The model cannot see ``m_axi_wuser``, so the testbench checks the
poisoned write-back of such a line. The summary counts the writes that reach a
line after its read failed as ``failed_read_writes``.

With this model, ``top_mshr_error_full_write``, ``top_mshr_error_empty_mask``,
``top_mshr_error_empty_mask_write`` and ``top_pwr_mask_race`` passed in the
simulator and in Verilator. In the simulator the earlier passing runs that
meet memory errors, empty masks or joins passed again: ``top_mem_error``,
``top_cmp_mem_error``, ``top_poison_partial``, ``top_mshr_land_race``,
``top_mshr_full_write_race``, ``top_join_held_mshr``, ``top_noalloc_hazard``,
``top_part_mask``, ``top_mnt_use_case_1``, ``top_mnt_use_case_2``,
``top_mnt_use_case_stress``, ``top_mnt_mask_race``, ``top_mnt_power``,
``top_pwr_traffic``, ``top_random_1``, ``top_stress_1``,
``top_cmp_random_1``, ``top_cmp_stress``, ``top_err_random_1``,
``top_err_load``, ``top_pwr_drain_errors``, ``top_pwr_drain_backlog_short``,
``top_mshr_life``, ``top_mshr_wb_compressed``, ``top_mshr_wb_same_line``,
``top_poison_fill``, ``top_poison_race``, ``top_victim_poison``,
``top_cmp_poison_extract``, ``top_cmp_extract_race``, ``top_cmp_modes``,
``top_mnt_merge_race``, ``top_mnt_set_way``, ``top_mnt_range``,
``top_mnt_ecc``, ``top_mnt_reset``, ``top_reset_miss``, ``top_wake_reset``
and the six ``top_fill_*`` tests. Most of them ran while the power-down mask
test still watched the log from a static process of its own, which shifts
the random sequence of every test. ``top_err_load`` then failed in the model
at a data scrub that no located fault owed, also with the model of the
release before this change, and passed once the watch moved into the test's
own process (README, Error injection under traffic). The other tests were not
run again, and no Verilator form other than the four above was run.

``top_join_held_mshr`` stalls the master W channel until the victim buffer is
full and eight fills wait in the fill buffer. A read with an empty mask then
keeps its MSHR after its R handshake, a read of the same line with a full mask
joins it 29 cycles later and is not placed, and the next read of the line
misses.

A log without ``join``, such as a hand-made one, is replayed with the ``mrd``
and ``mwr`` records. A later miss joins the MSHR while its memory read is
outstanding. After the R handshake of that read, or the AW handshake of the
write-back of a miss that wrote the whole line, it keeps both outcomes, and the
model then accepts a fill and its ``dirty`` flag when either allows them. A log
without ``mrd`` records keeps both outcomes at any time. The summary counts
``memory_reads`` (R handshakes of lines with a miss outstanding),
``mshr_joins``, ``mshr_released`` (misses with ``join=0`` behind an MSHR that
left without a fill), ``mshr_release_races`` and ``failed_read_writes``.

Predictor and dueling
---------------------

The model keeps ``CTRL`` and ``SIG_SRC`` from the ``reg`` records and returns
them to their reset values at every ``reset`` record. A read or write takes the
oldest unmatched ``lreq`` record of its port, direction and line, and its
signature follows the interface specification (Signature) from the request's
AxREGION and AxUSER. When the log has ``lreq`` records, a read or write without
one is a mismatch. A log without them, such as the hand-made logs, is taken to
have AxREGION equal to the port and AxUSER equal to bits [15:0] of the line
address, which the testbench drives for the first line of every burst.

A miss or extraction chooses, as the microarchitecture specification (Set
dueling) says, whether its fill is compressed, from ``COMP_MODE``, the leader
group of its set and the bank's dueling state, and takes ``zdet`` from
``ZERO_EN``. The choice and the request's signature stay with the miss, and
the fill must carry the ``comp`` and ``zdet`` of a miss of its line from the
logged port. When a later miss may have taken a new MSHR (see Misses), the
fill may match the choice of either miss.

Each bank has its own copy of the predictor model ``dv/model/hl_pred_model.py``.
While ``PRED_EN`` is set, every read or write with a hit or miss result in a
sampled set is trained in log order, and every counter write it makes is
queued. Each ``pred`` record must equal the oldest queued write, entry and
value, and a ``pred`` record with none queued is a mismatch. A queued write
without its record within 256 cycles of the operation is a mismatch too,
because the sample queue holds 8 samples and the sampler takes one every two
to four cycles. Writes still queued when the log ends are counted as
``counter_writes_unlogged``. A fill that is placed in a sampled set records the
size of its line. The counters that give the RRPVs change only at the ``pred``
records, so every fill and hit uses exactly the writes logged before it. With
``PRED_EN`` clear the RRPVs are 6 and 0.

Each bank also has the dueling counters and epoch count. In mode 0 every read
or write with a hit or miss result is counted, and the 4,096th of an epoch in
cycle ``T`` makes a decision, which the next ``duel`` record of the bank must
carry in cycle ``T + 17``, with the same ``comp`` and six counts. The decision
follows the rules of the microarchitecture specification (Set dueling), and
each bank keeps the flag of a decision taken on an epoch without a read hit,
which a reset clears. A ``duel`` record without a completed epoch, or none by
that cycle, is a mismatch. The new
state applies to the records after it. A ``CTRL`` write or a request with mode
1, 2 or 3 clears the counters and the epoch count, and a reset also sets the
state and drops a decision in flight.

The summary adds ``samples``, ``sampled_fills``, ``counter_writes``,
``counter_writes_unlogged``, ``duel_decisions``, ``duel_switches``,
``comp_fills``, ``plain_fills`` and ``reg_writes``. ``--no-predictor`` replays
a log of a build without the predictor and set dueling, with SRRIP values and
the choices taken from the fills, and refuses ``pred`` and ``duel`` records.

A ``reg`` record is written when the APB write task returns, a few cycles
after the register changes, so the model can give a request decided in those
cycles the old value. The tests therefore write ``CTRL`` and ``SIG_SRC`` only
while no request is in flight, as the specification asks for ``PRED_EN``.

Data
----

The model keeps the data of every line written in the log, one byte at a time
with a flag that says whether the byte is known. Writes are applied in log
order, which is bank admission order, so the later of two racing writes wins
as the interface specification states. A line that was never written holds
the memory pattern below. Bytes become unknown when the model cannot tell
what memory holds:

* the line was dirty in a way invalidated by a tag error,
* a poison operation marked the line,
* a fill with ``poison=1`` arrived, which keeps only the bytes written since the miss,
* the bank was reset, which drops every line written before.

A later write makes its bytes known again.

With ``--shadow`` the model compares its image of every line listed in the
shadow file, byte by byte, where both sides know the byte. The shadow file has
one line per cache line::

   line=0x000000028 data=0x...128 hexadecimal digits... known=0xffffffffffffffff

``data`` holds byte 0 in the least significant bits. ``known`` is optional and
clears the bytes the testbench cannot settle, such as racing writes from two
ports, and a missing ``known`` means every byte. Lines in which no byte can be
compared are counted in the summary as ``shadow_unknown``.

Maintenance
-----------

``dv/model/hl_ref_mnt.py`` replays ``op=maint`` records by the rules of
"Maintenance operations" in the microarchitecture specification. For each
record it works out, from its own tag state, the way, ``wb``, ``drop`` and
``repeat`` that the operation must log, and compares them with the record. A
range operation must log ``hit`` exactly when a way of its set holds the
superblock, and a set-and-way operation must log line 0 of the superblock its
way holds, or 0 for an empty way. A record with ``result=tag_error`` does not
say which kind of operation it was, so the model empties the ways in ``inval``
and accepts the outcome of either kind. A clear must find the way empty in the
model, because a way is emptied before it is powered down.

When a range or set-and-way operation (not a clear) is logged, no miss that
will still be filled may be outstanding for its superblock or set. The model
checks this from the misses it has open, and skips lines whose miss may have
ended without a fill (an empty mask or a failed memory read).

Lines in ``wb`` become memory's contents. For every line that the cache holds
dirty, the model keeps memory's copy, taken at the write that made the line
dirty. An invalidate that drops a dirty line returns the line to that copy, so
a later read and the shadow comparison expect memory's data, which is the
outcome the interface specification gives. A clean of the same line keeps the
written data. The model's own tests are in ``dv/model/test_ref_mnt.py`` and
replay ``dv/tests/cases/refmodel_maint.oplog``, which holds range cleans that
find one or two ways, an invalidate that drops a line written after a clean,
repeated passes over a superblock dirty in two ways, set-and-way operations on
held and empty ways, a clear and a tag error met by a clean-and-invalidate.

The same file measures the admission share of maintenance operations::

   python3 dv/model/hl_ref_mnt.py --log PATH --windows MEASURE_FILE --sets N

It reads the command windows that a test prints as ``MEASURE mnt_window
start=S end=E`` and, for each window and bank, the cycles of the ``op=maint``
records inside it. A gap of more than eight cycles between two records counts
against the bank unless a read, write or fill of the later operation's
superblock (range) or set (set and way) passed the tag pipeline of the bank
during the gap, because such a request keeps the operation from being admitted.
The log does not show other reasons for a wait, such as a full victim buffer,
so the measurement is meaningful only on clean lines.

Memory contents
---------------

Memory that was never written holds contents that the testbench memory model
and the reference model compute the same way. By default every line holds a
pattern. For byte address ``A``, with every product taken modulo
2\ :sup:`32`::

   h = A[39:6] * 0x9E3779B1
   h = h ^ (h >> 15)
   byte = (h[7:0] + A[5:0] * 37) mod 256

A pattern line codes to 560 bits and is stored as a 64 B line. To exercise
compression, a mix of four percentages ``R,H,Q,Z`` adding to 100 makes some
lines compressible. It is given to the testbench as ``+mix=R,H,Q,Z`` and to
the reference model as ``--mix R,H,Q,Z``, and both must be given the same
mix. Without a mix every line holds the pattern. With a mix, line address
``a`` (``A[39:6]``) takes one of four kinds::

   h = ((a * 0x2545F491) mod 2^32) >> 7
   k = h mod 100
   kind = raw if k < R, 2x if k < R + H, 4x if k < R + H + Q, zero otherwise

The words of a line are numbered as in the interface specification (Line
compression), word ``i`` being bytes ``4i`` to ``4i + 3``.

.. list-table::
   :header-rows: 1

   * - Kind
     - Words
     - Length
     - Class
   * - raw
     - the pattern above
     - 560 bits
     - 64 B
   * - 2x
     - ``w0 = 0xA5000000 | h[23:0]``, ``w[i] = {w0[31:8], (w0 + 17i)[7:0]}``
       for ``i`` from 1 to 7, ``w[i] = 1 + ((h >> 3) + i) mod 100`` for ``i``
       from 8 to 15
     - 236 bits
     - 32 B
   * - 4x
     - ``w0`` to ``w3`` as for 2x, ``w4`` to ``w15`` zero
     - 104 bits
     - 16 B
   * - zero
     - every word zero
     - 32 bits
     - zero line with zero detection on, 16 B otherwise

The classes hold with compression on. The mix decides only the contents before
the first write, so a write can still move a line to another class.

Compressor
----------

The model has its own compressor, written from the interface specification
(Line compression) without reference to the RTL. ``encode(line)`` returns the
class the line takes with compression on, its payload and its length in bits,
and ``decode(payload)`` returns the line and the length of its codes.
``line_class(line, compress, zero_detect)`` adds the zero line and the
uncompressed case. A line is given as an integer with byte 0 in the least
significant bits, and a payload with its bit 0 in the least significant bit.
The unit testbench of ``hl_cmp`` and ``hl_dcmp`` takes its expected classes
and payloads from ``encode``.

Not checked
-----------

The log holds decisions, not responses, so the model does not check:

* read data and response codes, which the testbench checks against its shadow memory,
* whether a tag error should have happened, and which lines a poison operation
  marks beyond the logged one,
* the ``poison`` flag of a fill, except for lines poisoned by a ``fault`` it
  replays and dirty fills of a line whose memory read failed, the partition
  mask (``alloc`` is used as logged), and the ``port`` and ``index`` fields,
* misses still outstanding at the end of the log, and when a miss that is
  never filled completes,
* the write-back of a line that is not placed and its ``m_axi_wuser``. A line
  whose miss had an empty mask and whose memory read failed is written back
  poisoned, but the model keeps its bytes known, so a shadow comparison of
  such a line can fail when the memory's R data differs from its contents,
* the error log, the counters outside ``errcnt`` records, latency and
  admission order,
* the cycle of a counter write, beyond its order and the bound of 256
  cycles,
* the stored payload of a compressed line, which reaches the testbench only
  as read data.

A log with fields of the features that are not built is refused.

The model's own tests are ``dv/model/test_refmodel.py`` (``make
test-refmodel_unit``). The compressor tests compare the payload of hand-made
lines with codes written out bit by bit from the code table (an all-zero line,
a raw word followed by matches, byte codes of both signs, upper-three and
upper-two codes with the lowest index, and lines of exactly 128, 129, 256 and
257 bits), decode 3000 random and crafted lines back, and check that every
kind of the memory mix takes its class and length. They also replay the
hand-made logs
``dv/tests/cases/refmodel_*.oplog``, which cover placement ties, aging that
changes a victim, dirty victims from write misses and from writes merged into
a miss, allocation masks, misses with an empty mask, writes with no strobe
set, tag errors on requests and fills, and poison, and check that a changed
way, victim, dirty flag or result in those logs is caught. The compressed
cases are listed below, each with outcomes worked out by hand from the
placement rules and written as comments in the log.

.. list-table::
   :header-rows: 1

   * - Log
     - Contents
   * - ``refmodel_exact_class.oplog``
     - a 16 B line that passes over the free 32 B slot of its superblock
       (design review R9), a free slot of the same class, a zero line that
       gives a way class 3 and the first data line that gives it a class
   * - ``refmodel_sibling.oplog``
     - a line that evicts its sibling from one slot, and a tie that only the
       aging of the sibling left in the way decides
   * - ``refmodel_empty_way.oplog``
     - a way emptied with three 16 B lines and a dirty zero line, and the
       clean refill of one of them compressed again
   * - ``refmodel_zero_lines.oplog``
     - zero lines that join their superblock's way, data lines that join a
       class 3 way, an all-zero line with zero detection off and a zero line
       with compression off
   * - ``refmodel_extract.oplog``
     - a write in place in a 64 B line, extraction by a write that grows a
       line into another way, by a write that makes it zero and by a write to
       a zero line, and a refill with compression off
   * - ``refmodel_mix.oplog``
     - lines of all four kinds of the memory mix ``30,40,20,10`` read from
       memory, and a clean zero line evicted with its way

The predictor and dueling cases build their logs in the test. They cover
training up by reuse and down by history overflow, a wrong, unexpected or
missing counter write, the insertion and promotion values and a victim that
they change, ``PRED_EN``, the signature from ``lreq`` records with ``SIG_SRC``
set and clear, a read without its line request, the leader, follower and
forced-mode choices, a decision at the 4,096th request and in the wrong cycle,
and reset in mid-epoch. The hand-made logs are replayed as logs of
a build without the predictor.

The compressed cases also check that a changed class, slot, extraction flag,
victim slot or victim zero mask is caught. A random run of 20,000 requests and
fills in one set, each fill logged as the model places it, checks the model's
bookkeeping (distinct slots within the class, no line both valid and zero,
residency and the RRPV range), which the model also checks after every
request and fill of a real log. That run takes the model as its own oracle, so
it cannot find a wrong placement rule.

Compressor unit test
====================

``make test-cmp_unit`` checks ``hl_cmp`` and ``hl_dcmp`` against the model's
compressor. Before the simulation, ``dv/unit/cmp/cmp_vectors.py`` writes the
vectors into ``build/work/cmp_unit/vectors`` from the seed ``SEED``, with the
expected class and payload of every line from ``encode``. The testbench
``dv/unit/cmp/tb_cmp.sv`` reads them with ``$readmemh``.

.. list-table::
   :header-rows: 1

   * - Lines
     - Contents
   * - crafted
     - all zero with zero detection on and off, all raw, pattern lines, a raw
       word followed by matches, alternating matches, byte codes of both signs
       and the words just outside them, upper-three and upper-two codes against
       every earlier position, several earlier words that qualify for one code,
       and lengths of 128, 129, 256 and 257 bits
   * - mix
     - 600 lines of the memory mix ``25,25,25,25`` at random addresses
   * - random
     - 2400 lines whose words take random codes against random earlier words,
       with a share of raw words that varies by line

Zero detection is chosen at random for every line that is not all zero. Each
unit takes the first half of its vectors back to back and the rest with random
gaps. ``hl_cmp`` is offered a line in every cycle and must accept one every two
cycles, and ``hl_dcmp`` is given a line in every cycle. The testbench checks
the class of every line, the whole 256-bit payload of every 16 B and 32 B line,
the decoded line of every 16 B and 32 B payload, the returned tags, the order of
results and that each unit has one latency. It prints these results:

.. list-table::
   :header-rows: 1

   * - Result
     - Requirement
   * - ``cmp_lines_per_cycle``
     - 0.5, over the lines taken back to back
   * - ``cmp_latency``
     - the same for every line
   * - ``dcmp_latency``
     - at most 9 cycles, the same for every line

``make test-cmp_unit_verilator`` runs the same testbench and vectors built in
Verilator. The payload of a 64 B line and of a zero line is not compared.
Half of the 16 B payloads given to ``hl_dcmp`` carry random bits in
[255:128], which a 16 B line does not store, and the others are given as the
encoder writes them.

Workloads
=========

The hit-rate figures of the requirements are measured on the whole block with
synthetic workloads. ``dv/model/hl_workload.py`` turns the settings of a
workload (``dv/tests/cases/workloads``, described in the ``README.rst`` there)
into a trace of line accesses, and the top-level test ``workload`` replays the
trace through the four slave ports.

Runs
----

The test reads the trace given by ``+trace=PATH``. Every access is one 64 B
INCR burst of two 32 B beats, and the accesses go to ports 0 to 3 in turn, with
up to eight queued per port and 16 AXI IDs per port. ``SIG_SRC`` is set to
0xF, so the signature of each access travels in AxUSER. The memory model gives
every line of the trace the contents of the class written beside it in the
trace (raw, 2x, 4x or zero, with the words of "Memory contents"), and a write
stores the line's own contents, so every line keeps its class. Lines therefore
take their class independently of their neighbours, unlike the memory mix of
the other tests, whose superblocks hold at most two 4x lines. ``+mix`` is
still required and gives the workload's own mix, which applies only to lines
outside the trace. ``+ctrl`` gives the value written to ``CTRL`` after
``INIT_DONE``, and ``+limit`` ends the trace early.

The first pass over the footprint is the warm-up (``+warmup``, the count that
``hl_workload.py warmup`` prints, and for the ``buffers`` kind the first pass
over the first buffer). When the warm-up has drained, the testbench writes 0 to
``CNT[b][0]`` to ``CNT[b][6]`` of every bank, replays the rest of the trace,
waits until every response has returned and reads the counters over APB. The
figures below cover this measured phase alone. The hit rate is
``(CNT[b][0] + CNT[b][2]) / (CNT[b][0] + CNT[b][1] + CNT[b][2] + CNT[b][3])``
summed over the four banks, and the run fails when that sum of accesses is not
the number of accesses replayed. Data macros per read hit are
``CNT[b][6] / CNT[b][0]``, summed likewise.

.. list-table:: Settings of ``CTRL``
   :header-rows: 1

   * - Name
     - ``CTRL``
     - Fields
   * - on
     - 0x0C
     - ``COMP_MODE`` 0 (set dueling), ``ZERO_EN``, ``PRED_EN``, the reset value
   * - off
     - 0x09
     - ``COMP_MODE`` 1, ``PRED_EN``, with zero lines off as well
   * - SRRIP
     - 0x05
     - ``COMP_MODE`` 1, ``ZERO_EN``, predictor off

Size
----

The sixteen workloads and the buffers case run at 64 sets per bank, 16 ways
and 32 MSHRs per bank. The footprints scale with the cache as the settings
``README.rst`` says, by ``NUM_SETS * NUM_WAYS / 16384``, so at 64 sets a
footprint of 1.25 caches is 5,120 lines. The dueling epoch of 4,096 requests
of a bank does not scale, and "Set dueling" in the microarchitecture
specification gives the leaders at 64 sets (two of each kind per bank). The
incompressible dueling case runs at the full size of 1,024 sets, 16 ways and 32
MSHRs, because its limit is a count of accesses.

Dueling checks
--------------

The access count of a dueling decision is the number of ``op`` records with
``op=read`` or ``op=write``, of all banks, that precede its ``duel`` record in
the operation log. On incompressible traffic the figure is the count at which
the latest ``duel`` record of every bank says ``comp=0``, and it must be at
most 65,536.

The incompressible trace is a loop over half the cache with one scan access
after every loop access, all of them 64 B lines, so plain SRRIP keeps the loop
and hits on it. The same trace runs in mode 0 and with the SRRIP setting, both
with an operation log. Counted from the access at which compression turned off
in every bank, the mode-0 run must make at least as many hits as the SRRIP run
over the same number of accesses. The check fails when the two logs hold a
different number of accesses after that point, when none is left, and when the
SRRIP run makes no hit there, because a tie at zero would say nothing.

On the buffers case every bank must log at least one decision, and no bank's
second or later decision may say ``comp=0``. The first decision of a bank is
not checked, because its epoch starts with an empty cache. Read hits must
enable at most 2.5 data macros on average.

A run that logs no ``duel`` record fails these checks.

Targets
-------

.. list-table::
   :header-rows: 1

   * - Target
     - Runs
     - Fails when
   * - ``workloads``
     - the sixteen workloads, on, off and SRRIP, at 64 sets
     - the mean hit-rate gain of on over off is below 4 points. The SRRIP
       figures are reported and have no limit
   * - ``dueling-incompressible``
     - ``dueling/incompressible.json``, on and SRRIP, at 1,024 sets
     - compression is not off in every bank within 65,536 accesses, or the
       on run makes fewer hits than SRRIP once compression is off
   * - ``buffers-2mib``
     - ``dueling/buffers_2mib.json``, on, at 64 sets
     - a later decision turns compression off, or read hits enable more than
       2.5 macros on average

The long targets are outside CI, and ``JOBS`` runs go at once. Every run, long
or short, writes an operation log that is replayed through the reference
model with the memory contents of the trace's classes (``hl_workload.py
check``), so a wrong hit, placement or victim fails the target. Each long
target has a short form in CI.

.. list-table::
   :header-rows: 1

   * - Test
     - Run
   * - ``work_gain_short``
     - ``01_loop_fit`` on and off at 16 sets, the first two passes (2,560
       accesses, half of them measured). It prints the gain and fails only on
       a testbench or model error
   * - ``work_incompressible_short``
     - ``dueling/incompressible_short.json`` on and SRRIP at 16 sets, 24,576
       accesses of the half-cache loop with its scan, with both checks of the
       long target
   * - ``work_buffers_short``
     - ``dueling/buffers_2mib.json`` on at 16 sets, the whole trace of 16,384
       accesses, in which each bank takes about one decision

Simulation speed
----------------

The speed was measured on the first 10,240 accesses of ``01_loop_fit`` at 64
sets (5,120 of them warm-up, 9,181 cycles), on a machine shared with other
jobs, whose load average is given.

.. list-table::
   :header-rows: 1

   * - Simulator
     - Build
     - Run
     - Per 1,000 accesses
     - Load average
   * - the simulator, default threads
     - about 2 s, in the run
     - 25 s
     - 2.4 s
     - not read, lower than below
   * - the simulator, one thread
     - about 2 s, in the run
     - 72 s
     - 7.0 s
     - about 40
   * - Verilator, built as in ``dv/top.mk`` without optimization
     - 12.5 min
     - 41 s
     - 4.0 s
     - about 40

Verilator needs a build of its own for every size. The long targets run in
the simulator.

Figures
-------

The figures below were measured with the RTL in which the predictor and set
dueling are connected to the banks, each by the target named. Hit rates cover
the measured phase alone.

``make workloads`` at 64 sets, 16 ways and 32 MSHRs, run to its end on
commit 2f75077 (with the fill way, the shorter MSHR life, the MSHR unit's pick
register and the splitter's wait limit, before the promoted-port tie and the
decompressor order of the write-back unit), gives a mean gain of 27.40 points
against the target of 4 points, which is met. No workload loses hit rate with
compression, and the smallest gains are those of ``scan_loop_stride4`` (0.88
points) and ``scan_loop_heavy`` (2.08). Every one of the 48 runs was replayed
through the reference model, which agreed with its log. The run took 2 hours
31 minutes with two jobs at a lowered priority on a machine loaded by other
jobs. The last column gives the gain of the last complete run before it, on
the design with the sampler charge and dueling rules of "Losses with
compression" and before the fill way, when the mean gain was 27.36 points.

.. list-table::
   :header-rows: 1

   * - Workload
     - Accesses measured
     - On (%)
     - Off (%)
     - SRRIP (%)
     - Gain (points)
     - Gain before (points)
   * - ``loop_fit``
     - 15,360
     - 97.04
     - 44.20
     - 43.44
     - 52.84
     - 52.96
   * - ``loop_large_4x``
     - 30,720
     - 40.93
     - 20.24
     - 0.00
     - 20.68
     - 20.62
   * - ``loop_small``
     - 9,216
     - 100.00
     - 100.00
     - 100.00
     - 0.00
     - 0.00
   * - ``loop_incompressible``
     - 15,360
     - 55.94
     - 44.08
     - 21.22
     - 11.86
     - 12.30
   * - ``loop_stride2``
     - 18,432
     - 44.32
     - 32.92
     - 0.50
     - 11.40
     - 11.31
   * - ``loop_zero_heavy``
     - 18,432
     - 99.16
     - 36.38
     - 90.14
     - 62.79
     - 62.21
   * - ``scan_loop_half``
     - 18,432
     - 56.15
     - 12.65
     - 3.33
     - 43.51
     - 43.41
   * - ``scan_loop_even``
     - 36,864
     - 20.21
     - 10.49
     - 0.21
     - 9.71
     - 8.74
   * - ``scan_loop_heavy``
     - 18,432
     - 24.10
     - 22.02
     - 2.01
     - 2.08
     - 2.12
   * - ``scan_loop_stride4``
     - 23,040
     - 7.86
     - 6.98
     - 0.04
     - 0.88
     - 1.50
   * - ``scan_loop_large``
     - 30,720
     - 20.70
     - 0.25
     - 0.08
     - 20.45
     - 20.40
   * - ``chase_fit``
     - 15,360
     - 95.05
     - 2.38
     - 24.34
     - 92.66
     - 92.76
   * - ``chase_large``
     - 24,576
     - 62.60
     - 9.20
     - 8.72
     - 53.40
     - 53.43
   * - ``chase_small``
     - 9,216
     - 100.00
     - 100.00
     - 100.00
     - 0.00
     - 0.00
   * - ``chase_stride2``
     - 18,432
     - 45.58
     - 14.67
     - 8.73
     - 30.91
     - 30.94
   * - ``chase_mixed``
     - 18,432
     - 41.71
     - 16.43
     - 10.80
     - 25.28
     - 25.05

``make workloads`` was started again on 918e5d9 with ``JOBS=2``, beside
``make dueling-incompressible``, and was stopped unfinished after 126 minutes
at a load average of 21 to 84, during the runs of ``chase_large``. It therefore
gives no mean gain, and the target's result on 918e5d9 is not known. The 36
runs of the first twelve workloads finished, and the reference model agreed
with each of their logs. Their figures are below. No gain among them is below
0, and each is within 0.5 points of the gain in the table above.
``chase_large``, ``chase_small``, ``chase_stride2`` and ``chase_mixed`` were
not run.

.. list-table:: ``make workloads`` on 918e5d9, stopped after twelve workloads
   :header-rows: 1

   * - Workload
     - Accesses measured
     - On (%)
     - Off (%)
     - SRRIP (%)
     - Gain (points)
   * - ``loop_fit``
     - 15,360
     - 97.04
     - 44.29
     - 43.33
     - 52.75
   * - ``loop_large_4x``
     - 30,720
     - 41.15
     - 20.19
     - 0.00
     - 20.96
   * - ``loop_small``
     - 9,216
     - 100.00
     - 100.00
     - 100.00
     - 0.00
   * - ``loop_incompressible``
     - 15,360
     - 56.11
     - 44.08
     - 21.27
     - 12.03
   * - ``loop_stride2``
     - 18,432
     - 44.32
     - 32.92
     - 0.50
     - 11.40
   * - ``loop_zero_heavy``
     - 18,432
     - 99.12
     - 36.62
     - 90.09
     - 62.50
   * - ``scan_loop_half``
     - 18,432
     - 56.02
     - 12.55
     - 3.34
     - 43.47
   * - ``scan_loop_even``
     - 36,864
     - 19.57
     - 10.44
     - 0.07
     - 9.13
   * - ``scan_loop_heavy``
     - 18,432
     - 24.00
     - 22.02
     - 1.95
     - 1.97
   * - ``scan_loop_stride4``
     - 23,040
     - 8.01
     - 6.98
     - 0.04
     - 1.03
   * - ``scan_loop_large``
     - 30,720
     - 20.46
     - 0.23
     - 0.00
     - 20.22
   * - ``chase_fit``
     - 15,360
     - 94.95
     - 2.37
     - 24.06
     - 92.58

``make dueling-incompressible`` at 1,024 sets, 16 ways and 32 MSHRs, run on
918e5d9, finds every bank's dueling state off after 32,780 accesses, against
the limit of 65,536. The first pass of the loop takes 65,536 accesses, so the
first two epochs of every bank have no read hit in either group. The first
decision of each bank (after 16,387 to 16,404 accesses) keeps ``comp`` under
rule 5, and the second (after 32,769 to 32,780) clears it. The third and
fourth, still in the first pass, keep it cleared under rule 5. In the 32 later
decisions the misses of the two groups are within the margin and every read
hit enables 4 macros in both, so rule 3 clears it. After access 32,780, mode 0
with the predictor and plain SRRIP both made 65,536 hits in 163,828 accesses
(40.00 %), which are every loop access of the second and third passes, so the
check passed as a tie above zero. Over the measured phase both hit 50.00 %.
The reference model agreed with the logs of both runs. The figures of the
earlier dueling rules were 16,401 accesses and 36.37 % against 36.37 %.

``make buffers-2mib`` at 64 sets, 16 ways and 32 MSHRs, run on 918e5d9, gives
2.237 data macros per read hit against the limit of 2.5, with a hit rate of
77.42 %, the same figures as its previous run. All 16 decisions of the run,
the first of each bank included, say ``comp=1``, and the reference model
agrees with its log.

The short forms were run on the new rules. ``work_incompressible_short`` at
16 sets finds every bank off after 16,395 accesses, at the first decision,
whose epoch already has hits in both groups. After that access both settings
make 4,082 hits in 8,181 accesses (49.90 %), so the check passes as a tie
above zero. ``work_buffers_short`` gives 2.238 data macros per read hit with a
hit rate of 56.64 %, and each bank's one decision says ``comp=1``.
``work_gain_short`` gives 94.30 % with compression on against 2.89 % off.

.. list-table:: Wall time of the long targets
   :header-rows: 1

   * - Target
     - Wall time
     - Settings
   * - ``workloads``
     - 95 min, with the SRRIP runs and the replays
     - ``JOBS=2``, load average 32 to 57
   * - ``dueling-incompressible``
     - 87 min, with the replays, beside ``make workloads``
     - ``JOBS=2``, load average 35 to 81
   * - ``buffers-2mib``
     - 23 min, with the replay
     - load average 55 to 81
   * - ``milp``
     - 44 min, with the replays and solves
     - ``JOBS=2``, load average 35 to 47

The short forms took 138 s (``work_gain_short``), 191 s
(``work_buffers_short``) and 393 s (``work_incompressible_short``, with its
SRRIP run) when last run, two at a time at a load average of 18 to 45, above
the aim of 60 s. None was timed on a quiet machine.

Losses with compression
-----------------------

Before the changes below, ``make workloads`` measured a loss with compression
on four workloads: ``loop_large_4x`` 16.03 points, ``loop_stride2`` 8.69,
``scan_loop_even`` 7.13 and ``scan_loop_stride4`` 6.95. The idealized cache
of the model estimate, given set dueling and the measured phase of the
hardware runs and run with the old rules outside the make targets, reproduced
the four losses within about 3 points each. Those settings are now the mode 0,
mode 1 and SRRIP columns of ``make workloads-estimate``. The operation logs of
the hardware runs and the estimate showed two causes.

The greedy compressed Belady of the sampler ran on a model of a heterogeneous
cache, which holds any mix of sizes up to 64 units of 16 B a set. "Understanding
Compressed Caching through the Compressed Optimal" builds its greedy
approximation by running Belady on a model of the cache architecture (section
3.3.4). The placement here holds the lines of one superblock and one class in
a way, so a superblock whose lines differ in class, or of which a loop uses
only one or two lines, takes more ways than its units suggest. On
``loop_large_4x`` a set sees 40 loop lines a pass, about 60 units but about 20
ways, and the sampler trained the signatures of three quarters of the loop to
7 by the first dueling decision, so those lines were inserted at RRPV 0 and
the loop thrashed. ``loop_stride2`` (two lines of each superblock) and
``scan_loop_stride4`` (one line of each superblock, so a compressed line still
takes a whole way) behaved alike. The sampler now charges each kept line the
space it takes in a way beside the other lines of its superblock and class
(microarchitecture, Occupancy vector).

Set dueling cleared ``comp`` on every epoch in which a leader group made no
read hit. On ``scan_loop_even`` the first decision of every bank came on an
epoch without a hit in either group, and later decisions in which only the
compressing leaders hit cleared it again. The followers then filled raw lines,
which stay raw until they are evicted, under counters trained on compressed
sizes. Set dueling now decides by the hits of one group when the other has
none, and keeps ``comp`` on the first epoch without a read hit in either group
and clears it on the second (microarchitecture, Set dueling). Incompressible
traffic is then turned off at its second epoch, within the limit.

With both changes, ``make workloads-estimate`` gives no loss in the mode 0
columns: ``loop_large_4x`` gains 20.9 points, ``loop_stride2`` 10.1,
``scan_loop_even`` 6.4 and ``scan_loop_stride4`` 0.8, and the mean gain is 25.5
points. The hardware figures of ``make workloads`` are under Figures.

One weakness remains in the dueling rules. When the misses of the two groups
are within the margin and both groups hit, rule 3 compares only the macros
per read hit, so a group that hits several times as often can still lose the
decision. The margin is an eighth of the leader misses, about 30 of some 250
at 64 sets, which is more than the read hits of either group on these traces.
The case below on ``scan_loop_even`` shows it.

The cases below are given to the design.

.. list-table::
   :header-rows: 1

   * - Stimulus
     - Expected
     - Observed
   * - ``loop_large_4x`` at 64 sets, 16 ways, ``CTRL`` 0x0C (``make
       workloads``)
     - a loop signature is trained up only when its reuse fits the space that
       the placement can give it, so compression does not lower the hit rate
       below that of compression off
     - every decision of the run says ``comp=1``, and the hit rate is
       40.87 % against 20.24 % with compression off
   * - ``scan_loop_even`` at 64 sets, 16 ways, ``CTRL`` 0x0C (``make
       workloads``)
     - the followers compress while the compressing leaders hit more than the
       others
     - the first decision of every bank keeps ``comp`` on an epoch without a
       read hit. At the second, banks 0 and 1 clear it under the macro test of
       rule 3, although the compressing leaders of bank 0 made 9 read hits
       against 2, and the third sets it again in every bank. The hit rate is
       19.21 % against 10.48 % with compression off. On 918e5d9 only bank 0
       clears it at the second decision, with 14 read hits against 2, and the
       hit rate is 19.57 % against 10.44 %

Compressed optimal
==================

No hardware hit count may exceed the superblock-homogeneous optimal, the
integer program of "Understanding Compressed Caching through the Compressed
Optimal" (section 3.3.3, Superblock-Homogeneous Optimal). The program is
written for one set at a time by ``dv/model/hl_milp.py`` and solved with
SciPy's ``milp``. Its unit tests (``dv/model/test_milp.py``) run in
``refmodel_unit`` on traces small enough to be solved by hand.

Integer program
---------------

Time is the position of a record in the trace of one set. Every access that
follows an earlier access of its line has a usage interval and a binary
variable ``u``, which is 1 when the access hits. The interval starts at the
previous access of the line, or at the line's latest fill when that came
later, and ends at the access. The line must be resident over the whole
interval. The objective is the sum of the ``u``.

The capacity constraint is written at the start of every interval. A start
whose crossing intervals are all among those crossing the next start is
skipped, because the later constraint implies it. At each start the crossing
intervals are grouped by superblock and class, and each group counts ways as
follows.

.. list-table::
   :header-rows: 1

   * - Group
     - Ways counted
   * - 64 B lines
     - ``u`` of every line
   * - one 32 B or 16 B line of its superblock and class
     - ``u`` of the line
   * - ``n`` 32 B or 16 B lines of one superblock and class
     - an integer ``w`` with ``sum(u) <= k * w <= sum(u) + k - 1``, where
       ``k`` is 2 for 32 B and 4 for 16 B
   * - zero lines of one superblock
     - a binary ``z``, with ``u <= z + (ways counted for data lines of the
       superblock)`` for each zero line

The ways counted must not exceed ``NUM_WAYS``. A way therefore holds one 64 B
line, two 32 B lines or four 16 B lines of one superblock. A zero line takes no
data space, but it is resident only while a way holds its superblock
(microarchitecture specification, Placement and replacement). It rides on a
data way of its superblock when one is counted, and otherwise the zero lines
of the superblock count one way for the tag.

Upper bound on the hardware
---------------------------

The program is a relaxation of the hardware, so its optimum bounds the hits of
every run:

- Lines move freely between ways at every time, while the hardware moves a
  line only by extraction and refill.
- A write that extracts a line keeps it resident in the program.
- A line has the class of the trace. The hardware places each line in that
  class or as a 64 B line when compression is off for its set, and a 64 B line
  takes a way of its own, which a line of any class alone in a way also takes.
  A fill placed in a smaller class than the trace gives fails the run.
- The hardware fills a missed line some cycles after its miss, and another
  line can hit in the way meanwhile. On one way the accesses Y X Y X then make
  two hits in the hardware, where intervals from access to access allow one.
  The interval therefore starts at the hardware's fill when that is later than
  the previous access.

The hardware's own hits are also checked against the program. With every
hardware hit fixed to 1 and every other ``u`` to 0, the program must be
feasible (``fits`` below). A hardware hit on the first access of a line fails
this check.

Per-set traces
--------------

A run of the workload test with an operation log gives the traces. Every
``op`` record with ``op=read`` or ``op=write`` is an access, a hit when its
``result`` is ``hit``, and every fill with ``placed=1`` is a fill. The bank is
the record's own, and the set comes from the line address (interface
specification, Address mapping). The class of each line is the one the trace
file gives. A record of another operation, a ``result`` other than ``hit`` or
``miss``, and a line that is not in the trace fail the check. The runs start
from reset, so the program and the hardware both start with an empty set.

Of each run, the sets with the most accesses are solved, then those with the
most hits, lowest bank and set first. Each solved trace is kept in the run
folder as ``set_bB_sS.txt``, one event a line (``access LINE CLASS hit|miss``
or ``fill LINE``), and ``hl_milp.py solve FILE`` solves one again.

A solve runs with a relative gap of 0 and a time limit. A solve that reaches
its limit or ends without a proven optimum fails, as does a feasibility check
that ends undecided.

Targets
-------

.. list-table::
   :header-rows: 1

   * - Target
     - Runs
     - Solved
   * - ``milp``
     - the sixteen workloads with 12 passes each, and
       ``dueling/buffers_2mib.json`` as it is, in mode 0 at 16 sets, 16 ways
       and 32 MSHRs, each replayed through the reference model
     - 4 sets of each run, at most 120 s a solve
   * - ``milp_short``
     - ``01_loop_fit`` and ``04_loop_incompressible`` with 8 passes each, in mode 0
       at 4 sets, 16 ways and 32 MSHRs, each replayed through the reference
       model
     - 2 sets of each run, at most 20 s a solve

``milp`` runs outside CI, ``JOBS`` runs at once, and ``milp_short`` runs in
CI as one of ``TESTS``.

Figures
-------

``make milp`` solved 68 sets, four of each run, on this release's design, and no
hardware hit count exceeds the optimal. In 48 sets the hardware reaches the
optimal, and the hardware's own hits fit the program in all 68. The largest
program had 7,416 columns, and no solve took more than 28.3 s. The run took 33
minutes 34 seconds with three jobs at the lowest priority beside a CI run.

==========================  ====  ===  ========  ========  =======
Workload                    Bank  Set  Accesses  Hardware  Optimal
==========================  ====  ===  ========  ========  =======
``loop_fit``                   0    0       240       220      220
``loop_fit``                   0    1       240       220      220
``loop_fit``                   0    2       240       220      220
``loop_fit``                   0    3       240       220      220
``loop_large_4x``              0    4       480       396      440
``loop_large_4x``              1    5       480       421      440
``loop_large_4x``              2    1       480       422      440
``loop_large_4x``              3    5       480       440      440
``loop_small``                 0    0       144       132      132
``loop_small``                 0    1       144       132      132
``loop_small``                 0    2       144       132      132
``loop_small``                 0    3       144       132      132
``loop_incompressible``        1    2       240       203      209
``loop_incompressible``        2    7       240       200      209
``loop_incompressible``        2    9       240       201      209
``loop_incompressible``        3    0       240       220      220
``loop_stride2``               0    1       288       264      264
``loop_stride2``               0    3       288       264      264
``loop_stride2``               0    5       288       264      264
``loop_stride2``               1    4       288       264      264
``loop_zero_heavy``            0    0       288       264      264
``loop_zero_heavy``            0    1       288       264      264
``loop_zero_heavy``            0    2       288       264      264
``loop_zero_heavy``            0    3       288       264      264
``scan_loop_half``             0    0       288       176      176
``scan_loop_half``             0    3       288       176      176
``scan_loop_half``             0    4       288       176      176
``scan_loop_half``             0   13       288       176      176
``scan_loop_even``             0    6       576       240      264
``scan_loop_even``             1    0       576       240      264
``scan_loop_even``             1    7       576       240      264
``scan_loop_even``             3    0       576       240      264
``scan_loop_heavy``            0    0       288        86       88
``scan_loop_heavy``            0    3       288        86       88
``scan_loop_heavy``            1    2       288        88       88
``scan_loop_heavy``            3   15       288        88       88
``scan_loop_stride4``          0   15       360       146      177
``scan_loop_stride4``          2    4       360       144      176
``scan_loop_stride4``          2   14       360       144      177
``scan_loop_stride4``          3   13       360       146      177
``scan_loop_large``            0    3       480       243      330
``scan_loop_large``            0    6       480       240      308
``scan_loop_large``            0    9       480       245      308
``scan_loop_large``            2    9       480       242      341
``chase_fit``                  0    0       240       220      220
``chase_fit``                  0    1       240       220      220
``chase_fit``                  0    2       240       220      220
``chase_fit``                  0    3       240       220      220
``chase_large``                0    3       384       352      352
``chase_large``                0   12       384       352      352
``chase_large``                1    2       384       352      352
``chase_large``                1    3       384       352      352
``chase_small``                0    0       144       132      132
``chase_small``                0    1       144       132      132
``chase_small``                0    2       144       132      132
``chase_small``                0    3       144       132      132
``chase_stride2``              0   10       288       264      264
``chase_stride2``              1    2       288       264      264
``chase_stride2``              1    4       288       264      264
``chase_stride2``              1   11       288       264      264
``chase_mixed``                0    3       288       264      264
``chase_mixed``                0   12       288       264      264
``chase_mixed``                0   15       288       264      264
``chase_mixed``                1    3       288       264      264
``buffers_2mib``               0    0       256       192      192
``buffers_2mib``               0    1       256       192      192
``buffers_2mib``               0    2       256       192      192
``buffers_2mib``               0    3       256       192      192
==========================  ====  ===  ========  ========  =======

An earlier run took 44 min with ``JOBS=2`` at a load average of 35 to 47,
almost all of it in simulation, above the aim of about 30 min. ``milp_short`` solved
its four sets (hardware against optimal: 140 and 140 twice for
``loop_fit``, 130 against 134 and 129 against 134 for ``loop_incompressible``)
in 2.5 min at a load average of 46.

Formal proofs
=============

``make formal`` runs the SymbiYosys jobs of ``dv/formal``, two at a time. It
prints one line per property with its result (``proved``, ``bounded to depth
N``, ``failed`` or ``undecided``) and one line per cover statement with the
step in which it was reached. It exits non-zero unless every property is
proved or bounded at the depth its job file states and every cover is reached
within the depth of its job. A job that times out, cannot be read or ends
without a verdict counts as undecided. The cover names are read from the
wrapper, so a cover that the log does not report as reached counts as
unreached. A job named in ``FORMAL_KNOWN`` (``dv/formal.mk``) is a listed
known issue: its failure is printed with that mark and does not fail the
target, but an undecided or missing result of that job still fails it. No job
is listed at present.

Every job runs at 2 sets, 4 ways and 2 MSHRs per bank, on a wrapper
(``hl_*_prove.sv``) that drives the unit from free inputs, holds the
assumptions and states the property as immediate assertions. Compiled with
``COVER`` defined, the same wrapper holds cover statements in place of the
assertions, and the four ``*_cover`` jobs run it in cover mode with smtbmc.
CI runs the target.

.. list-table::
   :header-rows: 1

   * - Property
     - Job
     - Scope
     - Engine
     - Result of ``make formal``
   * - 1, each line is resident at most once
     - ``tag``
     - ``hl_tag`` with ``hl_repl``
     - abc bmc3
     - bounded to depth 16
   * - 2, a way holds one superblock and one class within 64 B
     - ``tag``
     - ``hl_tag`` with ``hl_repl``
     - abc bmc3
     - bounded to depth 16
   * - 3, a dirty line leaves through exactly one write-back
     - ``wb``, ``wb_bound``
     - ``hl_wb``, 4 victim-buffer entries per bank
     - smtbmc yices, k-induction, and abc bmc3 for ``wb_bound``
     - proved, induction depth 3, and the decompressor pass bounded to
       depth 24
   * - 4, no two MSHRs own one line
     - ``mshr``
     - ``hl_mshr``, 2 fill-buffer entries, 4 read targets
     - smtbmc yices, k-induction
     - proved, induction depth 8, together with the read register's valid
       (``a_offer``), its one-hot choice (``a_choice``) and the whole-line
       flags (``a_full``), and their helper invariants on the drain and pick
       registers. With them the job took 2 s, and a copy with the one-hot
       encoding of ``a_choice`` swapped failed
   * - 5, every request is answered once, in order per ID, in bound
     - ``port``, ``port_bound``
     - ``hl_port`` with a bank stub, 4 read lines (2 for ``port_bound``), 2
       write lines
     - abc bmc3
     - bounded to depth 8, and the steps of the response bound bounded to
       depth 19

One run of ``taskset -c 0,1 make formal`` took 4 min 24 s of wall time and
7 min 54 s of processor time, at a load average of 11 to 22 on the 8-core
machine, and passed with the two listed jobs marked. The jobs took 80 s
(``tag_cover``), 105 s (``tag``), 182 s (``port_bound``, stopped by its 180 s
limit), 57 s (``port``), 11 s (``port_cover``), 31 s (``wb``), 18 s
(``wb_bound``), 8 s (``wb_cover``), 8 s (``mshr``) and 3 s (``mshr_cover``).
With ``port`` at depth 7, runs at load averages of 30 to 48 and of 45 to 58
took 5 min 55 s and 7 min 47 s. The time limits of ``tag``, ``tag_cover`` and
``port`` are raised to 900, 900 and 600 s, because at a load average of about
70 ``tag`` did not finish within 480 s and ``port`` took 186 s at depth 7.
These times were taken before the present ``port_bound`` job. With it, one
run of ``make formal`` at a load average of 21 to 40 took 6 min 15 s of wall
time and passed with ``wb_bound`` marked. The jobs took 248 s (``tag``), 213 s
(``tag_cover``), 101 s (``port_bound``), 46 s (``port``), 15 s
(``port_cover``), 75 s (``wb``), 22 s (``wb_bound``), 10 s (``wb_cover``), 8 s
(``mshr``) and 4 s (``mshr_cover``). An earlier run at a load average of 55 to
85 took 22 min 40 s and failed, because ``tag`` reached its 900 s limit without
a verdict. There ``port_bound`` took 529 s, of which building the model took
265 s of wall time for 17 s of processor time. The time limit of
``port_bound`` is 900 s. These runs had the earlier ``wb_bound`` job. The
present one, at depth 24, took 71 s of wall time and 11 s of processor time
when run alone at a load average of about 85, and ``make formal`` as a whole
was not run with it.

Covers
------

A cover shows that its job reaches the event a property is about, from reset
and under the job's assumptions. Steps count cycles, with reset in step 0, so
a bounded job of depth N checks steps 0 to N-1.

.. list-table::
   :header-rows: 1

   * - Cover
     - Job, depth
     - Event
     - Reached in step
   * - ``c_fill_placed``
     - ``tag_cover``, 18
     - a fill is decided in cycle 4 of the tag pipeline
     - 13
   * - ``c_dirty_eviction``
     - ``tag_cover``, 18
     - a fill sends dirty victims to the write-back unit
       (``vic_alloc_valid``)
     - 16
   * - ``c_three_siblings``
     - ``tag_cover``, 18
     - a 16 B way holds three data lines of its superblock after a decision
     - 17
   * - ``d_four_siblings``
     - ``tag_deep_cover``, 20
     - the same with four data lines
     - 19
   * - ``c_writeback``
     - ``wb_cover``, 16
     - the AW of the watched line leaves the master port
     - 5
   * - ``c_writeback_decompressed``
     - ``wb_cover``, 16
     - the same for a compressed victim through the decompressor
     - 14
   * - ``c_superblock_pair``
     - ``mshr_cover``, 8
     - both MSHRs hold lines of one superblock
     - 3
   * - ``c_superblock_pair_data``
     - ``mshr_cover``, 8
     - the same with the memory data of both lines arrived
     - 4
   * - ``c_reads_in_order``
     - ``port_cover``, 10
     - the last R beat of a watched read burst that was accepted while
       another read burst of its ID was outstanding
     - 7
   * - ``c_writes_in_order``
     - ``port_cover``, 10
     - the B of a watched write burst accepted behind another write of its
       ID
     - 8

The ``wb`` and ``mshr`` jobs are proved by induction, so their covers show
that the assumptions leave the events reachable. The bounded jobs reach less
than their covers, as Depths gives.

The ``tag_cover`` job admits reads and fills only, and holds the partition
masks, ``zero_en``, the predictor's RRPV values and the dueling choice at
their first values. Every trace under these assumptions is also a trace of
the ``tag`` job's inputs, and the narrower inputs let the solver reach step 17
in the time the target allows. A 16 B way with four lines needs a fourth fill.
It is covered by ``d_four_siblings``, which only the ``tag_deep_cover`` job of
``make formal-deep`` compiles (with ``DEEP`` defined). ``make formal`` reads
only the covers named ``c_*``, and ``make formal-deep`` reads both kinds.

Properties
----------

The tag job checks the set state that every decision in cycle 4 writes back
(``n_wr_entry``) against two rules, the same ones ``a_resident_once`` and
``a_ways_fit`` check in simulation. No two readable ways with one tag hold the
same line, data or zero, and in every readable way each valid data line has a
slot below the slot count of the way's class, no two lines share a slot and no
line is both valid and zero. Within the job's operations every tag write comes
from such a decision or from the clearing after reset, so the rules cover
every set state the RAM can hold in the bounded runs.

The ``tag_induct`` job (``make formal-induct``, outside CI) states the same
two rules for one set chosen by the solver and then held (``watch_set``), on
the wrapper compiled with ``INDUCT`` defined. After every decision of the
watched set, in either way of the pipeline, it asserts both rules. The solver
may choose either set, so a proof of the job gives both rules for every
decision. The invariants below are stated only about the watched set, which
keeps the state they constrain to one set of tag entries, its write queue and
the lines listed for it.

The latest state of a way of the watched set is its RAM word, replaced by
each queued write of that way from the oldest, then by a cycle-5 write of
either way of the pipeline. A line is held by a way when the way's tag is the
line's tag and the line is valid or zero there.

.. list-table::
   :header-rows: 1

   * - Invariant
     - Statement
   * - ``a_idle``
     - until the reset sweep has ended, no operation is in either way, both
       write queues are empty, no cycle-5 write or miss is pending and the
       wrapper lists no line
   * - ``a_ram_clean``
     - every RAM word of the watched set is a SECDED codeword without error
       once the sweep has passed the set
   * - ``a_queue``
     - a write queue holds at most its depth and only entries of its own
       set. Its entries and the tag writers of cycles 1 to 5 of its half are
       at most one more than the depth, and while a lookup of its half is in
       cycle 1, its entries and the writers of cycles 2 to 5 are at most the
       depth
   * - ``a_reads``
     - a lookup of the watched set in cycle 2 holds the RAM words of the set
       as they are now
   * - ``a_views``
     - a lookup of the watched set in cycle 3 or 4 sees exactly the latest
       state, and in cycle 4 finds no uncorrectable way
   * - ``a_flights``
     - the wrapper's record of operations in flight matches the stage
       registers of both ways, the two ways never hold one half in one
       stage, no operation of a fill's set is one stage ahead of it, and a
       cycle-5 write comes from a valid stage
   * - ``a_latest_once``, ``a_latest_fits``
     - the latest state meets properties 1 and 2
   * - ``a_pending_absent``
     - a listed line of the watched set is held by no way of the latest
       state, except in the cycle of its own fill's tag write
   * - ``a_pending_apart``
     - no two listed lines are the same
   * - ``a_fill_pending``
     - every fill in flight is of a listed line that has moved, and every line
       in flight or listed is of bank 0
   * - ``a_fill_alone``
     - a fill in flight is the only operation of its line in either way
   * - ``a_miss_absent``
     - a miss of the watched set that allocates leaves its line held by no
       way of the latest state

The job runs smtbmc with yices at an induction depth of 3, and its base case
passes. The ``tag_induct_bmc`` job checks the same invariants and rules from
reset with abc bmc3, and it passed at depth 16, so the invariants hold in every
trace of the first 16 cycles. The induction step did not finish (Depths), so
``make formal-induct`` fails and properties 1 and 2 remain bounded.

The write-back job follows one line chosen by the solver. It counts the
entries of that line taken in as victims (``vic_alloc_*``) or as queued lines
(``wbq_*``) and the AW handshakes with its address, and asserts that no AW
leaves for the line while no entry of it waits (``a_writeback_once``). The
``wb`` job proves this by k-induction at depth 3 together with nine helper
invariants, which the wrapper asserts as well. The wrapper marks an entry as
sent from its AW handshake until the entry is freed. The stages on the way to
the AW are the read stage, the hold register, the eight stages of the
decompressor stand-in, the decompressor output register and the AW register.

.. list-table::
   :header-rows: 1

   * - Invariant
     - Statement
   * - ``a_watch_count``
     - the write-backs owed for the watched line equal its valid entries that
       are not sent
   * - ``a_credit_count``
     - the victim-buffer credit a bank holds equals its valid entries plus a
       release in flight
   * - ``a_stages_fresh``
     - an entry in a stage is valid, issued and not sent
   * - ``a_stages_apart``
     - no entry is in two stages
   * - ``a_out_line``
     - the AW address is the line of its entry
   * - ``a_sent_issued``
     - a valid sent entry is issued
   * - ``a_open_sent``
     - a write awaiting its B belongs to a valid sent entry
   * - ``a_b_sent``
     - the B stage names a valid sent entry with no write open
   * - ``a_picks_ready``
     - the entry in a bank's pick register is valid, loaded, not issued and
       not behind an older write-back of its line, and the pick is usable
       unless it is compressed while the decompressor is busy

Without ``a_stages_apart`` the induction fails on ``a_stages_fresh``.

With the master port ready, B answered at most 4 cycles after its AW and
victim data sent in the cycles after the allocation, the ``wb_bound`` job
asserts that a compressed line keeps the decompressor busy for at most
``PASS_LIMIT`` (10) cycles (``a_dcmp_pass``), which is one step of the wait
bound of a compressed victim (Harstad-LLC microarchitecture, Victims). The
order of the decompressor and the whole wait are checked in simulation by
``hl_wb_chk`` (Checkers), not by this job. At 4 entries per bank the wait bound
is 121 cycles, so a bounded run would have to go deeper than that. Two further
assertions were tried in the job and taken out again, because the solvers did
not get far enough at load averages of 50 to 85. That a compressed issue takes
the head of the decompressor queue held to step 7, and step 8 did not finish in
about 3 minutes with abc bmc3 or with yices. That the head is issued within 5
cycles once it is ready held to step 19 after about 2.5 minutes, and step 20
did not finish in 3 more.

An earlier form of the job asserted that a watched line has its AW within 24
cycles of its allocation, a limit of the wrapper's own, and failed in step 26.
Its trace on the unit with pick registers shows no starvation. The watched
line is the fourth victim of a fill in local bank 1 and is compressed, and
the third, also compressed, holds the decompressor from its issue in step 6
until step 16, so the watched line is issued in step 17 and its AW cannot leave
before step 28. Two compressed victims in a row need more than that limit. On
the unit before its pick registers, a copy with a limit of 48 cycles failed in
step 50, because the round-robin pointers of the entry and bank choices
advanced on 64 B victims while the decompressor was busy, so each time it
freed a compressed line that arrived later won. The pick registers kept that
choice by round robin, so a waiting compressed victim could still lose its
turn every time the decompressor freed. This was found by reading the RTL and
was not shown by a trace. The queue of the decompressor order removes it.

The MSHR job asserts that the two MSHRs never hold one line while both are
valid. The property holds by induction, because a miss allocates only when no
MSHR matches its line, and an extraction is assumed to name a line that no
MSHR or fill-buffer entry holds. The wider rules that no MSHR and
fill-buffer entry, and no two fill-buffer entries, hold one line
(``a_mshr_fill_unique``, ``a_fill_unique``) fail induction at depth 8 without
further invariants and are checked in simulation only.

The port job follows one burst chosen by the solver among those of one ID. It
asserts that no bank index is requested twice before its answer, that no R
burst or B ends while no burst of its ID is outstanding, and that the R beats
of the chosen burst end with RLAST exactly on its last beat after the bursts
of the same ID accepted before it. The bank stub answers each line request
with the index that request carried, as ``hl_port_chk`` requires of a bank in
simulation. An earlier stub matched its answers to open requests by a slot
taken from the low index bits, closed the request of one reorder-buffer line
with the index of another, and so never answered the first. That was a
counterexample of an earlier ``port_bound`` job, and it came from the stub,
not from the port.

The response bound of the interface specification (Latency and bandwidth) is
the sum of the steps below, worked out by reasoning from ``hl_port``,
``hl_port_rd`` and ``hl_port_wr`` under the conditions stated there. A burst
of ``P`` beats covers at most ``Q`` lines, and a line of it at most ``Q``
beats, because a burst does not cross 4 KiB and a line holds 64 B.

.. list-table::
   :header-rows: 1

   * - Step
     - Cycles at most
     - Reason
   * - from a read line split, or from the cycle an AR enters the empty
       acceptance queue, to the next read line split
     - ``2L + Q + 2``
     - When the reorder buffer is full, its lines were all placed before the
       last split and are answered within ``L``. Its oldest line then waits
       for no other line, so R streams and a line is freed within ``Q``
       beats. The bank queue of the next line then holds entries placed
       before, which leave within ``L``, and at most one write line takes a
       freed place first, because the splitter alternates at equal AxQOS.
   * - from the split of the last line of a read burst to its last R beat
     - ``L + Q(R(R + 1)/2 + 1) + 1``
     - The burst's lines and the older lines of its ID, at most ``R``, are
       answered within ``L``. Each of them then waits for the line that is
       streaming and, through the round-robin line arbiter, for at most one
       line from each of the other reorder-buffer lines, ``R(R - 1)/2``
       lines of other IDs over the whole burst.
   * - a W beat held for want of a write line
     - ``2L + 2``
     - A full write line waits at most ``L + 1`` for a place in its bank queue
       and is answered within ``L``.
   * - a W beat that starts a burst, held for want of a tracking entry
     - ``W(L + 1) + L + 2``
     - Every write line is then full and leaves the line queue within
       ``L + 1`` of the one before, and a tracking entry retires in the cycle
       after the last answer.
   * - from the last W beat of a write burst to its B
     - ``W(L + 1) + L + W(W + 1)/2 + 1``
     - Its lines leave the line queue and are answered as above, and its
       tracking entry and the older ones of its AWID retire one per cycle
       through the round-robin B arbiter.

A read burst waits for the lines of its own burst and of at most three bursts
ahead of it in the acceptance queue, at most ``4Q`` split steps, and then for
its drain, which gives ``T_R``. A write burst waits for at most ``4P`` W beats,
``4Q`` beats held for a write line, four for a tracking entry and its drain,
which gives ``T_W``. The sum takes every wait at its worst at once, so the
bound lies far above what the tests reach (Simulation).

The bound for mixed AxQOS (``T_RM`` and ``T_WM``) was worked out from the
interface alone, without the RTL. With ``K`` = ``QOS_WAIT_LIMIT``, the splitter
rules of Quality of service give three facts. A direction that can go while
the other cannot is placed. A direction loses the splitter at most ``K`` times
between two of its placements, since each loss is a cycle in which it could go
and the other was placed. A bank queue of the port takes lines from that
port's splitter alone, and a line leaves its queue at the latest when it is
answered, ``L`` cycles after its placement.

Take a line that is ready from cycle ``F`` (a free reorder-buffer line or an
assembled write line). Each cycle until it is placed either finds its bank
queue full or is a loss. A run of full cycles ends within ``L``, because the
oldest entry was placed before the run and no entry is added while the queue
is full. Runs are separated by losses, so there are at most ``K + 1`` runs,
and the line is placed by ``F + (K + 1)(L + 1)``. The steps of the one-AxQOS
table change as follows.

.. list-table::
   :header-rows: 1

   * - Step
     - Cycles at most
     - Reason
   * - from a read line split, or from the cycle an AR enters the empty
       acceptance queue, to the next read line split
     - ``(K + 2)L + Q + K + 1``
     - A reorder-buffer line is free within ``L + Q`` as before, and the
       line is then placed within ``(K + 1)L + K + 1``.
   * - from the split of the last line of a read burst to its last R beat
     - ``L + Q(R(R + 1)/2 + 1) + 1``
     - unchanged, since the splitter takes no part
   * - a W beat held for want of a write line
     - ``(K + 2)(L + 1)``
     - The oldest full write line is placed within ``(K + 1)(L + 1)`` and
       answered within ``L``, and its line is free in the next cycle.
   * - a W beat that starts a burst, held for want of a tracking entry
     - ``W(K + 1)(L + 1) + L + 2``
     - Each write line leaves the line queue within ``(K + 1)(L + 1)`` of the
       one before.
   * - from the last W beat of a write burst to its B
     - ``W(K + 1)(L + 1) + L + W(W + 1)/2 + 1``
     - as above, with the tracking entries retiring through the B arbiter

The counts of steps are those of the one-AxQOS bound: ``4Q`` split steps and
the drain for a read, and ``4P`` W beats, ``4Q`` beats held for a write line,
four for a tracking entry and the drain for a write. They rest on the same
facts taken from the port RTL, at most three bursts ahead of a burst in its
acceptance queue, which neither the interface nor the microarchitecture
states. The mixed steps need no depth of the bank queue. The one-AxQOS step
counts a write line that takes the freed place as one cycle, which needs a
bank queue of at least two entries (four in the microarchitecture, Slave
port). With ``K`` = 1 the mixed steps are larger than the one-AxQOS steps,
because they allow every loss to refill the queue. The AxQOS values of other
ports are not part of the derivation. They change ``L`` alone, which the
interface now bounds from the wait limits of the bank's admission sources
(Admission wait limits). The proofs do not cover that bound.

The ``port_bound`` job drives the wrapper under the conditions of the bound
from reset, with every AxQOS 0, at 2 reorder-buffer lines, 2 write lines,
bursts of one or two beats (``P`` = ``Q`` = 2) and ``L`` = 3. There the bound
is 92 cycles for a read and 139 for a write. The job asserts the bound on the
chosen burst (``a_response_bound``), the split step of 10 cycles on every read
line (``a_split_step``), at most 14 cycles from one W beat to the next while an
AW waits (``a_write_step``, the larger hold plus one) and the drain of the
chosen burst, 12 cycles for a read and 15 for a write (``a_drain_step``).
The bank stub may keep a request at the head of its queue, but answers it at
most ``L`` cycles after the port placed it there.

Depths
------

A bounded job covers every input sequence from reset up to its depth, and
nothing after it.

* ``tag``, 16 cycles: the tags are cleared in the first two cycles after
  reset, a read that misses in cycle 3 reaches the miss stage in cycle 8, its
  fill can be admitted in cycle 9 and is decided in cycle 13. The depth
  covers the first three fills after reset together with the reads around
  them. It reaches the decision of a fill that evicts a dirty line (cycle 15,
  ``c_dirty_eviction`` sees its victims in step 16), but not a third line
  placed in one way (``c_three_siblings``, step 17). Fills of one set are
  decided at least two cycles apart, because no fill follows an operation on
  its set in the next cycle, so a fourth line in one way needs step 19
  (``d_four_siblings``).
* ``tag_deep`` (``make formal-deep``), 18 cycles: the same job, which reaches
  a third line placed in one way (step 17) but not a fourth (step 19). A first
  run at depth 20, under ``nice -n 10`` at load averages of 50 to 90 on the
  8-core machine, passed frames 0 to 17 after 2,213 s of processor time and
  41 min 29 s of wall time, and had not finished frame 18 when it was stopped
  90 s later, so the job states depth 18. ``make formal-deep`` then passed
  once under ``nice -n 10`` at load averages of 25 to 45 in 22 min 6 s of
  wall time. Its ``tag_deep`` job took 22 min 4 s of wall time and 1,042 s of
  processor time, and its ``tag_deep_cover`` job reached ``d_four_siblings``
  in step 19 after 12 min 20 s of wall time and 472 s of processor time. A
  bounded proof of four lines in one way needs depth 20, which was not
  reached.
* ``port``, 8 cycles: a burst accepted in cycle 1 can return its first R beat
  in cycle 6, so only the first bursts after reset are covered. Two reads of
  one ID end in step 7 at the earliest (``c_reads_in_order``), the last step
  of the depth, and two writes of one ID in step 8 (``c_writes_in_order``),
  one step past it. A run at depth 9 did not finish within 300 s.
* ``wb_bound``, 24 cycles: a victim allocated in step 1 has its data in
  step 2 and is issued in step 3 at the earliest, so the decompressor is busy
  from step 4 and the pass limit can fail in step 15 at the earliest.
* ``port_bound``, 19 cycles: a split step or a W gap too long fails by step
  12 or 16 at the earliest, and the drain of a read or write accepted in
  step 1 by step 15 or 18, so every step of the sum can fail within the
  depth, but only for the first bursts after reset. The bound itself (92 and
  139 cycles) lies beyond it and is not proved. Step 18 took about 70 s of
  the solver and step 19 about 280 s at a load average of about 80, so a
  deeper run does not fit the time of ``make formal``.

These depths do not cover the full or racing cases that simulation exercises,
and the bounded properties remain open beyond them.

Properties 1 and 2 are not proved by induction. Plain k-induction of the
``tag`` wrapper at depth 4 fails its induction step on ``a_ways_fit``, from a
free start state. Thirteen helper invariants written against the tag pipeline
with one way held to depth 16, but their induction step did not finish within
15 minutes with yices, bitwuzla or abc pdr.

A second attempt was made on the pipeline with its fill way. Its wrapper took
a missed line off its list when the fill was decided, as the MSHRs do, and
asserted the invariants below.

.. list-table::
   :header-rows: 1

   * - Invariant
     - Statement
   * - ``a_stored_clean``
     - after the reset sweep, every tag RAM word of both sets is a SECDED
       codeword without error
   * - ``a_latest_ok``
     - the latest state of each set meets properties 1 and 2, that is the RAM
       word, then the set's write-queue entries from the oldest, then the
       cycle-5 writes of both ways
   * - ``a_queue_depth``, ``a_queue_half``
     - a write queue holds at most its depth, and only entries of its own set
   * - ``a_pressure``
     - the queued writes of a half and its tag writers in flight are at most
       one more than the queue depth
   * - ``a_sweep_queue``, ``a_sweep_cleared``
     - during the reset sweep the queues are empty and the set already swept
       is clear
   * - ``a_cycle5_halves``
     - the cycle-5 writes of the two ways are of different sets
   * - ``a_pending_absent``, ``a_pending_apart``
     - a line with an outstanding miss is absent from the latest state of its
       set, and no two outstanding misses name one line
   * - ``a_fills_pending``, ``a_fills_apart``
     - a fill in cycles 1 to 4 of either way has its line outstanding, and no
       two such fills are of one line
   * - ``a_flights_match``
     - the wrapper's record of operations in flight matches the stage
       registers of both ways

All of them, with the two properties, held from reset to depth 12 (abc
bmc3). Their induction step did not finish. With yices at depth 8, and
without ``a_pressure`` and ``a_flights_match``, the job passed its base case
and reached its 60-minute limit in the induction step. At depth 6 with every
invariant it passed its base case, and the induction step had not finished
after about 50 minutes, when it was stopped. Abc pdr on the job without the
invariants reached its 50-minute limit without a result. The runs were made at load averages of
65 to 75 on the 8-core machine. None of them fits the time of ``make
formal``, so the wrapper and its jobs were left as they were and the
invariants were not kept.

A third attempt followed one set (``tag_induct``, see Properties). It first
followed one line and one way of that set, with invariants about that line
alone and the watched way compared in full. Its induction step failed four
times, after 2, 6, 3 and 11 minutes of wall time, each time from a state that
the invariants left open and no trace from reset reaches:

* a fill at its tag write whose line was not listed cleared the first slot of
  the list, which held the watched line. The wrapper now clears only a slot
  whose line matches.
* a fill of a line outside bank 0 wrote a tag and line index equal to those
  of the watched line, because the tag leaves out bits 2 and 3 of the line
  address, which the bank number fixes for the lines of one bank.
* two fills of one line were in flight, and the first to finish took the line
  off the list while the second still needed it.
* a write hit ORs the entries of every way that holds its line
  (``hl_tag_decide``), so a line held twice corrupts the way written, and the
  watched way depends on property 1 for every line of its set.

The first three led to ``a_fill_pending`` and ``a_fill_alone`` for every
line, and the fourth to invariants about the whole watched set, which the
table of Properties gives. With them the base case passed and the induction
step did not finish within the job's 30-minute limit. The induction runs took
51 minutes of wall time in all, and ``tag_induct_bmc`` took 48 min 26 s of
wall time and 1,584 s of processor time, at load averages of 40 to 90 on the
8-core machine. Abc pdr was not tried on this wrapper.

The ``tag`` wrapper keeps a missed line on its list until its fill's tag
write in cycle 5, as the bank keeps its fill-buffer entry, and lets a line
move from an MSHR into the fill buffer in any cycle (Cuts and assumptions).
An earlier wrapper took the line off when the fill was admitted, so a read
admitted just before the fill could list the line again and a second fill of
it could follow, which a bank never does. That weakness was found by reading
and was never shown by a trace. With the present list the ``tag`` job passes
at depth 16 and ``c_three_siblings`` is still reached in step 17. Run alone
at a load average of about 60, the ``tag`` job took 424 s of wall time and
199 s of processor time, and ``tag_cover`` 297 s and 169 s. ``make formal``
as a whole was not run again.

Cuts and assumptions
--------------------

.. list-table::
   :header-rows: 1

   * - Job
     - Cut or assumption
     - Reason
   * - all
     - reset is asserted in the first cycle and is free afterwards
     - a proof starts from the reset state and also covers a reset in
       mid-operation
   * - all
     - data buses are tied to 0 and logic that reaches no assertion or
       assumption is removed before the proof
     - the properties depend on addresses and control, not on data values
   * - ``mshr``
     - ``hl_cmp`` is replaced by ``dv/formal/hl_cmp_cut.sv``, whose outputs
       are free in every cycle
     - the compressor only sets the class and the time a fill is offered,
       and free outputs include every behaviour it has
   * - ``mshr``
     - a request arrives only while an MSHR and a read target are free, an
       extraction names a line that no MSHR or fill-buffer entry holds, and no
       request meets a fill-buffer entry past its wait
     - admission in ``hl_bank`` reserves both, an extracted line is
       resident and so has no miss, and the last rule is
       ``a_fill_hit_in_wait``, which holds in every top-level test
   * - ``mshr``
     - a memory response names an issued MSHR without data, an extraction
       response an extracting MSHR, a take follows an offer and a fill done
       names a taken entry
     - the write-back unit, the data unit and the tag pipeline behave so
       (``a_response_expected``, ``a_fill_take_offered``,
       ``a_fill_done_taken``)
   * - ``tag``
     - the reset sweep of ``hl_tag_read`` starts without the RAM wake-up wait
       (``WAKE_CYCLES`` 0, set by a ``defparam`` in the wrapper)
     - the RAMs of the proof never sleep. With the wait of 16 cycles
       ``init_done`` rises only after step 16, so no operation is admitted
       within depth 16
   * - ``tag``
     - only reads, writes and fills, no maintenance, scrub or poison
       operation, no tag error injection, every way on and awake
     - those paths remain checked in simulation only
   * - ``tag``
     - lines are taken from the low 9 address bits and belong to bank 0, the
       set follows the address, and no operation is admitted before
       ``init_done``, to a half held by ``wq_hold``, or to a line whose fill
       is in cycles 0 to 4
     - the bank admits so, and the line window keeps tags colliding
   * - ``tag``
     - a line that misses with allocation is listed from its MSHR stage until
       its fill's tag write in cycle 5, at most four lines at once. A listed
       line moves into the fill buffer in any cycle the solver chooses, and at
       most two listed lines (the MSHRs) have not moved. A fill is admitted
       only for a line that has moved, not while an operation of its line is
       in cycles 1 to 5, not in the cycle after any operation on its set, and
       with a class its fill buffer can give (64 B or zero when not
       compressed, zero only with zero detection). No other operation is
       admitted to a line that has moved.
     - this is the MSHR and fill-buffer side of the tag interface. The bank
       frees a fill-buffer entry at the fill's tag write, offers a fill only
       after every request of its line has passed the MSHR stage, and holds
       the requests of a line in the fill buffer. It has eight fill-buffer
       entries, so the list of four allows fewer outstanding lines than a
       bank, never more
   * - ``tag``
     - the predictor's RRPV values, the dueling choice, partition masks and
       ``zero_en`` are free
     - placement must hold for every value
   * - ``wb``
     - ``hl_dcmp`` is replaced by ``dv/formal/hl_dcmp_cut.sv``, which keeps
       its interface (tag back exactly 8 cycles later, no backpressure) and
       leaves the line free
     - the decompressor changes only the data
   * - ``wb``
     - the helper invariants name each stage of the decompressor stand-in
     - the stand-in is part of the proof only, so ``hl_wb_chk`` instead
       follows the one compressed line between the read stage and the
       decompressor output (``a_dcmp_single``, ``a_dcmp_tag``)
   * - ``wb``
     - no memory reads, lines from the low 4 address bits, at most 4 victims
       of distinct lines per fill, victims only into room, victim data later
       and in order, and B only for an open write
     - the bank keeps the victim-buffer credit and sends the data in
       allocation order, and memory answers each write once
   * - ``port``
     - two IDs, addresses below 4 KiB, bursts of one or two beats, port open
     - the queues and reorder buffer stay small enough for the solver
   * - ``port``
     - the bank stub answers only open requests, one a cycle, and under the
       bound conditions may hold a request at the head of its queue but
       answers it at most ``L`` cycles after the port placed it there
     - this is the bank's side of the line-request interface, as the
       interface states the condition

Internal names
--------------

The wrappers reach these names inside the units. A change to one of them
must be followed in ``dv/formal``.

.. list-table::
   :header-rows: 1

   * - Job
     - Names
   * - ``mshr``
     - ``hl_mshr``: ``valid_reg``, ``issued_reg``, ``arrived_reg``,
       ``extract_reg``, ``line_reg``, ``u_fill.state_reg``,
       ``u_fill.line_reg``
   * - ``tag``
     - ``hl_tag``: ``valid_reg``, ``unc4``, ``u_place.n_wr_entry``,
       ``fill_valid``, ``way_unc4``, ``u_fill_way.u_place.n_wr_entry``, and
       the parameter ``u_read.WAKE_CYCLES``
   * - ``tag_induct``
     - the names of ``tag``, and ``hl_tag``: ``set_reg``, ``line_reg``, ``kind_reg``, ``fill_valid``,
       ``fill_set1`` to ``fill_set5``, ``way_entry3``, ``way_entry4``,
       ``way_unc4``, ``op_wr_ways``, ``op_wr_entry``, ``fill_wr_ways``,
       ``fill_wr_entry``, ``u_fill_way.line_reg``,
       ``u_fill_way.u_place.n_wr_entry``, ``u_read.init_done_reg``,
       ``u_read.init_set_reg``, the ``mem`` and ``rdata_reg`` of every tag
       RAM (``u_read.g_way[*].g_half[*].u_ram.g_flops``), and
       ``u_write_queue.count_reg``, ``set_reg``, ``ways_reg`` and
       ``entry_reg``
   * - ``wb``
     - ``hl_wb``: ``valid_reg``, ``issued_reg``, ``line_reg``,
       ``read_valid_reg``, ``read_bank_reg``, ``read_entry_reg``,
       ``hold_valid_reg``, ``hold_bank_reg``, ``hold_entry_reg``,
       ``dcmp_done_reg``, ``dcmp_bank_reg``, ``dcmp_entry_reg``,
       ``aw_valid_reg``, ``out_bank_reg``, ``out_entry_reg``,
       ``out_line_reg``, ``b_valid_reg``, ``b_bank_reg``, ``b_entry_reg``,
       ``release_reg``, ``dcmp_slot``, ``drain_slot``,
       ``u_dcmp.valid_reg``, ``u_dcmp.tag_reg``
   * - ``port``
     - ``hl_port``: ``pick_read``, ``pick_write``, ``rob_free_line``,
       ``write_entry``, ``ar_empty``, ``ar_count``, ``ar_pop``, ``aw_empty``,
       ``aw_count``, ``aw_pop``

All jobs also depend on the unit's file list in their ``[script]`` section.
Two functions with static local variables, ``advance`` in ``hl_bank_mpq`` and
``state_bits`` in ``hl_tag_mnt``, are called from more than one process, and
the proof front end drives their locals from each process. The jobs delete
the flip-flops and latches it builds for those locals, which leaves the
variables free where they are read. The jobs also turn every undefined
constant into a free input, and the jobs of the bit-level engine map the
design to gates first. The cover jobs leave it at word level for smtbmc.
Deleting the locals and freeing the constants can only add behaviour, so a
passing result still holds, but a failure must be checked in simulation. A
reached cover can rest on that added behaviour in the same way, and the cover
traces have not been replayed in simulation.

Simulation
----------

Every property also runs as concurrent SVA in a checker that ``dv/tb/tb.f``
binds into every top-level test.

.. list-table::
   :header-rows: 1

   * - Property
     - Checker and assertions
   * - 1, 2
     - ``hl_tag_chk``: ``a_resident_once``, ``a_ways_fit``
   * - 3
     - ``hl_wb_chk``: ``a_writeback_once``, with ``a_one_write_per_line`` and
       ``a_release_bounded``, and the helper invariants ``a_waiting_entries``
       (``a_watch_count`` for every line), ``a_credit_count``,
       ``a_stages_fresh``, ``a_stages_apart``, ``a_out_line``,
       ``a_sent_issued``, ``a_open_sent``, ``a_b_sent``, ``a_dcmp_single``
       and ``a_dcmp_tag``
   * - 4
     - ``hl_mshr_chk``: ``a_mshr_unique``, with ``a_mshr_fill_unique`` and
       ``a_fill_unique``
   * - 5
     - ``hl_port_order_chk``: ``a_read_once``, ``a_read_in_order``,
       ``a_write_once``, ``a_response_bound``

``a_response_bound`` checks the bound of the interface on every burst accepted
while its conditions have held since the port was last idle. For ``L`` and
``P`` it takes the longest answer time of the port's line requests and the
longest burst since then, counting a request still open at its age. It checks
``T_R`` and ``T_W`` while every burst of that time has had one AxQOS, and
``T_RM`` and ``T_WM`` once two values have met, also for the bursts accepted
before. It checks exactly the stated bound with the smallest ``L`` and ``P``
that the run allows. The tests that stall R or B at random leave the check
unarmed for most or all of their bursts. At the end of a run each port prints
the bursts checked, how many of them under mixed AxQOS, the largest time taken
as a fraction of its bound and, for each of the two bounds, the burst with the
largest fraction, with its time, bound, ``L`` and ``P``. ``top_qos_mix``
prints the last of these on ``MEASURE qos_mix_bound`` lines and fails when a
port checked no burst under mixed AxQOS. A copy of the checker with a read bound of 15 cycles
failed ``top_hit_latency``, so the assertion is evaluated. The other port
assertions fail ``top_smoke`` when the beat count they expect is changed.

These runs, at seed 1 with the checker as it was before the mixed bound, all
pass. The ``_verilator`` forms are the fourteen of the Verilator build that CI
runs. The other top-level tests, and their Verilator forms, were not run with
that checker.

.. list-table::
   :header-rows: 1

   * - Test
     - Read bursts checked
     - Write bursts checked
     - Largest fraction of the bound
   * - ``top_hit_latency``
     - 32
     - 0
     - 0.016
   * - ``top_cmp_hit_latency``
     - 144
     - 0
     - 0.016
   * - ``top_first_access``
     - 20
     - 8
     - 0.008
   * - ``top_miss``
     - 56
     - 24
     - 0.016
   * - ``top_evict``
     - 160
     - 64
     - 0.043
   * - ``top_full``
     - 560
     - 528
     - 0.046
   * - ``top_partial``
     - 608
     - 1920
     - 0.048
   * - ``top_order``
     - 416
     - 64
     - 0.036
   * - ``top_bursts``
     - 2099
     - 397
     - 0.043
   * - ``top_hit_bw``
     - 1056
     - 0
     - 0.015
   * - ``top_hit_under_miss``
     - 4564
     - 0
     - 0.057
   * - ``top_qos``
     - 1970
     - 0
     - 0.019
   * - ``top_mem_error``
     - 172
     - 162
     - 0.051
   * - ``top_backpressure``
     - 682
     - 0
     - 0.053
   * - ``top_smoke``
     - 177
     - 4
     - 0.008
   * - ``top_cmp_smoke``
     - 179
     - 4
     - 0.011
   * - ``top_reset_traffic``
     - 0
     - 0
     - -
   * - ``top_stress_1``
     - 0
     - 0
     - -
   * - ``top_pwr_traffic``
     - 2855
     - 1072
     - 0.058
   * - ``top_pwr_drain_backlog_short``
     - 873
     - 2390
     - 0.046
   * - ``top_err_random_1``
     - 0
     - 0
     - -
   * - ``top_fill_pair``
     - 3088
     - 0
     - 0.016
   * - ``top_fill_under_hits``
     - 968
     - 0
     - 0.016
   * - ``top_join_held_mshr``
     - 89
     - 64
     - 0.065
   * - ``top_mnt_use_case_1``
     - 0
     - 0
     - -
   * - ``top_poison_partial_race``
     - 96
     - 72
     - 0.016
   * - ``top_pred_train_up``
     - 104
     - 0
     - 0.031
   * - ``top_scrub_write``
     - 160
     - 64
     - 0.016
   * - ``top_wake_reset``
     - 253
     - 0
     - 0.032
   * - ``top_cmp_random_1``
     - 0
     - 0
     - -
   * - ``top_random_1``
     - 0
     - 0
     - -
   * - ``top_regs_verilator``
     - 0
     - 0
     - -
   * - ``top_reset_verilator``
     - 0
     - 0
     - -
   * - ``top_first_access_verilator``
     - 20
     - 8
     - 0.008
   * - ``top_order_verilator``
     - 416
     - 64
     - 0.036
   * - ``top_bursts_verilator``
     - 2094
     - 397
     - 0.049
   * - ``top_random_1_verilator``
     - 0
     - 0
     - -
   * - ``top_victim_poison_verilator``
     - 28
     - 4
     - 0.016
   * - ``top_poison_race_verilator``
     - 432
     - 16
     - 0.016
   * - ``top_join_held_mshr_verilator``
     - 89
     - 64
     - 0.065
   * - ``top_pred_train_up_verilator``
     - 104
     - 0
     - 0.031
   * - ``top_pred_sample_queue_verilator``
     - 404
     - 0
     - 0.050
   * - ``top_mnt_ecc_verilator``
     - 248
     - 5
     - 0.023
   * - ``top_mnt_merge_race_verilator``
     - 26
     - 24
     - 0.028
   * - ``top_mnt_range_verilator``
     - 128
     - 256
     - 0.015

With the mixed bound, every top-level test outside ``LONG_TESTS`` was run in
the simulator at seed 1, 109 runs and ``work_gain_short``, and all pass. The
check armed under mixed AxQOS in the ten runs below. Over these runs no burst
took more than 0.075 of its bound (``top_pred_duel_on``, ``top_pred_duel_off``
and ``top_pred_duel_macros``, under one AxQOS), and none more than 0.004 under
mixed AxQOS. ``top_err_random_1`` reached the 900 s limit of ``make test`` on a
machine loaded to about 60 runnable processes and passed with 2,400 s. The long
tests and every Verilator form were not run with this checker. A Verilator lint
of the testbench with ``top_qos_mix`` alone passed, so its references into the
checkers elaborate there.

.. list-table::
   :header-rows: 1

   * - Test
     - Read bursts checked
     - Write bursts checked
     - Of them under mixed AxQOS
     - Largest fraction under mixed AxQOS
   * - ``top_qos_mix``
     - 763
     - 405
     - 960
     - 0.0039
   * - ``top_qos_split``
     - 645
     - 8
     - 419
     - 0.0020
   * - ``top_smoke``
     - 280
     - 101
     - 200
     - 0.0006
   * - ``top_mnt_power``
     - 691
     - 509
     - 960
     - 0.0011
   * - ``top_mnt_reset``
     - 452
     - 438
     - 480
     - 0.0008
   * - ``top_mnt_ecc``
     - 867
     - 595
     - 1202
     - 0.0010
   * - ``top_backpressure``
     - 1362
     - 720
     - 1400
     - 0.0015
   * - ``top_part_mask``
     - 290
     - 145
     - 240
     - 0.0014
   * - ``top_cmp_smoke``
     - 281
     - 102
     - 200
     - 0.0006
   * - ``top_wake_reset``
     - 680
     - 460
     - 880
     - 0.0012

A copy of the checker whose mixed read bound was 200 cycles failed
``top_qos_mix`` with 50 assertion errors, so the mixed check is evaluated.

With these checkers ``top_smoke``, ``top_random_1``, ``top_cmp_random_1``,
``top_mnt_use_case_1``, ``miss_unit`` and ``top_verilator`` pass. The helper
invariants of ``hl_wb_chk`` were run in the simulator with ``top_smoke``,
``top_random_1``, ``top_cmp_random_1``, ``top_mnt_use_case_1`` and the four
runs of ``miss_unit``, and in Verilator with ``miss_unit_verilator``, which
all pass. The Verilator forms of the top-level tests were not run. A copy of
the checker in which ``a_waiting_entries`` fails whenever more than one entry
waits and ``a_stages_apart`` whenever two stages are busy failed ``miss_unit``
on both, so the assertions are evaluated.

``hl_wb_chk`` also checks the order and the wait of the decompressor of the
write-back unit. ``a_dcmp_head`` requires that a compressed issue takes the
head of the decompressor queue. ``a_dcmp_order`` keeps its own order of
arrival and requires that no compressed victim is issued while one that
arrived earlier waits. ``a_dcmp_wait`` times each compressed victim from the
cycle after its data arrives, in which its data is stored, to its issue and
requires at most ``30 * VB_ENTRIES - 11`` cycles, which is the bound of the
microarchitecture less that cycle and the 11 cycles from issue to AW. A wait is timed only while the master
port takes every AW and W at once and no head of the queue waits for an older
write of its line, and other waits are counted but not timed. At the end of a
run the checker prints the number of compressed victims, the number timed and
the longest timed wait.

``top_cmp_victim_order`` writes four compressed lines into way 0 of three sets
in each bank of one pair, then holds port 0 to way 0 and reads a line of each
set, so six fills evict four compressed dirty victims each into one
write-back unit while earlier ones wait for the decompressor. It requires
every line to be written back once with its data and at least 8 victims
waiting at once. In one run (``make test-top_cmp_victim_order``)
22 waited at once, all 24 were timed, and the longest wait was 239 cycles
against the limit of 469.
With a copy of the checker and the test bound to the unit without the
decompressor queue (commit 2f75077), where ``a_dcmp_head`` and the depth
check were left out, ``a_dcmp_order`` failed on 18 of the 24 compressed
issues, and the longest timed wait was 243 cycles, within the limit.

With the decompressor queue and these checks, ``top_cmp_victim_order``,
``top_cmp_victim_hazard``, ``top_cmp_victim_wuser``,
``top_mshr_wb_same_line``, ``top_mshr_wb_compressed``, ``top_miss_bw_dirty``,
``top_random_1``, ``top_smoke``, ``top_cmp_smoke``, ``top_cmp_random_1``,
``top_cmp_stress``, ``miss_unit``, ``miss_unit_verilator`` and
``top_cmp_victim_order_verilator`` passed in one run each, the last with a
longest wait of 238 cycles. ``top_miss_bw_dirty`` gave the same 74.5 and 18.8 B per cycle as
before, because its victims are not compressed. No other test and no other
Verilator form was run on the change.

``hl_mshr_chk`` also checks the pick register of the move stage.
``a_pick_complete`` requires that a picked MSHR has complete data, is not in
the move stage and stands one-hot in the register at its own number, and
``a_pick_empty`` that an empty register holds no MSHR. A copy of the checker
in which ``a_pick_complete`` requires the opposite failed ``miss_unit``, so
the register is used there and the assertion is evaluated.

Protocol models
===============

Two Murphi models in ``dv/model/murphi`` are checked by ``make model``, which
generates, compiles and runs them with rumur, two threads each, and fails a
model that reports an error or runs past 300 s. The target is not part of CI.
Each model is run at two sizes. The prefetch size is the one written in the
file. The demand size (``hl_miss_demand``, ``hl_pipe_demand``) is derived by
the make rule, which sets ``NUM_REQS`` to 4 and ``NUM_PREFETCHES`` to 0 and
fails when either constant is missing.

.. list-table::
   :header-rows: 1

   * - Model
     - Contents
     - Size
   * - ``hl_miss.m``
     - messages of one bank's miss path: port requests, the tag pipeline as
       one atomic step and the point of serialization, MSHRs, the fill-buffer
       wait in which requests admitted before the move still merge or are
       served, the offer, the victim buffer with its hazard table, memory
       with read and write channels answered in any order and a read that can
       fail, and the prefetcher's queue head, the prefetch operation, the
       prefetch mark, prefetch fills and the clearing of ``PF_CTRL.EN``
     - 1 set, 2 ways, 2 lines of one superblock, 2 MSHRs, 1 fill-buffer
       entry, 1 victim-buffer entry, 2 ports, 3 requests with at most 2
       writes, 1 prefetch, 1 failed memory read, each line split in two
       halves, lines and ports symmetric
   * - ``hl_pipe.m``
     - the tag pipeline cycle by cycle: admission with fills ahead of port
       requests and prefetches last, MSHR and victim-buffer reservations,
       the fill-buffer hold and offer delay, the tag-write gap, the tag and
       RRPV read in c1, the decision with placement and aging in c4, the tag,
       RRPV and data write and the MSHR stage in c5, and forwarding. A
       prefetch looks up its set like a read, writes no RRPV, and at the MSHR
       stage is dropped or takes a marked MSHR. A prefetch fill is placed
       only at a zero-cost way with RRPV 6 and without aging, or is dropped
     - 1 set, 2 ways, 2 lines, 2 MSHRs, 1 fill-buffer entry, 1
       victim-buffer entry, 2 ports, 3 requests with at most 2 writes, 1
       prefetch

In ``hl_miss.m`` a fill may go to any way or not be placed, because the choice
is the reference model's concern. A prefetch fill may go to any way, since a
zero-cost place can hold a dirty line at RRPV 7, or be dropped. In
``hl_pipe.m`` the clock is one rule that moves every stage, and the MSHRs,
memory and victim buffer act between clock edges in any order. With two lines
in two ways a fill always finds a free way, so the fill of a marked entry may
also be admitted with an empty allocation mask, which drops it. For the same
reason no fill in ``hl_pipe.m`` evicts a line or ages the set. Its victim
path, its hazard check before a memory read and its RRPVs above 6 are never
reached, and those rules are checked in ``hl_miss.m`` only.
Every value a write stores is one higher than the last, so a stale copy shows
as a smaller value.

A failed memory read answers its read targets with SLVERR, which carries no
data to check. A failed line that is clean is released without a fill. A
failed line with a merged write is placed poisoned, and from then on the model
stops checking the data of that line, because every read of it answers
SLVERR.

.. list-table:: Properties
   :header-rows: 1

   * - Property
     - Check
   * - ownership
     - no line is resident in two ways, at most one MSHR or fill-buffer entry
       holds a line, and a resident line is in no MSHR or fill-buffer entry
   * - prefetch mark
     - a marked MSHR or fill-buffer entry holds no written data and no read
       target, and a dropped prefetch fill carries no written data
   * - data
     - the owner holds the newest value, a clean way matches memory, and when
       nothing owns a line the victim buffer or memory holds the newest value,
       so no acknowledged write is lost. A read returns a value no older than
       the newest at its point in the tag pipeline, which is stricter than the
       ordering rules of the interface
   * - order
     - the requests of one port pass the tag pipeline in issue order
   * - messages
     - read data reaches only an MSHR that asked, a B only a victim-buffer
       entry that wrote, and no read or write ID is reused while in flight
   * - stale state
     - (``hl_pipe.m``) the copy of the set an operation decides on in c4
       equals the state after every older decision, no tag read in c1 meets a
       tag write in c5, and a fill-buffer entry does not change between the
       admission of its fill and its tag write
   * - deadlock
     - a state other than the finished one in which no rule changes the
       state is an error

Every event below is a cover of the models. rumur reports a cover that is
never hit as an error, so ``make model`` fails when a change makes one of them
unreachable. The demand size removes the covers whose names begin with
``prefetch``.

.. list-table:: Covers
   :header-rows: 1

   * - Model
     - Events
   * - ``hl_miss.m``
     - a prefetch takes an MSHR, a prefetch is dropped for a line in flight,
       the mark is cleared in an MSHR and in the fill buffer, a write merges
       into the fill buffer, a read is served from it, a prefetch read fails,
       a marked line is released after a failed read, a prefetch fill evicts
       a dirty line, a prefetch fill is dropped, a poisoned fill is placed,
       and the enable is cleared with a marked MSHR
   * - ``hl_pipe.m``
     - a prefetch hits, a prefetch is held and dropped at admission, a
       prefetch is dropped in c5 for a line in an MSHR and for a line in the
       fill buffer, the mark is cleared in an MSHR and in the fill buffer, and
       a prefetch fill is placed and dropped

Decisions
---------

The specification left these points open. The models take them as stated
here, and the RTL must do the same.

.. list-table::
   :header-rows: 1

   * - Point
     - Decision
   * - dirty line of a fill that is not placed
     - It takes the victim-buffer entry that its fill reserved and enters the
       hazard table at the fill's tag write, like a victim. It does not wait
       in a separate write-back queue (counterexamples 1 and 2).
   * - forwarding
     - A tag or RRPV write is forwarded while it is made in c5 to the
       operations in c1 to c4. Forwarding the decision of c4 to c1 to c3 misses
       the operation admitted four cycles later when no tag write keeps that
       slot empty (counterexample 3).
   * - fill data
     - A fill takes its line from the fill buffer at admission. The entry
       stays valid, and holds requests to its line, until the tag write.
   * - fill offer delay
     - The models move a line into the fill buffer at the start of a cycle, so
       the admission of that cycle already sees it and a delay of five cycles
       is enough there. The specified six cycles also cover a request admitted
       in the cycle of the move.
   * - victim-buffer reservation
     - A fill reserves one entry in the models, as an uncompressed way holds
       one line. The specified four entries require ``VB_ENTRIES`` of at least
       4, or no fill is ever admitted.
   * - MSHR reservation
     - A port request reserves an MSHR at admission. A hit returns it at the
       decision, and a miss uses it or returns it at the MSHR stage. A
       prefetch reserves one in the same way.
   * - full-line write miss
     - It takes an MSHR with complete data, so it reads no memory and never
       consults the hazard table.
   * - prefetch hold
     - ``hl_pipe.m`` drops a queued prefetch at admission when the fill
       buffer holds its line at the start of the cycle, where the bank uses a
       hold registered in the cycle before. A prefetch admitted in the cycle
       of the move is then dropped at the MSHR stage instead.

Counterexamples
---------------

Each case is a directed test for the top level. Cases 1 and 2 return in
``hl_miss.m`` with ``NOT_PLACED_TO_VICTIM`` false, which sends a line that is
not placed through a separate write-back queue (case 1 also with
``WBQ_IN_HAZARD`` false), and case 3 returns in ``hl_pipe.m`` with
``FORWARD_AT_WRITE`` false. Cases 4 and 5 are design review rows PF1 and PF2.
Case 4 returns in both models with ``DEMAND_CLEARS_MARK`` false and the
prefetch-mark invariant left out, since that invariant otherwise fails at the
first merge. Case 5 returns in both models with ``PREFETCH_SEES_FILL`` false.

.. list-table::
   :header-rows: 1

   * - Case
     - Trace
     - Outcome
   * - 1, stale read past the write-back queue
     - Port 0 writes the whole of line L0, its fill is not placed (empty
       allocation mask), and the dirty line waits in the write-back queue.
       A read of L0 misses, and its MSHR reads memory at once, because the
       hazard table holds only victim-buffer entries.
     - Memory returns the line from before the write. A partial write in
       place of the read loses the rest of the first write the same way.
   * - 2, write-backs of one line out of order
     - As in case 1 the first full-line write of L0 waits in the write-back
       queue. A second full-line write of L0 misses, needs no memory read, and
       its fill is placed. A fill of L1 then evicts L0 into the victim buffer.
     - The victim is written before the queued older line, which then lands
       last in memory.
   * - 3, decision forwarded too early
     - A read hit on L1 is admitted in cycle t and writes only the RRPV row,
       so admission leaves no gap. A read of L0 admitted in t + 4 reads the row
       in t + 5 while it is written, after the forwarding window of c4.
     - The read of L0 decides on the old RRPV of L1, and a fill decided on
       such a copy can choose a different victim than the rules give.
   * - 4, write merged into a marked MSHR
     - A prefetch of L1 takes a marked MSHR. A partial write of L1 merges
       into it and is acknowledged, the read returns, and the line moves to
       the fill buffer still marked. In ``hl_pipe.m`` the write is admitted
       one cycle after the prefetch, the prefetch's read returns and moves
       before the write reaches c5, the write merges into the fill-buffer
       entry, and the fill is admitted with an empty mask.
     - The prefetch fill is dropped with the written half, and the write is
       lost.
   * - 5, prefetch behind a line in the fill buffer
     - In ``hl_miss.m`` a full-line write of L0 misses and its MSHR moves to
       the fill buffer at once, and a prefetch of L0 is admitted after the
       move. In ``hl_pipe.m`` a read miss of L0 is admitted in cycle t and a
       prefetch of L0 in t + 1, and the read's data returns and moves before
       the prefetch reaches c5.
     - The prefetch finds no MSHR of L0 and takes one, so two entries hold
       the line, and its memory read would return the line from before the
       write.

The models also show which rules they depend on. Each of these changes gives
a counterexample: no hazard check before a memory read, no fill-buffer hold,
no tag-write gap (``TAG_WRITE_GAP`` false), and an offer delay of four cycles
(``FILL_DELAY``), where a write merged into the fill buffer after the fill
took its line is lost. These changes were not run at the present sizes.

Results
-------

With the specified rules no model reports an error. The figures are from
``make -j2 model``, two threads per model, without the compile time, with
two models running at once on a shared machine. The whole target took 4 min.

.. list-table::
   :header-rows: 1

   * - Model
     - States
     - Time
   * - ``hl_miss``
     - 4,498,899
     - 66 s
   * - ``hl_pipe``
     - 2,838,008
     - 42 s
   * - ``hl_miss_demand``
     - 10,847,012
     - 170 s
   * - ``hl_pipe_demand``
     - 3,404,341
     - 55 s

A run of ``hl_miss.m`` with ``NUM_REQS`` set to 4 and the prefetch, compiled
and run as ``make model`` does but outside that target, was stopped at 300 s
without a result, so the prefetch size has three requests. That is the
smallest size at which a prefetch meets a read, a partial write and a
full-line write of its line, but it leaves no room for two demands of one port
behind the prefetch.

Limits
------

The models leave out tag and data errors, scrub and poison operations, reset,
maintenance, compression, zero lines and the predictor. ``hl_pipe.m`` also
leaves out memory errors, full-line writes, allocation masks of demand fills,
the response queue and data-operation queue reservations, the read target
limit and AxQOS, which it replaces by a free choice among the ports that may
be admitted. Same-ID order at the slave ports, which the read reorder buffer
and the write tracker keep, is outside both models. So is a miss whose port
has an empty partition mask, which passes no fill through the tag pipeline
and writes its line back whole when writes were merged into it. In
``hl_miss.m`` every demand miss ends in a fill or, after a failed read of a
clean line, in a release.

Of the prefetcher, the models contain one queued prefetch and its operation.
They leave out triggers, signature counters, the filter, the queue beyond its
head, ``PF_LIMIT`` (a prefetch may take the last free MSHR), the fill-buffer
share of condition 4, RRPVs and free slots in ``hl_miss.m``, the ``F_c <= D``
rule, the prefetched bit and the counters. The clearing of ``PF_CTRL.EN`` is
in ``hl_miss.m`` only. A line poisoned by a failed read is no longer checked
for data.

Tag unit test
=============

``dv/unit/tag/tb_tag.sv`` drives one ``hl_tag`` with its ``hl_repl`` at three
sizes (``tag_small.f`` with 2 sets and 4 ways, ``tag_mid.f`` with 16 sets and 4
ways, ``tag_full.f`` with 1,024 sets and 16 ways), all run by ``make
test-tag_unit``. ``make test-tag_unit_verilator`` builds the small size in
Verilator. The testbench has its own model of the tags, line states and RRPV
rows and decides every operation on it in admission order. Each decision is
compared with the unit's decision signals, its data operation, the miss
stage, the fill and victim outputs, tag error reports and counter events.

Admission
---------

The testbench admits as the bank does and can admit an operation in every
cycle, also in the cycles after a tag write. It applies these rules:

* no operation on a half of the sets (set bit 0) while that half is held by
  its tag write queue,
* no fill in the cycle after any operation on its set,
* room in the data-operation queue, counting every operation in flight at its
  largest,
* a poison operation waits until its set has seen no write or fill for seven
  cycles.

The last rule is the testbench's own. A full-line write or a fill decided
while a poison operation is in flight cancels the poison of its line, which
the model does not follow, so that case is left to the top-level tests.

Tag write queues
----------------

The testbench keeps the count of queued writes of each half. The model knows
which decisions write a tag entry: a placed fill, a write hit that sets the
dirty bit or clears the poison bit, a poison operation that marks a line, and
a maintenance operation that cleans, drops or clears a way or meets an
uncorrectable entry.
In each cycle a half whose queue is not empty pops one write when the
operation in cycle 1 does not read that half, and a tag write in cycle 5
joins the queue when the half is read or the queue is not empty. From these
counts the testbench computes the hold of each half, which is asserted when
the queued writes, the tag write in cycle 5 and the operations other than
reads in cycles 1 to 4 reach six. The queued-write count and ``wq_hold`` of
each half are compared with the unit in every cycle, and a count above five,
the depth of a queue, fails the test.

The queues are filled by rounds that fill every way of up to three sets per
half clean, some of them poisoned, and then write every line of one half in
random order back to back, with reads of the written lines between, followed
by more reads and writes of the same half. Cycle 1 then reads that half in
almost every cycle, so its writes queue until the hold stops admission.

Maintenance and way power
-------------------------

The model decides every pass of a maintenance operation by the rules of
"Maintenance operations" in the microarchitecture specification, and the
testbench compares the ``maint`` record fields, ``mnt_done``,
``mnt_tag_error``, ``mnt_repeat``, the returned victim-buffer entries, the
victim address and the victim operation with its poison flag. Every line is
64 B in this test, so each way holds one line and a superblock spreads over
several ways. The directed cases are:

* a range clean of a superblock with dirty lines in two ways, passed three
  times (a repeat, the second way, nothing left), then clean-and-invalidate,
  invalidate of a dirty line and a range that finds no way,
* set-and-way clean of every way, then invalidate or clean-and-invalidate of
  every way, each right behind a write to the set,
* a clear of a way that holds a dirty line,
* an uncorrectable entry in the set during a range clean, a range whose
  superblock sat in the faulty way, a corrected entry, a set-and-way operation
  on a faulty way, and clears next to and on a faulty way,
* a way switched off with ``way_off`` while it holds a dirty line, then read,
  cleaned by range and by set and way and passed over by fills, put to sleep,
  woken, cleared in every set and switched on again,
* 600 random operations on one set with one in five a maintenance operation.

The random phases also draw a maintenance operation for one operation in 25.

Cover counts
------------

The test fails when a case below is not reached. The log ends with one line
for the pipeline and one for the queues.

.. list-table::
   :header-rows: 1

   * - Case
     - Count
   * - replacement
     - dirty victims, agings, ties, fills not placed, misses without
       allocation, hits and fills in every way
   * - forwarding
     - hits on lines filled within four cycles, same-set operations in
       consecutive cycles, same-set fills two cycles apart
   * - errors
     - corrected and uncorrectable tag errors, poison operations
   * - tag write queues
     - cycles with the hold asserted in each half, cycles in which cycle 2
       takes a queued write of its set, tag writes that go straight to the RAM
   * - maintenance
     - range operations that find a way and that find none, repeats,
       write-backs, passes that drop lines, uncorrectable tag errors, clears

.. list-table:: Queue counts of ``make test-tag_unit``, seed 1
   :header-rows: 1

   * - Size
     - Hold cycles (even, odd)
     - Most writes queued (even, odd)
     - Cycles forwarding from a queue
   * - 2 sets, 4 ways
     - 37, 37
     - 4, 4
     - 1,932
   * - 16 sets, 4 ways
     - 156, 140
     - 4, 4
     - 2,235
   * - 1,024 sets, 16 ways
     - 215, 214
     - 4, 5
     - 1,887

.. list-table:: Maintenance counts of ``make test-tag_unit``, seed 1
   :header-rows: 1

   * - Size
     - Operations
     - Range found, not found
     - Repeats
     - Write-backs
     - Passes with drops
     - Uncorrectable errors
     - Clears
   * - 2 sets, 4 ways
     - 555
     - 115, 135
     - 7
     - 101
     - 178
     - 3
     - 70
   * - 16 sets, 4 ways
     - 567
     - 121, 131
     - 10
     - 117
     - 174
     - 3
     - 77
   * - 1,024 sets, 16 ways
     - 1,424
     - 110, 76
     - 42
     - 91
     - 115
     - 3
     - 1,062

No run filled a queue to six. A queue grows only in a cycle in which cycle 1
reads its half, that is, after an admission to the half one cycle earlier,
and that admission already counted the write then in cycle 4. The hold
therefore keeps every queue at five writes or fewer, and its sixth entry is
never used.

Not covered
-----------

The unit test drives no scrub operations and does not test the cancel of
poison lines by a data write in flight (see Admission). It places no
compressed or zero line, so a victim list of more than one line, a dirty zero
line written back by maintenance and a way holding lines of one superblock in
several slots are left to the top-level tests. The RAM models lose every word
in sleep and return X for it, so the test shows that a clear and ``way_off``
hide the lost content. The unit test does not bind ``hl_ram_chk``, so it does
not check the wake-up time.

Placement module
----------------

The placement and decision stages that the two ways share moved from
``hl_tag.v`` and ``hl_tag_fill.v`` into ``hl_tag_place.v``, one instance per
way, with the same registers in the same cycles. These checks were run on the
design after the move.

.. list-table::
   :header-rows: 1

   * - Check
     - Result
   * - ``make lint``
     - pass, both sizes, Verilator and slang
   * - ``make elab``
     - pass
   * - ``make test-tag_unit``, ``make test-tag_unit_verilator``
     - pass
   * - ``make test-NAME`` for ``top_smoke``, ``top_fill_pair``,
       ``top_fill_rate``, ``top_random_1``, ``top_mnt_ecc``,
       ``top_tag_scrub``, ``top_pred_train_up``, ``top_pred_sample_queue``,
       ``top_victim_poison`` and ``top_cmp_victim_order``
     - 10 of 10 pass, ``top_fill_rate`` reports 0.400 fills per cycle in
       each bank
   * - ``make test-NAME_verilator`` for ``top_random_1``, ``top_mnt_ecc`` and
       ``top_victim_poison`` (``JOBS=2``, the CI build)
     - 3 of 3 pass
   * - ``make formal``
     - every job passes at its stated depth, and every cover is reached
   * - planted faults of the three files
     - see Results under Planted faults

The move was also checked by equivalence with Yosys, outside the make
targets, at 2 sets and 4 ways. The design before the move and the design after
it were each flattened, the moved registers of the old design were renamed to
their new names, and ``equiv_make``, ``equiv_struct``, ``equiv_simple`` and
``equiv_induct -seq 1`` proved every matched signal equal, 23,828 of them for
``hl_tag`` (35 minutes) and 3,325 for ``hl_tag_fill`` alone. The same check of
``hl_tag_fill`` with the fault ``terr_valid <= valid4 || n_terr;`` placed in
``hl_tag_place.v`` left one signal unproven, so the check can see a change in
the moved logic. The script is not part of the project.

The other top-level tests, their other Verilator forms, ``make coverage``,
``make formal-deep``, ``make formal-induct``, ``make synth`` and the layout of
``hl_tag`` were not run after the move.

Admission wait limits
=====================

The wait limits of the bank's admission sources (microarchitecture, Wait
limits) are asserted by ``hl_bank_chk``, which is bound into every bank of
every top-level test in both simulators.

.. list-table::
   :header-rows: 1

   * - Assertion
     - Checks
   * - ``a_internal_wait_limit``
     - a poison or scrub operation at the head of its queue is admitted
       within 64 cycles
   * - ``a_fill_wait_limit``
     - the offered fill is admitted within 372 counted cycles
   * - ``a_maint_wait_limit``
     - a maintenance pass is admitted within 72 counted cycles of the first
       cycle in which it meets no line of its scope
   * - ``a_port_wait_limit``
     - a port request at the head of its bank queue is granted within 38,129
       counted cycles
   * - ``a_fill_after_set``
     - no fill of either way is admitted in the cycle after an operation of
       either way on its set, urgent or not
   * - ``a_fill_urgent_hold``, ``a_maint_urgent_hold``
     - no source that an urgent fill or maintenance operation holds is
       admitted
   * - ``a_promoted_only``
     - while a port is promoted, a grant goes to a promoted port and only in a
       cycle in which every promoted port is a candidate
   * - ``a_promoted_pass_limit``
     - a promoted port is passed by at most three grants, held cycles
       included

A counted cycle leaves out the memory terms and the waits outside the bound.
The counts skip every cycle in which the bank lacks victim-buffer credit for
a fill, and for a port request also every cycle without a free MSHR or read
target, and every cycle with a poison or scrub admission and the cycle after
it. The port bound is the full-size figure at every size (design review P14).

The rules were run with these targets on the RTL of 619bfcc and the checker
of 6c90334. Every run passed.

.. list-table::
   :header-rows: 1

   * - Target
     - Result
   * - ``make lint``, ``make elab``
     - pass, with the same elaboration warnings as before the change
   * - ``make test-bank_mnt_unit``
     - pass at 16, 1,024 and 2 sets, at most 8 admissible cycles before an
       admission
   * - ``make test-NAME`` for ``top_smoke``, ``top_qos``,
       ``top_qos_promoted``, ``top_qos_mix``, ``top_qos_split``,
       ``top_set_stream_fill``, ``top_mnt_load``, ``top_mnt_range``,
       ``top_fill_pair``, ``top_random_1``, ``top_pred_sample_queue``,
       ``top_tag_scrub``, ``top_poison_race``, ``top_hit_latency``,
       ``top_hit_bw``, ``top_cmp_hit_latency``, ``top_miss_bw``
     - pass
   * - ``make test-NAME`` for every other top-level test outside
       ``LONG_TESTS``, 113 in all with those above
     - pass
   * - ``make test-NAME_verilator`` for ``bank_mnt_unit``,
       ``top_set_stream_fill``, ``top_qos_promoted``, ``top_mnt_load``
     - pass
   * - ``make pnr-hl_bank_adm``
     - pass, WC setup slack 81.3 ps (Layout)

The figures of these tests did not fall. ``make test-top_miss_bw`` gave 92.5
B per cycle (91.9 before the change), ``make test-top_hit_latency`` 14 cycles,
``make test-top_hit_bw`` 100% of R cycles busy, and ``top_qos_promoted``,
``top_qos_mix``, ``top_qos_split``, ``top_set_stream_fill`` and
``top_mnt_load`` gave the same waits as the design before the change.

The form of ``top_set_stream_fill`` that admits an operation on the stream's
set in every cycle, its write-stream form ``top_set_stream_fill_write``, and
``top_qos_promoted_held`` were run in the simulator on the same RTL and
checker outside the project and passed. With reads the set was admitted in up
to 92 consecutive cycles and the fill 94 cycles after the miss's admission,
and with writes in up to 94 and 96. The held promoted port waited 286 cycles
and was passed by at most two grants.

A copy of the checker with counters added was run outside the project on
nine top-level tests (``top_set_stream_fill``, ``top_qos_promoted``,
``top_mnt_load``, ``top_qos_mix``, ``top_random_1``, ``top_tag_scrub``,
``top_poison_race``, ``top_stress_1``, ``top_mnt_range``) at b3bd1c8, whose
maintenance count still stopped while a fill was urgent. A fill was urgent in
``top_qos_mix`` and ``top_mnt_load`` for at most two cycles in a bank. A
maintenance operation was urgent in ``top_mnt_load`` and ``top_mnt_range``,
in the latter for 79 to 103 cycles per bank, most of them without
victim-buffer credit (design review P15). The promoted-port stop acted in
``top_random_1``, ``top_mnt_load`` and ``top_stress_1``, for up to 116 cycles
in a bank. The longest counted waits were 9 cycles for a fill, 2 for
maintenance, 37 for a port request and none for a poison or scrub operation,
so these tests come nowhere near the bounds.

``make formal`` was not run, because no proof reads ``hl_bank_adm`` or
``hl_bank_mnt``, and ``hl_defs.vh`` gained only two defines that no proved
module reads. The unit tests other than ``bank_mnt_unit``, the long tests,
the Verilator forms not listed above, coverage and the planted faults were
not run.

Planted faults
==============

A planted fault is a deliberate test bug. ``dv/mutants/run.sh`` applies each
row of ``dv/mutants/table.tsv`` to its own copy of ``rtl/`` and runs the
row's test there, and the design itself is never changed. ``make mutants``
runs every row and fails unless every row is killed, waived, proven
equivalent, listed as a known survivor or recorded as gone.

Table
-----

Lines starting with ``#`` are comments, and the line starting with ``id`` is
the header. Every other line is a row of seven fields separated by tabs.

.. list-table::
   :header-rows: 1

   * - Field
     - Meaning
   * - ``id``
     - ``M`` and three digits, never reused
   * - ``file``
     - file under ``rtl/`` that holds the line
   * - ``line``
     - line number, a hint only
   * - ``old``
     - the whole text of the line in the design, leading spaces included
   * - ``new``
     - the text that replaces it in the copy
   * - ``test``
     - name of the make target ``test-NAME`` run against the copy
   * - ``status``
     - verdict of the last run, ``line-gone`` or ``no-build``

The runner finds a row's line by its text. It takes the line of ``file`` that
reads exactly ``old`` and, when several do, the one nearest ``line``. A row
whose text is not in the file (``text-missing``), or whose nearest matches
are equally near on both sides (``text-ambiguous``), is not run and fails
with a message. After a run the runner writes the line it used and the
verdict back into the row, so the hint follows the design.

When a row's text moves to another file, the row gets the new file and keeps
its ``old`` and ``new`` text. When the text leaves the design, the row stays
in the table with status ``line-gone``. The runner does not run such a row,
fails it when its text is still in the file, and counts it in the summary.

A drawn row whose fault does not build keeps status ``no-build`` and is not
run. Rows M018, M021, M057, M076 and M101 are such rows, whose loops counted
down and never ended at elaboration. A further draw from the same files replaced
each of them, so every group of files keeps the number of rows it was drawn
for.

Note that the nearest match is the wrong one when a line that occurs several
times in a file moves by more than half the distance to its neighbour between
two runs. A row then tests a different line of the same text.

Verdicts
--------

Before the rows, every test named in the table is run on an unchanged copy.

.. list-table::
   :header-rows: 1

   * - Verdict
     - Meaning
   * - ``killed``
     - the test failed by a check of the testbench, of a bound checker or of
       the reference model, the testbench's cycle watchdog included
   * - ``survived``
     - the test passed, which fails ``make mutants``
   * - ``survived-known``
     - survived, and the row is in ``dv/mutants/known.tsv`` with its reason
   * - ``waived``
     - survived, and the row is in ``dv/mutants/waivers.tsv`` with its reason
   * - ``proven``
     - survived, and ``dv/mutants/miter.py`` proved the copy equivalent to
       the design, for a row listed in ``dv/mutants/proofs/proofs.tsv``
   * - ``survived-unproven``
     - as ``proven``, but the proof failed or did not finish
   * - ``build-error``
     - the copy did not pass the synthesis read, or the test failed without a
       failed check
   * - ``timeout``
     - the test ran past ``MUTANT_TIMEOUT`` seconds (900)
   * - ``baseline-fails``
     - the row's test fails on the unchanged design
   * - ``text-missing``, ``text-ambiguous``
     - the row's line was not found, as above

A build error, a time-out, a failing baseline and a row not found are not
kills, and each fails ``make mutants``. ``MUTANT_JOBS`` rows run at once (the
number of cores by default) and ``MUTANT_OUT`` holds the copies and logs
(``build/mutants``).

Drawing rows
------------

``dv/mutants/draw.sh`` draws new rows from the files it is given, half from
lines with a condition and half from other statements, with a seeded random
source. Each row applies one fault operator (such as ``&&`` to ``||``, ``==``
to ``!=`` or ``1'b0`` to ``1'b1``) to the first match in its line. Lines
whose text already stands in a row of the same file are not drawn again.
``dv/mutants/tests.tsv`` maps file patterns to the test run against them.

The draws from the compressor, predictor, set dueling, way power and
maintenance files used seed 41. A unit is short of its share when rows of its
files have become ``line-gone`` since its last draw, or when a file joins it
with no rows. The splits of the tag pipeline, the register block and the bank
into several files added no unit. The fill way of the tag pipeline
(``hl_tag_fill.v``) came after the last draw, and its arrival and the move
stage of the MSHR unit took the lines of M006 and M009, so the following draws
were made, also with seed 41:

.. list-table::
   :header-rows: 1

   * - Files
     - Rows
     - Drawn
   * - ``hl_tag_fill.v``
     - 5
     - M073 to M077
   * - every file of the tag pipeline, in place of M006
     - 1
     - M078 (``hl_tag_mnt.v``)
   * - ``hl_mshr.v``, ``hl_mshr_fb.v``, ``hl_mshr_tgt.v``, in place of M009
     - 1
     - M079 (``hl_mshr_fb.v``)
   * - ``hl_tag_fill.v``, in place of M076
     - 1
     - M080

The five rows of the fill way give its 32 candidate lines the rate of the
draw before it, 21 rows from the 139 candidate lines that its three files hold
now. M076 did not build, and its
replacement is a line with a condition, because a draw of one row takes its
row from those lines. The fill way's rows run against ``top_fill_pair``, which
drives it, because the tag unit test does not. Two rows name the test that
kills them in place of the mapped one. M077 issues a data operation in the
first cycle after reset, which ``tag_unit`` rejects. M079 stops the
compression of allocating fills, and only a test with compressed fills sees
it, so it runs against ``top_mshr_wb_compressed``, where the fill waits until
the watchdog stops the test. The MSHR unit test requests no compression.

The placement and decision stages of both ways then moved into
``hl_tag_place.v``, which each way instantiates. The text of M077 moved with
them, so its row names that file. The cycle-4 valid of those stages is called
``valid4`` there, so the texts of M073 and M074 left the design and both rows
are ``line-gone``. M080 still finds its text in ``hl_tag_fill.v``, where the
nearest match is now the reset of the fill way's RRPV row register, and it
tests that line. Two rows were drawn from ``hl_tag_place.v`` in place of
M073 and M074, with seed 42 (``dv/mutants/draw.sh -n 2 -s 42 -m
dv/mutants/tests.tsv rtl/hl_tag_place.v``), so the tag pipeline keeps the
number of rows it was drawn for. They run against ``tag_unit``, as the file
map gives, because the operation way's instance holds the same lines.

.. list-table::
   :header-rows: 1

   * - Row
     - Line
     - Fault
   * - M081
     - ``mnt_tag_error`` of cycle 5
     - ``&&`` to ``||``
   * - M082
     - reset of ``mq_valid``
     - ``1'b0`` to ``1'b1``

The prefetcher unit (``hl_pf.v`` and ``hl_pf_filter.v``) joined with its own
unit test and no rows. Its share was set as that of the fill way, at the rate
of the last draw of whole units, 21 rows from the 139 candidate lines of the
way power, maintenance command and admission files. The two files of the
prefetcher hold 162 candidate lines (80 with a condition), which gives 24
rows. They were drawn with seed 43 as M083 to M106, 12 from lines with a
condition and 12 from other statements::

   dv/mutants/draw.sh -n 24 -s 43 -m dv/mutants/tests.tsv rtl/hl_pf.v rtl/hl_pf_filter.v

``dv/mutants/tests.tsv`` maps ``rtl/hl_pf.*`` to ``pf_unit``. M101 makes a
loop count down and did not build, so it is ``no-build``, and M107 was drawn
in its place by the same command with ``-n 1``. As with M080, a draw of one
row takes a line with a condition, so the built rows of the prefetcher are 13
lines with a condition and 11 other statements.

The same release changed ``hl_bank_adm.v``, ``hl_bank_mnt.v``, ``hl_mshr.v``
and the tag pipeline. Every row of ``hl_bank_mnt.v`` and row M002 of
``hl_mshr.v`` still find their text, and ``hl_bank_adm.v``, which came from the
split of the bank, holds no row. M009 had left ``hl_mshr.v`` before and was
replaced by M079. No unit lost a row to the change, so nothing else was drawn.

Equivalence proofs
------------------

A surviving row is settled by a proof when no test can kill it.
``dv/mutants/miter.py`` builds the proof of a row from its line in
``dv/mutants/proofs/proofs.tsv``, which names the module, its parameters, the
modules above it that are copied with it, the clocking, the engine, the depth
and, for a changed reset value, the register that may differ and the invariant
that bounds the difference. An invariant too long for its field is kept in a
file of ``dv/mutants/proofs/``, one term a line, and the field names it as
``@FILE``. ``make mutant-proofs`` runs every listed proof and
fails when one of them fails or does not finish within ``PROOF_TIMEOUT``
seconds (600). The proofs are independent, so ``make -j2 mutant-proofs`` runs
two at once. The runner runs the proof of a listed row that survives its
test.

Four engines are used:

* ``shared``: the registers and memories of the design module and of its
  faulty copy become one set of shared inputs, and the proof shows that one
  state and one input give the same outputs, the same next state of every
  register and the same clock-gate enables. By induction over the cycles the
  two modules are then equivalent from any common start. Logic outside the
  cone of the fault merges between the copies before the solver runs.
* ``induction``: both modules run side by side in a SymbiYosys miter from one
  arbitrary state, with reset asserted in the first cycle. Every output and
  every register outside the row's free list is asserted equal, and the
  invariant is asserted with them, and k-induction proves the assertions. A
  cover run then checks that the assumptions leave a trace.
* ``cut``: as ``shared``, for a module with RAMs or a changed reset value.
  Each RAM wrapper (``hl_ram_sp``, ``hl_ram_1r1w``) is replaced by a stub from
  ``dv/mutants/proofs/cut/``. Its read data is one free input to both copies,
  and every input of the wrapper (clock, enables, addresses, write data and
  sleep) is asserted equal. This is sound, because two RAMs that start with
  the same contents and see the same port activity hold the same contents and
  return the same read data. A clock gate becomes the enable of the registers
  it clocks, and the enable is compared with the next state. A register of the
  free list keeps a value of its own in each copy. The invariant is assumed of
  the present values and asserted of the next ones, and a start task checks
  that it holds wherever the two copies are equal, so it holds from any common
  start and through every reset. The engine stops on state it cannot share,
  such as a latch that is not a clock gate. It checks one step, so its rows
  give depth 1, and it finds clock gates itself, whatever the clocking column
  says.
* ``step``: as ``cut``, but no RAM is replaced, so every RAM word becomes a
  register that the two copies share. It is used where the copy writes a RAM
  word with the value that the word already holds, which only an invariant
  over the pipeline and the RAM contents can show. Such an invariant does not
  hold in every common state, so the start task checks instead that one cycle
  with reset asserted, from any common state, leaves the copies equal outside
  the free list and leaves the invariant true. A cover task then checks that
  under the invariant every register of the free list can still differ
  between the copies. The engine solves with Bitwuzla, because the step of
  M075 took 219 s with Yices and 34 s with Bitwuzla on the same files.

Unknown values become free inputs in every engine, so a read past the end of a
vector proves the row for any value it may take. The shared engine reads the
design with the Verilog reader of Yosys, because the SystemVerilog reader turns
the variables of a function called in a clocked block into registers that drive
the nets of real registers (``advance`` in ``hl_bank_mpq``). The induction
engine needs the SystemVerilog reader for its references into both copies, and
the cut and step engines use it too, so every engine stops when the read design
has a net with two drivers. The induction, cut and step engines delete those
registers, and the latches that the reader makes of the same kind of locals
(``state_bits`` in ``hl_tag_mnt``), before the proof is built, as the formal
jobs do. In the step engine, a memory of fewer words than a power of two
leaves the read branches of the missing words undriven, and they become
unknown values.

.. list-table:: Proven rows
   :header-rows: 1

   * - Row
     - Module and parameters
     - Engine
     - Why the proof covers every size
   * - M019, M028
     - ``hl_repl``, 2 sets, 2 ways
     - shared
     - the default and the extra turn of the loop are overwritten or fall
       outside ``next_still`` at any number of ways
   * - M024
     - ``hl_port``, 2 reorder lines, 2 write lines
     - cut, ``split_left_reg`` free
     - ``split_left_reg`` is read only while ``split_active_reg`` is set, which
       reset clears and only a cycle that also loads ``split_left_reg`` sets,
       at any size
   * - M029
     - ``hl_port_wr``, 2 write lines
     - shared
     - the two extra turns read past ``track_busy_reg`` at any ``WR_LINES``
   * - M035, M036
     - ``hl_wb``, 8 entries per bank, 2 MSHRs (the smallest that builds)
     - shared
     - the extra turn writes past ``eligible``, or a victim entry of the next
       bank that the next bank clears, at any entry count
   * - M039
     - ``hl_cmp``, tag width 1
     - shared
     - the zero fill is cut to the width of ``wide`` whatever the tag width
   * - M047
     - ``hl_pred_hist``, 2 entries
     - shared
     - the extra turn reads and writes past the last entry at any count
   * - M048
     - ``hl_pred``, 2 sets, 2 ways, its five RAMs cut
     - cut, ``issue_ready_reg`` free
     - ``issue_ready_reg`` differs only while ``phase_reg`` is low and the
       reset sweep runs, so it starts no issue and adds nothing to the clock
       enable, which the sweep holds on. Neither depends on the size
   * - M049
     - ``hl_pwr_duel``, 1,024 sets
     - shared
     - the two conditions differ only at 1,024 sets, where the proof is made
   * - M060
     - ``hl_csr_mnt`` with one ``hl_bank_mnt`` per bank, 2 sets, 2 ways
     - shared
     - the copy differs at the ports of ``hl_csr_mnt`` only while
       ``mnt_range`` is low, and its only reader takes no address then
   * - M064
     - ``hl_csr`` with ``hl_pwr_ways``, 2 sets, 2 ways, 2 MSHRs and 2
       write-back slots
     - induction, depth 3
     - the stage register differs only in the cycle after reset, in which
       neither the registers nor the power sequencer can start a command
   * - M070
     - ``hl_bank_mnt``, 2 sets, 2 ways
     - induction, depth 3
     - ``probed_reg`` differs only in the cycle after reset, while
       ``waiting_reg`` is low
   * - M074
     - ``hl_tag_fill``, 2 sets, 2 ways
     - shared
     - the fill way decides fills alone, so the decision reports a finished
       fill exactly when it is valid, at any size
   * - M075
     - ``hl_tag_fill`` with ``hl_tag_read`` in ``hl_fill_rrpv``, 4 sets, 4
       ways
     - step, 16 registers free
     - the invariant ties the row of every valid stage to the RRPV word of its
       set. With 4 sets each half holds two sets, so stages of one half and of
       different sets are included, and forwarding compares whole sets and
       moves whole rows at any number of sets and ways
   * - M089
     - ``hl_pf``, default parameters
     - shared
     - the two conditions differ only when ``open_count`` equals ``degree``,
       where both choices give the same count, at any width
   * - M096
     - ``hl_pf``, default parameters
     - shared
     - the extra turn of the generate loop assigns bits past the end of the
       four counter log vectors, which are dropped, at any ``TRAINS``

M060 and M064 differ at the ports of their module, so each is proven over the
module together with the modules that drive or read the difference in
``hl_top``. The two files that connect them are in ``dv/mutants/proofs/``
(``hl_mnt_path.v`` and ``hl_csr_pwr.v``). The invariant of M064 states that a
differing stage register comes with an empty stage, an idle generator, no
register selected for a write and an idle power sequencer.

M075 makes the fill way write its RRPV row back after every decision. A fill
that places nothing (an uncorrectable tag error or an empty allocation mask)
keeps the row it read, so the copy writes that row with the values the RAM
already holds and forwards the same values to the younger stages. The proof
top ``dv/mutants/proofs/hl_fill_rrpv.v`` holds the fill way and ``hl_tag_read``, which holds
the RRPV RAMs and the forwarding of both ways. The operation way is modeled by
its valid bits and sets through cycles 1 to 5, and its tag lookups, tag and
row writes, write queues and error injection are free inputs. The rows of
empty stages are not compared, because every stage forwards to the younger
stages of its set whether they are valid or not, so the copy changes the rows
of empty stages. Such rows reach only registers that count for a valid stage
(the stage rows of ``hl_tag_read``, the registers of ``hl_repl`` and the
cycle-5 row of the fill way), which the proof leaves free. The operation way of
``hl_tag`` passes its rows through the same modules to its own cycle-5 row,
which is written and forwarded only with its write enable. That part was read
and not proven. The free inputs are constrained by two admission rules of
``doc/microarchitecture.rst``:

.. list-table::
   :header-rows: 1

   * - Constraint
     - Rule
   * - an operation and a fill admitted in one cycle have sets of different
       parity
     - both ways can admit in one cycle only when their sets differ in parity
       (Fill way)
   * - a fill is admitted only while ``init_done`` is high
     - no data operation is admitted before ``init_done`` (Way power, under
       Maintenance operations), and a fill reserves two data operations
       (Admission)

Removing either constraint, together with the terms of the invariant that
rest on it, makes the step fail. The rule that no fill follows an operation of its
set by one cycle is not assumed, and the operation way is admitted freely. The
invariant is in ``dv/mutants/proofs/hl_fill_rrpv.inv``. It states that the
two ways hold sets of different parity in every cycle, that every valid fill
stage follows the initialization sweep, that the copy's write enable is the
cycle-5 valid bit, and that the row of every valid stage equals the RAM word
of its set, with the writes of the cycle before and of cycle 5 in place. A
stage of the operation way is bound only while a fill is ahead of it, because
only a fill admitted after the sweep makes the copy forward.

The invariant of M048 lets the two values of ``issue_ready_reg`` differ only
while ``phase_reg`` is low and ``init_busy_reg`` is set, and that of M024 lets
``split_left_reg`` differ only while ``split_active_reg`` is low. Both rows
change a reset value and were first tried with the induction engine, which
keeps the RAMs. The predictor's history RAM maps onto ten 64x256 macros at
every size, so building that model alone took over 8 minutes, and the
induction step on ``hl_port`` was stopped after 600 s. The cut engine was
written for them.

Results
-------

``make mutants`` in the ``.ci/run`` of 8c8f240 on eight cores and of 3916698 on two,
ran every row and gave 50 killed, 12 proven, 1 waived (M024) and 2 listed
survivors (M048, M075). Before that, the 11 proven rows and the rows
from M073 on were run through
``dv/mutants/run.sh`` on this release's design, three at a time, and each
proven row passed its test and then its proof. The copy of M074 passed
``top_fill_pair`` and was then proven. ``make -j2 mutant-proofs`` proved the
first 11 rows in 324 s on a shared machine, and the proof of M074 took 61 s.
After the pick register was added to the move stage of ``hl_mshr``, the
rows of the MSHR files were run again (``dv/mutants/run.sh
dv/mutants/table.tsv M002 M008 M009``). M002 and M008 were killed by
``miss_unit`` at their new lines, and M009 stays ``line-gone``.

The cut engine came after those runs. M024 and M048 were then run again
(``dv/mutants/run.sh dv/mutants/table.tsv M024 M048`` with ``MUTANT_JOBS=1`` on
a shared machine). Each copy passed its test and then its proof, in 148 s for
M024 and 38 s for M048, so both rows are ``proven`` and no row is waived.
``make -j1 mutant-proofs`` proved all 14 listed rows in 16 min 23 s on the same
machine, under a load of 60 to 90 processes on eight cores.

The decompressor order then brought the bank's queue module into ``hl_wb``.
In the two-core ``.ci/run`` of 959d17f the proofs of M035 and M036 on
``hl_wb`` stopped at a register bit without a name, which the SystemVerilog
reader builds for the local of the queue's pointer function, so both rows
ended ``survived-unproven`` and the target failed. The port read of the
miter now deletes those registers as the formal jobs do, after which
``make -j4 mutant-proofs`` proved all 14 rows. ``make mutants`` in the
``.ci/run`` of c38718e on eight cores ran every row and gave 50 killed, 14
proven, none waived, 1 listed survivor (M075), 11 ``line-gone`` and 4
``no-build``.

.. list-table:: Row verdicts
   :header-rows: 1

   * - Status
     - Rows
   * - ``killed``
     - 50
   * - ``proven``
     - 14
   * - ``waived``
     - 0
   * - ``survived-known``
     - 1 (M075)
   * - ``line-gone``
     - 11
   * - ``no-build``
     - 4
   * - total
     - 80

M075 was the one listed survivor of that run, because no engine took it
then. It is now proven by the step engine over ``hl_fill_rrpv`` (Equivalence
proofs) and has left ``dv/mutants/known.tsv``. ``make mutant-proof-M075``
proved it in 54 s, and ``dv/mutants/run.sh dv/mutants/table.tsv M075`` with
``MUTANT_JOBS=1`` ran ``top_fill_pair`` on the unchanged design and on the
copy, both passed, and the proof then gave ``proven``, in 95 s altogether. The
rows of the induction and cut engines (M024, M048, M064 and M070) and M074
were proven again with the changed ``dv/mutants/miter.py``, one row at a time.
``make mutants`` and ``make mutant-proofs`` have not been run over every row
since, so the table above is still that of the CI run.

M062 (a range command of one superblock dropped) and M072 (a power-up from
every way off skipped) survived the first run, because ``csr_unit`` made
neither command. The unit test now makes both, and both rows are killed. M073
reports a corrected tag error on every decision of the fill way and survived
``top_fill_pair`` until the test was made to read ``ERR_STATUS`` and
``ERR_CORRECTED`` at its end and expect both clear. Both forms of the test,
``top_fill_pair`` and ``top_fill_pair_verilator``, pass on the design with
that check.

After the move to ``hl_tag_place.v``, the rows of ``hl_tag.v``,
``hl_tag_fill.v`` and ``hl_tag_place.v`` were run again with
``MUTANT_JOBS=2 dv/mutants/run.sh dv/mutants/table.tsv M006 M073 M074 M075
M076 M077 M080 M081 M082``. The baselines of ``tag_unit`` and
``top_fill_pair`` passed.

.. list-table:: Rows of the tag fill stages after the move
   :header-rows: 1

   * - Row
     - Verdict
     - Failing check
   * - M077
     - ``killed``
     - ``tag_unit``: the tag checker and the testbench see a data operation
       in the cycle after reset
   * - M080
     - ``killed``
     - ``top_fill_pair``: the reference model places a fill in another way,
       because the fill way never writes its RRPV row
   * - M081
     - ``killed``
     - ``tag_unit``: a tag error reported without a finished maintenance
       operation
   * - M082
     - ``killed``
     - ``tag_unit``: a miss-stage output without a decision after reset
   * - M075
     - ``survived-known``
     - none, as before
   * - M006, M073, M074
     - ``line-gone``
     - not run
   * - M076
     - ``no-build``
     - not run

``dv/mutants/proofs/proofs.tsv`` no longer holds a proof of M074, whose text
is gone. ``make mutant-proofs`` has not been run since.

The rows of the prefetcher and every row of the files changed with it
(``hl_mshr.v``, ``hl_bank_mnt.v``, ``hl_tag.v``, ``hl_tag_fill.v`` and
``hl_tag_place.v``) were then run with ``MUTANT_JOBS=2 dv/mutants/run.sh
dv/mutants/table.tsv`` and the row ids. The baselines of ``pf_unit``,
``miss_unit``, ``bank_mnt_unit``, ``tag_unit`` and ``top_fill_pair`` passed.
M002, M066 to M069, M071, M077, M080, M081 and M082 were killed by the same
tests as before, and M070 and M075 passed their tests and were proven again.
M006, M009, M073 and M074 stayed ``line-gone`` and M076 ``no-build``.

.. list-table:: Rows of the prefetcher
   :header-rows: 1

   * - Row
     - Line
     - Fault
     - Verdict
     - Failing check
   * - M083
     - ``take`` of the filter
     - ``1'b0`` to ``1'b1``
     - ``killed``
     - checker: an insertion takes more than one filter entry
   * - M084
     - ``active`` of the clock gate
     - ``!`` removed
     - ``killed``
     - testbench: the gate enable is low in reset
   * - M085
     - saturation of ``acc_next``
     - ``!=`` to ``==``
     - ``killed``
     - testbench: accuracy 31 where 24 is expected
   * - M086
     - queue write pointer
     - ``+`` to ``-``
     - ``killed``
     - checker: the queue pointers disagree with the count
   * - M087
     - ``cand_drop``
     - ``&&`` to ``||``
     - ``killed``
     - testbench: a drop counted where none is expected
   * - M088
     - ``insert_valid``
     - ``!`` removed
     - ``killed``
     - testbench: a candidate without its filter entry
   * - M089
     - ``selected``
     - ``<`` to ``<=``
     - ``proven``
     - none
   * - M090
     - ``trig_load``
     - ``!`` removed
     - ``killed``
     - testbench: an evaluation is missing
   * - M091
     - floor of ``acc_next``
     - ``1'b0`` to ``1'b1``
     - ``killed``
     - testbench: accuracy 30 where 3 is expected
   * - M092
     - reset of the accuracy event registers
     - ``||`` to ``&&``
     - ``killed``
     - testbench, reset case: a counter is trained after reset
   * - M093
     - F1 match of the entry inserted in that cycle
     - ``&&`` to ``||``
     - ``killed``
     - testbench: the gate enable is unknown
   * - M094
     - ``victim_id`` of the filter
     - ``|`` to ``&``
     - ``killed``
     - testbench: a candidate takes the wrong filter entry
   * - M095
     - ``pick_mask_2``
     - ``1'b0`` to ``1'b1``
     - ``killed``
     - testbench: the queued mask of a trigger record differs
   * - M096
     - generate loop of the counter log fields
     - ``<`` to ``<=``
     - ``proven``
     - none
   * - M097
     - ``ev_pf_dropped``
     - ``+`` to ``-``
     - ``killed``
     - testbench: the drop count differs
   * - M098
     - ``issue_sum``
     - ``+`` to ``-``
     - ``killed``
     - testbench: the issue threshold of a trigger record differs
   * - M099
     - ``replaceable`` of the filter
     - ``~`` removed
     - ``killed``
     - testbench: a candidate takes the wrong filter entry
   * - M100
     - shift of ``cand_queue_reg``
     - ``1'b0`` to ``1'b1``
     - ``killed``
     - testbench: a line counted as dropped at a disable
   * - M101
     - training loop over ``lead_id``
     - ``+`` to ``-``
     - ``no-build``
     - not run
   * - M102
     - shift of ``cand_idx_reg``
     - ``1'b0`` to ``1'b1``
     - ``waived``
     - none
   * - M103
     - invalidation of a filter entry
     - ``1'b0`` to ``1'b1``
     - ``killed``
     - testbench: a candidate takes the wrong filter entry
   * - M104
     - unused term of ``acc_sum``
     - ``1'b0`` to ``1'b1``
     - ``killed``
     - testbench: accuracy 31 where 24 is expected
   * - M105
     - reset of the filter's ``pointer_reg``
     - ``1'b0`` to ``1'b1``
     - ``killed``
     - testbench: a candidate takes the wrong filter entry
   * - M106
     - ``train_sum``
     - ``+`` to ``-``
     - ``killed``
     - testbench: the value of a counter record differs
   * - M107
     - ``late_valid_reg``
     - ``&&`` to ``||``
     - ``killed``
     - testbench: accuracy 25 where 24 is expected

M089 and M096 passed ``pf_unit`` and were then proven by the shared engine
over ``hl_pf`` (Proven rows). ``make mutant-proof-M089`` and ``make
mutant-proof-M096`` each passed in less than a minute.

M092 passed ``pf_unit`` in its first run. It keeps the registers of the used,
late and unused events out of reset while ``PF_CTRL.EN`` is set, so an event
in the last reset cycle trains its counter after reset. The unit test now
resets the unit while it is enabled, with a used event, a late event and two
unused events in the last reset cycle, and expects no counter to be trained
after reset, because reset empties the registers. ``make test-pf_unit`` and
``make test-pf_unit_verilator`` pass on the design with that case, and
``pf_unit`` then killed M092.

M102 is waived (``dv/mutants/waivers.tsv``), the first of the two waivers
that the requirements allow. It shifts ones in place
of zeros into the emptied slot of the candidate register. That slot is never
processed, because the candidate count runs out with the loaded slots, and
it reaches only the candidate line outputs (``pf_push_line_addr``,
``log_cand_line_addr`` and the insertion address of the filter) while no
candidate is active. Every engine compares every output of its module, so
none of them can prove the row, and a check that reads those outputs only
with their valid bits cannot see it. A miter that compares those outputs
only under their valid bits was not written. After the full run below the row
moved from ``dv/mutants/known.tsv`` to the waivers, and
``dv/mutants/run.sh dv/mutants/table.tsv M102`` then gave ``waived``.

``make mutants MUTANT_JOBS=3`` then ran the whole table on 2d1ba2b, on four
cores of a shared machine, in 3 min 46 s. Every baseline passed, every proven
row passed its test and then its proof, and the target passed. The run moved
the line hints of 21 rows whose lines had moved in the design.

.. list-table:: Row verdicts of the full run on 2d1ba2b
   :header-rows: 1

   * - Status
     - Rows
   * - ``killed``
     - 72
   * - ``proven``
     - 16
   * - ``waived``
     - 0 (M102 waived after the run)
   * - ``survived-known``
     - 1 (M102)
   * - ``line-gone``
     - 13
   * - ``no-build``
     - 5
   * - total
     - 107

``make mutant-proofs`` was not run on its own, and ``.ci/run`` was not run.

Verilator runs
==============

Every top-level test also runs in Verilator as ``NAME_verilator``, with
assertions on, the same plusargs and seed as in the simulator, and the same
checks of its operation log by the reference model. ``TOP_RUNNER=verilator``
selects Verilator inside ``top_test`` and the workload runs, and
``make test-NAME_verilator`` sets it.

At any number of jobs, ``make test`` runs the 22 Verilator forms of
``TOP_VERILATOR_CI`` alone, from a build of their tests in
``build/verilator-ci`` (Coverage, CI gives the list). With
``VERILATOR_SCOPE=all`` it runs every form outside ``LONG_TESTS`` from the
builds of every size in ``build/verilator``. ``make coverage-all`` runs every
form and every unit test and merges their coverage.

Builds
------

Verilator fixes the parameters at build time, so there is one build for each
size that a test uses, in ``build/verilator/SIZE``. Outside the CI scope the
build at 16 sets, 4 ways and 4 MSHRs holds every test of ``dv/tests/hl_tests.svh`` and of the
groups in ``dv/tests/hl_test_groups.svh``. A build of another size holds only
the tests named in ``TOP_VERILATOR_TESTS_SIZE`` of the make fragments, by
their ``+test`` names.

.. list-table::
   :header-rows: 1

   * - Size (sets, ways, MSHRs)
     - Tests held
     - Forms
   * - 16, 4, 4
     - every test
     - 90
   * - 2, 4, 2
     - ``random``, ``mnt-use-case``
     - the four stress runs
   * - 16, 4, 32
     - ``miss-bw``, ``miss-bw-dirty``, ``fill-rate``, ``hit-under-miss``,
       ``cmp-rate``
     - bandwidth, fill rate, hits under misses, compressor rate
   * - 1,024, 16, 32
     - ``smoke``
     - the two smoke tests
   * - 16, 16, 32
     - ``workload``
     - the three workload short forms

The testbench starts every test in a process of its own (``HL_TB_TEST`` in
``dv/tb/tb.sv``), because Verilator inlines a task at every call site and one
dispatch task holding every test became a single C++ function too large to
compile. A build writes ``include/hl_tb_select.svh``, which ``dv/tb/tb.sv``
reads in place of the test files when ``HL_TB_SELECT`` is defined. It defines
every task of every group but starts only the tests of the build's list, and
Verilator drops a task that no started test calls. A new group therefore
joins the build at 16 sets with no change to ``dv/top.mk``.

Three settings keep a build small. They change the C++ that Verilator writes,
not what a test does.

.. list-table::
   :header-rows: 1

   * - Setting
     - Effect
   * - ``no_inline -module "hl_*"`` in ``dv/tb/hl_tb.vlt``
     - Every module of the design and its checkers stays a C++ class of its
       own. Inlined into the top, every instance of a bank, port or
       write-back unit was compiled again, and units of equal parameters in
       the four banks (``hl_data``, ``hl_mshr``, ``hl_cmp``) now share one
       class.
   * - ``--unroll-stmts 100``
     - A loop whose body exceeds 100 statements stays a loop. By default a
       loop of up to 64 turns was unrolled, and the 64-byte loops of the
       shadow checks in the maintenance tests, inlined at every call, made
       ``top_mnt_range`` alone 17.7 MB of C++.
   * - ``--output-groups 16``
     - The about 500 files of a build are compiled as 16 translation units.
       Most files are small, and each cost about a second for the
       precompiled header alone.

The builds compile without optimization (``TOP_VERILATOR_OPT``).
``TOP_VERILATOR_JOBS`` (2) sets the jobs of Verilator and of its C++
compile. Note that Verilator stops a run at the first ``$error``, where the
simulator goes on to the end of the test.

Build and run times
-------------------

The build of 16 sets, 4 ways and 4 MSHRs with every test was measured with
the earlier settings and again with the first two settings above, each
Verilator step and C++ compile alone with two jobs. The machine was shared
with other jobs, at a load average of about 10 for the first and 30 to 55
for the second, which raises the wall time and, less, the CPU time. The other
builds have all three settings and were made with one job
(``TOP_VERILATOR_JOBS=1``) at a load average of 35 to 55. Each build writes
its wall and CPU seconds to ``build/tests/verilator-SIZE.time``.

.. list-table::
   :header-rows: 1

   * - Build
     - C++
     - Verilator step, wall / CPU
     - C++ compile, wall / CPU
     - Total CPU
   * - 16, 4, 4, every test, inlined and unrolled
     - 324 MB in 251 files
     - 220 s / 235 s
     - 874 s / 1,541 s
     - 1,776 s
   * - 16, 4, 4, every test, modules kept, long loops rolled
     - 121 MB in 576 files
     - 434 s / 143 s
     - 947 s / 1,080 s
     - 1,223 s
   * - 2, 4, 2, two tests
     - 48 MB in 504 files, 16 units
     - 691 s / 233 s together
     -
     - 233 s
   * - 16, 4, 32, five tests
     -
     - 780 s / 245 s together
     -
     - 245 s
   * - 1,024, 16, 32, one test
     -
     - 1,160 s / 318 s together
     -
     - 318 s
   * - 16, 16, 32, one test
     -
     - 723 s / 262 s together
     -
     - 262 s
   * - 16, 4, 4, the 14 tests of the CI scope
     - 59 MB in 510 files, 16 units
     - 516 s / 285 s together
     -
     - 285 s

The five builds of ``VERILATOR_SCOPE=all`` in the run below took 2,092 s of
CPU time together, 729 s of it in the build at 16 sets, 4 ways and 4 MSHRs,
which took 1,808 s of wall time at a load average of 60 to 90
(``build/tests/verilator-SIZE.time``).

The Verilator forms of ``make test VERILATOR_SCOPE=all TEST_SET=all`` were
run on this release's design, 135 forms in all (122 top-level and 13 unit
forms). A script outside the project started the targets of that command one
at a time, the five builds first and then each form under the result rule's
timing and time-out (``TEST_TIMEOUT=2400``), with four jobs and later five at
the lowest priority beside a CI run and other jobs, at a load average of 20 to
90. Partway through, the forms never run in Verilator before and the unit
forms were moved ahead of the others. The simulator forms of the command were not run, because the time
went to the Verilator forms, so no form was compared with its simulator run.

Every form ran to its end. 134 passed, and
``top_mshr_error_full_write_verilator`` failed in the reference model on a
fill of a line whose miss had an empty allocation mask, the known issue listed
in ``KNOWN_FAIL``. No other form failed. The seven long forms
``top_mnt_use_case_2``, ``top_random_3``, ``top_random_4``,
``top_miss_bw_dirty``, ``top_fill_rate``, ``work_incompressible_short`` and
``work_buffers_short`` ran last, at a lower load. The forms took 5.5 to 933 s of
CPU time each (``work_incompressible_short``), 10,493 s together.

The table gives the result of every form and its wall and CPU seconds from
``build/tests/NAME.time``.

=========================================  =======  ======  ======
Form                                       Result   Wall s  CPU s
=========================================  =======  ======  ======
``top_pwr_drain_backlog_verilator``        pass        959     256
``top_pwr_drain_backlog_short_verilator``  pass        191      41
``top_pwr_traffic_verilator``              pass        290      75
``top_pwr_drain_errors_verilator``         pass        198      55
``top_err_random_1_verilator``             pass       1343     342
``top_err_random_2_verilator``             pass       1345     341
``top_err_random_3_verilator``             pass       1303     332
``top_err_inv_range_verilator``            pass        351      92
``top_err_inv_set_way_verilator``          pass        324      94
``top_err_power_verilator``                pass        451      96
``top_cmp_ecc_4x_extract_verilator``       pass        316      68
``top_err_load_verilator``                 pass        558     315
``top_fill_pair_verilator``                pass        183      44
``top_fill_under_hits_verilator``          pass         19      18
``top_fill_write_race_verilator``          pass         28      25
``top_fill_after_reset_verilator``         pass         10       8
``top_fill_mnt_slot_verilator``            pass         91      31
``top_fill_tag_errors_verilator``          pass        160      43
``top_mshr_life_verilator``                pass         68      14
``top_mshr_land_race_verilator``           pass        125      28
``top_mshr_full_write_race_verilator``     pass         99      23
``top_mshr_wb_compressed_verilator``       pass        103      26
``top_mshr_wb_same_line_verilator``        pass         43      12
``top_mshr_error_full_write_verilator``    fail         37      10
``top_mshr_error_empty_mask_verilator``    pass         16       6
``top_join_held_mshr_verilator``           pass         54      16
``top_mnt_use_case_1_verilator``           pass        206      48
``top_mnt_use_case_2_verilator``           pass         85      50
``top_mnt_use_case_stress_verilator``      pass        189      56
``top_mnt_mask_race_verilator``            pass        259      59
``top_mnt_merge_race_verilator``           pass        126      32
``top_mnt_load_verilator``                 pass        303      64
``top_mnt_load_replay_verilator``          pass        329      67
``top_mnt_victim_wait_verilator``          pass        161      33
``top_mnt_range_verilator``                pass        176      35
``top_mnt_set_way_verilator``              pass        406      92
``top_mnt_power_verilator``                pass        238      51
``top_mnt_reset_verilator``                pass        194      42
``top_mnt_ecc_verilator``                  pass        134      28
``top_mnt_rate_verilator``                 pass        428     116
``top_mnt_rate_short_verilator``           pass        216      54
``top_poison_partial_race_verilator``      pass        213      51
``top_poison_partial_race_2x_verilator``   pass        529     145
``top_poison_partial_race_4x_verilator``   pass        659     182
``top_pred_train_up_verilator``            pass         45      12
``top_pred_train_down_verilator``          pass         96      23
``top_pred_sample_queue_verilator``        pass         75      19
``top_pred_duel_off_verilator``            pass        608     172
``top_pred_duel_on_verilator``             pass        605     170
``top_pred_duel_macros_verilator``         pass        551     155
``top_pred_modes_verilator``               pass        531     148
``top_pred_disable_verilator``             pass        101      27
``top_pred_reset_verilator``               pass        337      94
``top_scrub_write_verilator``              pass        227      61
``top_scrub_queue_verilator``              pass        115      30
``top_regs_verilator``                     pass         34       9
``top_reset_verilator``                    pass         31       8
``top_first_access_verilator``             pass         27       7
``top_bursts_verilator``                   pass        444     147
``top_order_verilator``                    pass        289      91
``top_partial_verilator``                  pass        234      79
``top_evict_verilator``                    pass         30      11
``top_miss_verilator``                     pass         37      13
``top_full_verilator``                     pass        158      58
``top_backpressure_verilator``             pass        255     110
``top_mem_error_verilator``                pass         57      21
``top_part_mask_verilator``                pass         35      16
``top_ecc_verilator``                      pass         59      31
``top_ecc_partial_verilator``              pass        111      55
``top_polling_verilator``                  pass         34      18
``top_bank_rbp_verilator``                 pass         72      32
``top_random_1_verilator``                 pass        174      63
``top_random_2_verilator``                 pass         95      61
``top_random_3_verilator``                 pass        104      64
``top_random_4_verilator``                 pass        107      66
``top_stress_1_verilator``                 pass        187      78
``top_stress_2_verilator``                 pass        102      72
``top_reset_traffic_verilator``            pass        126      43
``top_reset_miss_verilator``               pass        190      90
``top_hit_latency_verilator``              pass         31      21
``top_hit_bw_verilator``                   pass         41      29
``top_miss_bw_verilator``                  pass         67      49
``top_miss_bw_32_verilator``               pass        136      63
``top_miss_bw_dirty_verilator``            pass         99      60
``top_fill_rate_verilator``                pass         97      58
``top_smoke_verilator``                    pass         46      32
``top_victim_poison_verilator``            pass         24      17
``top_poison_race_verilator``              pass        212     125
``top_poison_fill_verilator``              pass         87      57
``top_poison_partial_verilator``           pass         75      47
``top_noalloc_hazard_verilator``           pass        560     308
``top_qos_verilator``                      pass         53      29
``top_tag_scrub_verilator``                pass         22      12
``top_poison_macro_verilator``             pass         28      17
``top_poison_macro_aged_verilator``        pass         48      25
``top_poison_stream_verilator``            pass        144      75
``top_poison_younger_verilator``           pass        183      94
``top_poison_older_verilator``             pass        172      93
``top_hit_under_miss_verilator``           pass        117      66
``top_cmp_grow_verilator``                 pass        181      94
``top_cmp_zero_verilator``                 pass        119      64
``top_cmp_modes_verilator``                pass        179      98
``top_cmp_evict_race_verilator``           pass        167      85
``top_cmp_ecc_4x_verilator``               pass        156      83
``top_cmp_poison_extract_verilator``       pass        135      72
``top_cmp_victim_wuser_verilator``         pass        150      55
``top_cmp_exact_class_verilator``          pass        104      43
``top_cmp_rate_verilator``                 pass         63      32
``top_cmp_random_1_verilator``             pass        127      62
``top_cmp_random_2_verilator``             pass        125      64
``top_cmp_stress_verilator``               pass        110      81
``top_cmp_reset_traffic_verilator``        pass         79      39
``top_cmp_mem_error_verilator``            pass        132      62
``top_cmp_hit_latency_verilator``          pass        204      97
``top_hit_macros_verilator``               pass         67      31
``top_cmp_extract_race_verilator``         pass        111      49
``top_cmp_victim_hazard_verilator``        pass         73      32
``top_cmp_smoke_verilator``                pass         45      36
``top_wake_reset_verilator``               pass        106      46
``work_gain_short_verilator``              pass        216     108
``work_incompressible_short_verilator``    pass        940     933
``work_buffers_short_verilator``           pass        225     223
``csr_unit_verilator``                     pass        164      80
``tag_unit_verilator``                     pass        230     101
``miss_unit_verilator``                    pass        266     111
``leaf_secded_verilator``                  pass         88      50
``leaf_fifo_verilator``                    pass         53      26
``leaf_ram_verilator``                     pass         90      51
``leaf_arb_verilator``                     pass         44      25
``bank_mnt_unit_verilator``                pass         85      45
``cmp_unit_verilator``                     pass        162      68
``data_unit_verilator``                    pass        164      69
``port_unit_verilator``                    pass        136      56
``pred_unit_verilator``                    pass        176      72
``pwr_unit_verilator``                     pass        346     195
=========================================  =======  ======  ======

Recorded sequences
------------------

One seed gives different random sequences in the two simulators, and the
order in which the test thread, the port models and their response blocks run
at a clock edge differs too. A failure found in one simulator is therefore
carried to the other as a sequence file. ``top_mnt_load`` writes one to
``sequence.txt`` in its build folder (plusarg ``+record=PATH``), and the same
test with ``+replay=PATH`` runs a file instead of generating traffic. Lines
starting with ``#`` are comments, and every other line is one record.

.. list-table::
   :header-rows: 1

   * - Record
     - Fields
   * - ``read``
     - edge, port, ID, address, length, size, burst
   * - ``write``
     - AW edge, W edge, port, ID, address, length, size, burst, then the
       strobe and data of every beat
   * - ``draw``
     - master, channel (0 read, 1 write), value of a memory model draw that
       set a response delay or picked among due responses
   * - ``reg``
     - cycle, 0, register address, data, 0, 0
   * - ``mnt_set_way``
     - cycle, operation, first set, last set, ways, banks
   * - ``mnt_range``
     - cycle, operation, first address, last address, 0, 0

The AR or AW edge is the cycle in which the port model takes the request for
its address channel, and the W edge the first cycle in which the W channel
finds it queued. A replay pushes each request between clock edges just before
those cycles and lets the port models take it without their own outstanding
limits, because that limit races the response blocks. The memory models take
their draws from the file per master and channel, and a draw whose outcome
cannot change anything, such as the pick when no response is due, is neither
written nor taken. Draws beyond the end of the file are random, and the test
reports how many it made. A command starts in its recorded cycle, or when the
command before it completes if that is later. The
ready and valid draws of the port and memory models are not recorded, so a
replay is exact only at the default 100% settings and without memory errors,
which is how ``top_mnt_load`` runs.

A replay of the simulator's own recording of ``top_mnt_load`` gave an
operation log equal, record for record in every cycle, to that of the
recording run up to the end of the recorded traffic. Only the final read-back,
which is not recorded, differs.

``top_mnt_load_replay`` replays ``dv/tests/cases/mnt_load_clean.seq``, which
``make test-top_mnt_load_verilator VERILATOR_SCOPE=all SEED=12`` wrote with
the present completion check. With the earlier check the same seed failed in
Verilator, in a build holding only the compression and maintenance test
groups, which gives the same random sequence. The set-and-way clean of the
second phase started in cycle 5,535 and passed way 3 of set 1 in bank 3 in
cycle 5,572 with nothing dirty. The first write to line 0x40c400 passed the
tag pipeline in cycle 5,597, and six more were issued before the completion in
cycle 6,026. Memory still held the line's data from before the start, which
the interface specification (Ordering) allows for writes acknowledged after
the start. The check rejected 60 bytes, the first at 0x000040c402, because the
shadow held no entry for the line at the start and had dropped the initial
value by completion. The replay in the simulator gives an operation log equal
to the Verilator one up to the final read-back, and with the earlier check it
fails in the same cycle with the same first byte and candidates. The check now
accepts the data memory held at the start for a byte without a shadow entry at
the start, and the replay passes in both simulators.

The failure first listed for seed 1, byte 0x0000400500 at 0xd9 after the
same clean, came from an earlier design and was not run again. 0xd9 is that
byte's initial memory value. Seed 1 passes on the present design, also with the
earlier check.

Test groups
-----------

The tests of a group are in one file ``dv/tests/hl_tests_GROUP.svh``, which
ends with one line per test that names the test and the task that runs it::

   `HL_TB_TEST("cmp-grow", test_cmp_grow())

A group is added by one line in ``dv/tests/hl_test_groups.svh``, which
includes its file. The simulator build and the Verilator build of the small
size then hold it, and its make fragment defines its tests with ``top_test``
as usual. Every test named ``top_*`` or ``work_*`` gets its Verilator form. A
test that runs at another size must be named in ``TOP_VERILATOR_TESTS_SIZE``
of its fragment (for example ``TOP_VERILATOR_TESTS_s2_w4_m2``), otherwise its
Verilator form fails with an unknown test.

Coverage
========

``make coverage`` measures the line and branch coverage of the RTL with
Verilator (``--coverage-line``, toggle coverage off) over the Verilator forms of
the unit and top-level tests, merged by ``verilator_coverage``. The target is
90% of the lines and 90% of the branches of the files in ``rtl/hl_top.f``.

Every Verilator build has line and user coverage on, so the runs of
``make test`` leave their data in ``build/coverage/data/NAME``. ``make
coverage`` runs again only a test whose result is missing or older than a
source, then merges the data of every Verilator test, writes
``build/coverage/merged.info`` and the annotated sources in
``build/coverage/annotated``, and prints ``dv/coverage/hl_cov_report.py``'s
table. It fails when a test that it needs did not pass or left no data, when a
file of ``rtl/hl_top.f`` has no data, when either total is under 90%, and on
the cover bin rules under Cover bins. A test listed in ``KNOWN_FAIL`` is not
needed, and its data is merged when it has any.

``make coverage`` merges the Verilator forms of the tests that ``make test``
selects (``TEST_SET``), so in CI it follows ``make test`` and merges the unit
tests and the top-level forms that CI runs in Verilator (CI below).
``make coverage-all`` sets ``VERILATOR_SCOPE=all`` and ``TEST_SET=all`` and
so merges every unit test and every top-level form, outside CI.

On two cores, ``make coverage`` after ``make test`` merged the 13 unit forms
and the 22 top-level forms of CI and measured 99.5% of the lines (3,561 of
3,578) and 98.4% of the branches (3,007 of 3,057), with 133 of the 133 cover
bins hit (CI gives the run). The same data without the six forms added for the
cover bins gave 99.2%, 97.4% and 99 bins.

A line is a source line that carries a coverage point. A branch is one arm of
an ``if`` or ``case``, counted once per line and arm kind over every instance
and size, and taken when any instance took it. Two conditions written on one
line therefore count as one branch. The report also lists the widest runs of
missed lines of each file.

Exclusions
----------

Only the files of ``rtl/hl_top.f`` are counted. ``dv/coverage/hl_cov.vlt``
turns coverage off where it would only cost build time.

.. list-table::
   :header-rows: 1

   * - Excluded
     - Reason
   * - ``rtl/macros/*``
     - behavioural models of the SRAM macros, for simulation only
   * - ``dv/tb/*``, ``dv/tests/*``, ``dv/unit/*``
     - testbench code, not shipped. Its tasks are inlined at every call, and
       their counters doubled the C++ code of a build
   * - ``dv/checkers/*``
     - not counted. Their line counters stay in the build, because the cover
       points are covergroups in these files

No line or branch of the shipped RTL is excluded.

Exclusions of the report
------------------------

``dv/coverage/hl_cov_exclude.tsv`` names functions whose lines the report
leaves out, each with its reason. A function is found by its name, so the
entry follows the function when lines move, and an entry that removes no line
fails the report.

.. list-table::
   :header-rows: 1

   * - Function
     - Reason
   * - ``data_position`` of ``hl_secded_enc``, ``hl_secded_dec`` and
       ``hl_secded_check``
     - constant function, called only at elaboration to place the check bits
   * - ``macro_depth``, ``macro_width`` and ``macro_area`` of ``hl_ram_sp`` and
       ``hl_ram_1r1w``
     - constant functions of the macro table, called only at elaboration to
       choose the macros
   * - ``code_start`` of ``hl_dcmp_step``
     - constant function, called only at elaboration for the start of each
       code position

``hl_pwr`` holds instances only and has no coverage point.

Figures
-------

``make coverage-all`` was run on this release's design after the run
described under Verilator runs (Build and run times), whose results it reused,
so it merged the data of all 135 forms without running any again.

3,534 of 3,544 lines (99.7%) and 3,065 of 3,093 branches (99.1%) were
covered, against the target of 90% each. The missed lines are in
``hl_csr`` (three runs of lines), ``hl_csr_err``, ``hl_csr_mnt``, ``hl_pred``,
``hl_pwr_ways``, ``hl_ram_1r1w``, ``hl_ram_sp``, ``hl_tag_decide``,
``hl_tag_mnt``, ``hl_tag_wq`` and ``hl_wb``, and the report
(``build/coverage/report.txt``) names them.

.. list-table:: Line and branch coverage of make coverage-all
   :header-rows: 1

   * - File
     - Lines
     - Branches
   * - ``hl_arb_rr.v``
     - 8 of 8, 100.0%
     - 5 of 5, 100.0%
   * - ``hl_bank.v``
     - 11 of 11, 100.0%
     - 13 of 13, 100.0%
   * - ``hl_bank_adm.v``
     - 150 of 150, 100.0%
     - 105 of 105, 100.0%
   * - ``hl_bank_err.v``
     - 29 of 29, 100.0%
     - 11 of 11, 100.0%
   * - ``hl_bank_iq.v``
     - 155 of 155, 100.0%
     - 171 of 171, 100.0%
   * - ``hl_bank_mnt.v``
     - 52 of 52, 100.0%
     - 51 of 51, 100.0%
   * - ``hl_bank_mpq.v``
     - 32 of 32, 100.0%
     - 20 of 20, 100.0%
   * - ``hl_bank_rsp.v``
     - 7 of 7, 100.0%
     - 4 of 4, 100.0%
   * - ``hl_clock_gate.v``
     - 2 of 2, 100.0%
     - 2 of 2, 100.0%
   * - ``hl_cmp.v``
     - 113 of 113, 100.0%
     - 95 of 95, 100.0%
   * - ``hl_csr.v``
     - 136 of 136, 100.0%
     - 156 of 168, 92.9%
   * - ``hl_csr_cnt.v``
     - 15 of 15, 100.0%
     - 12 of 12, 100.0%
   * - ``hl_csr_err.v``
     - 102 of 103, 99.0%
     - 86 of 88, 97.7%
   * - ``hl_csr_mnt.v``
     - 96 of 97, 99.0%
     - 99 of 100, 99.0%
   * - ``hl_data.v``
     - 201 of 201, 100.0%
     - 227 of 227, 100.0%
   * - ``hl_data_evq.v``
     - 39 of 39, 100.0%
     - 46 of 46, 100.0%
   * - ``hl_dcmp.v``
     - 12 of 12, 100.0%
     - 12 of 12, 100.0%
   * - ``hl_dcmp_step.v``
     - 40 of 40, 100.0%
     - 14 of 14, 100.0%
   * - ``hl_fifo.v``
     - 17 of 17, 100.0%
     - 21 of 21, 100.0%
   * - ``hl_mshr.v``
     - 119 of 119, 100.0%
     - 130 of 130, 100.0%
   * - ``hl_mshr_fb.v``
     - 127 of 127, 100.0%
     - 125 of 125, 100.0%
   * - ``hl_mshr_tgt.v``
     - 32 of 32, 100.0%
     - 33 of 33, 100.0%
   * - ``hl_port.v``
     - 45 of 45, 100.0%
     - 47 of 47, 100.0%
   * - ``hl_port_rd.v``
     - 107 of 107, 100.0%
     - 102 of 102, 100.0%
   * - ``hl_port_wr.v``
     - 99 of 99, 100.0%
     - 99 of 99, 100.0%
   * - ``hl_pred.v``
     - 162 of 162, 100.0%
     - 171 of 172, 99.4%
   * - ``hl_pred_hist.v``
     - 13 of 13, 100.0%
     - 13 of 13, 100.0%
   * - ``hl_pred_match.v``
     - 21 of 21, 100.0%
     - 2 of 2, 100.0%
   * - ``hl_pred_window.v``
     - 12 of 12, 100.0%
     - 0 of 0, 0.0%
   * - ``hl_pwr_duel.v``
     - 105 of 105, 100.0%
     - 104 of 104, 100.0%
   * - ``hl_pwr_ways.v``
     - 53 of 54, 98.1%
     - 62 of 63, 98.4%
   * - ``hl_ram_1r1w.v``
     - 21 of 21, 100.0%
     - 27 of 28, 96.4%
   * - ``hl_ram_sp.v``
     - 20 of 20, 100.0%
     - 26 of 27, 96.3%
   * - ``hl_repl.v``
     - 163 of 163, 100.0%
     - 83 of 83, 100.0%
   * - ``hl_secded_check.v``
     - 0 of 0, 0.0%
     - 0 of 0, 0.0%
   * - ``hl_secded_dec.v``
     - 0 of 0, 0.0%
     - 0 of 0, 0.0%
   * - ``hl_secded_enc.v``
     - 0 of 0, 0.0%
     - 0 of 0, 0.0%
   * - ``hl_tag.v``
     - 111 of 111, 100.0%
     - 62 of 62, 100.0%
   * - ``hl_tag_decide.v``
     - 403 of 406, 99.3%
     - 329 of 332, 99.1%
   * - ``hl_tag_fill.v``
     - 82 of 82, 100.0%
     - 44 of 44, 100.0%
   * - ``hl_tag_issue.v``
     - 7 of 7, 100.0%
     - 6 of 6, 100.0%
   * - ``hl_tag_log.v``
     - 44 of 44, 100.0%
     - 17 of 17, 100.0%
   * - ``hl_tag_mnt.v``
     - 102 of 103, 99.0%
     - 42 of 43, 97.7%
   * - ``hl_tag_read.v``
     - 111 of 111, 100.0%
     - 101 of 101, 100.0%
   * - ``hl_tag_sample.v``
     - 30 of 30, 100.0%
     - 17 of 17, 100.0%
   * - ``hl_tag_wq.v``
     - 83 of 84, 98.8%
     - 52 of 54, 96.3%
   * - ``hl_top.v``
     - 3 of 3, 100.0%
     - 3 of 3, 100.0%
   * - ``hl_wb.v``
     - 206 of 208, 99.0%
     - 212 of 215, 98.6%
   * - ``hl_xbar_rsp.v``
     - 36 of 36, 100.0%
     - 6 of 6, 100.0%
   * - total
     - 3,534 of 3,544, 99.7%
     - 3,065 of 3,093, 99.1%

``hl_pwr`` holds instances only and has no coverage point.

Cover bins
----------

The report reads every covergroup bin of the merged data and prints the bins
hit out of the total. ``make coverage`` fails when any of the following holds:

* a bin was never hit and is not listed in ``dv/coverage/hl_cov_unreachable.tsv``
* a row of that list names a bin that is not in the data, or one that was hit
* a row of that list has no reason, or repeats a bin
* a covergroup named in the Cover points table of ``doc/testplan.rst`` has no
  bin in the data, or that table names no covergroup
* the data holds no bin

A row of the list is the bin as the report prints it (for example
``cg_fill.cp_victims.three``), a tab and the reason that no test can reach the
bin. The list is empty. A listed bin that is hit fails the report as well, to
avoid a row that outlives its reason.

The unit forms hold no covergroup, so every bin comes from the top-level
forms. The 16 forms that CI ran before hit 99 of the 133 bins. Six forms were
added to ``TOP_VERILATOR_CI`` for the other 34. They are the fewest forms
that together hit those bins, chosen from 34 forms of the build at 16 sets,
4 ways and 4 MSHRs that were each run alone in Verilator for the purpose. One
set of seven forms was 2 s of CPU time cheaper. The table gives the bins that
no other form of CI hits, with their counts, and the wall and CPU seconds of
each form from its ``NAME.time`` in the two-core run (CI).

.. list-table::
   :header-rows: 1

   * - Form
     - Bins hit by no other form of CI
     - Wall s
     - CPU s
   * - ``top_pred_duel_macros``
     - the 14 bins of ``cg_decision``, with one plain and one compressed
       decision in each bank
     - 63.4
     - 63.1
   * - ``top_cmp_mem_error``
     - a poisoned fill (14), fills with two (27) and three victim lines (2),
       and write hits that extract a 32 B line (98) or a zero line (20), in
       ``cp_extract`` and in ``x_op_class``
     - 26.1
     - 25.7
   * - ``top_cmp_ecc_4x``
     - a poison operation after a 16 B hit on its set (8), and fills with four
       victim lines (8)
     - 31.5
     - 31.0
   * - ``top_ecc``
     - the tag error result of reads (2) and writes (2), and SLVERR on B (2)
     - 13.5
     - 13.1
   * - ``top_mnt_set_way``
     - the invalidate command (350)
     - 34.6
     - 34.6
   * - ``top_mnt_mask_race``
     - ``PART_MASK`` writes within 8 cycles (7) and within 8 to 63 cycles (1)
       after a range ``START``
     - 24.5
     - 24.5

The zero-line hits and fills, which the earlier forms also missed, are hit by
several of the six. Two bins rest on very few samples,
``cg_commands.cp_range_mask.within_64`` (one write) and
``cg_fill.cp_victims.three`` (two fills), so a change in the timing of those
two tests can leave them unhit, which ``make coverage`` then reports. The
counts were the same in the build of the candidates and in the CI build.

Verilator 5.052 writes, for a covergroup declared in a module, the counts of
one instance once for every instance of that module, and the samples of the
other instances are lost. A three-instance example gave three times the first
instance's count. The tag cover points (``hl_cov_tag``), bound into the eight
decision records of a block (the operation and fill ways of four banks), and
the predictor's counter bins (``hl_cov_pred``), bound into the four banks,
therefore counted bank 0's operation way and bank 0 alone. In
``top_mnt_ecc_verilator`` the maintenance bins counted eight times bank 0's
128 operations, and no fill of the fill way was counted. Their covergroups now
sit in the packages ``hl_cov_tag_pkg`` and ``hl_cov_pred_pkg``, with one
instance each that every bound checker samples with its own values. With that
change every bin of ``top_mnt_ecc_verilator`` equals the count of its
operation log (1,172 reads, 812 writes, 269 placed fills, 13 fills with a
victim, 514 maintenance operations with one hit and one tag error, and the
scrub and poison operations). ``hl_cov_top`` and ``hl_cov_duel`` have one
instance and were not affected.

The run above was made before that change. Of the 133 bins, 130 were hit,
those of ``hl_cov_tag`` and ``cg_counter`` by bank 0 alone. A bin that was hit
there is hit, so the change can only remove bins from the list below. The
operation logs of the same run show that the two tag bins would be hit once
the other ways are counted: ``top_mshr_wb_compressed`` and
``top_cmp_victim_hazard`` log fills with four victim lines, and
``top_mnt_ecc`` logs a maintenance operation that meets a tag error, which
the new checkers counted in their own run. The Verilator runs made later to
choose the forms of CI measured both with the new checkers.
``top_mshr_wb_compressed_verilator`` and ``top_cmp_victim_hazard_verilator``
hit ``cg_fill.cp_victims.four`` 4 and 8 times, and ``top_mnt_ecc_verilator``
hit ``cg_maintenance.cp_result.tag_error`` once.

.. list-table:: Cover bins never hit in the run above
   :header-rows: 1

   * - Bin
     - Reason
   * - ``cg_commands.cp_power_mask.within_64``
     - No test in that run. ``top_pwr_mask_race``, written after it, writes
       ``PART_MASK`` 3 to 57 cycles after a power-down starts, and its
       Verilator form alone hit the bin 10 times, once in each of its rounds.
   * - ``cg_fill.cp_victims.four``
     - Counted for bank 0's operation way only. Fills with four victim lines
       are logged by the fill way in ``top_mshr_wb_compressed`` and
       ``top_cmp_victim_hazard``.
   * - ``cg_maintenance.cp_result.tag_error``
     - Counted for bank 0's operation way only. ``top_mnt_ecc`` meets the tag
       error in bank 2, and the new checkers count it.

CI
--

CI runs ``make lint test elab coverage formal mutants`` and must end within an
hour on a two-core machine. ``make test`` leaves out the runs of
``LONG_TESTS`` in the Makefile, which ``make test-long`` runs: the second and
third seeds of the error injection runs, the second of the error load run, the
range invalidate under traffic, the drain backlog power-down, further seeds of
the random runs, the reported fill-rate and miss-bandwidth runs and two
workload short forms. Every feature keeps at least one fixed-seed random run
in CI. The runs start longest first, beginning with the Verilator build of the
top-level testbench, so that two cores do not end on one long run. The unit
tests are built for Verilator without C++ optimization, which halved their
build time (``csr_unit_verilator`` took 77 s of CPU against 150 s).

Every run writes its wall and CPU seconds to ``build/tests/NAME.time``, and
``make test`` prints their sums. On the test set before this split, measured on
a heavily loaded machine, the runs took 6,985 s of CPU, of which the top-level
Verilator build was about 660 s, the 13 unit Verilator forms 1,188 s and the
error injection runs about 800 s. ``make mutants`` took 1,031 s of CPU and
``make formal`` 294 s there, where load inflates CPU time. ``.ci/run`` limited
to two cores on a nearly idle machine passed in 38 min 50 s with 4,378 s of
CPU, of which ``make test`` took 2,378 s. ``make coverage`` only merges the
data of the Verilator runs of ``make test`` and reports, in under a minute.

``make test`` runs the same Verilator forms at any number of jobs, the 22 of
``TOP_VERILATOR_CI`` from a build at 16 sets, 4 ways and 4 MSHRs in
``build/verilator-ci`` that holds their tests alone, so CI checks the same
forms and cover bins on two cores as on eight. They are the eight first forms,
the cheapest forms of the join, predictor and maintenance groups
(``top_join_held_mshr``, ``top_pred_train_up``, ``top_pred_sample_queue``,
``top_mnt_ecc``, ``top_mnt_merge_race`` and ``top_mnt_range``),
``top_mshr_error_empty_mask_write`` and ``top_pwr_mask_race``, and the six
forms that hit the remaining cover bins (Cover bins). ``VERILATOR_SCOPE=all``
runs every form outside ``LONG_TESTS`` from the five builds of every size,
and ``make test-long VERILATOR_SCOPE=all`` runs the Verilator forms of
``LONG_TESTS``. Note that on eight cores CI therefore no longer runs the other
Verilator forms, whose assertions it ran before.

``taskset -c 0,1 make test coverage``, run with an empty HOME from a clean
build folder while other jobs loaded the machine (load average about 8 to 19),
took 18 min 18 s of wall time with 2,137 s of CPU. ``make test`` gave 163
passed and 0 failed, and ``make coverage`` the figures under Coverage with 133
of 133 bins. The six added forms took 193.6 s of wall time and 192.0 s of CPU
together, and the build of the 22 tests 235 s and 187 s
(``build/tests/verilator-ci-s16_w4_m4.time``).

``.ci/run`` on a clean clone of d9374a3, with an empty HOME, CI=true and
``taskset -c 0,1``, passed in 30 min 43 s of wall time, while full-size
synthesis ran on other cores for part of the time. ``make test`` gave 167
passed and 0 failed in 2,518 s of summed wall time and 2,520 s of CPU,
``make coverage`` 99.5% of lines and 98.4% of branches with 133 of 133 cover
bins, ``make formal`` properties 3 and 4 proved and 1, 2 and 5 bounded, and
``make mutants`` 72 killed, 16 proven, 1 waived and none surviving. The run
moved the line hint of M096 by one line. Before that, ``.ci/run`` on a clean
clone of 4eb4c09 under the same conditions passed in 29 min 34 s of wall time
with 55 min 0 s of user CPU, while layouts and protocol models ran on the
other six cores. It
gave 167 passed and 0 failed, 99.5% of lines and 98.4% of branches with 133
of 133 cover bins, ``make formal`` with properties 3 and 4 proved and 1, 2
and 5 bounded, and planted faults 72 killed, 16 proven, 1 waived and none
surviving. On eight cores ``make lint test elab coverage formal mutants``
passed on 5c07984, before the prefetcher unit, in 14 min 52 s with 165
passed.

Layout
======

The block is laid out unit by unit, because at 2.31 million cells it is far
past the size that one layout takes. ``make pnr-UNIT`` synthesizes the unit
alone against the layout constraints, runs the stock OpenROAD-flow-scripts
flow for the ASAP7 platform through the router from that netlist, checks the
flow's reports and proves the routed netlist equal to the RTL. ``make pnr``
does this for every unit of ``PNR_UNITS`` in ``syn/pnr/pnr.mk``, one layout at
a time, and fails if any unit fails. None of these targets runs in CI. The
tools behind each step are listed in ``tools/README.rst``.

Settings
--------

Every unit is laid out from the one flow configuration ``syn/pnr/config.mk``
and the one constraints file ``syn/pnr/hl_pnr.sdc``. The unit table in
``syn/pnr/pnr.mk`` gives each unit its file list, its parameter overrides,
its core utilization and its macro halo, and for some units a second hold
repair with its margins or a move of the macros onto the track grids. A unit
of more than 40,000 cells is laid out at a reduced size or as its sub-units,
as the results table states.

.. list-table::
   :header-rows: 1

   * - Setting
     - Value
   * - Clock
     - ``clk``, 1,875 ps
   * - Input delays
     - maximum 375 ps (a fifth of the period), minimum 0, on every input but ``clk``
   * - Output delays
     - maximum 375 ps, minimum 0, on every output
   * - Corners
     - ``WC`` (slow libraries, 0.63 V, 100 C) and ``BC`` (fast libraries, 0.77 V, 25 C), setup and hold at both
   * - Cells
     - RVT, without the cells that synthesis leaves out (``DONT_USE`` of the Makefile)
   * - SRAM macros
     - the ``fakeram`` and ``fakeregfile`` macros that the netlist instantiates, by their LEF and Liberty files of the platform
   * - Floorplan
     - 40% core utilization, square core, 2 um margin, placement density 0.60, 2 um macro halo, unless the unit table says otherwise
   * - Threads
     - ``NUM_CORES=3``

The unit table departs from these values as follows. ``hl_xbar_rsp`` has
4,182 port bits and ``hl_bank_adm`` 4,773, and both need a core of 10%
utilization to place their pins.
``hl_pred`` gets a 5 um macro halo and 30% utilization, because with a 2 um
halo and 40% the router left 345 spacing violations in the narrow channels at
its macro pin edges. ``hl_tag``, ``hl_data`` and ``hl_wb`` were given the same
kind of setting from their first layout. ``hl_repl`` was given 25% and the same
halo while it held the RRPV register files, because at 40% with a 2 um halo the
router left over 2,000 violations in its eighth iteration. Those files are now
in ``hl_tag``, and ``hl_repl`` holds no macro, so it keeps only the
utilization. Its layout of 918e5d9 gave the same figures with and without the
halo and the macro move, which act only on macros.
``hl_xbar_rsp``, ``hl_wb``, ``hl_bank_adm`` and ``hl_port`` get a second hold repair
after clock tree synthesis (``syn/pnr/hold_repair.tcl``), because the stock
step stops at a fifth of the instance count, and thousands of their endpoints
are inputs a few gates away from a register or macro pin, which miss hold by
the clock insertion delay against a minimum input delay of 0. For
``hl_xbar_rsp`` the second repair added 12,330 hold buffers. ``hl_bank_adm``
registers the write data and masks of all four ports (2,304 input bits)
straight from its inputs, and was given the repair from its first layout.
``hl_mshr`` was given it for the same reason. At 2 MSHRs its data buffers are
flops written straight from ``mq_wdata``, ``ext_data`` and ``mem_rsp_data``.
In its layout of 2f75077 the stock step stopped at its limit after 14,822
buffers, and the second repair then found 2,769 endpoints that missed hold and
added 10,434 buffers. At b2666d0 the figures were 14,766 buffers, 1,818
endpoints and 9,265 buffers. ``hl_mshr`` also gets 30% utilization, so that
its 4,540 port bits are spaced on the core edge as those of ``hl_mshr_fb`` are
at 40%.

The macros of ``hl_tag`` and ``hl_pred`` are moved after macro placement by
``syn/pnr/macro_pin_access.tcl``, by at most 72 nm along x, so that an M3
track runs 1 to 7 nm and an M5 track 10 nm outside their pin edge. The 128 by
64 register file has its M4 pins on one long edge, 24 nm from the ends of its
own M4 power straps, and 105 of its 210 signal pins lie within 40 nm of a
strap in y. Elsewhere on the track grids the router extends the M4 wire on
such a pin toward the strap. The rule was found on ``hl_repl`` while it held
24 of these files. Before the move the router left 2,380 violations after its
sixth iteration, and a run of three iterations had 4,865 of its 4,932 at these
pin edges. With the M5 track alone set, 1,660 were left at the seventh
iteration, 0 to 11 per macro at the positions that the rule now gives and 88
to 121 at the others. With both tracks set, the router ended with none. In the
first layouts of 918e5d9, without the move, the router left 334 violations
(22 shorts) on ``hl_tag``, all at the pin edges of its two RRPV register
files, and 392 (7 shorts) on ``hl_pred``, all at the pin edge of one of its
three register files. The parasitics step then refused the shorted nets, so
the flow stopped before its final report. With the move both route with none.
The move also shifts the other macros of these units, by up to 63 nm.

``hl_repl`` also gets the second hold repair, with 5 ps of hold margin and 30
ps of setup slack kept in hand (``PNR_HOLD_MARGIN_hl_repl`` and
``PNR_HOLD_SETUP_MARGIN_hl_repl``). Its evict registers take short paths from
``score_entry`` as well as the long scoring paths from ``score_row``, so a
hold buffer in front of them delays both. With the stock hold repair alone the
routed layout missed hold by 307.7 ps and setup by 0.4 ps at ``WC``, and with
the second repair at margins of 0 it missed setup by 15.5 ps at ``WC`` and
hold by 5.1 ps at ``BC``. With the margins it passes, with 18 hold buffers
(613 ps at ``WC``) on its worst setup path. These figures are from its layouts
of a955182.

The constraints hold no timing exception. The clock period, the port delays
and the corners are the same for every unit. Because a unit is timed alone,
its port delays stand for the logic of its neighbours, and a path that crosses
units is only timed in parts.

Checks
------

The hook ``syn/pnr/layout_checks.tcl`` runs after the flow's final report,
with the extracted parasitics loaded. It writes the worst setup and hold slack
and the total negative slack of each corner, the number of signal nets with
two or more pins that have no wire, and the cell and macro counts and areas
to ``6_layout_checks.rpt``. ``syn/pnr/check_layout.py`` then reads that
report, the router's DRC count (``5_2_route.json`` and ``5_route_drc.rpt``),
the routed netlist and the final constraints written by the flow. It fails
when a report, a section or a value is missing or cannot be read, and when:

* a setup or hold slack is negative at either corner,
* the router left a DRC violation,
* a signal net has no wire,
* the clock period of the final constraints differs from that of
  ``hl_pnr.sdc``,
* a port of the routed netlist lacks a minimum or a maximum delay in the
  final constraints, or its minimum is not below its maximum.

The check of unrouted nets counts nets without any wire. An open in a net
that has wires is left to the router's own check, which fails the flow's
route step.

Equivalence
-----------

``make pnr-equiv-UNIT`` proves the routed netlist (``6_final.v``) equal to
the unit's RTL. The reference is the RTL written out flat with the same
parameter overrides, with the SRAM macros kept as boxes, which are compared
at their pins. The inner stages of the unit's synthesis guide the search.
The proof runs with registers matched freely, from any power-up state of the
reference, on the one clock ``clk``, and with a time limit of 1,800 s. Only an
``equivalent`` verdict passes. A difference, an undecided proof or a refused
input fails the target. Where the reference holds unknown values, they may
take any value in the netlist, and the results table says so.

Results
-------

Figures are from ``make pnr-UNIT`` for each unit, read by
``check_layout.py``. Cells are counted after synthesis and in the routed
netlist, which adds clock, repair and hold buffers. Area is the area of the
standard cells and macros placed, in um2. Slacks are in ps, at 1,875 ps.
"x free" marks a reference with an unknown constant (finding ``x``), whose
value the netlist may choose. The RTL commit is the commit of the design that
was laid out, with the settings described above. The ten units whose RTL
changed after a955182 were laid out from 918e5d9, ``hl_port`` from 509c3e8
after the wait limit of its splitter was added, and five of the other six from
a955182. The first layout of ``hl_port`` at 509c3e8, without the second hold
repair, missed hold by 134.6 ps at WC and 117.4 ps at BC with every net routed
and no DRC violation, and the second passed in 270 s on a lightly loaded
machine. ``hl_cmp`` and ``hl_dcmp`` gave the same figures as in their layouts
of a6d4d58.
``hl_bank_adm`` was laid out again from d95b207 after promoted ports came to
share its round robin, and from 619bfcc after the wait limits of its sources
were added, with ``PNR_CORES=2``. At d95b207 it gave 13,495 and 46,399 cells
and a WC setup slack of 58.3 ps. Its hold slack rounds to 0.000 ps at both
corners in the report (+0.0004 ps in ``6_layout_checks.rpt`` of its layout
of b2666d0). ``hl_wb`` was laid out again from 5caf252 after compressed
victims came to take its decompressor in the order of their data. That layout
passed the equivalence check without the unknown constants left free, which
its layout of 918e5d9 needed.

Wall time is that of ``make pnr-UNIT`` from synthesis to the equivalence
verdict. The layouts of 918e5d9 ran three at once, at a lowered priority, on
a shared eight-core machine whose load average stood at 50 to 90 throughout,
so the times show that load as much as the unit. The first, failed layouts of
``hl_tag`` and ``hl_pred`` took 1,633 s and 956 s, and ``hl_repl`` took 599 s
in a first run with the settings it had before. Wall time was not recorded for
the layouts of a955182. ``hl_bank_mpq``, ``hl_bank_rsp`` and ``hl_mshr`` were
laid out from 2f75077 at a lowered priority and a load average of 10 to 75.
``hl_bank_mpq`` ran with ``PNR_CORES=2`` beside ``hl_bank_rsp`` with
``PNR_CORES=1``. ``hl_mshr`` ran with ``PNR_CORES=2`` beside ``hl_bank_rsp``
(992 s), and again with the default of three cores and no other layout
running, with the same figures, in 837 s.

The units that changed or were added after 619bfcc were laid out from the RTL
of b2666d0: ``hl_pf``, ``hl_bank_mnt``, ``hl_bank_adm``, ``hl_tag`` and
``hl_mshr``. They ran two at once with the default of three cores each, at a
lowered priority on six of the eight cores, at a load average of 11 to 21,
the small units first. The files of ``hl_bank_adm`` and ``hl_bank_mnt`` are
those of 619bfcc, and ``hl_bank_adm`` gave the same cells, area and slacks as
in its layout of that commit. ``hl_pf`` is not yet instantiated in
``hl_bank`` in this RTL. It is laid out alone from ``rtl/hl_pf.f``, at full
size and with the default settings. Its equivalence check leaves free the
three unknown constants of the reference, which are the defaults that the
reference gives the if-else chains of ``cand_count_reg``, ``cand_queue_reg``
and ``cand_idx_reg`` for a cycle with neither ``evaluate`` nor
``cand_active``. Its clock gate
latch (``u_clock_gate.enable_latch``) is timed as an endpoint of the layout.
The earlier layouts of the other four gave these routed figures, in the units
of the results table.

.. list-table::
   :header-rows: 1

   * - Unit
     - RTL commit
     - Cells (routed)
     - Area
     - WC setup
     - WC hold
     - BC setup
     - BC hold
     - Wall time
   * - ``hl_tag``
     - 918e5d9
     - 74,558
     - 13,388
     - 194.8
     - 0.0
     - 865.6
     - 0.0
     - 1,556 s
   * - ``hl_bank_mnt``
     - a955182
     - 1,722
     - 203
     - 770.3
     - 34.7
     - 953.5
     - 11.0
     - not recorded
   * - ``hl_bank_adm``
     - 619bfcc
     - 44,091
     - 4,863
     - 81.3
     - 0.0
     - 616.4
     - 0.0
     - 303 s
   * - ``hl_mshr``
     - 2f75077
     - 97,156
     - 11,803
     - 155.5
     - 72.7
     - 389.0
     - 25.3
     - 837 s

``hl_csr`` and ``hl_wb`` were laid out from 5b999f4, after ``s_apb_pready``,
``irq`` and the master-port valids came to be gated with ``rst_n``, and
``hl_pf`` from 951f142, after the used, late and unused event registers
joined the condition of its ``pfflush`` record. They ran one at a time, with
three cores (``hl_pf`` with two), at a load average of 2 to 6 and without a
lowered priority. The reference of ``hl_wb`` holds unknown constants at
5b999f4, and a reference written from its RTL before the gating holds the
same, so its check now leaves them free. The WC setup slack of ``hl_pf`` fell
from 183.1 ps to 61.6 ps, on the path from the ``pf_en`` input into its clock
gate latch, where hold repair placed 13 buffers. Its RTL of b2666d0, laid out
again beside it, gave the figures of its earlier layout exactly. The earlier
layouts of the three gave these routed figures.

.. list-table::
   :header-rows: 1

   * - Unit
     - RTL commit
     - Cells (routed)
     - Area
     - WC setup
     - WC hold
     - BC setup
     - BC hold
     - Wall time
   * - ``hl_csr``
     - a955182
     - 14,823
     - 1,834
     - 390.3
     - 66.4
     - 845.0
     - 17.7
     - not recorded
   * - ``hl_wb``
     - 5caf252
     - 87,761
     - 14,142
     - 35.4
     - 11.8
     - 385.0
     - 16.8
     - 2,364 s
   * - ``hl_pf``
     - b2666d0
     - 27,350
     - 3,401
     - 183.1
     - 49.7
     - 397.1
     - 17.6
     - 86 s

.. list-table::
   :header-rows: 1

   * - Unit
     - Size
     - Cells (synthesis)
     - Cells (routed)
     - Macros
     - Area
     - WC setup
     - WC hold
     - BC setup
     - BC hold
     - DRC
     - Equivalence
     - RTL commit
     - Wall time
     - Make target
   * - ``hl_pwr``
     - full
     - 6,061
     - 7,111
     - 0
     - 944
     - 501.8
     - 78.2
     - 995.3
     - 29.1
     - 0
     - equivalent (x free)
     - 918e5d9
     - 290 s
     - ``make pnr-hl_pwr``
   * - ``hl_xbar_rsp``
     - full
     - 9,935
     - 30,239
     - 0
     - 3,428
     - 478.9
     - 68.1
     - 818.3
     - 20.2
     - 0
     - equivalent
     - a955182
     - not recorded
     - ``make pnr-hl_xbar_rsp``
   * - ``hl_cmp``
     - full
     - 24,453
     - 32,237
     - 0
     - 3,923
     - 407.0
     - 74.1
     - 495.9
     - 31.1
     - 0
     - equivalent
     - a955182
     - not recorded
     - ``make pnr-hl_cmp``
   * - ``hl_dcmp``
     - full
     - 22,946
     - 26,091
     - 0
     - 3,534
     - 296.5
     - 73.6
     - 445.7
     - 29.9
     - 0
     - equivalent
     - a955182
     - not recorded
     - ``make pnr-hl_dcmp``
   * - ``hl_pred``
     - full
     - 25,057
     - 29,235
     - 17
     - 26,288
     - 77.9
     - 76.2
     - 340.9
     - 24.1
     - 0
     - equivalent (x free)
     - 918e5d9
     - 1,025 s
     - ``make pnr-hl_pred``
   * - ``hl_repl``
     - full
     - 11,201
     - 16,105
     - 0
     - 1,771
     - 66.5
     - 68.7
     - 823.0
     - 16.3
     - 0
     - equivalent
     - 918e5d9
     - 330 s
     - ``make pnr-hl_repl``
   * - ``hl_port``
     - ``ROB_LINES=16 WR_LINES=4``
     - 30,103
     - 52,813
     - 9
     - 8,448
     - 256.3
     - 73.6
     - 764.5
     - 8.5
     - 0
     - equivalent (x free)
     - 509c3e8
     - 270 s
     - ``make pnr-hl_port``
   * - ``hl_mshr_fb``
     - ``FILL_ENTRIES=2``
     - 37,114
     - 54,406
     - 0
     - 6,583
     - 212.4
     - 69.3
     - 419.0
     - 23.6
     - 0
     - equivalent (x free)
     - 918e5d9
     - 1,086 s
     - ``make pnr-hl_mshr_fb``
   * - ``hl_mshr_tgt``
     - full
     - 6,310
     - 6,722
     - 0
     - 844
     - 156.9
     - 76.9
     - 835.9
     - 32.6
     - 0
     - equivalent (x free)
     - 918e5d9
     - 435 s
     - ``make pnr-hl_mshr_tgt``
   * - ``hl_csr``
     - full
     - 11,728
     - 14,816
     - 0
     - 1,837
     - 377.3
     - 66.6
     - 835.1
     - 20.2
     - 0
     - equivalent (x free)
     - 5b999f4
     - 51 s
     - ``make pnr-hl_csr``
   * - ``hl_tag``
     - ``NUM_SETS=256 NUM_WAYS=4``
     - 52,047
     - 75,701
     - 10
     - 13,478
     - 196.7
     - 0.0
     - 844.5
     - 0.0
     - 0
     - equivalent (x free)
     - b2666d0
     - 217 s
     - ``make pnr-hl_tag``
   * - ``hl_data``
     - ``NUM_SETS=256 NUM_WAYS=4``
     - 40,410
     - 70,981
     - 16
     - 53,252
     - 68.3
     - 59.8
     - 855.2
     - 16.4
     - 0
     - equivalent (x free)
     - a955182
     - not recorded
     - ``make pnr-hl_data``
   * - ``hl_wb``
     - ``VB_ENTRIES=8 NUM_MSHRS=2``
     - 45,787
     - 92,854
     - 18
     - 14,731
     - 58.9
     - 62.6
     - 414.0
     - 23.7
     - 0
     - equivalent (x free)
     - 5b999f4
     - 188 s
     - ``make pnr-hl_wb``
   * - ``hl_bank_iq``
     - full
     - 8,783
     - 10,109
     - 0
     - 1,328
     - 354.0
     - 70.3
     - 755.2
     - 19.0
     - 0
     - equivalent
     - 918e5d9
     - 419 s
     - ``make pnr-hl_bank_iq``
   * - ``hl_bank_mnt``
     - full
     - 1,123
     - 1,722
     - 0
     - 204
     - 761.8
     - 24.6
     - 953.4
     - 9.2
     - 0
     - equivalent
     - b2666d0
     - 39 s
     - ``make pnr-hl_bank_mnt``
   * - ``hl_bank_adm``
     - full
     - 13,436
     - 44,091
     - 0
     - 4,863
     - 81.3
     - 0.0
     - 616.4
     - 0.0
     - 0
     - equivalent
     - b2666d0
     - 92 s
     - ``make pnr-hl_bank_adm``
   * - ``hl_bank_err``
     - full
     - 11,829
     - 14,834
     - 0
     - 1,916
     - 234.7
     - 75.5
     - 695.6
     - 22.5
     - 0
     - equivalent
     - 918e5d9
     - 581 s
     - ``make pnr-hl_bank_err``
   * - ``hl_bank_mpq``
     - ``WIDTH=677 DEPTH=8 PUSHES=1 HEAD_REG=1``
     - 21,371
     - 31,111
     - 0
     - 4,022
     - 448.2
     - 81.3
     - 802.9
     - 26.5
     - 0
     - equivalent
     - 2f75077
     - 166 s
     - ``make pnr-hl_bank_mpq``
   * - ``hl_bank_rsp``
     - ``RSPQ_DEPTH=4``
     - 33,833
     - 52,644
     - 0
     - 6,695
     - 160.2
     - 46.3
     - 389.9
     - 15.0
     - 0
     - equivalent
     - 2f75077
     - 1,006 s
     - ``make pnr-hl_bank_rsp``
   * - ``hl_mshr``
     - ``NUM_MSHRS=2 FILL_ENTRIES=2 NUM_TARGETS=4``
     - 61,860
     - 95,471
     - 0
     - 11,683
     - 158.5
     - 69.8
     - 497.7
     - 23.5
     - 0
     - equivalent (x free)
     - b2666d0
     - 220 s
     - ``make pnr-hl_mshr``
   * - ``hl_pf``
     - full
     - 23,742
     - 27,693
     - 0
     - 3,449
     - 61.6
     - 51.9
     - 331.9
     - 17.4
     - 0
     - equivalent (x free)
     - 951f142
     - 79 s
     - ``make pnr-hl_pf``

``hl_data`` is 40,410 cells at its reduced size, just above the 40,000
guide (38,952 before its stage 2 was split).

``hl_wb`` is 45,787 cells at its reduced size (45,288 before the
decompressor order), above the 40,000 guide,
because its decompressor alone is 22,946 cells and no parameter makes it
smaller (63,977 at full size and 46,875 at ``VB_ENTRIES=8 NUM_MSHRS=8`` on
the RTL of a955182). In its layout of 918e5d9 the two hold repairs together
added 47,545 hold buffers. Making room for them took the worst setup slack
estimated before routing to -27.9 ps, and the routed layout meets setup by
40.2 ps. Its
first layout, without the second hold repair, failed: hold repair stopped at
its buffer limit with 4,186 endpoints left, the worst hold path ran from the
input ``wbq_poison[1]`` to a data pin of a victim-buffer macro
(``g_bank[1].u_data``) at -198.5 ps, and the worst setup path from the input
``vic_alloc_line_addr[71]`` to ``tail_reg[2]`` at -19.1 ps, both at ``WC``.
With the second hold repair, as for ``hl_xbar_rsp``, it passes as the table
shows.

``hl_tag`` is 52,047 cells at its reduced size, above the 40,000 guide
(34,796 on the RTL of a955182), because it now contains the fill way with a
second ``hl_repl``. A smaller size was not tried. With the placement and
decision stages in ``hl_tag_place``, which ``hl_tag`` and ``hl_tag_fill`` each
instantiate, synthesis gives the same 52,047 cells at b2666d0. In that layout
the stock hold repair after clock tree synthesis found 1,809 endpoints and
stopped at its buffer limit after 12,563 buffers. The repair after global
routing then found 1,178 and added 5,047 buffers, and the routed layout meets
hold at both corners by +0.0012 ps. At 918e5d9 the first repair stopped after
12,623 buffers and the margin was +0.0006 ps. The netlist report of synthesis
at b2666d0, before buffering, misses by 207.7 ps on the path from
``set_reg[5][2]`` into ``u_place.u_repl.evict_reg[7]``, and the routed layout
meets setup by 196.7 ps at ``WC``.

``hl_bank_mpq`` is laid out at the size of the bank's data-operation queue,
677 bits wide (``DOP_W`` of ``hl_bank``), 8 entries deep, with one push and a
registered head. The other queues of this module sit inside laid-out units.

``hl_bank_rsp`` is laid out with its decompressor, at a response queue of 4
entries, the fewest that take the four pushes of one cycle. The decompressor
has no size parameter and is 22,946 cells alone, and the unit is 64,644 cells
at full size. The flow places a block only as a macro with its own LEF and
Liberty views, which are not made for ``hl_dcmp``, so the decompressor was not
left out as a box.

``hl_mshr`` is laid out whole at 2 MSHRs and 2 fill entries, the fewest that
its parameters allow, and at 4 targets, the size of the formal job ``mshr``.
It is 61,860 cells there at b2666d0 (62,045 at 2f75077, and on that RTL
61,754 at 2 targets and 62,317 at 8), above the 40,000 guide, and its fill
buffer alone is 37,114 at 2f75077. Its own logic was not moved
into a unit of its own, because ``tb_miss.sv``, ``hl_mshr_prove.sv``, the bind
of ``hl_mshr_chk``, the operation log and the planted fault M002 name its
registers and wires, so such a split would change those tests. In the
layout of b2666d0 every ``mem_rd_*`` output starts at a flop of the read
register and meets setup at ``WC`` by 1,116.0 ps or more (worst
``mem_rd_line_addr[9]`` from ``read_line_reg[9]``), read with OpenSTA from the
routed netlist, constraints and parasitics of ``make pnr-hl_mshr``. In the
layout of 2f75077 the ``mem_rd_mshr`` output met setup by 1,045.1 ps there.
At 2 MSHRs the read choice is one bit with few loads, so neither layout shows
the full-size path that the synthesis estimate of the block missed by 10.8 ps
before the change.

MSHR read register
------------------

The read register of ``hl_mshr`` changed after its layout of 2f75077, and
the layout of b2666d0 in the results table is of the changed RTL. The register now holds its MSHR one-hot beside
the number and forms its valid bit when it is loaded, and whole lines are kept
in ``full_reg`` (Harstad-LLC microarchitecture, Memory reads). Every
``mem_rd_*`` output is now driven straight from a flop. The unit was
synthesized alone at 32 MSHRs before and after the change with
``make synth TOP=hl_mshr``.

.. list-table::
   :header-rows: 1

   * - Figure
     - Before the change
     - After the change
   * - Worst slack of the netlist report, before buffering
     - -250.4 ps
     - -345.0 ps
   * - Worst slack of the synthesis estimate
     - +0.2 ps
     - -55.4 ps
   * - Cells
     - 167,644
     - 169,613
   * - Area
     - 27,569 um2
     - 27,451 um2

In both runs the worst path of the netlist report runs from the
``mq_line_addr`` input through the MSHR-stage compares into the fill buffer's
``class_reg``, and the worst path of the estimate from ``filled_reg`` of
``hl_mshr_tgt`` into ``sv_rsp_data``. The change did not touch the RTL of
either path. These figures move far with changes elsewhere in the unit. The
same RTL with two operands of one AND swapped gave -191.2 ps and -23.9 ps, and
an earlier form of the change, which also cleared the valid bit on a move,
gave -226.6 ps and -35.7 ps. No path into or out of the read register is among
the 20 endpoints of the netlist report after the change. The estimate's
latest path between registers runs through the read arbiter's mask chain
(``hl_arb_rr``) into ``u_read_arb.mask_reg`` at -3.1 ps, where it had
+57.2 ps before. The full-size synthesis of the block was not run on this
RTL.

On the changed RTL the MSHR unit test (``make test-miss_unit``) and the
top-level tests ``top_smoke``, ``top_mshr_life``, ``top_hit_under_miss``,
``top_fill_pair``, ``top_random_1``, ``top_mshr_error_full_write``,
``top_join_held_mshr`` and ``top_miss_bw`` passed in the simulator, and the
figures they print are those of the README: 9 and 9 cycles
(``make test-top_mshr_life``), 1.000 hits per cycle per bank
(``make test-top_hit_under_miss``), 73 of 128 fills
(``make test-top_fill_pair``) and 91.9 B per cycle
(``make test-top_miss_bw``). ``make test-miss_unit_verilator`` passed, and
``make test-top_mshr_life_verilator`` passed with the same two figures. The
other top-level tests and their Verilator forms were not run on this RTL.
``make formal`` passed with property 4 proved on the changed unit. The MSHR
checker asserts in every run that ``mem_rd_valid`` equals the state of the
MSHR held in the read register, that the register holds at most one MSHR, in
agreement with its number, and that ``full_reg`` equals the byte masks. The
planted faults M002, M008 and M079 of the unit's files were killed, and M009
stays ``line-gone``.

Netlist simulation
------------------

``make gate-synth`` synthesizes the whole block at 2 sets, 4 ways and 2 MSHRs
per bank, with the other parameters at their defaults, to
``build/gate/hl_top.v``. The netlist then gets the size parameters of
``hl_top`` as unused declarations, so that the testbench can set them.
``make gate`` runs two checks on it in the simulator, with the ASAP7 cell
models of the platform (specify blocks off) and the SRAM models of
``rtl/macros/``:

.. list-table::
   :header-rows: 1

   * - Target
     - Check
   * - ``make gate-reset``
     - ``dv/gate/hl_gate_reset_tb.sv`` starts every register from an unknown
       value and holds ``rst_n`` low for 16 cycles with every input idle. In
       the first of those cycles, before its clock edge, and at every falling
       edge of reset after it, every valid and ready output of the AXI4 ports,
       ``s_apb_pready`` and ``irq`` must be 0. From the last cycle of reset
       through 200 cycles after it, ``irq``, ``s_apb_pready``,
       ``s_apb_pslverr`` and the valid, ready, ``resp`` and ``last`` signals
       of every AXI4 port must be known.
   * - ``make gate-smoke``
     - ``top_smoke`` of the top-level testbench on the netlist. The AXI4 and
       APB checkers are bound at the top. The checkers bound into the units
       and the operation log are left out, because their units no longer
       exist in the netlist, so the reference model is not run and only the
       scoreboard's read data checks apply.

On the RTL of commit 918e5d9, ``make gate-synth`` gave 1,885,045 cells,
412,887 of them flip-flops, and 124 SRAM macros. It took 11 minutes of wall
time with two threads and a peak of 4.6 GiB at a load average of about 70.
An earlier attempt beside other jobs was ended by the kernel when memory ran
out. ``make gate-reset`` passes on that netlist, and ``make gate-smoke``
passes with 18,799 bytes of read data checked, 516 memory reads and 183
memory writes.

On the RTL of commit a6615b6, ``make gate-synth`` gave 1,888,246 cells,
415,968 of them flip-flops and 14 latches, and 124 SRAM macros, in 2 min 30 s
of wall time with two threads and a peak of 4.7 GiB at a load average of
about 4. ``make gate`` took 54 s. ``make gate-reset`` passes, and
``make gate-smoke`` passes with 18,799 bytes of read data checked, 515 memory
reads and 182 memory writes, the same figures as the smoke test on the RTL at
these parameters. The reset testbench was also run once by hand in the
simulator on the RTL at the same parameters: it passes at a6615b6, and on the
RTL of cdedb7a, before ``s_apb_pready``, ``irq`` and the master-port valids
were gated with ``rst_n``, those five outputs are unknown in the first cycle
of reset.

Full-size synthesis (``make synth``) of the RTL of a6615b6 took 4 min 25 s of
wall time with two threads and a peak of 8.2 GiB. The synthesis tool's
summary gives its placement-aware estimate of the whole block as 118 ps short
of the clock, on the path from ``set_reg`` of the tag pipeline into
``aged_row_reg`` of the operation way's ``hl_repl``. Its path report
(``estimate.rpt``) lists the worst path of each kept module only, and none of
them is negative (+1.3 ps on the enable latch of a response unit's
decompressor clock gate, +0.6 ps from ``busy_reg`` to ``current_offset_reg``
of ``hl_port_rd``, +1.5 ps from ``line_reg`` to ``class_reg`` of the fill
buffer). The RTL of 5c07984, synthesized again beside it, gave its recorded
figures exactly, with a whole-block estimate 56 ps short on the path from
``rst_n`` into ``adm_hold_reg`` of a tag write queue.

An earlier netlist failed ``make gate-reset`` with ``s_axi_rresp`` and
``s_axi_rlast`` of the slave ports unknown after reset. The same testbench on
the RTL showed the same two outputs unknown, because both were read from the
head of the R output queue of ``hl_port_rd``, whose storage is not reset.
The port now holds them at OKAY and low while that queue is empty.

Not laid out
------------

``hl_bank`` contains the tag pipeline, the data array, the MSHRs, the
predictor, an admission unit, an error unit, a response unit and the
data-operation queue. It is laid out only through those units, and its own
logic between them is not laid out. ``hl_bank_adm`` contains the maintenance
unit ``hl_bank_mnt``, and ``hl_bank_err`` contains the internal operation
queue ``hl_bank_iq`` and a queue of ``hl_bank_mpq``. Nor is ``hl_top`` laid
out, so paths between units are timed only against the port delays of each
unit.

