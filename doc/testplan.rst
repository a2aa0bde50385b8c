=========
Test plan
=========

Every test is a make target ``test-NAME`` and runs in ``make test``. Unit tests
check one unit against a model written for the test. Top-level tests drive
``hl_top`` through the AXI4 and APB bus-functional models, check every read
against the shadow memory and every B response, and replay the operation log
through the reference model. Bound checkers run in every simulation.

Unit tests
==========

.. list-table::
   :header-rows: 1

   * - Test
     - Covers
   * - ``leaf_secded``, ``leaf_fifo``, ``leaf_ram``, ``leaf_arb``
     - SECDED at several widths with every single-bit and sampled double-bit
       errors, FIFO depths against a queue model, both RAM wrappers on flops
       and on macros with sleeps that lose every word (read as X, unchecked in
       Verilator) and the wake-up time left without access under
       ``hl_ram_chk``, the round-robin arbiter
   * - ``port_unit``
     - every burst type and size, narrow and unaligned transfers, same-ID
       order across banks, R and B backpressure, SLVERR lines, reset in traffic
   * - ``bank_mnt_unit``
     - maintenance admission (``hl_bank_mnt``) at 16, 1,024 and 2 sets against
       a cycle-exact model of its rules in the testbench. Random port requests,
       fills, internal operations and lines held by MSHRs check the request,
       the priority above fills after seven cycles clear of the lines of its
       scope, the holds of the port queue heads, repeated passes of range
       cleans with ``mnt_passed`` and ``mnt_error``, and that no admitted
       operation meets
       a line of its superblock or set in cycles 1 to 5 or in an MSHR. A phase
       under full port load with a fill offered in every cycle reports the
       most admissible cycles before an admission, which must not exceed eight
   * - ``tag_unit``
     - hit detection in every way, forwarding between operations on one set,
       same-set fills every two cycles, placement choices, ties, aging,
       allocation masks, tag error injection, admission in every cycle, the
       tag write queues with their forwarding and hold against a model of
       their counts, maintenance passes by range and by set and way with
       repeats, tag errors and clears, off and sleeping ways
   * - ``data_unit``
     - reads after writes, partial writes at every byte, injected single and
       double errors on reads, partial writes, victims and scrubs, latency,
       the error record returned with every event or clean check, two reads
       of one way with only one failing
   * - ``miss_unit``
     - MSHR merging and secondary misses, fill buffer, write-back hazards,
       memory errors, reset in traffic, master port rate
   * - ``csr_unit``
     - every register, PSLVERR, W1C and RC fields, error log and overflow,
       injection, interrupt. Against behavioural banks: the operation sequence
       of range commands across all banks and at the top of the address space,
       with a slow bank and with random ready, empty commands, set and way
       scope, ``REJECTED``, completion only after the tracked write-backs,
       ``MNT_STATUS.ERROR``, power-down and power-up with the effective masks
       through ``hl_pwr_ways`` wired as in ``hl_top``, reset in a command and
       in a power change
   * - ``pwr_unit``
     - set dueling of all four banks at 1,024, 64 and 2 sets against a model
       of the rules in the testbench: directed epochs on both sides of the
       margin of rules 1 and 2, at the tie of rule 3 and one macro short of it,
       without read hits in one group, at the largest counts, and with a mode
       change and a reset while a decision is in flight, then random traffic on
       leaders and followers with mode changes and resets in mid-epoch. The
       way power sequencer powers two ways down and one up against a
       generator model, and the clear sweep must start exactly
       ``HL_RAM_WAKE_CYCLES`` cycles after the sleep pins fall
   * - ``pf_unit``
     - the prefetcher unit (``hl_pf``) alone against a cycle model of its
       specification in the testbench, which compares every output and log
       record in every cycle: candidate order and degree, the issue and room
       thresholds with the room count, shadow entries and their training, the
       filter's skip, replacement and same-cycle compares, the accuracy bands,
       queue overflow, the counter load at the enable's rise and the flush at
       its fall, reset while enabled, the clock-gate enable, and a random run
       of 400,000 cycles with two resets, under ``hl_pf_chk``. After the random
       run, one used, late, unused, demand, fill or release event at a time is
       registered in the last cycle before a disable and must give a
       ``pfflush`` record with nothing dropped, and a used event one cycle
       earlier, which is in F2 at the disable, must give none. In the first
       cycle with the enable clear the model does not compare the ``pfc``
       records or the ``pft`` record of a trigger lost in the cycle before
   * - ``refmodel_unit``
     - the reference model on hand-made operation logs in ``dv/tests/cases``

Each unit test also has a ``_verilator`` target that builds the same testbench
in Verilator with assertions on.

Top-level tests
===============

.. list-table::
   :header-rows: 1

   * - Test
     - Covers
   * - ``top_regs``
     - reset values and access types of every register, PSLVERR on unmapped
       addresses
   * - ``top_reset``, ``top_first_access``
     - every valid and ready output and ``irq`` low from the first cycle of a
       reset entered in an APB access phase, with a memory read held and
       ``irq`` high, the write of that access not performed,
       ``STATUS.INIT_DONE`` timing, APB from the first cycle, an access in the
       first cycle after reset and after the ports open
   * - ``top_reset_traffic``, ``top_reset_miss``
     - reset asserted in mid-traffic and under miss traffic
   * - ``top_bursts``, ``top_order``
     - every burst type and size through every port, same-ID order of R and B
       across banks and with interleaved IDs
   * - ``top_partial``, ``top_evict``, ``top_miss``, ``top_full``
     - partial writes at every byte alignment, evictions, secondary misses and
       merged writes, full and partial write misses, MSHR, fill-buffer and
       victim-buffer full
   * - ``top_backpressure``, ``top_mem_error``
     - backpressure on every master channel, master R and B errors
   * - ``top_part_mask``, ``top_noalloc_hazard``
     - a port with an empty partition mask, and reads and writes racing the
       write-back of its unplaced line
   * - ``top_ecc``, ``top_ecc_partial``
     - tag and data errors, single and double, with log entries, interrupts
       and responses
   * - ``top_victim_poison``, ``top_poison_race``, ``top_poison_fill``,
       ``top_poison_partial``
     - an uncorrectable error first found by a victim read, a late poison
       operation racing a newer write or fill, a poison operation with fills to
       the set queued, partial writes to poisoned lines
   * - ``top_tag_scrub``
     - a corrected tag error is scrubbed once, so a later read of the set adds
       no second corrected error
   * - ``top_poison_macro``, ``top_poison_macro_aged``, ``top_poison_stream``
     - a line whose failing macro is rewritten by a partial write must still
       read SLVERR, after few and after many earlier operations, and streams of
       reads with uncorrectable errors
   * - ``top_poison_younger``
     - two reads of one line in flight around a write that plants a double-bit
       error in one macro, swept over their spacing so that in most cases only
       the younger read fails. A failing read must leave the line poisoned, so
       after the macro is rewritten whole and after a partial write to another
       macro the line still reads SLVERR, and a full-line write clears it
   * - ``top_poison_older``
     - the same with the error planted first and the write rewriting the
       failing macro between the reads, so that only the older read fails. The
       partial write does not cancel the poison, so once a read has failed the
       line must read SLVERR after a further partial write, also when the
       younger read was OKAY, and OKAY after a full-line write
   * - ``top_poison_partial_race``
     - a read of a 64 B line with a double-bit error in macro 0 and a partial
       write of the line from another port 0 to 7 cycles later, writing byte
       63, no byte or macro 0 whole. A failed read must leave the line reading
       SLVERR after macro 0 is rewritten whole
   * - ``top_poison_partial_race_2x``, ``top_poison_partial_race_4x``
     - the same race on line 0 of a 2x or 4x way with the memory mix, where the
       partial write extracts the line. The read must answer SLVERR, and every
       data line of the way must read SLVERR, also after a further partial
       write, until a full-line write. A fourth form extracts line 1 instead,
       0 to 14 cycles after the read. Line 1 may then read OKAY when its
       extraction comes before the poison, and the test reports how often it
       did
   * - ``top_hit_under_miss``
     - read hits of one bank from three ports while 28 of its 32 MSHRs wait on
       a memory latency of 6000 cycles. The hit rate is taken from ``CNT[0][0]``
       over 2000 cycles and fails below 1.0 per cycle. The rate without misses
       is reported too
   * - ``top_polling``, ``top_bank_rbp``, ``top_qos``
     - a write completing under polling reads, four banks hitting for one port
       with R backpressure, AxQOS order and the wait limit
   * - ``top_qos_split``, ``top_qos_promoted``, ``top_qos_mix``
     - QoS 0 writes under a QoS 15 single-beat read stream on one port, a
       QoS 0 miss under three QoS 15 miss streams at 2 MSHRs (promoted ports
       share the round robin), and mixed AxQOS on all four ports against the
       response bound ``T_RM``, ``T_WM``
   * - ``top_qos_promoted_held``
     - a QoS 0 port under three QoS 15 miss streams at 2 MSHRs, each of whose
       reads is to the line of the youngest miss of another port that is not
       yet filled. The line enters the fill buffer when its MSHR frees, so the
       promoted port is held in the cycles in which the freed MSHR is granted.
       From the operation log the test takes each read's wait at the head of
       its bank queue, which must not exceed ``W_P``, and the grants to other
       ports after the port is promoted, of which there must be at most three
   * - ``top_set_stream_fill``
     - single-beat 32 B read hits of all four ports to three resident lines of
       one set at 32 MSHRs with R always ready, so that the bank admits an
       operation on that set in every cycle, while a read of port 0 misses in
       the set. The test counts those admissions in the operation log and
       fails unless they fill more than seven consecutive cycles while the miss
       waits for its fill. The fill must be admitted within
       ``M + 15 + 52 + 4NUM_TARGETS + W_F`` cycles of the miss, and the miss and a second read of its line, which
       is held while the line is in the fill buffer, must be answered within
       ``T_R``. Fewer MSHRs cannot make the case, because every hit of one set
       in cycles 1 to 4 counts against the MSHRs
   * - ``top_set_stream_fill_write``
     - the same with port 3 writing the lines that it reads in
       ``top_set_stream_fill``, and with all four ways of the set resident, so
       that the fill evicts a line the stream has just written. Every written
       line is read back at the end and checked against the shadow memory
   * - ``top_cmp_victim_order``
     - 24 compressed dirty victims of six fills in one write-back unit, which
       must take the decompressor in the order of their data within the
       checker's limit
   * - ``top_random_1`` to ``top_random_4``, ``top_stress_1``, ``top_stress_2``
     - mixed traffic on all ports at fixed seeds, and at 2 sets, 4 ways and
       2 MSHRs. ``SIG_SRC`` is random, and at 2 sets set 0 is sampled, so
       most requests of the stress runs train the predictor
   * - ``top_hit_latency``, ``top_hit_bw``
     - the unloaded read-hit latency limit of 14 cycles and the 90% R-beat
       limit, both failing when missed
   * - ``top_miss_bw``, ``top_miss_bw_32``, ``top_fill_rate``
     - read misses from all four ports, to random 128 B blocks (two lines of
       one superblock) with a 64-cycle and a 32-cycle memory, and to
       sequential superblocks, reported against the 128 B per cycle target
       (see Miss bandwidth)
   * - ``top_miss_bw_dirty``
     - the random read misses of ``top_miss_bw`` with one line of every
       second block written once its read has returned, so that about a
       quarter of the lines that later fills evict are written back while the
       reads go on
   * - ``top_smoke``
     - the full-size configuration
   * - ``top_cmp_grow``
     - a write that makes a 4x line 64 B while its way holds three siblings,
       one of them dirty, with the other ways of the set free and full. Every
       line is checked by its data and by the macros its read hit enables, and
       the way is then emptied with its dirty lines
   * - ``top_cmp_zero``
     - a zero line that takes data, a 4x line and a 2x line that become zero,
       a 64 B line that stays 64 B when written with zeros or compressible data
       in place, and dirty zero lines written back as 64 zero bytes
   * - ``top_cmp_modes``
     - every value of ``CTRL.COMP_MODE`` with ``ZERO_EN`` set and clear on 2x,
       4x and zero lines, the mode taken at the miss while the memory read is
       held, and an extraction under mode 1
   * - ``top_cmp_evict_race``
     - a fill of a 4x line of S returning while a fill from a port that may
       allocate only into the way of S empties it, in both orders over twelve
       spacings. The dirty line of the way must be written back and every line
       must read back correctly
   * - ``top_cmp_extract_race``
     - a partial write that extracts a 4x line from slot 0 while a fill of a
       sibling is released from memory, swept so that the fill is decided from
       ten cycles before to sixteen cycles after the extraction and takes the
       freed slot from two cycles after it, with a read of the line racing both
   * - ``top_cmp_victim_hazard``
     - a fill that empties a way of four dirty 4x lines while memory holds
       their B responses, followed at once by misses to all four, which the
       memory model fails if they are read before their B
   * - ``top_cmp_ecc_4x``
     - a double-bit error in a 4x way, in a clean and in a dirty line, which
       poisons all four lines. The clean lines are dropped and the dirty ones
       leave with ``m_axi_wuser`` set
   * - ``top_cmp_poison_extract``
     - design-review case R6, with a partial write to a poisoned 4x line, a
       full-line write to one, and partial writes whose extraction read finds a
       double-bit error in a 4x and a 2x line, each checked by its response,
       later reads and the bytes and ``m_axi_wuser`` of its write-back
   * - ``top_cmp_victim_wuser``
     - a poisoned dirty 2x line and its dirty sibling written back with
       ``m_axi_wuser`` set, and a 2x line whose error is first found by the
       victim read
   * - ``top_cmp_exact_class``
     - design-review case R9, with 4x lines of a superblock with a 32 B way
       that has a free slot, and data lines and a written zero line joining a
       way of zero lines, checked by hits and macros and by the reference model
   * - ``top_cmp_rate``
     - design-review case R11, with read misses of bank 0 from four ports with a
       16-cycle memory, then write refills mixed with misses. The run fails
       when the lines delivered by memory never lead the fills by four or more,
       when a miss has no fill, or on any data error
   * - ``top_cmp_random_1``, ``top_cmp_random_2``, ``top_cmp_stress``
     - the random test on the mix with compressible writes, backpressure on
       the ports and the master, at two seeds and at 2 sets
   * - ``top_cmp_smoke``
     - the full-size configuration on the mix with compressible writes
   * - ``top_cmp_reset_traffic``
     - reset asserted in mid-traffic on the mix
   * - ``top_cmp_mem_error``
     - random traffic on the mix with 3% of master reads and writes answered
       with an error. Every response may be SLVERR, OKAY data is checked, and
       the bytes of a poisoned write-back that the shadow memory cannot
       predict are skipped until the next OKAY write
   * - ``top_cmp_hit_latency``
     - the unloaded read-hit latency of 2x and 4x lines against the limit of
       23 cycles, and of zero lines against 14 cycles, failing when missed
   * - ``top_hit_macros``
     - data macros enabled per read hit over 1024 hits of 256 lines on the
       mix, from ``CNT[b][0]`` and ``CNT[b][6]``, failing above 2.5
   * - ``top_pred_train_up``, ``top_pred_train_down``
     - a loop of three lines of port 0 in the sampled set of every bank, which
       trains the port's counter up, and a stream of 72 lines of port 1, which
       overflows the history and trains its counter down. The counter writes
       must rise to 7 or fall to 0 without a step back, and the model's
       insertion RRPV of the signature must go from 6 to 0 or to 7
   * - ``top_pred_sample_queue``
     - four ports reading the four lines of bank 0's sampled set back to back.
       The model must take one sample for every request, every counter write
       must be logged, and the busiest 128 cycles must hold at least three
       quarters of the sampler's rate of one sample every four cycles and no
       more than that rate plus the 8 places of the queue
   * - ``top_pred_duel_off``, ``top_pred_duel_on``, ``top_pred_duel_macros``
     - epochs of leader traffic padded with follower hits to exactly 4,096
       requests per bank, on 4x lines that spill over the plain leader, on raw
       lines, and on 4x lines that fit both leaders. Every bank must decide
       comp 1 then 0, 0 then 1, and 0 then 1 by the macro count, and a 4x line
       missed in a follower after each epoch must enable 1 or 4 data macros
   * - ``top_pred_modes``
     - ``COMP_MODE`` 2 and then 1 for 3,000 requests per bank after 1,000 in
       mode 0, with a plain leader, a compressing leader and a follower taking
       the mode, then exactly one decision per bank, 4,096 requests after the
       return to mode 0
   * - ``top_pred_disable``
     - ``PRED_EN`` cleared once port 1 is trained down to 0. No counter write,
       insertion 6 and promotion 0 while it is clear, and 7 and 7 once it is
       set again
   * - ``top_pred_reset``
     - a reset after 2,000 requests per bank and a counter trained up, then
       insertion 6 for the same signature and exactly one decision per bank,
       4,096 requests after the reset
   * - ``work_gain_short``
     - the workload driver on ``01_loop_fit`` with compression on and off at
       16 sets, counters against the accesses replayed, and the log replayed
       through the reference model with the trace's classes
   * - ``work_incompressible_short``
     - all-incompressible loop over half the cache with a scan, in mode 0 and
       with plain SRRIP at 16 sets, failing when not every bank's dueling
       state is off within 65,536 accesses, or when mode 0 then makes fewer
       hits than plain SRRIP
   * - ``work_buffers_short``
     - successive buffers of half the cache on the 30/40/20/10 mix in mode 0
       at 16 sets, failing when a bank's later dueling decision turns
       compression off or read hits enable more than 2.5 macros on average
   * - ``milp_short``
     - ``01_loop_fit`` and ``04_loop_incompressible`` in mode 0 at 4 sets, failing
       when the hardware hits of a solved set exceed the superblock-homogeneous
       optimal or do not fit its integer program

Every top-level test of this plan, the workload short forms included, also runs as
``NAME_verilator`` in a Verilator build of the testbench, with assertions on,
the same plusargs and seed, and the same model checks of its log.

Miss bandwidth
--------------

The miss-bandwidth tests run at 16 sets, 4 ways and 32 MSHRs per bank. Every
port keeps up to 64 read bursts open, and the memory adds up to 8 cycles of
random delay to its latency. The figures are taken over 4,000 cycles after a
ramp of 400 cycles. Read data counts the R beats of the master ports, and the
admission slots used are the hits, misses and fills of the bank counters per
cycle. The tests do not check the 128 B per cycle target. They fail on a data
or model error, when a bank takes less than 20% or more than 30% of the memory
reads, or, in ``top_miss_bw_dirty``, when the dirty write-backs are less than
20% or more than 30% of the fills.

.. list-table::
   :header-rows: 1

   * - Make target
     - Memory latency (cycles)
     - Read data (B per cycle)
     - Write-backs (B per cycle)
     - Memory reads open per bank, mean (peak)
     - Write-backs open per bank, mean (peak)
     - Admission slots used per bank and cycle
   * - ``make test-top_miss_bw``
     - 64
     - 91.9
     - none
     - 25.1 (32)
     - none
     - 0.72
   * - ``make test-top_miss_bw_32``
     - 32
     - 114.6
     - none
     - 17.4 (28)
     - none
     - 0.89
   * - ``make test-top_miss_bw_dirty``
     - 64
     - 74.5
     - 18.8
     - 20.3 (32)
     - 5.1 (11)
     - 0.67

The admission slots are counted per bank and cycle over both ways of the tag
pipeline, which can admit two operations in a cycle, so the figure can exceed
one.

With a 64-cycle memory the measurements point to the MSHRs. Admission counts
an MSHR from cycle 1 of its request until the cycle after its R, which is the
memory latency and eight cycles, so 128 MSHRs carry at most 113.8 B per cycle
(Harstad-LLC microarchitecture, Miss path), and memory reads hold 25.1 of a
bank's 32 MSHRs on average and all 32 at times.

With a 32-cycle memory no bank has more than 28 reads open at the memory, so
the MSHRs are not the limit there. The banks use 0.89 admissions per cycle of
the two their ways can take, so admission is not the limit either, while the
slave ports hold AR in 78% of cycles with 27 bursts open per port and 119
cycles from AR to the last R. What holds the ports' bank queues was not
traced.

With a quarter of the evicted lines dirty the reads fall to 74.5 B per cycle,
and the master ports carry 93.3 B per cycle in both directions together.
Memory reads hold fewer MSHRs than in ``top_miss_bw``. A fill is admitted only
with four victim-buffer entries free, and a dirty victim keeps its entry until
its B (Harstad-LLC microarchitecture, Victims), but the testbench sees an entry
only from its AW to its B, so the measurements do not show whether the victim
buffer is the limit.

Fill way and MSHR life
----------------------

These tests run at 16 sets, 4 ways and 4 MSHRs per bank with the reference
model. The fill tests also run ``dv/model/hl_oplog_pairs.py`` on the operation
log, which fails when a bank decides more than one fill or more than two
operations in a cycle, two operations of one set or of one half in a cycle,
or a fill one cycle after an operation of its set, and counts the fills decided
beside a request.

.. list-table::
   :header-rows: 1

   * - Test
     - Stimulus and check
   * - ``top_fill_pair``
     - four-port read misses spread over both set parities, failing unless
       some fill is decided beside a request of the other half, or when
       ``ERR_STATUS`` or ``ERR_CORRECTED`` is not clear at the end
   * - ``top_fill_under_hits``
     - a stream of read hits into one bank while a missed line waits for its
       fill, failing when the second read of that line takes more than 200
       cycles
   * - ``top_fill_write_race``
     - writes to a fill's superblock from six cycles before to six after the
       fill, checked against the model and the one-cycle rule
   * - ``top_fill_after_reset``
     - fills during the predictor's reset sweep, with victims checked by the
       model
   * - ``top_fill_mnt_slot``
     - a range clean-and-invalidate under four-port misses, checked for
       completion and data (the one-in-eight share is not measured)
   * - ``top_fill_tag_errors``
     - planted tag errors in the sets of fills and of requests of the other
       half, failing unless every error is counted and a fill and a read meet
       in one cycle
   * - ``top_mshr_life``
     - an unloaded read miss and a miss waiting for a free MSHR, failing when
       the master AR comes more than 9 cycles after the slave AR or after the
       R that frees the MSHR
   * - ``top_mshr_land_race``, ``top_mshr_full_write_race``
     - reads and writes of a line reaching the MSHR stage in the cycles
       around its R and around the acceptance of its read
   * - ``top_mshr_wb_compressed``, ``top_mshr_wb_same_line``
     - compressed victims in both banks of a pair, and a line evicted dirty
       twice while its first write-back waits
   * - ``top_mshr_error_full_write``, ``top_mshr_error_empty_mask``
     - a failed memory read joined by a full-line write, and by a partial
       write to a line with an empty allocation mask (design review M6, M7
       and T4)
   * - ``top_mshr_error_empty_mask_write``
     - design-review case M7. With every partition mask empty, a read fails
       at the memory and a partial or full-line write of its line is
       acknowledged before the R or pushed from six cycles before to six after
       its release. Each line must be written back exactly once, with
       ``m_axi_wuser`` set when the write was acknowledged before the R or was
       partial, must miss when read again, and must return every written byte.
       A full-line write after the R may take a new MSHR and is then written
       back clean. The test fails unless the model saw a write join a line
       after its read failed (``failed_read_writes``), and reports how many
       full-line writes were written back poisoned and how many partial writes
       read memory again (``MEASURE empty_mask_write_*``)

Maintenance and way power
=========================

These tests run with the reference model, which checks the write-back and drop
masks of every ``op=maint`` record against its own tag state. Each command and
power change is waited for on ``irq`` with only ``MNT_DONE`` and ``PWR_DONE``
enabled. In the cycle ``irq`` rises, memory is compared with the shadow over the
command's scope: every byte of a written line must hold a value that no write
with an OKAY B before the ``START`` write replaced. A set-and-way command is
checked only when it names every way, and a power change only when it powers
down every way. After an invalidate the shadow of its scope is set to what
memory holds, which is the outcome the interface specification gives, and the
model drops the same data from its own copy.

.. list-table::
   :header-rows: 1

   * - Test
     - Covers
   * - ``top_mnt_use_case_1``, ``top_mnt_use_case_2``,
       ``top_mnt_use_case_stress``
     - the fifth use case of the requirements. Four-port random traffic with
       writes, during which rounds of a range clean, a partition-mask change,
       a clean-and-invalidate of the whole window and a power-down and
       power-up of one way run. A final clean of the window checks every
       acknowledged write in memory. At 16 and 2 sets, and on the mix with
       compressible writes
   * - ``top_mnt_mask_race``
     - design-review case R8 and a range clean racing a partition change: port
       1 streams misses into the range and its mask is emptied zero to seven
       cycles after ``START``, while port 2 writes to the same range
   * - ``top_mnt_merge_race``
     - design-review case S1. A partial write merged into the MSHR of a read
       miss with a 200-cycle memory, acknowledged, then a range or set-and-way
       clean of it. Partial write misses before a clean-and-invalidate. A write
       to a dirty 4x line issued from three cycles before to two cycles after
       the ``START`` of a range clean of it, followed by a second clean
   * - ``top_mnt_load``
     - four ports keep every way of every set hit with reads while a
       set-and-way clean of the whole cache and a range clean of all its lines
       run, then the same with half of the requests full-line writes, so that
       the cleans write back and must still complete. Over the two read-only
       commands the log gives, per bank, the operations admitted, the cycles,
       the average share and the longest gap (``MEASURE mnt_admission``). The
       test fails on any gap of more than eight cycles between two maintenance
       records of a bank in which no request or fill of the waiting operation's
       superblock (range) or set (set and way) passed the tag pipeline
   * - ``top_mnt_load_replay``
     - ``top_mnt_load`` replayed from ``dv/tests/cases/mnt_load_clean.seq``,
       the traffic, memory draws and commands that its Verilator form
       generated with ``SEED=12`` (Harstad-LLC verification, Recorded
       sequences). In the second set-and-way clean a line is first written a
       few cycles after its way was cleaned, so memory keeps its data from
       before the start, which the completion check must accept. The same
       cycles run in both simulators
   * - ``top_mnt_victim_wait``
     - design-review case R1. A dirty line is evicted while the W channel of
       its master port is stalled, and a range clean of its superblock, which
       finds nothing in the tags, must not complete within 600 cycles. Once W
       is released the clean completes with the line in memory, in all four
       banks
   * - ``top_mnt_range``
     - maintenance register fields, empty commands (limit below base, first set
       above last, no way, no bank), a range of sixteen superblocks over all
       four banks whose cleaned lines must hit afterwards, partial ranges,
       ``REJECTED`` for a second ``START``, for ``OP`` 0 and for a power
       ``START`` during a command, and ``MNT_DONE`` with ``irq`` disabled and
       enabled
   * - ``top_mnt_set_way``
     - set-and-way clean of some ways and banks, then of whole sets, an
       invalidate whose lines must then miss and return memory's data, a
       clean-and-invalidate whose lines must miss with their data, and a range
       invalidate of lines written again after a clean
   * - ``top_mnt_power``
     - power-down of both ways of port 1's mask, after which its reads miss
       every time, power-up, power-down of every way under traffic with the
       full memory check, a power ``START`` and a command ``START`` rejected
       during a change, and a change that changes nothing
   * - ``top_pwr_mask_race``
     - cover bin ``cg_commands.cp_power_mask.within_64``. Ports 1 and 2 stream
       misses and partial writes while ways 0 and 1 are powered down, and the
       mask of port 1 is written 0 to 55 cycles after ``START``, in turn to
       every way, to the two ways going down, to none and to the ways that
       stay. The test fails when a request or fill logged from four cycles
       after ``START`` until the power-up has an effective mask that names a
       way going down. A final power-down of every way compares all of memory
       with the shadow, and every written line is read back
   * - ``top_mnt_reset``
     - reset in the middle of a whole-cache clean-and-invalidate and of a
       power-down, with accesses on all ports in the first cycle after reset,
       ``START``, ``PWR_STATUS`` and ``MNT_STATUS`` reading 0, and traffic and a
       clean afterwards
   * - ``top_wake_reset``
     - power-down of ways 0 and 1, then an 8-cycle reset while they sleep,
       after which every new line misses with no error logged, and traffic and
       a power-down and power-up of the same ways complete with shadow data
   * - ``top_mnt_ecc``
     - a corrected tag error and a corrected data error in a line read while
       random traffic and a whole-cache clean run, with their log entries and
       ``MNT_STATUS.ERROR`` when the entry appears while the clean runs. An
       uncorrectable tag under a dirty line, which the range clean loses, and
       an uncorrectable data error under a dirty line, which is written back
       with ``m_axi_wuser`` set, both setting ``MNT_STATUS.ERROR``
   * - ``top_mnt_rate``
     - range clean, invalidate and clean-and-invalidate over one superblock in
       every set of every bank (two lines each, in ways 0 and 1), with the
       lines clean, dirty and absent, each without traffic and under read
       hits from all four ports to ways 2 and 3. Each command is timed from
       its ``START`` write to ``MNT_DONE`` and reported as cycles per
       superblock per bank, with the read hits per cycle per bank meanwhile
       (``MEASURE mnt_rate``). The specification states no target, so the
       figures are reported only. The test fails when a command does not
       complete, when memory misses a cleaned line, when a cleaned line does
       not hit afterwards or a line invalidated by the command does. It runs
       in ``make test-long``
   * - ``top_mnt_rate_short``
     - the runs of ``top_mnt_rate`` without read traffic, in CI

The tests named ``top_cmp_*`` and ``top_hit_macros`` run on memory contents
with 30% raw, 40% 2x, 20% 4x and 10% zero lines (plusarg ``+mix``, model
option ``--mix``). ``top_cmp_modes``, ``top_hit_macros`` and the runs with
random traffic keep the reset value of ``CTRL``, and the others set
``COMP_MODE`` to 2. In the runs with random traffic half of the writes carry
compressible data (``+kind_writes``). The kinds of the four lines of a
superblock are strongly correlated under this mix. Only 52 of the 256
combinations occur, and no superblock in memory has more than two 4x lines or
more than one zero line. The directed tests therefore make the other lines of
a 4x way by full-line writes, and the random runs reach fuller ways only
through writes.

The tests named ``top_pred_*`` run at 16 sets and 4 ways, where set 0 of each
bank is sampled and is the compressing leader and set 8 is the plain leader.
Their requests are single 32 B beats, so that every port makes a line request
each cycle, and the testbench counts them per bank to end each epoch exactly.
The dueling tests run on the memory mix with ``PRED_EN`` clear. After the
reference model, ``dv/model/hl_pred_goals.py`` checks the goal of each test
from the log and the model's replay.

Placement can keep a way indefinitely. When one line of a two-line way sits at
RRPV 7 and its sibling lower, the way costs more than a freshly placed line,
and every later fill of another superblock finds a line at RRPV 7 in the set,
so nothing ages. The directed tests therefore empty a set by one fill per way
from port 0 with its partition mask narrowed to that way.

Errors, invalidates and way power under traffic
===============================================

These tests drive four ports with bursts that stay inside one line, half of
them writes, so that the testbench can hold the requests of one bank, set or
scope while it arms an injection or settles a result. ``top_err_load`` holds
none of them.

.. list-table::
   :header-rows: 1

   * - Test
     - Covers
   * - ``top_err_random_1`` to ``top_err_random_3``
     - corrected and uncorrectable tag and data errors, one of each kind in
       every bank, under four-port traffic on the mix with compressible writes,
       at three seeds.
       Each error is armed while its bank is held and lands in the fill of a
       fresh line whose superblock holds three more lines of random kinds, and
       the first read of the line must report it in the log with its type,
       bank, set and address. The line and its siblings then join the traffic,
       where reads of a poisoned way may answer SLVERR on every beat and no
       other read may. The reference model replays the injected faults
       (``fault`` records) and must match both error counters wherever the
       testbench reads them with no request in flight (``errcnt`` records)
   * - ``top_err_load``
     - one corrected and one uncorrectable tag and data injection in every
       bank, sixteen in all, each armed while four ports keep every bank busy
       on the mix with compressible writes and dirty lines, at seed 6, with no
       bank or set held. A flip lands in the next tag or data write of its
       bank, which the testbench does not know. A request may answer SLVERR
       only in a bank where an uncorrectable injection was armed before its
       response, and a failing read must fail on every beat. Because the way
       that an uncorrectable tag error drops is not known, reads of its bank
       are not checked for 1,500 cycles after the arm, and the bytes of the
       bank that then differ from memory stay unchecked until they are
       written again. The testbench reads and clears the error log throughout
       (``errlog`` records) and reads both counters with no request in flight
       at the end, before and after the final read-back. The reference model
       finds the write that took each flip from the errors that follow it
       (Harstad-LLC verification, Errors) and checks every log entry by type,
       bank, set, way and macro, both counters, and the scrub or poison
       operation owed by every error that a read hit, a write hit or an
       extraction found. It does not check the order of log entries, the
       entries lost to ``OVERFLOW``, ``IRQ_STATUS`` or ``irq``. The testbench
       does not see the banks' queues and reports instead the share of port
       cycles in which the block held off an AR or AW (``MEASURE``). In the
       simulator's run at seed 6 (``make test-top_err_load``) the model
       locates 15 of the 16 injections and meets no fill of a poisoned line,
       so the poison of refills is not checked by this test. The Verilator
       form, whose random sequence differs, passes and locates 12 of the 16
       (``make test-top_err_load_verilator VERILATOR_SCOPE=all``)
   * - ``top_err_inv_range``, ``top_err_inv_set_way``
     - range and set-and-way invalidates of dirty lines while four ports read
       and write their scope. Reads of the scope open at the start or issued
       before completion may return any value that a write or memory held. The
       scope is then read once with nothing else in it, the shadow takes those
       values, and the reference model must reach the same data from its own
       drops
   * - ``top_err_power``
     - power-down of one way, of two ways while another powers up, and of every
       way, each followed by a power-up, under four-port traffic with writes on
       the mix. Every read is checked against the shadow throughout, and memory
       is checked when every way is down
   * - ``top_pwr_drain_backlog``
     - with compression off and 32 MSHRs, all four ports mix partial writes to
       the low sets of bank 0 with reads of clean lines in its last two sets,
       while each way in turn powers down and up 40 times. Reads are checked
       against the shadow, and ``hl_data_chk`` fails any macro access to a way
       in ``way_sleep``. The test matches the log record of every bank 0 read
       to its transaction and takes each sweep completion from
       ``sweep_done``. A read decided before the completion is counted as in
       the data path when it answers from the data arrays after it, taking
       three cycles from the log record to the data arrays' answer plus the
       cycles by which its first R beat came later than unloaded. Only reads
       whose ID no other open read of the port holds get those extra cycles.
       The test reports the power-downs with such a read, with a late one,
       the most reads and the reads of the way going down
       (``MEASURE pwr_drain_backlog``), and fails when no power-down had one.
       It cannot tell a wait in the data path from one in the response path
   * - ``top_pwr_drain_backlog_short``
     - the first 6 power-downs of ``top_pwr_drain_backlog``, in CI
   * - ``top_pwr_drain_errors``
     - design-review case V13 with a corrected and with an uncorrectable
       error. The last set of bank 0 holds a clean line in way 3 whose fill
       took the flip in all four macros, ports 1 to 3 keep bank 0 busy in the
       other ways, and way 3 powers down while port 0 reads the line. The
       read is aimed eight cycles ahead of the sweep operation of its set,
       the latest at which it still hits, and each kind takes five attempts.
       A read that hits must answer OKAY with the shadow data or SLVERR, log
       the error with bank, set, way and address, and count four errors. Its
       scrub or poison operation must be logged after the sweep completed in
       at least one attempt of each kind. ``PWR_DONE`` must follow
       ``sweep_done`` within 64 cycles plus the macro errors of bank 0 since
       the start, and the line must read from memory afterwards, unpoisoned
   * - ``top_pwr_traffic``
     - with compression off, ports 0 to 2 read and write lines held in ways 2
       and 3, three in four of them in bank 0, and port 3 also writes lines of
       its own into ways 0 and 1, which power down and up eight times. Bank 0
       admits a request in nearly every cycle of each drain. ``PWR_DONE`` must
       follow ``sweep_done`` within 64 cycles, and reads are checked against
       the shadow throughout
   * - ``top_cmp_ecc_4x_extract``
     - a double-bit error in a 4x way found by the read of an extraction, which
       must poison the extracted line and the three other lines of the way, a
       sibling that keeps its poison through its own extraction, and
       ``m_axi_wuser`` on every dirty line written back
   * - ``top_join_held_mshr``
     - a read miss with an empty allocation mask held in its MSHR while the
       victim buffers are full and the master W channel stalls, a read of the
       same line with a full mask that joins that MSHR and is not placed, and a
       later read of the line, each checked against the reference model's
       reading of the ``join`` field

Response bound
==============

``hl_port_order_chk`` checks property 5 on every slave port in every
top-level test. ``a_response_bound`` takes ``L`` as the longest answer time of
the port's line requests, as before. ``a_response_bound_stated`` checks the
same bursts against ``T_R``, ``T_W``, ``T_RM`` and ``T_WM`` with ``L`` computed
as the interface states it from the parameters of the run, and
``a_answer_bound`` checks each line request against that ``L`` from its push
into the bank queue to its answer. The memory terms are measured by
``hl_oplog_mem``, bound to ``hl_top``.

.. list-table::
   :header-rows: 1

   * - Term
     - Taken as
   * - ``M``
     - the most cycles from the record of a read miss to the R of its line on
       the master port, or to the fill of the line for a miss that joins after
       that R, counting a miss still open at its age
   * - ``V``
     - the most cycles from the record of a fill with a dirty victim line to
       the B of that line's write-back, counting an open one at its age, so
       that a batch of such write-backs queued together is written back within
       it

The stated bounds leave out the cycles of poison, scrub and maintenance
operations and of a way power-down drain, so a burst whose period, or a line
request whose wait, meets such an operation at any bank is not checked
against them. Lines pushed or waiting while R or B is stalled, or while W owes
a beat, are not checked either. At the end of a run each port prints the
requests checked and left out, the worst answer time against ``L`` and the
largest share of the stated burst bound.

Cover points
============

The cover points are covergroups in bound checkers, sampled in every
Verilator run of the top-level testbench. Most bins are taken from the
operation log signals of every bank's tag pipeline (``hl_cov_tag``), so a bin
counts a decision, not a request.

Every bin must be hit by the Verilator forms that ``make test`` runs, which
are the same at any number of jobs, unless ``dv/coverage/hl_cov_unreachable.tsv``
lists it with the reason that no test can reach it. That list is empty.
``make coverage`` checks the rule (``doc/verification.rst``, Cover bins).

.. list-table::
   :header-rows: 1

   * - Covergroup
     - Bins
   * - ``cg_request``
     - reads and writes crossed with hit, miss and tag error
   * - ``cg_hit``
     - read and write hits crossed with the class of the line hit (64 B, 32 B,
       16 B, zero), and write hits that extract a 32 B, a 16 B or a zero line
   * - ``cg_fill``
     - placed fills of each class, fills that evict one to four lines, clean
       and dirty victims, a zero line among the victims, a poisoned fill, a fill
       not placed, a fill of a superblock within 16 cycles after a fill evicted
       it, and an eviction of a superblock within 16 cycles after a fill of it
   * - ``cg_error``
     - tag scrub, data scrub and poison operations, and a poison operation on
       a set within 32 cycles after a hit on a 16 B line of that set
   * - ``cg_maintenance``
     - clean, invalidate, clean-and-invalidate and clear operations, each
       result, and operations that write back, drop or repeat
   * - ``cg_burst`` (``hl_cov_top``)
     - read and write bursts on the slave ports, crossed with FIXED, INCR and
       WRAP and with every size from 1 to 32 B
   * - ``cg_response`` (``hl_cov_top``)
     - OKAY and SLVERR on R and on B
   * - ``cg_commands`` (``hl_cov_top``)
     - a ``PART_MASK`` write within 8 cycles and within 8 to 63 cycles after
       the ``START`` of a range command, and within 64 cycles after a power
       ``START``
   * - ``cg_decision`` (``hl_cov_duel``)
     - dueling decisions of every bank for the plain and the compressed mode
   * - ``cg_counter`` (``hl_cov_pred``)
     - predictor counter writes of 0, of 1 to 6 and of 7

The corners of the requirements map onto these bins as follows. The bins see
the decision only, so they do not show the state around it that the directed
test builds.

.. list-table::
   :header-rows: 1

   * - Corner
     - Bin
     - Directed test
   * - a write that grows a 4x line whose way holds three siblings, one dirty
     - ``cg_hit.cp_extract.line_16``
     - ``top_cmp_grow``
   * - a zero line overwritten with data
     - ``cg_hit.cp_extract.zero``
     - ``top_cmp_zero``
   * - a fill returning while its superblock's tag is being evicted
     - ``cg_fill.cp_race``
     - ``top_cmp_evict_race``
   * - a double-bit error in a 4x way
     - ``cg_error.cp_poison_after_16``
     - ``top_cmp_ecc_4x``
   * - a range clean racing a partition change
     - ``cg_commands.cp_range_mask.within_8``
     - ``top_mnt_mask_race``
