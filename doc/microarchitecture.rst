==============================
Harstad-LLC microarchitecture
==============================

The block is four banks behind four slave ports. Each slave port (``hl_port``)
splits bursts into 64 B line requests and keeps one request queue per bank. Each
bank (``hl_bank``) arbitrates the four queue heads together with its internal
operations and sends one operation per cycle down its tag pipeline
(``hl_tag``), which reads all ways of the set, decides, and writes in order.
Hits go to the data arrays (``hl_data``), misses to the miss status holding
registers and fill buffer (``hl_mshr``), and dirty victims to the write-back
unit (``hl_wb``) of the bank pair, which owns the master port. Responses return
through the bank's response queue and the response crossbar (``hl_xbar_rsp``)
to the port's read reorder buffer or write tracker. ``hl_csr`` holds the
registers.

Units
=====

.. list-table::
   :header-rows: 1

   * - Unit
     - Instances
     - Contents
   * - ``hl_top``
     - 1
     - ports, wiring of the request and response crossbars
   * - ``hl_port``
     - 4
     - AXI4 slave, burst split, per-bank request queues, read reorder buffer,
       write assembly and B ordering
   * - ``hl_bank``
     - 4
     - admission arbiter with per-bank AxQOS arbitration, reservations,
       holds, internal operation queues, response queue
   * - ``hl_tag``
     - 4
     - tag RAMs, tag pipeline, SECDED, hit detection, forwarding, decision
   * - ``hl_repl``
     - 4
     - RRPV array, placement scorer, aging
   * - ``hl_data``
     - 4
     - data macros, in-order operation queue, read-modify-write, SECDED
   * - ``hl_mshr``
     - 4
     - MSHRs, read targets, data buffer, fill buffer
   * - ``hl_cmp``
     - 4
     - compressor, one line every two cycles
   * - ``hl_dcmp``
     - 4 + 2
     - decompressor, two words per stage, for read hits and extractions in the
       bank and for dirty victims in the write-back unit
   * - ``hl_wb``
     - 2
     - victim buffer, write-back hazard table, AXI4 master port
   * - ``hl_xbar_rsp``
     - 1
     - bank-to-port response crossbar
   * - ``hl_csr``
     - 1
     - APB registers, counters, error log, injection, interrupt

Shared leaf modules sit behind wrappers: ``hl_ram_sp`` and ``hl_ram_1r1w``
(flops up to 4,096 bits, ASAP7 macros above), ``hl_clock_gate``,
``hl_secded_enc`` and ``hl_secded_dec``, ``hl_fifo`` and ``hl_arb_rr``.

Interfaces
==========

Units talk over valid and ready handshakes, or over one-cycle valid events
where the receiver has reserved room in advance. The signal names are those of
the module ports.

.. list-table::
   :header-rows: 1

   * - From
     - To
     - Signals
     - Flow control
   * - ``hl_port``
     - ``hl_bank``
     - ``req_*``: line address, index, write data and byte mask, signature, QoS
     - valid and ready per bank queue head
   * - ``hl_bank``
     - ``hl_xbar_rsp``
     - ``rsp_*``: port, index, line data, error
     - valid and ready
   * - ``hl_xbar_rsp``
     - ``hl_port``
     - ``rsp_*``: index, line data, error
     - event, room reserved by the port
   * - ``hl_tag``
     - ``hl_data``
     - ``dop_*``: kind, set, way, macro mask, data, byte mask, response fields,
       poison, error record (added by the bank)
     - event, room promised by ``dq_ready``
   * - ``hl_data``
     - ``hl_bank``
     - ``drsp_*`` responses, ``vic_*`` victim data, ``ecc_*`` error events,
       ``done_*`` error records returned without an event
     - events, response places and error records reserved at admission
   * - ``hl_tag``
     - ``hl_mshr``
     - ``mq_*`` tag misses in cycle 5, ``fill_done_*``
     - events, MSHRs and targets reserved at admission
   * - ``hl_mshr``
     - ``hl_bank``
     - ``mp_rsp_*`` responses in cycle 5, ``sv_rsp_*`` served targets,
       ``fill_*`` fills, ``probe_hit``, ``mshr_free``, ``target_free``
     - event, valid and ready, valid and take, combinational, registered counts
   * - ``hl_mshr``
     - ``hl_wb``
     - ``mem_rd_*`` reads, ``wbq_*`` whole-line write-backs
     - valid and ready, ready low while a write-back of the line awaits B
   * - ``hl_wb``
     - ``hl_mshr``
     - ``mem_rsp_*`` read data and error
     - event
   * - ``hl_tag``
     - ``hl_wb``
     - ``vic_alloc_*`` up to four victim addresses in the cycle of their tag
       write, data later
       from ``hl_data`` in the same order
     - events, victim-buffer entries reserved at admission and returned by
       ``vb_release``
   * - ``hl_mshr``
     - ``hl_cmp``
     - ``in_*``: line, zero detection, fill-buffer entry
     - valid and ready, ready at most every other cycle
   * - ``hl_cmp``
     - ``hl_mshr``
     - ``out_*``: class, payload, fill-buffer entry
     - event at a fixed latency, the entry is waiting for it
   * - ``hl_data``, ``hl_wb``
     - ``hl_dcmp``
     - ``in_*``: payload, tag of the caller; ``out_*``: line, tag
     - events at a fixed latency, one line per cycle
   * - ``hl_dcmp`` of the bank
     - ``hl_mshr``
     - ``ext_*``: old line of an extraction, MSHR number, error
     - event, the MSHR is waiting for it
   * - ``hl_csr``
     - ``hl_bank``
     - ``part_mask``, ``inj_*``
     - levels, ``inj_done`` pulse back
   * - ``hl_bank``, ``hl_wb``
     - ``hl_csr``
     - ``ev_*`` counter pulses, ``err_*`` error reports
     - one report per source per cycle

Slave port
==========

An AR or AW handshake is registered in the port's acceptance queue. In the next
cycle the burst splitter emits the first line request, and after that one line
request per cycle, each into the request queue of the bank its line hashes to.
An unloaded read therefore shows its line request at the head of the bank queue
two cycles after the AR handshake. AR and AW share the splitter by AxQOS, and
alternate when equal.

A read line request takes a line of the read reorder buffer before it is
issued, and its index in the bank request is that line. Lines of one ARID
return their beats in allocation order. Each line carries a dependency vector
of the older incomplete lines with its ARID, set at allocation, and its beats
wait until that vector is clear. A response for a line whose vector is already
clear bypasses the buffer storage, so its first R beat leaves two cycles after
the response arrives. A burst longer than the buffer streams through it, since
lines are freed as their last beat is sent.

Write beats are assembled into line buffers with a byte mask. A line request
leaves when the burst moves to the next line or ends, and its index is the line
buffer. A burst holds a tracking entry from its AW until its B, and B is
returned once every line of the burst has been acknowledged, in AW order among
bursts with the same AWID. Responses are never refused, because both the reorder
buffer and the write lines are reserved before their requests leave.

Response path
=============

Each bank has a response queue. A place is reserved at admission for every port
request, and returned when the request leaves cycle 5 without a response of its
own, as a miss does. Responses enter from the data arrays (hits and write
acknowledgements), from the MSHR stage (merged writes and reads served from the
fill buffer), from the tag pipeline (tag errors) and from the MSHRs serving
their read targets, which wait for a free unreserved place. The response
crossbar gives each port at most one line per cycle, round robin among the banks
that hold a response for it, and registers it.

Tag pipeline
============

Cycle numbers count from the admission cycle of an operation.

.. list-table::
   :header-rows: 1

   * - Cycle
     - Stage
     - Work
   * - 0
     - admission
     - choose one source, reserve its resources, register the operation
   * - 1
     - tag read
     - tag RAMs and the RRPV row read at the set
   * - 2
     - tag data
     - RAM outputs and the SECDED syndrome of each way registered
   * - 3
     - check
     - correct, tag compare, placement cost per candidate
   * - 4
     - decide
     - hit way and line state, placement minimum, decision
   * - 5
     - write
     - tag write, RRPV write, data operation issued, MSHR stage

Each way's tags are two single-port RAMs, one for the even and one for the
odd sets, each ``NUM_SETS / 2`` deep. A tag write decided in cycle 4 and
registered in cycle 5 goes to a write queue of six entries for its half. In
every cycle, a half that the cycle-1 lookup does not read writes its oldest
queued entry, and a cycle-5 write to a half with an empty queue and no lookup
goes straight to the RAM. Writes to one half are performed in decision order.
A lookup therefore never waits for a write, and a tag write costs no admission
slot.

A lookup can read the RAM before a queued write of its set has drained. In
cycle 2 every queued write of the operation's set is merged way by way, the
youngest winning, and the cycle-5 write takes priority over the queue. Every
tag and RRPV write decided in cycle 4 is also forwarded to the younger
operations in cycles 1 to 4 of the same set, so none decides on a stale copy.
A forwarded entry carries no error.

Admission
=========

Sources are served in this order: poison and scrub operations, fills from the
fill buffer, maintenance operations, and port requests by AxQOS with round robin
among equals and promotion after ``QOS_WAIT_LIMIT`` cycles. A port request is
admitted only when it can reserve one MSHR, one read target, one place in the
response queue, one error record (see Errors) and a place in the bank's
data-operation queue. That queue
holds eight operations, passes them to the data arrays while ``dq_ready`` is
high and is bypassed when empty. Admission counts against it the operations
reserved in cycles 1 to 4, the tag pipeline's backlog and the queue itself. A
fill reserves four victim-buffer entries and two data operations. Reservations
not used are returned at the decision.

The MSHR and read-target reservations are counted against ``mshr_free`` and
``target_free``, which show an allocation from the cycle after the MSHR stage.
Every port request in cycles 1 to 3 counts, and so does a miss in cycle 5. A
request in cycle 4 counts unless it hit in cycle 3 while the operation ahead of
it was of another set, and is a read or a write to an uncompressed line
(``plain_hit4``). Nothing is then forwarded to it in cycle 4, so its decision
is that hit, which takes no MSHR. A bank that streams hits therefore holds at
most three reservations, and with four MSHRs free it still admits one hit per
cycle.

No write is ever dropped from a tag write queue. For each half, admission
counts the queued writes, the cycle-5 write to that half and the operations in
cycles 1 to 4 that may write it. When that count reaches six, no operation on
that half is admitted, reads included, so the half gets cycles without a lookup
and its queue drains.
A fill is never admitted in the cycle after any operation on its set, because
that operation's RRPV write would change costs the fill has already used. A
request whose line is in the fill buffer is held, and so is any later request
to that line, so the hold is age-ordered.

Miss path
=========

Tag misses pass the MSHR stage in cycle 5 in tag-pipeline order. There the
line address is compared with every MSHR and every fill-buffer entry. A read
that finds an MSHR adds a target, a write merges under its byte mask and is
acknowledged, and a request that finds the fill buffer is served from it or
merged into it. Otherwise a new MSHR is taken, with the read target or the
merged write. A partial write miss fetches the line and a full-line write does
not. When the data is complete the read targets are served, the line moves to
the fill buffer and the MSHR is freed. A fill-buffer entry is offered to
admission six cycles after the move, so every request admitted before the move
has passed the MSHR stage. The fill-buffer entry is freed when the fill makes
its tag write.

Tag entry
=========

Each way of each set has one entry, protected by SECDED. With
``TAG_W = 30 - log2(NUM_SETS)`` the entry is laid out as follows, bit 0 first.

.. list-table::
   :header-rows: 1

   * - Bits
     - Field
   * - ``[TAG_W-1:0]``
     - superblock tag
   * - ``[TAG_W+1:TAG_W]``
     - way class: 0 64 B, 1 32 B, 2 16 B, 3 no data line
   * - ``TAG_W + 2 + 6i + [5:0]``
     - line i of the superblock: [0] valid, [1] dirty, [2] zero, [3] poison,
       [5:4] slot

The codeword is the entry followed by its check bits. The check bits are a
Hamming code over the entry with the smallest number ``r`` of bits for which
``2^r >= ENTRY_W + r + 1``, followed by one overall parity bit. An all-zero
codeword is an empty way. A way is free when none of its lines is valid or zero.
Data macros use the same code over 128 bits, with 9 check bits.

Placement and replacement
=========================

Every line has a 3-bit RRPV, kept in one row per set apart from the tags, and
its keep value is ``7 - RRPV``. A hit by a read or a write sets the line's RRPV
to 0, and a placed line gets 6. Zero lines have RRPVs like data lines.

A line is valid when its valid bit is set, and resident when it is valid or a
zero line. A way holds superblock S when its tag is S and one of its lines is
resident, and it is free when none is. A way with no valid line has class 3,
which a data line placed in it replaces with its own class. A line of class 64,
32 or 16 B has 1, 2 or 4 slots in a way of that class, and slot ``s`` is taken
when a valid line of the way has slot ``s``.

Every fill and refill is placed over the ways of its effective allocation mask,
which is the partition mask of the port that caused the miss or extraction.
With an empty mask the line is not placed. Each way ``w`` of the mask offers the
candidates below in the order listed, and the candidate with the lowest cost
wins, then the lowest way, then the earliest in the list.

A data line L of superblock S and class c:

1. Slot ``s`` for ``s`` from 0 to the slots of class c less one, when ``w``
   holds S in class c. The cost is 0 for a free slot, and the keep value of the
   line in it otherwise, which is then evicted alone.
2. Slot 0, when ``w`` is free or holds S with class 3. The cost is 0, and the
   zero lines of S in ``w`` stay.
3. Emptying ``w``. The cost is the sum of the keep values of its resident lines,
   all of which are evicted, and L takes slot 0 of ``w`` in class c under S.

A zero line L of superblock S goes to the lowest way of the mask that holds S,
at no cost. When no way of the mask holds S, only the third candidate of every
way is offered, and the way chosen takes S with class 3.

When the fill evicts at least one line, let ``m`` be the highest RRPV of any
resident line of the set before the fill. If ``m`` is below 7, every resident
line of the set that is not evicted has its RRPV raised by ``7 - m``. The new
line then gets its insertion value. This is SRRIP aging, applied after the
choice so that the choice and the aging can be computed in parallel. A fill
that evicts nothing ages nothing.

An evicted dirty line is written back: a data line from its slot, and a dirty
zero line as 64 zero bytes without a data read. An evicted clean line is
dropped. Up to four lines leave in one fill, because a way holds lines of one
superblock only.

Compressed storage
==================

Each bank has one compressor (``hl_cmp``) between its fill buffer and
admission, and one decompressor (``hl_dcmp``) after its data arrays. Each
write-back unit has one more decompressor for dirty victims.

Fill path
---------

A fill-buffer entry whose line is to be compressed joins a queue in front of
``hl_cmp`` when its line moves in, so compression runs while the entry waits
until no older request can still merge into it (Miss path). ``hl_cmp`` takes
the head of the queue whenever it is ready, so it accepts at most one line every
two cycles, and the queue keeps the order of the moves. A merge during the wait
changes the line, so the entry joins the queue again, and a generation bit
carried with the line through ``hl_cmp`` drops any result for the older line.
The entry is offered to admission only when its wait is over and the class and
payload of its current line have returned. A load above the compressor's rate
therefore makes fills wait in the fill buffer, and no line is dropped or
reordered. The line itself stays in the entry, so later requests are still
served from it and a fill that is not placed is written back whole.

A line that is not compressed bypasses ``hl_cmp``. Its zero check comes from a
flag that each entry keeps for its line, computed when the line enters and
again at every merge, so the check costs no wide compare at the end of the
wait.

The fill's data operation carries the payload copied into every slot of the
way, so the macro enables of its class and slot alone decide where it lands.
``hl_data`` enables 4, 2 or 1 macros for a 64 B, 32 B or 16 B line, and none
for a zero line, which has no data operation at all. A 16 B or 32 B write needs
no read first, because slots fall on macro boundaries.

Placement decision
------------------

Placement is decided in two stages. In cycle 3 ``hl_repl`` reduces the
candidates of every way to one, keeping the earliest of equal cost, and records
its cost, kind (slot, open way, emptied way, or a zero line joining its
superblock), slot, the lines it evicts and the list of dirty victims in
write-back order. In cycle 4 the cheapest way wins, the lowest on a tie, and
the decision takes the winner's records. The aging of the row is computed in
cycle 3 alongside and applied in cycle 4 only when the winner evicts a line.

Victims
-------

A fill that evicts dirty lines issues one victim operation. It reads the way
once with the macros of its dirty data lines enabled, and carries the list of
victims: the data lines in slot order, then the dirty zero lines. ``hl_data``
sends them to the write-back unit one per cycle in list order, each in its
stored form with its class, and a zero line as 64 zero bytes of class 64 B. A
victim operation waits at the head of the data queue while the victims of the
one before it are still leaving. A double-bit error in any macro that a victim
operation reads poisons every victim of that operation, because the lines of a
compressed way can share a failing macro.

The write-back unit takes all victim addresses of a fill in the cycle of its
tag write, each into its own victim-buffer entry, and enters them in the hazard
table at once. The fill reserved four entries at admission, and the decision
returns those it did not use. Victim data is stored as it arrives. A compressed
victim is decompressed when it is chosen for the master port. The unit's
``hl_dcmp`` holds one line at a time, so while a line is in it or waits for the
W channel, other compressed victims wait and uncompressed ones still leave.

Read hits and extraction
------------------------

A read hit on a 16 B or 32 B line returns the macros of its slot, and the other
macros read as zero, so folding the four macros together yields the payload.
The payload passes the bank's ``hl_dcmp`` with the port, index and error of the
read, and enters the response queue when it leaves the decompressor, where the
place reserved at admission is then returned. A read hit on a zero line reads
no macro and returns zeros at the latency of a 64 B hit.

A write hit on a 16 B, 32 B or zero line is an extraction. The decision clears
the line in its way, and the way takes class 3 when no data line is left. The
write then passes the MSHR stage as a write miss does, except that it always
takes a new MSHR, which starts with the line's poison bit unless the write
covers the whole line. A full-line write and a zero line need no old data, and
the MSHR starts whole with zeros under the bytes not written. Otherwise the
extraction read is issued in the same cycle as the MSHR is taken and carries
its number. The read passes the bank's ``hl_dcmp`` and is written into a line
store of its own, one line per MSHR, so it never competes with memory data for
a write port. A double-bit error on that read marks the MSHR as a memory read
error does, and no poison operation is queued for it, because the line has
already left the way.

Errors
======

Tag entries are checked in cycle 2 and corrected in cycle 3, so a single-bit
error never changes a decision or a placement cost. The corrected entry is written back by a scrub
operation that reads the set again. A double-bit error in any way of the set
fails the request with SLVERR without performing it, and a scrub operation
invalidates the faulty ways. A fill that meets such an error is not placed, so
its line is written back whole when dirty and dropped when clean.

Data macros are checked in ``hl_data``. A single-bit error is corrected in the
returned data and a scrub operation reads the macro again and rewrites it if it
is still in error. A double-bit error fails the read with SLVERR and queues a
poison operation carrying the set, the way, the superblock and the lines that
were in the way. Poison and scrub operations are admitted ahead of fills.

A poison operation must not mark data written after the failing read. Each
bank keeps 32 error records. Every data operation with a response (a read hit
or a write hit) takes the next record at its decision, in decision order, and
the bank attaches that record's index to the operation as it leaves the tag
pipeline, in the same order. The index travels with the operation through the
data-operation queues and ``hl_data`` and comes back with each of its error
events. Every decision that writes data of a line (a write hit, full or
partial, or a fill placed in the way) clears that line in every record and in
every queued poison operation for the same set and way. The record of the
deciding operation itself is not cleared.

The first uncorrectable event of an operation queues exactly one poison
operation, whose mask is the set of lines still left in that operation's own
record. The poison operation then marks only the lines left in its mask that
are still in the way with the same superblock. A record is returned with the
last error event of its operation, or by ``done_valid`` when the operation
passes its check without an error, and records are reused in order.

A victim read that finds a double-bit error sends the line to the write-back
unit with its poison flag set, so ``m_axi_wuser`` marks it in memory even when
the tag had no poison bit. A partial write whose read finds a double-bit error
writes nothing, answers SLVERR and queues a poison operation.

Not built
=========

The following parts are specified in the architecture and are not part of this
build. Their rules are kept here so that the units built now leave room for
them.

Maintenance operations enter admission below fills. An operation for a
superblock (range commands) or a set (set and way commands) is admitted only when
no request in the tag pipeline, no MSHR and no fill-buffer entry remains for that
superblock or set, and new port requests to it are held from the moment the
operation waits. A command completes when all its operations have passed the
pipeline and every victim-buffer entry that was occupied when its last operation
passed has its B response. Without the first rule a write merged into an MSHR
before the command would reach memory only after the command reported
completion.

Set dueling keeps 32 leader sets per bank that always compress and 32 that never
do. Over each epoch it counts misses and data macros enabled by read hits in both
groups. Followers compress when the compressing leaders missed fewer times than
the others by the margin. When the miss counts are within the margin, followers
keep compressing if the compressing leaders enabled fewer macros per hit by the
macro margin, and stop otherwise. Counting macros as well as misses keeps
compression on for working sets that fit either way, where it still saves data
macro energy, while incompressible traffic, which ties on both counts, turns it
off.
