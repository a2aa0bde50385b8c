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
       and on macros, the round-robin arbiter
   * - ``port_unit``
     - every burst type and size, narrow and unaligned transfers, same-ID
       order across banks, R and B backpressure, SLVERR lines, reset in traffic
   * - ``tag_unit``
     - hit detection in every way, forwarding between operations on one set,
       same-set fills every two cycles, placement choices, ties, aging,
       allocation masks, tag error injection, admission in every cycle, the
       tag write queues with their forwarding and hold against a model of
       their counts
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
       injection, interrupt
   * - ``pwr_unit``
     - set dueling of all four banks at 1,024, 64 and 2 sets against a model
       of the rules in the testbench: directed epochs on both sides of the
       margin of rules 1 and 2, at the tie of rule 3 and one macro short of it,
       without read hits in one group, at the largest counts, and with a mode
       change and a reset while a decision is in flight, then random traffic on
       leaders and followers with mode changes and resets in mid-epoch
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
     - outputs during reset, ``STATUS.INIT_DONE`` timing, APB from the first
       cycle, an access in the first cycle after reset and after the ports open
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
   * - ``top_polling``, ``top_bank_rbp``, ``top_qos``
     - a write completing under polling reads, four banks hitting for one port
       with R backpressure, AxQOS order and the wait limit
   * - ``top_random_1`` to ``top_random_4``, ``top_stress_1``, ``top_stress_2``
     - mixed traffic on all ports at fixed seeds, and at 2 sets, 4 ways and
       2 MSHRs
   * - ``top_hit_latency``, ``top_hit_bw``
     - the unloaded read-hit latency limit of 14 cycles and the 90% R-beat
       limit, both failing when missed
   * - ``top_miss_bw``, ``top_fill_rate``
     - miss bandwidth with a 64-cycle memory and fills per cycle per bank,
       reported against the 128 B per cycle target
   * - ``top_smoke``
     - the full-size configuration
   * - ``top_verilator``, ``top_verilator_assert``
     - the same testbench built in Verilator, with assertions

Planned tests
=============

These cases belong to parts that are not built. Each gets a directed test in
the landing that builds its part.

.. list-table::
   :header-rows: 1

   * - Part
     - Case
   * - maintenance
     - a clean of the whole cache by set and way while a partial write miss is
       merged in an MSHR, checking memory at completion
   * - maintenance
     - a range clean with the master W channel stalled over an evicted dirty
       line, checking memory at completion
   * - maintenance
     - a range clean racing a partition change that empties one port's mask
       while that port streams misses to the range
   * - compression
     - a write that grows a 4x line whose way holds three siblings, one of them
       dirty
   * - compression
     - a zero line overwritten with data, and data that becomes zero
   * - compression
     - a fill returning while its superblock's tag is being evicted
   * - compression
     - a double-bit error in a 4x way, which poisons all four lines
   * - compression
     - placement of mixed classes against the reference model, and data macros
       per read hit on the stated mix
   * - compression
     - a mixed read-miss and write-refill run reporting the compressor's load
   * - predictor
     - reference-model replay of random traffic concentrated on sampled sets
   * - dueling
     - a working set that fits with or without compression, where the macro
       count must keep compression on, and all-incompressible traffic, where
       it must turn compression off within 65,536 accesses
