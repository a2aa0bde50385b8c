=============
Design review
=============

The architecture was reviewed before design work by reviewers who had no part
in it, working concrete cases through it. A second review of the plan followed,
and a third review of the changed internal operation queues, admission payload,
tag write queues, data macro registers, RAM sleep and error rules gave the rows
from V1. The bounded power-down drain was reviewed in the same way and gave the
rows from V12, of which V12 is the fault that the change removes. The fill way of
the tag pipeline was reviewed in the same way and gave the rows from F1, and the
shorter MSHR life (an MSHR freed at the move of its line into the fill buffer,
reads issued from the MSHR stage, registered write-back picks) gave the rows
from M1. The order of promoted ports at a bank gave the rows from P1, and the
order of compressed victims at the write-back decompressor the rows from W1,
and the response bound for mixed AxQOS the rows from B1. The wait limits of
the admission sources gave the rows from P9, and a review of them the rows
from A1. The superblock prefetcher was reviewed in the same way before its
specification was written and gave the rows from PF1, and its specification
was reviewed in the same way and gave the rows from PF6.
Rows T1 to T5 come from tests that failed, and T6 from a proof that failed.
Each finding that held is below, with the case that fails, its severity, the fix
or the reason for none, and the test or run that covers it. Test names are make
targets (``make test-NAME``).

.. list-table::
   :header-rows: 1
   :widths: 5 40 8 30 17

   * - Row
     - Failing case
     - Severity
     - Fix
     - Covering test
   * - R1
     - A dirty line is evicted and its write-back waits for the master W
       channel. A range clean of its superblock finds nothing in the tags and
       completes while memory is still stale.
     - high
     - A maintenance command completes only when every victim-buffer entry
       occupied at its last operation has its B response.
     - ``top_mnt_victim_wait``. The slot vectors that completion uses
       (``wb_busy``, ``wb_freed``) are checked by ``hl_wb_chk`` in every
       simulation
   * - R2
     - A read finds a double-bit error in way A. A fill admitted before the
       poison operation empties way A and writes a new line there, which the
       poison operation then marks.
     - high
     - Poison and scrub operations outrank fills. The poison operation carries
       the superblock and line mask it read and marks only those lines still
       in that way.
     - ``top_poison_fill``
   * - R3
     - Tag writers waiting for older data reads to pass ECC let polling reads
       starve a write or a fill to the same set, and space sibling fills seven
       cycles apart.
     - high
     - The wait is removed. Every admission hold is age-ordered.
     - ``top_polling``
   * - R4
     - MSHRs held from admission to the fill's tag write carry about 96 B per
       cycle, not 128.
     - high
     - The MSHR is taken at the miss decision and freed into an 8-entry fill
       buffer when its data is complete.
     - ``top_miss_bw`` reports the figure
   * - R5
     - The four lines of a superblock stream into one set, and a set hold
       spaces their fills about eight cycles apart.
     - high
     - Placement decides in two stages and forwards its result, so same-set
       fills issue every two cycles.
     - ``top_fill_rate`` reports the figure
   * - R6
     - A partial write extracts a poisoned line and refills it unpoisoned, and
       a partial in-place write over a double-bit error writes fresh check
       bits over bad data.
     - high
     - Extraction copies the poison bit, an uncorrectable extraction read
       poisons the refill, an in-place write whose read is uncorrectable does
       not write, and only a full-line write clears poison.
     - ``top_poison_partial``, ``top_ecc_partial``, ``top_cmp_poison_extract``,
       and ``top_cmp_ecc_4x_extract`` for the other lines of the way, which
       fails (README, known issues)
   * - R7
     - Four banks return hits for one port at once and the pipeline has
       nowhere to put them.
     - medium
     - Each bank has a response queue with a place reserved at admission.
     - ``top_bank_rbp``
   * - R8
     - A range operation waits while its superblock has an MSHR, and a port
       with an empty allocation mask keeps one there, so the command never
       completes.
     - medium
     - While a maintenance operation waits on a superblock, new port requests
       to it are held.
     - ``top_mnt_mask_race``, and ``bank_mnt_unit`` for the holds and the
       admission of a waiting operation within eight admissible cycles
   * - R9
     - A free 32 B slot costs nothing for a 16 B line, so 4x lines sit in 32 B
       slots. A way with only zero lines has no class.
     - medium
     - Only a free slot of exactly the line's class costs nothing. A way with
       no data lines takes the class of its first data line.
     - ``top_cmp_exact_class``
   * - R10
     - Dropped predictor samples, late training and one dueling decision for
       all banks make victims unpredictable for the reference model.
     - medium
     - No sample is dropped, counter writes are logged in operation order,
       dueling runs per bank and a line's compression choice is taken at its
       miss.
     - ``top_pred_sample_queue`` (no sample dropped), ``top_pred_train_up``
       and ``top_pred_train_down`` (counter writes against the reference
       model), ``top_pred_duel_off`` and ``top_pred_duel_on`` (decisions per
       bank and the choice at the miss), and every top-level test, whose
       reference model computes each counter write and decision itself
   * - R11
     - The compressor serves fills and write refills at one line per two
       cycles, so full-rate misses plus refills exceed it.
     - medium
     - None, the rate is the requirement's. The limit is stated and lines that
       are not compressed bypass the compressor.
     - ``top_cmp_rate``
   * - S1
     - A partial write misses, merges into an MSHR and is acknowledged. A clean
       of the whole cache then finds nothing in the tags for that set and
       completes before the line is filled dirty, so the acknowledged data is
       not in memory.
     - high
     - A maintenance operation is admitted only when no request in the
       pipeline, MSHR or fill-buffer entry remains for its superblock or set,
       and new requests to it are held meanwhile.
     - ``top_mnt_merge_race``, and ``bank_mnt_unit`` for the admission rule
   * - S2
     - A dirty line with an unread double-bit error is evicted. The victim read
       finds the error after the tag write, so nothing is poisoned and the bad
       data is written to memory as good.
     - high
     - The victim read's uncorrectable flag travels with the data to the
       write-back unit and sets ``m_axi_wuser``.
     - ``top_victim_poison``
   * - S3
     - A read finds a double-bit error. A full-line write to the same line is
       admitted one cycle later and rewrites it, and the late poison operation
       then marks the new data poisoned.
     - high
     - Every full-line write and every fill of a line clears that line in
       queued and in-flight poison records of its set and way.
     - ``top_poison_race``
   * - S4
     - Each allocating read miss takes three cycles of the single-port tag
       RAMs (lookup, fill lookup, fill write), so a bank sustains a third of a
       miss per cycle, about 85 B per cycle for four banks against 128.
     - high
     - Each way's tag RAM is split into even and odd sets, and tag writes wait
       in a forwarded queue for a cycle in which their half is not read, so a
       tag write no longer costs an admission slot.
     - ``top_miss_bw`` and ``top_fill_rate`` report the figures
   * - S5
     - With dueling on misses alone, a working set that fits with or without
       compression ties, followers stop compressing and read hits enable 3.6
       macros on average against the limit of 2.5.
     - medium
     - Dueling also counts data macros enabled per read hit in both leader
       groups and keeps compression on when misses tie and the compressing
       leaders enable fewer macros.
     - ``top_pred_duel_macros`` (4x lines that fit either way keep
       compression on by the macro count) and ``make buffers-2mib``
   * - V7
     - The memory model stalls the master W channel, so the victim buffers are
       full and all 8 fill-buffer entries wait. A read miss of line X from port
       0, whose effective mask is empty, gets its R handshake at ``r`` but
       cannot move to the full fill buffer, so its MSHR stays. A read of X from
       port 1 with a full mask passes the tag pipeline at ``r + 30``, joins
       that MSHR and is not placed. The stated release 16 cycles after ``r``
       made it a new miss that is placed, so a later read of X hit in the model
       and missed in the design.
     - medium
     - The release time is dropped from the interface specification (Misses to
       one line), and a miss after the R handshake may join or take a new MSHR.
       Every miss record of the operation log carries ``join``, taken from the
       MSHR stage, and the reference model follows it.
     - ``top_join_held_mshr``. ``top_mnt_power``, whose partial write joined a
       no-allocate MSHR 16 cycles after its read, passes at seeds 1 to 3
   * - V2
     - A way is powered down, so its RAM words are lost. A one-cycle reset
       clears ``way_sleep``, and the tag unit's reset sweep writes sets 0, 1,
       2 and on into every way while the way's RAMs are still waking. Those
       writes are dropped, and after ``INIT_DONE`` the sets read unwritten
       entries, which can give a tag error or a false hit.
     - high
     - The reset sweep starts after the RAM wake-up time, and the limit from
       reset to ``STATUS.INIT_DONE`` is ``NUM_SETS`` + 32 cycles (interface
       specification, Reset).
     - ``top_wake_reset`` (two ways powered down, reset, then traffic and a
       power change), with ``hl_ram_chk`` failing any access during a
       wake-up time; ``top_reset`` measures the limit
   * - V10
     - Every lookup enables the tag RAMs of an off way, so a lookup in the
       16 cycles after a power-up reads a waking RAM, and every lookup spends
       energy on ways that are off.
     - low
     - A way's tag RAMs are enabled by a lookup only while the way is not in
       ``way_off``, which holds through the wake-up time and the clears.
     - ``hl_ram_chk`` fails a read during a wake-up time (``a_wake_read``) in
       every top-level test, among them ``top_mnt_power`` and ``top_err_power``
   * - V3
     - A read hit of a clean line in the last set of a way going down waits in
       its bank's data queue behind partial writes that hold one macro column.
       The sweep operation of that set drops the line with no victim, the power
       change completes, and the way sleeps about nine cycles after the read's
       tag decision. The read then reaches a sleeping macro and returns an
       older output with good ECC and OKAY.
     - high
     - ``way_sleep`` is set only after every bank has been seen drained once
       with ``way_off`` set: tag write queues, owed data operations, the
       operation queue and the data queue and stages all empty in one cycle.
     - ``top_pwr_drain_backlog`` with ``hl_data_chk`` (no macro access to a
       way in ``way_sleep``, in every simulation), and ``pwr_unit``, which
       holds one bank busy after the sweep. The top-level test passed before
       the fix as well, because its data queue never held more than three
       operations, so it does not show the failing timing
   * - V9
     - The last sweep operation of a power-down makes its tag write while
       cycle 1 reads the same half, so the write is queued. Reads of that half
       in every cycle keep it queued, the way sleeps, and the write reaches a
       sleeping or waking tag RAM. The value is the empty entry, so no data is
       lost.
     - low
     - The drain of V3 includes both tag write queues of every bank.
     - ``hl_ram_chk`` in every simulation. No test reads one half in every
       cycle during a power-down
   * - V4
     - A 64 B line has a double-bit error in macro 0. A read of it takes its
       error record, and a partial write from another port (one strobe in
       byte 63, or none) is admitted a cycle later and clears the line in the
       read's record. The read fails, the line is not poisoned, and once macro
       0 is rewritten whole a read returns OKAY instead of SLVERR.
     - medium
     - Applied. Only a full-line write hit and a fill placed in the way clear
       a line in records and poison operations, and a partial write hit clears
       nothing. An extraction or an eviction takes the line out of the way,
       which the poison operation checks. S3 still holds. ``top_poison_older``
       expected a partial write that rewrites the failing macro whole to
       cancel the poison and was changed to the interface.
     - ``top_poison_partial_race``, ``top_poison_partial_race_2x``,
       ``top_poison_partial_race_4x``, ``top_poison_older``
   * - V5
     - A read fails in a 4x way whose record holds lines 0 and 1. A fill
       places line 2 in the free slot before the poison, and the interface
       said that every data line the way holds when the error is found is
       poisoned, line 2 included, which the design does not do.
     - low
     - The interface now poisons the lines of the way at the failing
       operation's decision, less those replaced or taken out of the way
       since, as the error records do.
     - None, a specification change. The reference model must take the line
       set of the record
   * - V8
     - Sixteen read hits of one bank each find corrected errors in four
       macros, so 64 data scrubs are queued. A range clean in that bank then
       waits more than 60 admissible cycles, against one admission in eight.
     - low
     - The interface states the exception. Each poison or scrub operation
       admitted during the wait adds a cycle, and at most 88 are queued or
       owed when the wait starts.
     - None, a specification change. No test measures the bound
   * - V1
     - A read hit finds a single-bit error in macro 0 and queues a data scrub.
       The scrub issues to the data arrays in cycle ``c`` and a full-line
       write of the same line in ``c+1``. The specification held a later
       operation only behind a partial write in s1, so the write fills macro 0
       in ``c+2`` and the scrub's rewrite of the old corrected data follows in
       ``c+3``.
     - high
     - Every late write, a partial write or a data scrub, holds a later
       operation on its macros in the same set and way while it is in s1
       (Data arrays, Partial writes). The RTL already held it.
     - ``data_unit`` (scrub then full write at gaps of 0 to 2 issues, with
       and without a backlog) and ``top_scrub_write``. Both fail with
       the hold limited to partial writes
   * - V6
     - Partial writes to one macro column keep the data-operation queue's
       places owed. A data scrub, which outranks every source and reserved no
       data operation in the specification, is admitted and pushes into a
       full queue that the tag pipeline cannot stall.
     - medium
     - A data scrub reserves one data operation at admission and waits while
       none is free (Admission). The queue drains without admission, so no
       deadlock follows. The RTL already reserved it, and ``a_dop_claim`` now
       bounds the count.
     - ``top_scrub_queue``. ``a_dop_claim`` fails in it when data
       scrubs reserve nothing, and ``a_dopq`` does not, because the queue
       peaks at six
   * - V11
     - The Admission text gave the data-operation queue's size, bypass and
       count of cycles 1 to 4 as if they described the tag scrub queue, whose
       count covers cycles 1 to 5. A checker written from it allows nine
       places.
     - low
     - Admission lists the places of each source in a table and describes the
       data-operation queue on its own. The tag scrub count is given only in
       Internal operation queues.
     - Document review. ``a_iq_tag_claim`` counts the admissions of cycles 1
       to 5 (``HL_TAG_WRITE_STAGE``)
   * - V12
     - Four ports keep one bank busy with read hits and writes, so its data
       path holds an operation in every cycle. A power-down sweep completes,
       and the drain waits for a cycle in which that bank's data path and tag
       write queues are empty. ``way_sleep`` and ``PWR_DONE`` wait for as
       long as the traffic lasts.
     - high
     - The drain waits only for the data operations and tag writes decided
       before ``way_off`` rises, which each bank counts out of its data path
       and each tag write queue half, and a half with older writes holds
       admission until they are written (microarchitecture, Way power
       sequencer). The interface bounds the sleep at 64 cycles after the sweep
       completes.
     - ``top_pwr_traffic``, which measures from ``sweep_done`` to
       ``PWR_DONE``, and ``a_drain_bound`` in ``hl_pwr_ways_chk``. Before the
       change the test failed with ``PWR_DONE`` 88 cycles after the sweep,
       with bank 0 busy in 118 of the 147 drain cycles
   * - V13
     - A read hit of the way in the last swept set finds a single-bit error.
       Its data scrub is decided in ``D`` or later, so the drain does not wait
       for it, and its read and rewrite reach the macro after ``way_sleep``
       rises, or during the wake-up time of a later power-up.
     - high
     - A data scrub decides no data operation when its way is set in
       ``way_off`` (Internal operation queues). Every data scrub decided
       before ``D`` is counted by the drain.
     - ``a_off_way_no_data_op`` in ``hl_tag_chk`` (no data operation names a
       way that was off at its decision), ``a_no_sleeping_access`` in
       ``hl_data_chk`` and ``hl_ram_chk`` in every simulation, and
       ``top_pwr_drain_errors``, which reads a line with an error in every
       macro while its way powers down and has its scrub or poison decided
       after the sweep completed in at least one attempt of each kind
   * - V14
     - The Victims section held a victim read until the victims of the one
       before it had left, which is 3 + k cycles for k victims. Eight victim
       reads of four victims each then break the bound of the drain.
     - medium
     - The Victims section now states the rule of the RTL, which already held
       a victim read only while the one before it is in s1 or s2 or holds its
       fourth victim, so victim reads issue at most four cycles apart.
     - Document review against ``hl_data`` (``unroll_busy``), and
       ``a_drain_bound`` in every simulation
   * - V15
     - The bound on older data operations needs the data arrays' queue to
       hold at most three, which only the drain text said. The Data arrays
       section gave an eight-entry queue, which allows 19.
     - low
     - Data arrays states the ``dq_ready`` rule and the limit of three.
     - ``a_queue_three`` in ``hl_bank_chk``, in every simulation
   * - V16
     - The operation in cycle 5 in ``D`` was decided before ``D``, but the
       counts were loaded from the queues and stages behind it, so it was not
       waited for.
     - low
     - The older data count includes the cycle-5 data operations through the
       backlog, and the older write count of a half includes the cycle-5
       write it takes in ``D``.
     - ``a_older_dops`` in ``hl_bank_chk``, ``a_off_way_no_data_op`` and
       ``a_off_way_no_new_write`` in ``hl_tag_chk``, and the sleep checks of
       ``hl_data_chk`` and ``hl_ram_chk``, in every simulation
   * - V17
     - The interface waited for every read and tag write decided before the
       sweep completed, but a data write decided then (a fill placed just
       before the mask change, or a scrub's rewrite) can also still be on its
       way to the macros.
     - low
     - The interface waits for every data operation and tag write.
     - Document review
   * - V18
     - The interface bound counts from the sweep's completion, which no port
       or register shows, so a port-level testbench cannot check it.
     - low
     - The interface says so, and the bound is asserted in the power checker
       from ``sweep_done``, which the testbench also reads.
     - ``a_drain_bound`` in ``hl_pwr_ways_chk`` and ``top_pwr_traffic``
   * - F1
     - Four ports stream read hits into one bank, so the data operations owed
       stay at six or seven. A fill of the fill way then never finds room,
       because a hit is admitted at every count below eight, and a port whose
       next request reads the filled line waits on the fill buffer hold for
       as long as the stream lasts.
     - medium
     - A fill held by the counts alone for seven cycles holds the port
       requests and maintenance operations until it is admitted. A port
       request beside a fill of the fill way needs room for both, and the fill
       needs room for itself only.
     - ``top_fill_under_hits``, which passed in the simulator on this design
   * - F2
     - A fill and a request of the other parity meet correctable tag errors
       in one cycle. The text did not say whether both are reported, in which
       order, or whether the register block then sees two reports in a cycle.
     - low
     - Both reports enter the tag scrub queue and the bank's error report
       queue in one cycle, the operation way's first. The report queue sends
       one report per cycle to the register block, so every report is logged
       or counted as before.
     - ``top_fill_tag_errors``, which passed in the simulator on this design
   * - F3
     - An urgent maintenance operation stops the fills of both ways, but
       urgent was not defined, so the rule of one maintenance admission in
       eight cycles could not be checked against the fill way.
     - low
     - Urgent is the wait counter at seven while the operation is admissible.
       A cycle in which a fill is admitted instead of the admissible operation
       counts as a lost cycle.
     - ``top_fill_mnt_slot``, which passed in the simulator on this design
   * - F4
     - At 64 sets or fewer the banks open before the predictor sweep ends. The
       sweep rule named one lookup port, so a fill of the fill way could have
       read an uncleared row of its own copy of the counter table.
     - low
     - The sweep clears all three copies, and both lookups return the values
       of counter 3 during the sweep.
     - ``top_fill_after_reset``, which passed in the simulator on this design
   * - F5
     - The rate at which the two ways can admit together was not stated,
       although every operation holds a tag scrub place from admission to
       cycle 5.
     - low
     - The text states the ceiling of eight admissions in five cycles, or 0.8
       read misses per cycle and bank.
     - ``top_fill_pair``, which passed in the simulator on this design with 46
       of 128 fills admitted beside a request of the other half
   * - M1
     - Two compressed victims are in the pick registers, chosen while the
       decompressor was idle. The first is issued, and the text let the
       second be issued in the next cycle while the decompressor still holds
       the first.
     - high
     - The text now states the rule of the RTL: the pick register holds
       whether its entry is compressed, and the issue never takes a compressed
       pick while the decompressor-busy register is set, which it is from the
       cycle after a compressed issue.
     - ``top_mshr_wb_compressed``, ``top_cmp_victim_wuser``, and the write-back
       checks of ``hl_wb_chk`` in every simulation
   * - M2
     - A line is evicted dirty twice while the W channel is stalled. The rule
       "no older write-back of the line waiting for B" could be read as issued
       and unanswered only, so the second write-back would be picked in the
       cycle the first is issued.
     - high
     - The text now says no older entry holds a write-back of the line, issued
       or not. The RTL already chains such an entry behind the older one until
       its B.
     - ``top_mshr_wb_same_line``, and the one-write-back proof of ``hl_wb``
       (property 3)
   * - M3
     - A full-line write merges in the cycle in which the write-back unit
       takes the MSHR's read. If the line then moved without its R, the MSHR
       number would be reused while the read is outstanding. The read register
       could also offer a read again in the cycle after it was accepted.
     - medium
     - The text now states the rules of the RTL: a read accepted in that cycle
       is waited for, an MSHR whose read was accepted moves only after its
       response, and an accepted read is never offered again.
     - ``top_mshr_full_write_race``, and ``a_response_expected`` in
       ``hl_mshr_chk``
   * - M4
     - The interface said an MSHR whose line is placed is held until its fill
       passes the tag pipeline, while its number is reused for ARID once the
       line is in the fill buffer.
     - medium
     - The interface section Misses to one line now says that its MSHR stands
       for the whole stay of the line in the miss path and when the number in
       ARID can be taken again.
     - ``top_mshr_life``
   * - M5
     - Admission holds an MSHR from cycle 1 of its request until R + 1, L + 8
       cycles for a memory latency L, so 128 MSHRs carry at most 113.8 B per
       cycle at L = 64, below the 128 B per cycle target.
     - medium
     - The ceiling is stated next to the MSHR life, and the target is listed
       as unmet. Counting the MSHR free from R + 1 would need the bank to see
       the R handshake in its own cycle, through an unregistered path from the
       master port into the registered count that admission compares, so it
       is not done.
     - ``top_mshr_life``, ``top_miss_bw`` reports the figure
   * - M6
     - A read fails and a full-line write merges during the wait. One rule
       kept the line poisoned, another cleared poison on a full-line write.
     - low
     - The interface rule for a write merged into a miss whose master read
       fails applies, and the text now says that a full-line write is
       included and that the targets are answered with SLVERR.
     - ``top_mshr_error_full_write``, which passes in the simulator and in
       Verilator with the reference model of row T4
   * - M7
     - A read with an empty mask fails and a write makes the line dirty. Two
       rules applied, written back whole or offered poisoned.
     - low
     - The rules are now ordered. The line is written back whole with
       ``m_axi_wuser`` set, as the RTL does.
     - ``top_mshr_error_empty_mask``, a partial write merged before the R,
       and ``top_mshr_error_empty_mask_write``, partial and full-line writes
       acknowledged before the R or pushed around it, each line written back
       once with ``m_axi_wuser`` set whenever its write joined. Both pass in
       the simulator and in Verilator
   * - T1
     - A set-and-way clean under full-line write traffic passes a line's way
       a few cycles before the line's first write. Memory rightly keeps the
       line's data from before the start, but the testbench's completion check
       rejects it. The shadow held no entry for the line at the start, and by
       completion it had dropped the initial value after seven writes to the
       line.
     - low
     - The completion check also accepts, for a byte first written after the
       start, the data memory held at the start. The RTL is unchanged.
     - ``top_mnt_load_replay`` in both simulators and
       ``top_mnt_load_verilator``
   * - T2
     - Under four-port load, a request meets an uncorrectable tag error after
       the first report of its set and before the set's scrub. It answers
       SLVERR, but the error is neither logged nor counted, because the bank
       reported a tag error once per set until the scrub had passed.
     - medium
     - Only the scrub stays one per set. Every operation that meets an
       uncorrectable tag error reports it, as the interface requires.
     - ``top_err_load``, which counted 14 uncorrectable errors against the
       model's 17 before the fix
   * - T3
     - A full-line write of zeros misses and its line moves into the fill
       buffer in the cycle in which a partial write of the same line is
       admitted. The partial write merges in the last cycle of the entry's
       wait, and the class of a line that bypasses the compressor was taken
       from the zero flag of the cycle before, so the line was placed as a
       zero line and the write was lost.
     - high
     - The class takes the zero check of the merged line when a merge falls
       in the last wait cycle.
     - ``top_cmp_stress``, which failed with the timing of the fill way before
       the fix and passes after it
   * - T4
     - The memory read of a line fails, and a full-line write reaches the
       line during its six-cycle wait in the fill buffer. The line is filled
       dirty and poisoned, while the reference model, following the
       interface (Misses to one line), ends a miss that joins a failed read
       after its R handshake without a fill. Before the MSHR was freed at
       the move, a write in the one to three cycles between the memory
       response and the drop of the line did the same.
     - medium
     - The interface (Misses to one line) now takes the rule of the RTL. A
       write that joins an MSHR whose memory read has failed, before the MSHR
       has left, is merged as one that joined before the R handshake, so the
       line is filled dirty and poisoned. For a miss that passes the tag
       pipeline after the R handshake, joining or taking a new MSHR is free.
       The reference model follows it and requires the poison flag on a dirty
       fill whose read failed. It refuses a miss that takes a new MSHR before
       the R handshake of the line's memory read. The RTL is unchanged.
     - ``top_mshr_error_full_write`` in the simulator and in Verilator, and the
       failed-read cases of ``dv/model/test_ref_err.py``
   * - T5
     - A single-bit data injection is armed in a bank, a partial write hit is
       decided there 16 cycles later and a fill two cycles after it. The fill
       writes its macros as it issues, and the hit writes its merged line in
       s4, so the fill's write is the first to reach the macros and takes the
       flip, as the interface states. The reference model took only writes up
       to the first one decided 16 cycles after the arm as candidates, left
       the fill out, and failed on the data scrub that the fill's error
       later caused.
     - low
     - The model keeps writes decided up to four cycles after that first
       write as candidates. The RTL is unchanged.
     - ``top_err_load``, which failed this way after the change of the
       predictor's sampler charge altered its sequence
   * - T6
     - Several compressed dirty victims wait for the one decompressor of a
       write-back unit. When it frees, the pick registers chose among them by
       round robin, so a victim could lose its turn every time to compressed
       victims that arrived later, and a dirty line could wait without limit.
       The formal job ``wb_bound`` showed this on the unit before its pick
       registers, and the RTL with pick registers was read for it.
     - high
     - Compressed victims take the decompressor in the order in which their
       data arrived, through a queue of slot numbers, and the
       microarchitecture states the wait bound.
     - ``top_cmp_victim_order``, and ``a_dcmp_head``, ``a_dcmp_order`` and
       ``a_dcmp_wait`` of ``hl_wb_chk`` in every top-level test
   * - Q1
     - The response bound of a port (Latency and bandwidth) still requires one
       AxQOS, while the requirements ask for a stated bound. With the wait
       limit at the splitter a line of the lower AxQOS waits behind at most
       ``QOS_WAIT_LIMIT`` lines of the other direction, but no figure is
       stated for mixed AxQOS.
     - high
     - The interface (Latency and bandwidth) states ``T_RM`` and ``T_WM`` for
       any mix of AxQOS, in the same terms and ``QOS_WAIT_LIMIT``, worked out
       from the interface alone. Each place a line waits for can be taken by
       ``QOS_WAIT_LIMIT`` lines of the other direction, each followed by a
       full bank queue for up to ``L`` cycles. Quality of service now also
       states that a direction that can go while the other cannot is placed,
       as the microarchitecture does. ``L`` stays a condition, because the
       order among ports promoted at one bank and the waits for bank
       resources are not stated. The RTL is unchanged.
     - ``a_response_bound`` checks the mixed bound wherever the other
       conditions hold. ``top_qos_mix`` drives mixed AxQOS on all four ports
       with a QoS 0 port under QoS 8 to 15 streams to bank 0 and prints the
       worst time against the bound. Not proved formally.
   * - Q2
     - The text did not say when a direction can go (an assembled write line,
       a free reorder-buffer line, a place in the bank queue, a pop in the
       same cycle).
     - medium
     - The microarchitecture (Slave port) lists the conditions, with the bank
       queue's place taken at the start of the cycle.
     - ``hl_port_chk`` asserts that a count does not move while its direction
       cannot go
   * - Q3
     - "Goes first" could be read as blocking the other direction while the
       promoted one cannot go.
     - medium
     - Promotion decides only cycles in which both directions can go. A
       direction that cannot go keeps its count.
     - ``hl_port_chk`` asserts that a promoted direction that can go is
       placed, and the count rule above
   * - Q4
     - The alternation on equal AxQOS was not defined after an unequal phase
       or a promoted placement, or after reset.
     - low
     - The direction not placed last goes first, every placement counts, and
       writes go first after reset.
     - ``top_qos``, ``top_bursts``. No test checks the order right after a
       promoted placement.
   * - Q5
     - The invariant that at least one count is zero was not stated, and a
       limit of 0 was not excluded.
     - low
     - Both are stated, and ``QOS_WAIT_LIMIT`` must be at least 1.
     - ``hl_port_chk`` asserts the invariant and the ceiling in every
       top-level test. They are not proved formally.
   * - Q6
     - The count runs per line, so a long burst of the lower AxQOS can wait
       ``QOS_WAIT_LIMIT`` lines per line of the burst.
     - low
     - Stated in the microarchitecture with the lower direction's share of
       one place in ``QOS_WAIT_LIMIT`` + 1.
     - ``top_qos_split`` uses one-line writes only
   * - Q7
     - Reset values of the counts were not given.
     - medium
     - Reset clears both counts. The RTL resets them.
     - No test resets the block under traffic and checks the first wait.
   * - Q8
     - The rule is stated in internal terms, and the only port-visible result
       is the wait of a burst, for which no figure is given.
     - medium
     - The checker properties are named in the microarchitecture. The
       port-visible figure is the mixed-AxQOS bound of row Q1, stated in
       ``L``.
     - ``top_qos_split``, ``top_qos_mix``
   * - Q9
     - A promoted line enters its bank queue behind lines of the higher
       AxQOS and makes the port compete at that bank with the lower AxQOS.
     - low
     - Stated in the microarchitecture. The bank's own wait limit bounds the
       effect.
     - No test measures it
   * - P1
     - Two ports read resident lines of one set so that the bank admits a hit
       to that set in every cycle. A fill is never admitted in the cycle after
       an operation on its set, and its give-way count covers only cycles in
       which the counts hold it, so a fill of that set, and every fill behind
       it in the offer register, can wait as long as the stream lasts.
     - high
     - The fill's wait count (``fill_wait_reg``) counts every cycle in which
       it is offered and not admitted. From ``FILL_WAIT_LIMIT`` (8) cycles no
       port request and no maintenance operation that is not urgent is
       admitted until the fill is, so its set is free in the next cycle
       (microarchitecture, Wait limits).
     - ``top_set_stream_fill`` and ``top_set_stream_fill_write``, with one
       admission on the stream's set in every cycle for at least the old
       give-way window, and ``hl_bank_chk``
       (``a_fill_wait_limit``, ``a_fill_urgent_hold``) in every top-level test
   * - P2
     - The wait of a port request at its bank is bounded in admissions of
       other ports, not in cycles. Poison, scrub, sampled fills, maintenance,
       the fill-half mask, the sample-queue hold and the reservation counts
       all take cycles first, so no figure for ``L`` follows.
     - high
     - Every source has a wait limit, and a source at its limit holds the
       sources that could keep it out (microarchitecture, Wait limits). The
       interface states ``L = 4W_P + M + 387``, which is 165,307 + 21M + 1,916V
       cycles at the default parameters, where ``M`` and ``V`` are the memory
       terms. The bound is derived from the rules and is not proved (row P12).
     - ``hl_bank_chk`` (``a_internal_wait_limit``, ``a_fill_wait_limit``,
       ``a_maint_wait_limit``, ``a_port_wait_limit``) in every top-level
       test, with the cycles of the memory terms left out of the counts
   * - P3
     - The limit of three admissions of other ports holds only while the
       promoted port can be admitted in consecutive cycles. Grants made while
       it is held move the one round-robin pointer, and other ports can be
       promoted again in the meantime, so a port held between its admissible
       cycles can be passed again.
     - medium
     - While any port is promoted, only promoted ports are granted, and only
       in a cycle in which every promoted port is a candidate. Every grant
       then passes over a set that contains the waiting port, so the round
       robin lets each other port pass it at most once, held cycles included.
     - ``top_qos_promoted_held``, ``hl_bank_chk`` (``a_promoted_only``,
       ``a_promoted_pass_limit``, ``a_promoted_wait``) in every top-level
       test, and ``top_qos_promoted``: a QoS 0 miss under three QoS 15 miss
       streams at 2 MSHRs took 5,092 cycles with promoted ports ranked by
       AxQOS and 332 with the tie, against a test limit of 1,116
   * - P4
     - The wait count was not defined: which cycles count, when promotion
       takes effect, and its reset.
     - medium
     - The microarchitecture (Admission) defines ``wait_reg``: every cycle
       with a request not granted counts, held cycles included, a grant or no
       request clears it, and the port is promoted while it equals
       ``QOS_WAIT_LIMIT``.
     - ``hl_bank_chk`` (``a_promoted_tie``, ``a_qos_order``)
   * - P5
     - In a bank whose MSHRs are full every port with a backlog passes the
       limit, so the bank serves such ports round robin and AxQOS loses its
       effect exactly under load. Before the change promoted ports kept their
       AxQOS order, which starved the lower one.
     - medium
     - Kept. A larger ``QOS_WAIT_LIMIT`` keeps the AxQOS order for longer.
       Per-AxQOS limits were not done. Listed as a known issue.
     - No test measures the latency per AxQOS at saturation
   * - P6
     - The fill way text placed its mask after "the AxQOS maximum" and did
       not say whether the pointer moves on a masked pick.
     - low
     - Reworded: the mask comes after the priority maximum, and the pointer
       moves only on a grant.
     - None
   * - P7
     - "Promoted" names the splitter's placement, the bank's state and a
       replacement action, and one parameter sets a count of lost turns at
       the splitter and a count of cycles at a bank.
     - low
     - Not changed. One parameter keeps the two limits of a port together.
     - None
   * - P8
     - The rule was stated in the interface and again, with its history, in
       the microarchitecture.
     - low
     - The microarchitecture keeps the implementation only.
     - None
   * - P9
     - A waiting maintenance operation counted only the cycles in which it
       had room. Port requests to its half of the sets could keep the tag
       write queue hold or the data-operation count up, and so keep it out
       for as long as they lasted.
     - high
     - The count now covers every cycle in which the operation meets no line
       of its scope, with or without room, and an urgent operation holds the
       port requests as well as the fills.
     - ``bank_mnt_unit`` models the count, and ``hl_bank_chk``
       (``a_maint_wait_limit``, ``a_maint_urgent_hold``) in every top-level
       test. No top-level test keeps the room away from an operation
   * - P10
     - An urgent maintenance operation stops fills, and a fill at its limit
       stops maintenance, so the two could hold each other.
     - high
     - The urgent maintenance operation goes first, and a fill at its limit is
       urgent only while no maintenance operation is (row A3).
     - ``bank_mnt_unit`` models an urgent fill beside the operation.
       ``hl_bank_chk`` (``a_fill_urgent_hold``, ``a_maint_urgent_hold``)
   * - P11
     - Poison and scrub operations after errors, maintenance operations taken
       during a wait and the drain of a way power-down lengthen every other
       source's wait and are left out of the bound.
     - medium
     - Not changed. The microarchitecture lists them with their own bounds.
     - None
   * - P12
     - The drain time ``G`` (64 cycles) and the terms of ``W_P`` are derived
       by reading. No proof covers them, and no test comes near the port
       bound. The checker leaves out every cycle without victim-buffer
       credit, MSHR or read target instead of bounding those waits by ``M``
       and ``V``.
     - medium
     - Not resolved.
     - ``hl_bank_chk`` (``a_*_wait_limit``)
   * - P13
     - A promoted port that is held stops every grant of its bank, so a port
       whose next request waits for a fill holds the hits of the other ports
       until that fill is admitted.
     - medium
     - Kept, because any grant made while the port is held can pass it.
     - ``top_miss_bw``, ``top_qos``, ``top_qos_mix``, ``top_qos_split``
   * - P14
     - The checker's port bound is the full-size figure, also in the runs at
       the smaller sizes, where the bound is lower.
     - low
     - Not changed.
     - None
   * - P15
     - An urgent maintenance operation that lacks only victim-buffer credit
       still holds every port request of its bank, although port requests
       take no such credit, so hits wait for the master write channel.
     - low
     - Not changed. Holding ports only while the operation lacks a place that
       they also take would keep the bound but was not done.
     - A probe outside the project counted 79 to 103 urgent cycles per bank
       in ``top_mnt_range``
   * - A1
     - Served read targets and new port requests compete for the free places
       of the response queue, and the text did not say which goes first. With
       targets first, 64 targets take every freed place for up to 312 cycles,
       far above the 64 of the drain table, and they keep their fill-buffer
       entries from being offered while a promoted port held by the fill
       buffer stops every grant. The MSHR term did not count the wait for a
       free fill-buffer entry either.
     - high
     - Targets go first (``sv_take``), as the RTL does, and the
       microarchitecture now says so. Their share of the response queue is
       counted apart from ``G`` (``4(NUM_TARGETS + 3) + 52``), and an MSHR
       wait is ``M + W_F + 327``.
     - ``hl_bank_chk`` (``a_port_wait_limit``), whose count leaves out cycles
       without an MSHR or read target. No test serves 64 targets of one bank
   * - A2
     - The text said an urgent fill is no longer held by the rule on its set,
       which reads as an urgent fill admitted in the cycle after a hit on its
       set. Its costs, aging and victim list would then miss that hit, and a
       write hit could be lost.
     - high
     - The RTL never waived the rule. The text now says that an urgent fill
       still obeys it and is held by it for at most one cycle after an urgent
       maintenance operation or a poison or scrub operation.
     - ``hl_bank_chk`` (``a_fill_after_set``, added) in every top-level test,
       and ``top_set_stream_fill``
   * - A3
     - An urgent fill held maintenance and stopped its count, which broke the
       interface's rule of one maintenance operation in every eight cycles
       while one waits and is admissible. A fill held by its half's write
       queue or by the sample queue could keep an admissible operation out
       for 20 cycles or more.
     - medium
     - The maintenance count goes on while a fill is urgent, so the operation
       becomes urgent on time and goes first. The fill bound now counts every
       pass of the operation that waits at the offer, which gives ``W_F`` =
       372 + 5V cycles.
     - ``bank_mnt_unit`` (at most eight admissible cycles with urgent fills
       in the random phase), the reference model's admission share in
       ``top_mnt_load``
   * - A4
     - A range clean-and-invalidate can take four passes and keeps its holds
       until the last, and the port bound counted one admission.
     - medium
     - ``W_M`` counts four passes, and the drains count them as admissions
       (``(N + 8)G``).
     - None. No test holds a promoted port on a four-pass clean
   * - A5
     - The miss term of ``L`` left out the wait for a free fill-buffer entry,
       which can last for the fills of every MSHR ahead, and the old data of
       an extraction, which comes from the data arrays.
     - medium
     - The miss term is ``M + 695 + NUM_MSHRS(W_F + 6)``, and ``M`` covers
       the old data of an extraction.
     - None
   * - A6
     - The fill-buffer hold of a port's line outside its fill was given as
       seven cycles, but the line waits for the compressor, one line every
       two cycles with six cycles of latency, and for its tag write after
       admission.
     - low
     - The term is ``11 + 2(FILL_ENTRIES - 1) + 6`` cycles for each of the
       four ports.
     - None
   * - A7
     - ``V`` counted four victim-buffer entries, but whole-line write-backs
       from the fill buffer take entries without an admission, so an urgent
       fill can wait for up to 44 write-backs.
     - low
     - ``V`` is now the time to write back ``NUM_MSHRS + FILL_ENTRIES + 4``
       lines of the bank.
     - None
   * - A8
     - The power-down drain was said to hold both halves for 52 cycles (it
       holds one half for at most seven), and each poison or scrub operation
       to take one cycle (tag writers of a full half take two).
     - low
     - Corrected in the microarchitecture. Both waits stay outside the bound.
     - None
   * - A9
     - The rule that an urgent source holds everything apart from the sources
       ranked above it let a maintenance operation that is not urgent pass an
       urgent fill.
     - low
     - Reworded to poison and scrub operations and an urgent source ranked
       above it, which is what the RTL does.
     - ``hl_bank_chk`` (``a_fill_urgent_hold``)
   * - W1
     - The head of the decompressor order may leave only when no older entry
       holds a write-back of its line. While it waits for that write's B, no
       other compressed victim of either bank of the pair is chosen, so they
       wait a memory write round trip behind it, and the victim buffer can
       fill and hold fills and misses of the pair.
     - high
     - Not changed. The wait ends at that B, so it is bounded by the memory's
       write latency, which the stated bound leaves out. Listed as a known
       issue. Entering the order when a victim becomes eligible was not done.
     - ``hl_wb_chk`` does not time the wait while a head waits for a B. No
       test makes two write-backs of one compressed line in flight
   * - W2
     - The stated bound needs the decompressed line to take the output stage
       ahead of new uncompressed issues, which the text does not state.
     - medium
     - By reading, the issue selects only while no decompressed line is
       pending, so the decompressed line leaves in the first cycle the port
       takes it. Not stated in the microarchitecture.
     - ``wb_bound`` proves ``a_dcmp_pass`` (at most 10 busy cycles per line
       while the port takes every AW and W) to depth 24
   * - W3
     - The steps of the bound are not all derived: the decompressor's
       latency in the write-back unit, the 5-cycle path from ready to issue
       and the start of a B wait. Counting ready from s + 11 instead of s + 10
       gives 16 cycles a line and 512 at the full size instead of 481.
     - medium
     - Not resolved. The checker's limit of ``30 * VB_ENTRIES - 11`` cycles
       from the storing of the data to the issue held in every run.
     - ``top_cmp_victim_order``: 24 compressed dirty victims from six fills,
       longest wait 239 of 469 cycles (238 in Verilator)
   * - W4
     - One decompressor used for one line at a time gives one compressed
       write-back every 11 to 15 cycles per bank pair, far below the master
       port's rate, and sweeps and range cleans drain at that rate.
     - medium
     - Not changed in this release, already listed (Victims leave the
       write-back unit one compressed line at a time). The rate is not
       measured.
     - None
   * - W5
     - Whether a poisoned compressed victim enters the order, and whether a
       slot can stay in the queue after its entry is freed, was not stated.
       A stale head would block every compressed victim.
     - medium
     - By reading, every victim whose data arrives with class 32 or 16 enters
       the order, poisoned or not, and a slot leaves it only at its issue.
       Not stated in the microarchitecture.
     - ``hl_wb_chk`` (``a_dcmp_head``: a compressed issue is the head) in
       every top-level test
   * - W6
     - Freedom from deadlock rests on the allocation order and the arrival
       order of one line's victims agreeing, which is not stated.
     - low
     - Not stated. A line maps to one bank, whose victim data returns in
       allocation order.
     - None
   * - W7
     - "The head takes the pick when it may leave" reads against "a pick that
       is not issued is kept" when the pick holds an uncompressed entry, and
       the bank-0 rule for two arrivals in one cycle can be misread.
     - low
     - Not changed.
     - None
   * - W8
     - The end-to-end bound depends on the memory and on other lines' B
       waits, so it cannot be checked as one property.
     - low
     - Checked as local properties: the head rule, the arrival order and a
       wait limit while no head waits for a B. The end-to-end bound is not
       proved (a bounded run would need more than 121 steps).
     - ``hl_wb_chk`` (``a_dcmp_head``, ``a_dcmp_order``, ``a_dcmp_wait``)
   * - B1
     - The mixed-AxQOS bound ``T_RM``, ``T_WM`` is stated in ``L``, the time a
       bank takes to answer a line request, and no bound is stated for ``L``,
       so the bound the requirements ask for once the master ports drain is
       not given as a number, and ``L`` starts at a point the ports cannot
       see.
     - high
     - Not resolved. Listed as a known issue (Response bound as specified)
       and in row Q1.
     - ``hl_port_order_chk`` (``a_response_bound``) with ``L`` measured per
       run
   * - B2
     - Ports promoted at a bank were ranked by AxQOS among themselves, so a
       promoted port of low AxQOS could lose every admission of a bank whose
       MSHRs are full to ports of higher AxQOS promoted again in between.
     - high
     - Promoted ports now tie and share the round robin (rows P1 to P8).
     - ``top_qos_promoted``
   * - B3
     - Several terms of the bounds rest on facts the interface does not
       state: the number of bursts accepted ahead of a burst (the factor 4),
       the bank queue depth, the reorder-buffer and write-line rules and the
       constants ``5W``, ``5L`` and 9.
     - high
     - Not resolved. The steps are written out in the verification document
       next to the one-AxQOS table, and the acceptance depth is taken from the
       port RTL.
     - None
   * - B4
     - ``T_RM - T_R`` is ``4Q(K(L + 1) - 1)`` while ``T_WM - T_W`` is
       ``K(L + 1)(4Q + 5W)``, so the two bounds count a lost turn differently,
       and at ``K`` = 1 the mixed bounds do not reduce to the one-AxQOS ones.
     - medium
     - Not changed. Both remain upper bounds and are not tightened.
     - None
   * - B5
     - ``Q``, the smaller of ``P`` and 64, does not bound the line requests of
       a burst that crosses a 4 KiB boundary, which the block accepts.
     - medium
     - Not resolved.
     - None
   * - B6
     - The waits inside ``L`` have no stated rule: the share of port
       requests against maintenance and internal operations, poison and scrub
       operations after further tag errors, urgent fills and the priority
       between response-queue reservations and fill-buffer targets.
     - medium
     - Not resolved (row B1).
     - None
   * - B7
     - The interface's condition for a lost turn at the splitter ("could have
       been placed in its bank queue") leaves out the free reorder-buffer line
       or assembled write line the microarchitecture also requires, and
       "waits behind at most ``QOS_WAIT_LIMIT`` lines" is not literally true
       while the line cannot go.
     - medium
     - Not changed.
     - ``hl_port_chk`` checks the microarchitecture's rule
   * - B8
     - "Answered", and so the end of ``L``, is not defined (bank response
       queue, the response crossbar or the R beat).
     - medium
     - Not resolved.
     - None
   * - B9
     - ``L``, ``R``, ``W``, ``P`` and ``Q`` also name other things in the
       interface and the microarchitecture.
     - low
     - Not changed.
     - None
   * - B10
     - The range of ``QOS_WAIT_LIMIT`` is stated in a paragraph, not in the
       parameter table, and has no upper limit.
     - low
     - Not changed.
     - None
   * - B11
     - No figure of the bounds is given at the proof size, and at the default
       sizes they are far beyond a proof's depth.
     - low
     - Not resolved. ``port_bound`` checks the steps of the one-AxQOS bound
       to depth 19.
     - ``port_bound``
   * - B12
     - When a write line is complete and when W is ready are not stated,
       though ``4P`` and ``5W`` depend on them.
     - low
     - Not resolved.
     - None
   * - PF1
     - A prefetch's data arrives and its line moves to the fill buffer still
       marked as a prefetch. A partial write admitted just before the move
       merges into the fill-buffer entry and is acknowledged. The set has no
       place of zero cost, so the fill is dropped and the write is lost. A
       read served from the entry, or a failed memory read, meets the same
       contradiction.
     - high
     - The first demand that reaches the line at the MSHR stage (a join, a
       merge or a service from the move stage or the fill-buffer entry)
       clears the prefetch mark, so the line is filled, placed and
       error-handled by the ordinary rules and logged with ``conv=1``. The
       mark is final when the entry is offered, and only a fill that still
       carries it may be dropped.
     - ``top_pf_convert``. Partial and full writes and reads reach the line
       in each cycle around its R handshake and move, with no zero-cost place
       in the set, and again with a failed memory read, checked against
       shadow memory and the model
   * - PF2
     - A full-line write misses and its line moves to the fill buffer at
       once. A prefetch of that line admitted two cycles later finds no MSHR
       at its lookup, reads stale memory, and its fill lands as a second copy
       of the line or over the write's slot.
     - high
     - A prefetch ends without an MSHR when an MSHR, the move stage or a
       fill-buffer entry holds its line at its MSHR stage. A line is in flight
       from the MSHR stage of its miss to the tag write of its fill.
     - ``top_pf_inflight``. Prefetches are admitted in each cycle around a
       demand miss's move into the fill buffer, under the resident-once
       assertion of the tag checker and with shadow data
   * - PF3
     - During a pointer chase a signature's counter falls below both
       thresholds. Held-back candidates read no memory and so never train,
       and the signature, with every signature that shares its counter, stays
       off until reset. Thresholds written above the reset value leave every
       counter below them.
     - medium
     - Held-back candidates enter the filter as shadow entries, and a demand
       that reaches one trains its counter up. Setting ``PF_CTRL.EN`` loads
       every counter with ``ISSUE_TH``.
     - ``top_pf_shadow``. A pointer chase is followed by a superblock walk
       under one signature, where prefetching must resume, and thresholds are
       changed before the enable
   * - PF4
     - A walk over 256 B records touches line 0 of every superblock, then
       line 1 of each, and so on. The 32-entry filter pushes each prefetch
       out unused long before its line is read, so the throttle turns the
       prefetcher off on the workload it is meant for.
     - medium
     - Placed prefetches are judged at the line by a prefetched bit beside
       each RRPV, counted as used at the first demand hit and as unused when
       the line leaves the tags. These events train the bank's accuracy
       counter. The filter judges only prefetches in flight and shadow
       entries, and a prefetch entry is never replaced.
     - ``top_pf_record_walk``. The record walk runs with the used and unused
       counts of ``PF_CNT`` checked against the model
   * - PF5
     - The trigger counts the free slot that the demand line itself will
       take, so the room threshold fetches lines that find no place and are
       dropped, or that take that slot from the demand fill, which then
       evicts a line with a keep value above zero.
     - medium
     - The trigger carries a room count, the free slots of the superblock's
       compressed ways in the mask less one for the demand line. Under the
       issue threshold at most that many candidates are queued. A prefetch
       fill of class c leaves the free slots of class c in the ways of its
       superblock alone while they number no more than the demand lines of
       the superblock in flight (row PF8).
     - ``top_pf_room``. A 2x superblock lies in two 32 B ways of one line
       each. A miss at the room threshold queues one prefetch, which is placed
       while the demand fill still finds a free slot. With one free slot none
       is queued
   * - PF6
     - A placed prefetch that is used gives its signature no credit, because
       its filter entry leaves at the placed fill. Signatures only fall. On a
       record walk under one signature one fill without a zero-cost place
       takes the counter below the issue threshold, every later candidate
       becomes a shadow entry that the filter replaces before the walk
       returns to it, and each replacement trains the counter down to 0,
       although every placed prefetch was used.
     - medium
     - The first demand hit on a placed prefetched line trains the counter of
       the demand's signature up by one. A shadow entry that is replaced
       trains nothing, so the churn of the filter cannot take a signature
       down.
     - ``top_pf_record_walk``, in two passes with one set in eight filled
       with lines at RRPV 6 or less, where the ``pfc`` records and
       ``PF_CNT`` issued show that prefetching continues in the second pass
   * - PF7
     - Lines of the superblock already requested, in flight or still in
       cycles 1 to 4, were candidates, and an F1 compare did not see the
       entry inserted in its own cycle. A walk in 256 B bursts recorded four
       shadow entries per superblock that no demand could match, and at the
       issue threshold it queued prefetches that were all dropped at the MSHR
       stage.
     - medium
     - In cycle 5 of the trigger the superblock is compared with the MSHRs,
       the move stage, the fill buffer and the operation-way operations in
       cycles 1 to 4, and the lines found are not candidates. F1 also
       compares with the entry inserted in its cycle.
     - ``top_pf_shadow``. Issued as four reads 8 cycles apart from a counter
       of 0, the walk's counter must reach the room threshold within two
       superblocks, after which prefetches are issued. Issued as 256 B bursts,
       the walk must make no candidate
   * - PF8
     - The free slots kept for demand lines were summed over every class.
       With S in a 32 B way with one free slot and a 16 B way with three, a
       32 B prefetch took the only 32 B slot, and the 32 B demand fill then
       evicted a line with a keep value above zero and aged the set.
     - medium
     - The free slots of class c are kept when those of class c in the ways
       of S in the mask number no more than the demand lines of S in flight,
       c being the class of the prefetched line. The fill record logs that
       count as ``free``.
     - ``top_pf_room``, with S in one 32 B way and one 16 B way and the
       prefetched line returning before the demand line, where placement,
       victims and RRPVs are checked against the model
   * - PF9
     - The drop count of a disable was left on a registered output of
       ``hl_pf`` whose clock then stopped, so ``PF_CNT[b][5]`` grew in every
       cycle until the next enable.
     - medium
     - The drop count and the log outputs of ``hl_pf`` are formed for the
       cycle of the drops and registered by ``hl_bank`` on the free clock.
       ``hl_pf_chk`` asserts that they are zero while the gate is closed.
     - ``top_pf_disable``. The enable is cleared with a full queue and
       prefetches in flight, and ``PF_CNT[b][5]`` must rise by exactly the
       logged ``pfflush`` count and then hold
   * - PF10
     - At the proof size of 2 MSHRs the reset ``PF_LIMIT`` admits no
       prefetch and ``EN`` is clear, so the proofs of resident-once and of
       one MSHR per line, the properties that PF2 broke, would never reach a
       prefetch.
     - medium
     - The wrappers of the ``tag`` and ``mshr`` jobs must drive the prefetch
       kind, the mark and prefetch fills from free inputs, with covers of a
       placed prefetch fill and of a cleared mark. The reset ``PF_LIMIT`` is
       kept, and simulations at 8 MSHRs or fewer must write it.
     - ``make formal`` (jobs ``tag``, ``tag_cover``, ``mshr``,
       ``mshr_cover``) with the new covers reached
   * - PF11
     - A fill-buffer entry released without a fill was not logged, so the
       model could not know whether a prefetch fill counted a failed demand
       line of its superblock in ``D``, nor whether a prefetch found a line
       whose miss had an empty mask still in flight.
     - medium
     - Every release without a fill writes an ``fbrel`` record in the last
       cycle of the entry, which makes ``D`` and the lookup exact in the
       model.
     - ``top_pf_room`` with SLVERR on the demand read, swept over the memory
       latency of the prefetch so that its fill falls on each side of the
       release
   * - PF12
     - The model took the filter's ``held`` masks, the candidate actions and
       the counter values from the hardware log, which are expected values
       taken from the design, and it assumed that ``PF_CTRL`` changes only
       while the bank is idle.
     - medium
     - The model keeps its own copy of each bank's prefetcher and predicts
       every prefetcher record. It takes only the admission cycles from the
       log, as for every operation. A ``pfreg`` record logs each value of
       ``PF_CTRL`` and ``PF_LIMIT`` as it reaches a bank.
     - The model on every ``top_pf_*`` test, and ``top_pf_random``, which
       writes ``PF_CTRL`` under traffic and clears and sets ``EN``
   * - PF13
     - Lines removed by a range invalidate or a power-down sweep counted as
       unused and drove the accuracy counter to 0, whatever the accuracy of
       the prefetches, and it could rise again only through issued
       prefetches.
     - low
     - Such lines are still counted in ``PF_CNT`` unused, but only the
       unused events of evicting fills train the accuracy counter.
     - ``top_pf_power``. Ways are powered down during a superblock walk,
       and the model checks from the ``acc`` fields that the sweep's
       removals leave the accuracy counter untrained
   * - PF14
     - The filter's choice of an entry allowed the entry that F2 invalidates
       in the same cycle, which the next rule forbade, and the invalidation
       and the insertion could write one entry at one edge.
     - low
     - A candidate takes only an entry that is invalid at the start of the
       cycle and was not matched in F1 in the cycle before.
     - ``top_pf_random`` against the model's copy of the filter, with a
       cover of an insertion in the cycle of an F2 invalidation in
       ``hl_pf_chk``
   * - PF15
     - Six ties were open: a trigger in the cycle in which ``EN`` rises, a
       write of 1 to a set ``EN``, a mark cleared in the cycle of a failed
       line's release, F2 invalidations seen by an evaluation, placed lines
       lost with a faulty way, and a queued prefetch reaching the head after
       a maintenance operation has passed.
     - low
     - The trigger is kept, only a change from 0 to 1 reloads, the release
       takes the mark cleared in its cycle into account and makes a demand
       line, an entry invalidated in the same cycle is not held, a lost line
       is a fourth ending of a placed line, and the interface states the
       head rule of the microarchitecture.
     - ``top_pf_ties``, one directed case for each, checked against the
       model, with a tag error injected into a way that holds a prefetched
       line and a range clean that waits for a prefetch in flight while more
       prefetches of its superblock are queued
   * - PF16
     - The block with ``EN`` never set differs from release 1.0 at the APB
       port, where the new offsets no longer answer ``PSLVERR``.
     - low
     - The claim is limited to the slave and master ports and the registers
       of release 1.0. ``VERSION`` is not changed, because a read of
       ``PF_CTRL`` already tells software whether the prefetcher exists.
     - ``top_regs``, reading every new offset after reset
   * - PF17
     - Eight prefetches could take every fill-buffer entry, so a demand line
       could not move and its response came later, against the interface's
       claim that prefetches delay line requests only through MSHRs.
     - low
     - Condition 4 of admission counts the marked MSHRs against the free
       fill-buffer entries, and the interface states that a line request can
       wait behind prefetches in MSHRs, the fill buffer, the compressor and
       fill admission, with no bound.
     - ``top_pf_fill_room``, with prefetches holding their half of the fill
       buffer and a demand miss behind them, whose latency is reported
       against the same run with ``EN`` clear
