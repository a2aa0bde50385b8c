==============================
Harstad-LLC microarchitecture
==============================

The block is four banks behind four slave ports. Each slave port (``hl_port``)
splits bursts into 64 B line requests and keeps one request queue per bank. Each
bank (``hl_bank``) arbitrates the four queue heads together with its internal
operations and sends one operation per cycle down the operation way of its tag
pipeline (``hl_tag``), and beside it a fill down the fill way when the two
sets differ in parity. The pipeline reads all ways of each set, decides, and
writes in order.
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
     - admission arbiter with per-bank AxQOS arbitration, reservations and
       holds (``hl_bank_adm``, ``hl_bank_mnt``), internal operation queues and
       error records (``hl_bank_err``, ``hl_bank_iq``), response queue and
       read-hit decompressor (``hl_bank_rsp``), data-operation queue
   * - ``hl_tag``
     - 4
     - tag RAMs, RRPV arrays, tag pipeline with an operation way and a fill
       way, SECDED, hit detection, forwarding, decision
   * - ``hl_repl``
     - 4 x 2
     - placement scorer, aging
   * - ``hl_pred``
     - 4
     - sampled-set histories and occupancy vectors, signature counters
   * - ``hl_pf``
     - 4
     - superblock prefetcher inside ``hl_bank``: trigger and candidate
       registers, confidence counters, recent-prefetch filter, prefetch queue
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
     - APB decode and register file, injection, maintenance command
       generator (``hl_csr_mnt``), error log and interrupt (``hl_csr_err``),
       event counters (``hl_csr_cnt``)
   * - ``hl_pwr``
     - 1
     - set dueling engine per bank (``hl_pwr_duel``), way power sequencer
       (``hl_pwr_ways``)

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
     - ``req_*``: line address, index, write data and byte mask, signature, QoS,
       and the line addresses of the second entry and of the line being pushed
     - valid and ready per bank queue head
   * - ``hl_bank``
     - ``hl_xbar_rsp``
     - ``rsp_*``: port, index, line data, error
     - valid and ready
   * - ``hl_xbar_rsp``
     - ``hl_port``
     - ``rsp_*``: index, read line decoded (``rsp_fill``), line data, error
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
       ``fill_*`` fills, ``next_probe_hit``, ``mnt_probe_hit``, ``mshr_free``,
       ``target_free``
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
   * - ``hl_csr``
     - ``hl_pwr``
     - ``pwr_start``, ``pwr_ways_off``, ``sweep_done``
     - events, ``pwr_start`` only while no command or change runs
   * - ``hl_pwr``
     - ``hl_csr``
     - ``pwr_busy``, ``pwr_done``, ``sweep_*`` requests, ``way_off``,
       ``way_sleep``, ``ways_masked``
     - levels, ``pwr_done`` and ``sweep_start`` pulses
   * - ``hl_pwr``
     - ``hl_bank``
     - ``way_off``, ``way_sleep``, ``drain``
     - levels, the same in every bank
   * - ``hl_bank``
     - ``hl_pwr``
     - ``drained``
     - level, no operation from before ``drain`` rose is left
   * - ``hl_bank``, ``hl_wb``
     - ``hl_csr``
     - ``ev_*`` counter pulses, ``err_*`` error reports
     - one report per source per cycle
   * - ``hl_tag``, ``hl_mshr``
     - ``hl_pf``
     - ``trig_*`` trigger record, ``op_ev_*`` and ``fill_ev_*`` filter
       events, ``used_*``, ``late_valid`` and ``unused_count`` line events in
       cycle 5, ``rel_ev_*`` releases
     - events, taken or dropped by ``hl_pf``
   * - ``hl_pf``
     - ``hl_bank``
     - ``pf_*`` queue head and hold views, ``pf_take`` and ``pf_drop`` back
     - valid and take, or drop
   * - ``hl_csr``
     - ``hl_pf``
     - ``pf_en``, ``pf_port_mask``, ``pf_degree``, ``pf_issue_th``,
       ``pf_room_th``, and ``PF_LIMIT`` to ``hl_bank``
     - levels

Slave port
==========

An AR or AW handshake is registered in the port's acceptance queue. In the next
cycle the burst splitter emits the first line request, and after that one line
request per cycle, each into the request queue of the bank its line hashes to.
An unloaded read therefore shows its line request at the head of the bank queue
two cycles after the AR handshake. AR and AW share the splitter by AxQOS, and
alternate when equal, the direction not placed last going first. A direction
can go in a cycle when its next line is ready (for a read, the head of the AR
queue and a free reorder-buffer line, for a write, an assembled line) and the
queue of its bank has a free place at the start of the cycle. When only one
direction can go, it is placed. When both can, the choice is by AxQOS unless
one of them has reached its wait limit. Each direction counts the cycles in
which it could go and the other was placed (``read_wait_reg``,
``write_wait_reg``), clears the count when it is placed, and is placed first
once the count reaches ``QOS_WAIT_LIMIT``. A direction that cannot go keeps
its count. At least one count is zero in every cycle, because the other
direction counts only while this one is placed. Reset clears both counts and
makes writes go first on equal AxQOS. The counts run per line, so each line of
a burst of the lower AxQOS can wait behind at most ``QOS_WAIT_LIMIT`` lines of
the other direction, and the lower direction takes at least one place in
``QOS_WAIT_LIMIT`` + 1 while both can go. A promoted line enters its bank
queue behind the lines before it, and the port then competes at that bank
with the AxQOS of its oldest line, as Quality of service in the interface
states. The checker of the port (``hl_port_chk``) asserts these rules.

Each bank queue holds four line requests and shifts on a pop, so its head and
the entry behind it are registers. Besides the head, the port shows each bank
the second entry of its queue (``req_second_valid``, ``req_second_line_addr``)
and the line it pushes in the current cycle (``req_push_line_addr``, the same
for every bank). The bank forms the holds of the next head from these, as
Admission describes.

A read line request takes a line of the read reorder buffer before it is
issued, and its index in the bank request is that line. Lines of one ARID
return their beats in allocation order. Each line carries a dependency vector
of the older incomplete lines with its ARID, set at allocation, and its beats
wait until that vector is clear. A response for a line whose vector is already
clear bypasses the buffer storage, so its first R beat leaves two cycles after
the response arrives. A burst longer than the buffer streams through it, since
lines are freed as their last beat is sent.

The response arrives with its line decoded (``rsp_fill``, one bit per
reorder-buffer line), and the line arbiter reads that vector with the filled
flags, so no index compare sits in front of it. A line that starts clears its
bit in the other lines' dependency vectors through its one-hot grant and a
per-line flag that marks a line of one beat, without an encoded line number.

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

Beside the index, the crossbar registers the read line of each response
decoded to one bit per reorder-buffer line (``port_rsp_fill``, 64 flops per
port). The index of every bank head is decoded in parallel with the
arbitration, and the vector of the granted head is selected like the data. A
write acknowledgement has an empty vector. The port needs no extra cycle, so
the first R beat of an unloaded hit still leaves two cycles after its response.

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
     - choose one source per way, reserve its resources, register the
       operation
   * - 1
     - tag read
     - tag RAMs and the RRPV row read at the set, write data and byte mask
       sent by admission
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

``hl_tag`` holds the operation registers of cycles 1 to 5 of the operation
way, the cancel of poison lines, the RRPV row written in cycle 5 and the merge
of the two ways' cycle-5 results. The rest of the pipeline is placed in the
following modules.

.. list-table::
   :header-rows: 1

   * - Module
     - Cycles
     - Contents
   * - ``hl_tag_read``
     - 1 to 4
     - tag RAMs and RRPV arrays, initialization sweep, error injection, and
       for each way the SECDED check and correction, merge of queued writes,
       forwarding of tag entries and RRPV rows and tag compare, ``plain_hit4``
   * - ``hl_tag_wq``
     - 5
     - tag write queues and their admission hold
   * - ``hl_tag_place``
     - 1 to 5
     - fill fields of the operation, allocation mask, placement, decision
       and the cycle-5 decision registers, one instance per way
   * - ``hl_repl``
     - 3 to 4
     - placement scoring and aging, in ``hl_tag_place``
   * - ``hl_tag_decide``
     - 4
     - decision by operation kind, with ``hl_tag_mnt`` for maintenance, in
       ``hl_tag_place``
   * - ``hl_tag_fill``
     - 1 to 5
     - operation registers, predictor lookup and RRPV row of the fill way
   * - ``hl_tag_sample``
     - 3 to 5
     - predictor lookup, predicted RRPV in the written row, samples and
       set-dueling events
   * - ``hl_tag_log``
     - 5
     - decision record read by the bound logger (no outputs)
   * - ``hl_tag_issue``
     - 5
     - data-operation queue toward ``hl_data``

Every tag and RRPV write decided in cycle 4 is forwarded to the younger
operations in cycles 1 to 4 of the same set, in both ways, so none decides on a
stale copy. A forwarded entry carries no error.

Placement and decision
----------------------

Both ways instantiate ``hl_tag_place``, which holds every stage the two ways
have in common after the RAMs, so a change to placement or to the decision
reaches both ways with the same timing. The fill way ties the inputs that
only other operation kinds use to constants (kind fill, a full byte mask, no
way, lines or maintenance command) and leaves their outputs open.

.. list-table::
   :header-rows: 1

   * - Cycle
     - Inputs
     - Outputs
   * - 0
     - fill fields of the admitted operation (``adm_fill_id``,
       ``adm_fill_dirty``, ``adm_fill_poison``, ``adm_fill_comp``,
       ``adm_fill_class``, ``adm_fill_zdet``)
     -
   * - 3
     - ``valid3``, ``kind3``, ``port3``, ``tag3``, set state ``entry3`` and
       ``row3``, with ``part_mask`` and ``way_off``
     -
   * - 4
     - operation fields (``valid4`` to ``mnt4``) and checked set state
       (``entry4`` to ``row4``)
     - decision for the log and the predictor (``dec_*``), fill fields and
       ``alloc_mask4`` for the log
   * - 5
     -
     - tag write (``wr_ways``, ``wr_entry``), data operations, MSHR stage,
       fill and victim reports, admission outcome, maintenance outcome, tag
       error report and event pulses

The allocation mask of cycle 3 is the partition mask of the operation's port
without the ways that are off, and is zero unless the operation is a fill.
It is registered into cycle 4 for the log.

The RRPV row and its write enable are registered next to the logic that puts
the predicted RRPV into the row, outside ``hl_tag_place``, because that logic
differs between the ways. The operation way inserts and promotes through
``hl_tag_sample``, and the fill way only inserts. The decision's own row
(``dec_row``) and write enable (``dec_row_en``) leave ``hl_tag_place`` in
cycle 4 for that reason. Each way also keeps its own decision log
(``u_log``), which the bound logger and the tag unit test read.

Fill way
--------

The pipeline has two ways through the same six cycles. The operation way takes
every source as before. The fill way takes fills only. A fill of a sampled set
(Signature predictor and set dueling) enters through the operation way, and
every other fill through the fill way. Both ways can admit in one cycle only
when their sets differ in parity, so each reads its own half of the tag RAMs
and of the RRPV array. Each half therefore has at most one operation in each
of the cycles 1 to 5, whichever way it came through. One fill is offered per
cycle, so at most one fill is admitted in a cycle.

The fill way admits the offered fill under the holds that apply to a fill in
the operation way, and also under these rules:

1. The fill's set is not sampled.
2. No operation of the internal queues waits for the fill's half.
3. No operation of either way was admitted to the fill's set in the cycle
   before.
4. The waiting maintenance operation is not urgent. A maintenance operation is
   never admitted together with a fill, so at most one operation per cycle
   evicts lines and takes victim-buffer entries.
5. The counts hold room for the fill, and for the operation of the internal
   queues admitted beside it (Admission).

The fill way decides after the internal queue choice, from the fill offer, the
internal queue head, the sets admitted in the cycle before, the registered
holds and the counts. When it admits, the port requests whose set lies in the
fill's half are not granted in that cycle, and a port request of the other
half needs room in the counts for itself and the fill. The mask and the
choice of count are applied where the fill choice entered the port grant
before, after the priority maximum (promotion bit above AxQOS), so a port of
the other half wins only when it has the highest priority among the eligible
heads, and the round robin moves only on a grant. The port choice therefore
takes the fill choice at the same point as with one way.

A fill that waits is bounded by the fill's wait count, which Wait limits
describes for both ways.

Every admitted operation holds a place in the tag scrub queue from admission to
cycle 5, so the two ways together admit at most eight operations in any five
cycles. A read miss needs two of them, which gives a ceiling of 0.8 read
misses per cycle and bank, above the 0.5 that 128 B per cycle needs.

Each way has its own copy of the logic after the RAMs: the check and
correction, forwarding, the tag compare, its instance of ``hl_tag_place``
(the placement scorer and aging of ``hl_repl`` and the decision) and the
predictor lookup. The operation kind of the
fill way is the constant fill, so its logic for other kinds is left unused.
Only the operation way has the MSHR stage, the error records, the responses,
the samples and the set-dueling events. A read miss of
a set that is not sampled therefore uses one admission slot of the operation
way and one of the fill way.

Two operations admitted in one cycle are ordered with the operation way first.
This order is used for every state they share.

.. list-table::
   :header-rows: 1

   * - State
     - Order and rule
   * - tag RAMs, tag write queues, RRPV rows
     - different halves, so the two never meet
   * - forwarding
     - each way's cycle-4 decision is forwarded to the younger operations of
       its set in both ways, and the two of one cycle never share a set
   * - data operations
     - the operation way's data operation, then the fill's victim read, then
       the fill's write, at most three in a cycle
   * - victim buffer
     - only the fill way evicts in that cycle, because neither a maintenance
       operation nor a fill is paired with a fill
   * - error records and poison
     - only the operation way takes a record. A placed fill clears its line
       in the records and in queued and in-flight poison operations of its set
       and way in its cycle 5, beside a full-line write of the operation way
   * - tag errors
     - both reports are queued in one cycle, the operation way's first, to
       the tag scrub queue and to the bank's error report queue, which sends
       one report per cycle to the register block, so ``err_*`` still carries
       one report per cycle and each report is counted
   * - predictor
     - two lookups in cycle 3, one per way. Only the operation way takes
       sample places and sends samples, so they stay at one per cycle
   * - set dueling
     - events from the operation way only, because a fill is not counted
   * - fill buffer
     - one fill per cycle is taken from the offer, and its entry is freed at
       its tag write in cycle 5 (``fill_done_*``)
   * - operation log
     - the ``op`` record of the operation way, then that of the fill way,
       after the ``pred`` records and before the ``duel`` records of the cycle

Two operations of one set are never in the same cycle, and a fill never
follows an operation of its set by one cycle. A request of the fill's set can
follow the fill by one cycle in either way and sees its tag and RRPV write by
forwarding, as it did with one way.

The bounds that depend on the number of operations stay as they were. A tag
write queue still holds at most five writes, because a half holds one
operation per cycle. The data operations owed to the data-operation queue stay
at eight, because two operations admitted together need room for both, so the drain of the Way power sequencer still ends within 52 cycles of
the sweep. The tag scrub places stay at eight in the same way (Internal
operation queues). The hit latency is unchanged, because the operation way
keeps its stages, and a port request of the fill's half waits for the fill as
every port request waited for a fill before.

Tag write queues
----------------

Each way's tags are two single-port RAMs, one for the even and one for the
odd sets, each ``NUM_SETS / 2`` deep. A tag write decided in cycle 4 and
registered in cycle 5 goes to the write queue of its half, which has five
entries. Both ways write through the same queues. In every cycle, a half that
no cycle-1 lookup reads writes
its oldest queued entry, and a cycle-5 write to a half with an empty queue and
no lookup goes straight to the RAM. Writes to one half are performed in
decision order. A lookup therefore never waits for a write, and a tag write
costs no admission slot.

A lookup can read the RAM before a queued write of its set has drained. In
cycle 2 every queued write of the operation's set is merged way by way, the
youngest winning, and the cycle-5 write takes priority over the queue.

Five entries are enough because of the admission hold (``wq_hold``, see
Admission). For one half in a cycle ``t``, let ``Q`` be its queued writes,
``W`` be 1 when the cycle-5 tag write goes to the half, and ``P`` be the
number of operations other than reads in cycles 1 to 4 on the half, in either
way. A half holds at most one operation per cycle (Fill way), so ``W`` is at
most 1 and the bound is the same as with one way. The hold
is asserted while ``S = Q + W + P`` is six or more. A read never writes a tag
entry, which is why reads are not counted. Admission applies the hold in the
cycle in which it admits, and the admitted operation is in cycle 1 in the next
cycle.

1. ``S`` never exceeds six. From one cycle to the next, ``W + P`` loses the
   operation that leaves cycle 4 and gains at most the operation admitted in
   ``t``, while ``Q`` gains ``W`` and loses the write made in ``t``. ``S``
   therefore grows by at most one, and only when an operation is admitted to
   the half, which the hold prevents at six.
2. ``Q`` never exceeds five. When cycle 1 does not read the half, the half
   writes one entry whenever ``Q + W`` is not zero, so ``Q`` in ``t + 1`` is
   at most ``S - 1``, which is five. When cycle 1 reads the half, ``Q`` in
   ``t + 1`` is ``Q + W``. The reading operation was admitted in ``t - 1``
   with ``S`` at five or less. If it is a read, ``S`` has not grown since, so
   ``Q + W`` is at most five. Otherwise it is counted in ``P``, so ``Q + W``
   is at most ``S - 1``, which is five again.

The bound is reached. In the 1,024-set run of ``make test-tag_unit`` the odd
queue holds five writes. The tag checker asserts that no queue holds more than
five writes and that no write is queued into a full queue.

Admission
=========

The operation way serves its sources in this order: poison and scrub
operations, fills of sampled sets, maintenance operations, and port requests
by AxQOS with round robin among equals and promotion after
``QOS_WAIT_LIMIT`` cycles. Prefetch operations come after every other source
(Superblock prefetcher). Each port's wait count (``wait_reg``) counts every
cycle in which the port has a request that is not granted, held cycles
included, clears on a grant or while the port has no request, and saturates
at ``QOS_WAIT_LIMIT``. The port is promoted while its count equals
``QOS_WAIT_LIMIT``. A port's priority is its promotion bit above its AxQOS,
and the AxQOS field of a promoted port reads as 0, so promoted ports tie and
share the one round-robin pointer of the port grant. The fill way takes every
other fill as Fill way describes. A maintenance operation waits while the fill
way admits. Fills, maintenance operations and promoted ports that have waited
too long hold the sources that could keep them out, as Wait limits describes.
An operation is
admitted only when it can reserve every place it may fill, as listed below.
Reservations not used are returned at the decision.

.. list-table::
   :header-rows: 1

   * - Source
     - Places reserved at admission
   * - port request
     - one MSHR, one read target, one place in the response queue, one error
       record, one place in each of the two internal operation queues and one
       data operation
   * - fill
     - four victim-buffer entries, one place in the tag scrub queue and two
       data operations
   * - maintenance operation
     - four victim-buffer entries, one place in the tag scrub queue and one
       data operation
   * - data scrub
     - one data operation
   * - prefetch operation
     - one MSHR and one place in the tag scrub queue
   * - poison operation, tag scrub
     - none

The places in the two internal operation queues are counted as Internal
operation queues describes.

Data operations leave the tag pipeline in decision order into the bank's
data-operation queue, up to three in a cycle (Fill way). The queue holds eight
operations, passes them to the data arrays while ``dq_ready`` is high and is
bypassed when empty. Admission counts against it the data operations reserved
by the operations of both ways in cycles 1 to 4, those decided and still held
in the tag pipeline's backlog, and those in the queue. An operation of the
operation way needs room for its own data operations, and a fill of the fill
way for its two. A port request admitted beside a fill of the fill way needs
room for three, and so does a fill admitted beside a data scrub. The count is
formed from registers and never exceeds eight, which ``a_dop_claim`` in the
bank checker asserts. A data scrub waits while no place
is free, even though it outranks every other source. The data arrays drain the
queue without any admission, so the wait always ends.

The choice names its source and carries only the narrow fields of the
operation (kind, set, line address, port, index, signature, fill and
maintenance fields). Write data and byte masks do not pass through it. In every
cycle the bank copies the write data and byte mask of each port whose queue
head is a write, and the line of the fill offer, into registers of
``hl_bank_adm``. In cycle 1 the copy of the source chosen in cycle 0 for the
operation way is sent to it (``adm_wdata``, ``adm_wmask``) and the fill line to
the fill way, each registered into cycle 2, and a read, an internal operation
or a maintenance operation sends zeros. The
payload is first used by the decision in cycle 4. The copies add 2,816 flops to
a bank (four ports of 512 data and 64 mask bits, and one 512-bit fill line),
and 576 flops leave cycle 1 of the tag pipeline.

The MSHR and read-target reservations are counted against ``mshr_free`` and
``target_free``, which show an allocation from the cycle after the MSHR stage.
Every port request in cycles 1 to 3 counts, and so does a miss in cycle 5. A
request in cycle 4 counts unless it hit in cycle 3 while both operations ahead
of it, in either way, were of other sets, and is a read or a write to an
uncompressed line (``plain_hit4``). Nothing is then forwarded to it in cycle 4, so its decision
is that hit, which takes no MSHR. A bank that streams hits therefore holds at
most three reservations, and with four MSHRs free it still admits one hit per
cycle.

No write is ever dropped from a tag write queue. For each half, admission
counts the queued writes, the cycle-5 write to that half and the operations of
both ways in cycles 1 to 4 that may write it. When that count reaches six, no operation on
that half is admitted, reads included, so the half gets cycles without a lookup
and its queue drains. The half is also held while a power-down drain waits for
its older writes (Way power sequencer).
A fill is never admitted in the cycle after any operation on its set in
either way, because that operation's RRPV write would change costs the fill
has already used. A
request whose line is in the fill buffer is held, and so is any later request
to that line, so the hold is age-ordered.

Wait limits
-----------

Every source that can wait has a wait count, and a source whose count has
reached its limit is urgent. While a source is urgent, the bank admits nothing
that could keep it out, apart from poison and scrub operations and an urgent
source ranked above it in the table. All counts and urgent flags are
registers, so the choice reads only registers, the AxQOS fields and the
reservation counts.

.. list-table::
   :header-rows: 1

   * - Source
     - Count
     - Counted cycles
     - Limit
     - Held while the source is urgent
   * - poison and scrub operations
     - none
     - none
     - none
     - none, they rank first
   * - maintenance operation
     - ``count_reg`` of ``hl_bank_mnt``
     - the operation waits, its registered compare meets no line of its
       superblock or set, and it is not admitted
     - ``MAINT_WAIT_LIMIT`` (7)
     - fills of both ways and port requests
   * - fill of either way
     - ``fill_wait_reg``
     - the offer is valid and not admitted
     - ``FILL_WAIT_LIMIT`` (8)
     - port requests and maintenance operations that are not urgent
   * - port request
     - ``wait_reg`` of the port
     - the port has a request that is not granted
     - ``QOS_WAIT_LIMIT`` (32)
     - every grant to a port that is not promoted, and every grant in a cycle
       in which a promoted port is not a candidate

A fill at its limit is urgent only while no maintenance operation is urgent.
The maintenance count goes on while a fill is urgent, so a waiting operation
is still admitted in its eighth admissible cycle at the latest, as the
interface states.

An urgent fill still obeys the rule that no fill follows an operation on its
set by one cycle. Because nothing but poison and scrub operations and an
urgent maintenance operation is admitted while it is urgent, that rule holds
it for at most one cycle after each of them.

While any port is promoted, only promoted ports are granted, and a grant is
made only in a cycle in which every promoted port is a candidate (eligible,
with the counts open and not masked by a fill of its half). Every grant made
while a port is promoted is therefore a round-robin choice among a set that
contains it, so each other port passes it at most once, and a promoted port
is granted after at most three grants to other ports, whether or not it is
held in between. A promoted port that is held, or masked by the fill way,
holds every port grant until its hold ends. Every hold of a port request ends
without a port grant, because it waits for a fill, a maintenance operation,
the tag write queue or the sample queue.

A read target served from the fill buffer takes a free place of the response
queue ahead of the port requests (``sv_take``), and a port request is admitted
only when a place is left after it.

The bound of each source is counted from the cycle in which it reaches the
head of its source (for a port request, the head of its bank queue, and for a
maintenance operation, its handshake) to its admission. The memory enters
through two terms, which hold once the master ports drain:

* ``M``, the most cycles from the MSHR stage of a miss to its memory
  response, or for an extraction to its old data.
* ``V``, the most cycles the master port of the bank pair takes to write back
  ``NUM_MSHRS + FILL_ENTRIES + 4`` lines of the bank, which covers four
  victim-buffer entries and the whole-line write-backs that can take entries
  first.

Without admission, every other hold and count except the response places
taken by read targets clears within ``G`` = 64 cycles.

.. list-table::
   :header-rows: 1

   * - Hold or count
     - Clears within (cycles)
     - Because
   * - tag write queue (``wq_hold``)
     - 12
     - five queued writes, one cycle-5 write and four operations in cycles 1
       to 4 are written one per cycle, and the registered hold ends a cycle
       later
   * - tag scrub queue places
     - 5
     - each place is returned by cycle 5
   * - data operations owed
     - 48
     - every owed data operation issues within 48 cycles (Way power sequencer)
   * - error records and data error queue places
     - 52
     - each is returned at the check of its data operation, in s2
   * - sample queue (``sq_full``)
     - 40
     - the sampler drains without admission (Signature predictor and set
       dueling)
   * - response queue, places reserved by port requests
     - 64
     - 16 places, and the crossbar takes a bank's head within four cycles while
       R is ready

The read targets of the fill buffer are served one per cycle when a place is
free, so with at most ``NUM_TARGETS`` of them and a place freed every four
cycles, every target is served within ``52 + 4NUM_TARGETS`` = 308 cycles. An
entry is offered only after its targets are served.

.. list-table::
   :header-rows: 1

   * - Source
     - Bound
     - Full size (cycles)
   * - poison or scrub operation
     - ``G``
     - 64
   * - fill, from the offer
     - ``W_F = FILL_WAIT_LIMIT + 5G + 5V + 44``
     - 372 + 5V
   * - maintenance pass, from the first cycle without a line of its
       superblock or set in the pipeline, the MSHRs and the fill buffer
     - ``W_O = MAINT_WAIT_LIMIT + G + V + 1``
     - 72 + V
   * - maintenance operation, from its handshake, every pass included
     - ``W_M``, below
     - 15,551 + M + 204V
   * - port request
     - ``W_P``, below
     - 38,129 + 5M + 439V

A fill waits for its counted cycles, for the maintenance operation that waits
when it is offered, and then for its own holds and counts (``G + V``). That
operation can take up to four passes, each urgent for at most ``G + V + 1``
cycles and the next one counted 13 cycles later (six for the pass, seven
counted), and each pass can hold the fill for one more cycle on its set. An
operation taken after the offer is outside the fill's bound.

A maintenance operation waits first for every line of its scope to be filled.
Those lines reach the fill buffer within ``M + 10`` cycles of the last MSHR
stage, which is at most five cycles after the handshake, the registered
compare adds two cycles, the targets of the fill buffer take up to 308, and at
most ``NUM_MSHRS + FILL_ENTRIES`` fills are offered before the last of them.
A range clean needs at most four passes, because the four lines of a
superblock lie in at most four ways, and each later pass waits again, six
cycles after the one before.

.. code-block:: none

   W_M = 325 + M + (NUM_MSHRS + FILL_ENTRIES)(W_F + 1) + 4W_O + 18

A port request waits ``QOS_WAIT_LIMIT`` cycles before it is promoted. After
that, with ``N`` = ``NUM_MSHRS + FILL_ENTRIES + 3`` = 43 fills that can be
admitted meanwhile (those in flight and those of the three grants to other
ports), its wait is at most the sum of:

* three grants to other ports
* ``N(W_F + 1)`` cycles taken by fills, each counted in full because a port
  held by the fill buffer waits for every fill ahead of its own
* ``W_M``, for one maintenance operation and all its passes
* ``(N + 8)G`` cycles of holds and counts, one drain for each admission in
  the wait (fills, four maintenance passes, three grants) and one for the
  state at promotion
* ``4(NUM_TARGETS + 3) + 52`` cycles in which the free places of the response
  queue go to read targets
* ``4(M + W_F + 327)`` cycles without a free MSHR or read target, once for
  each of the four grants that can take one, because an MSHR is freed at the
  move of its line, which waits for a fill-buffer entry to be freed by its
  fill's tag write
* ``4(11 + 2(FILL_ENTRIES - 1) + 6)`` cycles of the fill-buffer hold of the
  four ports' lines outside their fills, from the move through the
  compressor (one line every two cycles, six cycles of latency) to the offer,
  and from the admission to the tag write and the registered hold

These waits are outside the bound:

* Poison and scrub operations admitted during the wait. Each takes one or two
  cycles, because tag writers to one half are admitted in at most two cycles
  of four while its queue is full, and can hold a fill of its set for one
  more. The internal queues hold at most 88 of them when the wait begins
  (Maintenance commands in the interface).
* Maintenance operations that the bank takes after the waiting operation
  reached its head. Each adds at most its own bound.
* The drain of a way power-down, which holds a half for at most seven cycles
  (Way power sequencer).
* The memory terms ``M`` and ``V``.
* A lower admission source that the superblock prefetcher will add. It will
  take only cycles in which no other source is admitted, and no source waits
  for it.

The bound is derived from these rules. It is not proved, and the bank checker
asserts each source's limit in every top-level test.

Registered holds
----------------

Every hold of a port request is formed in the cycle before it applies and
registered, so the choice reads registers, the AxQOS fields and the counts.
For each port the bank forms the holds of three views: the head, the second
entry and the line being pushed.

.. list-table::
   :header-rows: 1

   * - Hold
     - Formed in the cycle before from
   * - fill buffer
     - the entries busy in the next cycle, which are the entries busy now
       except one freed now by its fill's tag write, and the line moving in
       now (``next_probe_hit`` of ``hl_mshr_fb``)
   * - maintenance
     - the operation waiting or in flight in the next cycle, which includes
       one taken now and leaves out one admitted now that will not repeat
       (``next_held``, ``next_line_addr`` and ``next_mask`` of
       ``hl_bank_mnt``, compared in ``hl_bank_adm``)
   * - tag write queue
     - the half of the view's set and the registered hold of that half
   * - sample queue
     - whether the view's set is sampled, with the full flag of the cycle in
       which the hold applies

The grant of the current cycle picks the view that becomes the head: the head
when it is not granted, else the second entry when there is one, else the
pushed line. A queue that is empty, or loses its only entry, therefore has the
holds of its new head in the cycle that head appears, and no request waits a
cycle for its holds. An entry that leaves the fill buffer after its write-back
still holds its line for one more cycle.

The write-queue hold of each half is registered in ``hl_tag_wq``
(``adm_hold``). It counts the queue entries of the next cycle, the operations
of both ways in cycles 1 to 3 and the operation admitted now to the half that
may write, and it counts
the operation in cycle 4 as a cycle-5 write whenever that operation is not a
read, because its decision comes too late in the cycle. The registered hold is
therefore never below the exact one, so the bound of Tag write queues still
holds. A half can be held for one more cycle when an operation other than a
read leaves cycle 4 without a tag write. Admission uses the registered hold for
every source.

The bank checker asserts that no port request is granted while the exact
fill-buffer probe or maintenance hold of its head, formed in the same cycle, is
set (``a_fill_hold``, ``a_maint_hold``), and that nothing is admitted to a half
under the exact write-queue hold (``a_write_queue_hold``). The reservation
counts are still formed from registers in the cycle in which they apply.

Maintenance admission
---------------------

The register block sends each bank its maintenance operations over
``mnt_valid`` and ``mnt_ready``. The bank keeps one waiting operation in a
register and raises ``mnt_ready`` only while that register is empty. A range
operation names its superblock by line 0 in ``mnt_line_addr``. A set and way
operation and a clear name ``mnt_set`` and ``mnt_way``.

A waiting operation is admissible when no port request in cycles 1 to 5, no
MSHR and no fill-buffer entry holds a line of its superblock (range) or of its
set (set and way, clear). It also needs room in the tag write queue of its half
(``wq_hold``), four victim-buffer entries, one data operation and a place in
the tag scrub queue, which it reserves as a fill reserves them, and the
decision returns the entries it does not use. Without the first condition a write merged into an
MSHR before a clean would reach memory only after the command completed.
Prefetch operations in cycles 1 to 5 count as port requests here, and a
queued prefetch of a waiting operation's superblock or set is dropped at the
head of its queue.

From the cycle in which an operation waits, port requests to its superblock or
set are not eligible. A port shows the bank only the head of its request queue
for that bank, so the requests behind a held head wait as well and each port
keeps its order. Fills and poison and scrub operations are never held by a
waiting maintenance operation, because they are what empties the MSHRs and the
fill buffer. A held request cannot
merge into an MSHR of the superblock either, so an MSHR that a port with an
empty allocation mask would otherwise keep alive drains.

The compare of the waiting operation against 32 MSHRs, 8 fill-buffer entries
and the port requests in cycles 1 to 5 is registered (``block_reg`` in
``hl_bank_mnt``), and admission uses the result of the cycle before. This is
exact because the operation's address does not change while it waits. A line
held in cycle t was either held in cycle t-1, and then seen by the registered
compare, or belongs to the request admitted in cycle t-1. Such a request was
not held, so it is of another superblock or set, provided the operation already
waited in cycle t-1. The first compare of an operation is therefore made in the
cycle after its handshake and used in the cycle after that, so an operation is
admitted two cycles after its handshake at the earliest, and a bank takes at
most one operation every three cycles. A request in cycle 5 takes its MSHR in
the next cycle and is seen meanwhile as a request in cycle 5, and an MSHR
becomes a fill-buffer entry at a single clock edge, so neither step opens a gap.

A range clean or clean-and-invalidate can need several passes
(``mnt_repeat``, see Maintenance operations). Such an operation stays in the
register with its holds until a pass ends in cycle 5 without ``mnt_repeat``.
After a repeat it waits again under the same rules, and the compare, which went
on during the pass, is already current. Every other operation leaves the
register when it is admitted.

Maintenance operations rank below fills. The wait count (``count_reg``)
counts every cycle in which the waiting operation meets no line of its scope
in the registered compare and is not admitted, whether or not it has room. At
``MAINT_WAIT_LIMIT`` (7) it is urgent, and no fill and no port request is
admitted until it is (Wait limits). The places it needs then come free,
because only poison and scrub operations can be admitted while it waits. An
urgent operation with room is therefore admitted in that cycle unless a
poison or scrub operation takes it. The count restarts with each pass. A maintenance operation is an operation on its set for the rule that no
fill follows one in the next cycle. Each operation
raises ``mnt_passed`` in cycle 5 of its last pass, the cycle of its tag write,
together with ``mnt_error`` when any of its passes met a tag error. The bank
passes ``way_off`` and ``way_sleep`` to the tag unit and ``way_sleep`` to the
data arrays unchanged.

Miss path
=========

Tag misses pass the MSHR stage in cycle 5 in tag-pipeline order. There the
line address is compared with every MSHR and every fill-buffer entry. A read
that finds an MSHR adds a read target, a write merges under its byte mask and
is acknowledged, and a request that finds the line in the move stage or in the
fill buffer is answered from that line or merged into it. Otherwise a new MSHR
is taken, with the read target or the merged write. A partial write miss
fetches the line and a full-line write does not. A prefetch operation that
finds its line ends without an MSHR, and a demand that finds a line with the
prefetch mark clears it (Superblock prefetcher). Written bytes are kept apart
from memory data, so that a merge and a memory response in one cycle each have
a write port.

An MSHR lives from the MSHR stage until its line moves into the fill buffer.
The line then waits there for its fill, and the read targets are served from
it, so an MSHR is held for the memory latency and four cycles. The table gives
the state of a read miss in each cycle, where cycle 5 is its MSHR stage and R
is the cycle of its R handshake with the memory.

.. list-table::
   :header-rows: 1

   * - Cycle
     - State
   * - 6
     - MSHR valid, read in the read register (``mem_rd_valid``)
   * - 7
     - read in the AR register of the write-back unit (``m_axi_arvalid``)
   * - R + 1
     - data in the R register of the write-back unit (``mem_rsp_valid``),
       written bytes read from the MSHR's buffer
   * - R + 2
     - line in the move stage, MSHR counted in ``mshr_free``
   * - R + 3
     - MSHR free, line in its fill-buffer entry, targets served from it

The R register is the master port's input register, and the written bytes are
held in RAMs behind the RAM wrappers, whose read takes one cycle, so a line
cannot move earlier.

Admission counts an MSHR as taken from cycle 1 of the request that will take it
until the cycle before ``mshr_free`` counts it again, which is R + 1. With a
memory latency of L cycles from the AR handshake to the R handshake, that is
L + 8 cycles, so four banks of 32 MSHRs carry at most 128 * 64 / (L + 8) B per
cycle, 113.8 B per cycle at L = 64.

Memory reads
------------

Each bank offers one memory read at a time from its read register
(``mem_rd_*``). A miss that takes an MSHR and needs memory data is loaded into
the register at its MSHR stage when no MSHR other than the one in the register
waits for its read. A read in the register that is not accepted in that cycle
then returns to the round-robin choice. Otherwise the register is loaded in every cycle by a round-robin choice among
the MSHRs whose read has not been accepted, so a read held by the write-back
hazard table does not block the others. The choice does not see the read
accepted in the same cycle and may load it again, and the register never
offers a read once it has been accepted, so this costs a cycle only when that
read was the only one waiting. The register is kept because it separates the compares of
the MSHR stage from the hazard compare and the AR arbitration of the
write-back unit. A line written whole before its read is accepted needs no
memory data, and its read is dropped. A read accepted in the cycle in which the
line is written whole is waited for, and an MSHR whose read was accepted moves
only after its memory response.

The register holds the chosen MSHR both one-hot and as a number. Its valid
bit is formed when it is loaded, from the state that the chosen MSHR will have
after that clock edge, so every ``mem_rd_*`` output is driven straight from a
flop. The bit is left clear when the choice is the read accepted in the same
cycle and when a write merged in that cycle makes the chosen line whole. An
MSHR that waits for its read is never in the move stage, so a move needs no
term. A new miss loaded at its MSHR stage is
valid unless it sets ``mq_extract_read``, which marks its read as done. The one-hot copy marks the read accepted and tells the MSHR stage
which read the register holds. Whether an MSHR's line has been written whole
is kept in ``full_reg`` beside its byte mask, and the two are written
together, so neither the read choice nor the pick choice waits on a 64-input
AND.

.. list-table::
   :header-rows: 1

   * - Register
     - Contents
   * - ``read_valid_reg``
     - a read is offered (``mem_rd_valid``)
   * - ``read_hot_reg``
     - the chosen MSHR, one-hot, or zero when no MSHR was chosen
   * - ``read_id_reg``
     - the chosen MSHR's number (``mem_rd_mshr``)
   * - ``read_line_reg``
     - the chosen MSHR's line address (``mem_rd_line_addr``)

The write-back unit takes a read when its AR register is free or its AR is
accepted, and drives AR from that register in the next cycle. The AXI ID
carries the MSHR number (Harstad-LLC interface, Master port transactions), and
an MSHR is taken again only after its R handshake.

Moves
-----

The line of an MSHR leaves through the move stage, at most one line per cycle.
A memory response goes straight into the move stage when no MSHR is in the
pick register (below) and the fill buffer has a free entry beyond the one the
move stage may take in the same cycle. The written bytes of the MSHR and a
write merged in that cycle are read in the same cycle, and the line moves in
the next cycle. Because that move is certain, ``mshr_free`` counts the MSHR
from the cycle of the move, one cycle before the MSHR is free. A request
admitted against that count reaches the MSHR stage five cycles later at the
earliest. Every other MSHR is counted from the cycle after its move.

A response that cannot go straight is written into the MSHR's data buffer.
The MSHR then waits, with the extractions whose old data has returned and the
lines written whole before their read was accepted, for the pick register.
That register holds the next MSHR to enter the move stage, both one-hot and as
an MSHR number. It is loaded with a round-robin choice among the waiting MSHRs
when it is empty or its MSHR enters the stage, and when no other MSHR waits, a
response that cannot go straight is loaded in its own cycle. The picked MSHR
enters the move stage once the stage is empty or its line moves, and moves
when a fill-buffer entry is free. An extraction whose old data arrives in
cycle E is therefore in the move stage in cycle E + 3 at the earliest, and so
is a line written whole at its MSHR stage in cycle W in W + 3. A response that
cannot go straight in cycle R + 1 is in the move stage in R + 3 at the
earliest. While the fill buffer is full such MSHRs stay held, and the MSHR
stage still finds them.

The byte mask of the MSHR that enters the stage is taken by an AND-OR tree
from the pick register, or from the decoded MSHR number of the response when
the register is empty. The written bytes are read at the same MSHR in every
cycle with a picked MSHR or a response, whether or not it enters, and the data
buffers are read at the picked MSHR. No arbitration therefore lies between a
register and these reads. The line address of the next memory read is taken
from the one-hot choice of the read arbiter in the same way.

In the move stage the line is formed byte by byte from a write merged in the
cycle it entered, the written bytes, the old data of an extraction and the
memory data, in that order of priority. A request that finds the line there
is answered from it or merged into it, and no target is added. The MSHR is
freed and the line is written into its fill-buffer entry at the same clock
edge, so the MSHR stage and the maintenance probe always find the line in one
of the two.

Read targets
------------

At the move, every read target of the MSHR passes to the fill-buffer entry.
Targets of all entries are served one per cycle over ``sv_rsp_*`` by round
robin over the target slots, with the entry's line as it is in that cycle and
its poison flag as the error. A write merged into the entry before a target is
served is therefore seen by that target, as a write merged into the MSHR is.
An entry is neither offered, written back nor released while it holds a
target.

Lines that are not placed
-------------------------

Every line moves, so a line that will not be filled also waits in the fill
buffer for six cycles and serves its targets there. These are a line whose
miss had an empty allocation mask and a line whose memory read failed. The
decision is made at the end of the wait, takes a write merged in that cycle
into account, and follows these rules in order:

1. A clean line of either kind is released once its targets are served.
2. A dirty line whose miss had an empty mask is written back whole, with
   ``m_axi_wuser`` set when its read failed.
3. A dirty line whose read failed is offered as a poisoned fill.

A line whose memory read failed stays poisoned when a write merges into it, a
full-line write included, because the interface gives that rule for a write
merged into a miss whose master read fails. Its targets are answered with
SLVERR whenever they are served.

Fill buffer
-----------

A fill-buffer entry waits six cycles after the move, so every request admitted
before the move has passed the MSHR stage. A ready entry is then chosen by
round robin into the offer register, which holds its line, payload and fields
for admission, so a fill is offered seven cycles after its move at the
earliest. When the offered fill is taken, the next ready entry is loaded in the
same cycle, so fills can be admitted back to back. The fill-buffer entry is
freed when the fill makes its tag write. The registered fill-buffer hold of
admission (Registered holds) counts an entry released at the end of its wait
for one more cycle, as it does an entry that leaves after its write-back.

Reset clears every MSHR, the read register, the pick register, the move stage,
every read target and every fill-buffer entry.

Maintenance operations
======================

A maintenance operation passes the tag pipeline like every other operation. Its
set is read in cycle 1, checked in cycles 2 and 3, decided in cycle 4 and
written in cycle 5. The bank gives it a command, a scope and a clear flag with
``adm_kind`` set to ``HL_OP_MAINT``.

.. list-table::
   :header-rows: 1

   * - Signal
     - Direction
     - Meaning
   * - ``adm_mnt_op``
     - in, cycle 0
     - 1 clean, 2 invalidate, 3 clean-and-invalidate
   * - ``adm_mnt_range``
     - in, cycle 0
     - 1 for a range operation on the superblock of ``adm_line_addr``, whose
       line index is 0, and 0 for a set-and-way operation on way ``adm_way``
       of set ``adm_set``
   * - ``adm_mnt_clear``
     - in, cycle 0
     - clear of way ``adm_way`` of set ``adm_set`` for power-up, where
       ``adm_mnt_op`` is ignored
   * - ``mnt_done``
     - out, cycle 5
     - the operation made its decision and its tag write
   * - ``mnt_tag_error``
     - out, cycle 5
     - with ``mnt_done``, the operation met an uncorrectable tag error
   * - ``mnt_repeat``
     - out, cycle 5
     - with ``mnt_done``, the bank must admit the same operation again
   * - ``way_off``
     - in, level
     - ways that lookups ignore
   * - ``way_sleep``
     - in, level
     - sleep pins of the ways' tag RAMs

A set-and-way operation acts on way ``adm_way`` whatever superblock it holds. A
range operation acts on the ways that hold its superblock S, found by the tag
compare of a request, where one resident line of any index is enough. Because a
way holds one 64 B line, or several lines of one class, the lines of S can be
spread over up to four ways of the set.

Clean writes back every dirty resident line of the way and clears its dirty
bit, and the line stays resident with its poison bit and its RRPV. Invalidate
drops every resident line without a write-back. Clean-and-invalidate writes
back the dirty lines and drops every resident line. A way that is left without
a resident line is written as the empty entry.

Write-backs leave as the victims of an evicting fill do. One victim operation
(``HL_DOP_VICTIM``) reads the way with the macros of its dirty data lines
enabled and carries the victim list in ``dop_victims``, the data lines in slot
order and then the dirty zero lines. A dirty zero line leaves as 64 zero bytes
without a macro read, and a poisoned line carries its poison flag, which sets
``m_axi_wuser``. The victim addresses are given on ``vic_alloc_*`` in cycle 5
in list order. The operation reserves four victim-buffer entries and one data
operation at admission, and ``res_vb_return`` gives back the entries it did
not use. It takes no MSHR, read target, response place or error record.

Since one victim operation reads one way, a pass of a range operation writes
back the dirty lines of one way only. That way, W, is the lowest way holding S
that has a dirty resident line.

.. list-table:: Effect of one pass of a range operation
   :header-rows: 1

   * - Command
     - Written back
     - Dropped
   * - clean
     - dirty resident lines of W
     - none
   * - invalidate
     - none
     - every resident line of every way holding S
   * - clean-and-invalidate
     - dirty resident lines of W
     - every resident line of W and of each way holding S without a dirty
       line

When a clean or clean-and-invalidate finds dirty lines of S in two or more
ways, ``mnt_repeat`` is asserted with ``mnt_done``. The bank then admits the
same operation again, and it has passed the pipeline only with a pass that
ends without ``mnt_repeat``. Every pass cleans one more way, so a superblock
takes at most four passes. A set-and-way operation and a clear never repeat.

A maintenance operation writes no RRPV. A dropped line keeps its RRPV, which
has no effect, because placement and aging count resident lines only and a
fill sets the RRPV of the line it places.

The maintenance decision is formed in cycle 4 beside the request decision, from
the same forwarded entries and compare results, and the two meet in the final
selection by operation kind. A victim list and its macro enables are built for
every way, with the ranking that ``hl_repl`` applies to an emptied way, and the
list of W is selected by its one-hot choice. The ranking is therefore not in
series with the tag compare and the search for the lowest dirty way. The tag write is forwarded to younger
operations of the set as every tag write is (Tag pipeline).

Tag errors
----------

A correctable error is corrected, and the corrected entry is used and reported
as for a request. An uncorrectable error in any way of the set is reported as
for a request, the record gets ``result=tag_error``, and ``mnt_tag_error`` is
asserted with ``mnt_done``. The operation writes the empty entry to every
faulty way, whose lines are lost, dirty ones included, and acts on the other
ways as above. A faulty way takes no part in the tag compare, so when it held
lines of S a range operation cannot tell, and acts on the readable ways of S
alone. A set-and-way operation on a faulty way only empties it.

Clear
-----

A clear writes the empty entry to way ``adm_way`` of ``adm_set`` without using
what the RAM returned. It reports no tag error of any way of the set, changes
no other way, writes nothing back and returns all four victim-buffer entries.
The RRPVs of the cleared way keep their values, which count again only once a
fill places a line there and sets its RRPV.

Way power
---------

A way set in ``way_off`` is read as empty. Neither of its RAM halves is
selected at the read multiplexer of cycle 2, which then gives the all-zero
codeword, so the way gives no hit, no superblock match and no tag error. The
select is registered per way from ``way_off`` in cycle 1 and adds no gate
after the RAM. It is also removed from the allocation mask
of every fill in cycle 3, even when ``part_mask`` still holds it. The tag
unit never decides a write to an off way, apart from a clear, which writes the
empty entry that the masked read already shows.

``way_sleep`` drives the sleep pin of both tag RAMs of the way. A sleeping RAM
neither reads nor writes and loses its content, and it must not be written
for the wake-up time after its sleep pin falls (see RAM wrappers). A way
therefore leaves ``way_off`` only after it has been cleared in every set, and
the power unit starts the clears only once the wake-up time has passed. A
lookup enables the RAMs of a way only while it is clear in ``way_off``. The
power unit keeps ``way_off`` set from before the sleep pins rise until the
clears have finished, so no lookup reads a sleeping or waking RAM. The RRPV
row holds every way of a set in one word and stays awake. The RRPV array is
split by set parity like the tag RAMs, each half a 1R1W RAM of
``NUM_SETS / 2`` rows that one way reads and one way writes in a cycle.

Reset clears ``way_sleep`` at its first edge, so a way that was asleep is
still waking when reset ends. The initialization sweep therefore waits
``WAKE_CYCLES`` cycles after the last reset cycle before its first write, and
``init_done`` rises ``NUM_SETS + WAKE_CYCLES`` cycles after reset. Queue writes
are blocked until ``init_done``. The data macros need no wait of their own,
because their enables are reset and no data operation is admitted before
``init_done``.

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
its keep value is ``7 - RRPV``. The row also holds the prefetched bit of every
line (Superblock prefetcher), and a prefetch fill is placed only at a
candidate of zero cost. A hit by a read or a write sets the line's RRPV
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

Data arrays
===========

Each bank's data array (``hl_data``) holds ``NUM_WAYS`` ways of four 16 B
macros, one macro column per slot, each macro ``NUM_SETS`` deep and protected
by SECDED. Operations arrive from the tag pipeline in decision order and are
performed in that order. An operation issues from the head of an eight-entry
queue, or straight from the tag pipeline when the queue is empty. The bank
passes an operation to the data array only while ``dq_ready`` is high, which
is registered from the queue holding at most two operations at the end of the
cycle before. The queue therefore never holds more than three, which the data
checker asserts, and the other places are spare.

.. list-table::
   :header-rows: 1

   * - Stage
     - Work
   * - issue
     - queue head or new operation chosen, hazards checked, full-macro write
       data encoded, macro registers loaded
   * - s1
     - macros read or written from their registers
   * - s2
     - way select, SECDED check and correction, response, victim data, error
       events and the data of a late write registered
   * - s3
     - merge and encoding of a late write, late write loaded into the macro
       registers
   * - s4
     - late write performed

An unloaded read answers three cycles after it issues. The macro output is
checked and corrected within s2, so the registers at the macro inputs cost the
read hit no cycle. The response, the victim data and the error events leave
from s2 registers, and only a late write goes on to s3. Its merge and encoding
are kept out of s2 because the check, the correction and the encoder in one
cycle do not meet the clock.

Error events wait in a four-entry event queue (``hl_data_evq``) and leave one
macro per cycle. Every operation that reads macros, a scrub excepted, is
written into the tail entry in s2, and the check only decides whether the
entry is kept. The check therefore drives the queue's pointers but not the
load of its entries. The tail entry is always free, because an operation
issues only while the queue has room for it and for every reading operation
in s1 and s2.

Macro registers
---------------

The enable of every macro is registered on its own. The address, write enable
and write data of each macro column are registered once for every group of
four ways (``GROUP_WAYS``), so that a register drives at most four macros. A
copy loads only for an access to a way of its group, and its write data only
for a write. The copies therefore hold different values and synthesis keeps
them apart.

Synthesized alone (``make synth-hl_data``), the unit's netlist report before
buffering shows a worst slack of -105 ps, from the way select of s2 through
the check into the count of the event queue. The synthesis tool's
placement-aware estimate shows +15 ps, from the count of the operation queue
through the issue choice and the encoder into the write data of the macro
registers.

Partial writes
--------------

A write that covers only part of a macro reads that macro in s1, has it
checked and corrected in s2, merges the new bytes and encodes them in s3 and
writes the macro in s4. A data scrub also reads its macros in s1 and rewrites
in s4 each macro that its check in s2 corrected. Both are late writes. A write
that covers whole macros needs no old data and is written in s1.

A late write holds later operations in three windows, one for each stage that
the late-writing operation spends between its read and its write.

.. list-table::
   :header-rows: 1

   * - Late write in
     - Held operations
     - Hold
   * - s1
     - touching a macro of the late write in the same set and way
     - ``s1_hazard``
   * - s2
     - touching a macro of the late write in the same set and way
     - ``s2_hazard``
   * - s3
     - touching a macro column of the late write, in any set and way
     - ``s3_hazard``

An operation issued while the late write is in s1 or s2 reaches the macros
before the late write does. Without the hold a read would return the data from
before the late write, and a write of whole macros issued one or two cycles
after a scrub would be overwritten with the old data that the scrub corrected.
An operation issued while the late write is in s3 would reach its column in
the same cycle as the late write. The s3 hold uses the late-write mask from
before the error check, so a late write cancelled by an uncorrectable error
still holds its columns for that cycle. The same mask selects the address and
data loaded into the macro registers, and only the enables follow the check.

The response of a partial write is registered in s2 and leaves one cycle
before its late write reaches the macros. The holds keep every later operation
on those macros behind that write, so none can see the old data.

An injected error goes into the first macro write loaded after ``inj_arm``
rises, a late write taking it before an issued write of the same cycle, and
``inj_done`` is raised in the cycle after that write. A late write cancelled
by an error leaves the flip to a write of a later cycle.

Signature predictor and set dueling
===================================

Each bank has one signature predictor (``hl_pred``). It replays a greedy
compressed Belady over a few sampled sets of the bank, in the bank's operation
order, and trains a table of 2,048 3-bit signature counters with the outcome.
The counter of an operation's signature gives the RRPV of every fill (the
insertion value) and of every hit (the promotion value). Set dueling, in
``hl_pwr``, decides per bank whether followers compress their fills.

Sampled sets
------------

Set ``s`` of a bank is sampled when ``s mod 16 = floor(s / 16) mod 16``. At
1,024 sets this gives 64 sampled sets, and in general ``NUM_SETS / 16`` of
them, or set 0 alone at 16 sets or fewer. The sampler row of set ``s`` is
``floor(s / 16)``. Sampling does not depend on set dueling, so a set can be
both sampled and a leader.

An access to a sampled set is a read or a write from a port whose result is a
hit or a miss. A fill that places its line in a sampled set is passed to the
sampler too, to record the size of the filled line. A fill that is not placed,
scrub, poison and maintenance operations and requests that end with a tag
error are not sampled.

History
-------

Each sampled set has a history of the last 64 distinct lines it accessed, kept
in order of their last access, most recent first. An entry holds the fields
below.

.. list-table::
   :header-rows: 1

   * - Field
     - Bits
     - Contents
   * - valid
     - 1
     - entry in use
   * - partial tag
     - 16
     - line address bits ``[4+SET_W +: 14]`` (the low 14 bits of the stored
       superblock tag) above the line index bits ``[1:0]``
   * - signature
     - 11
     - hashed signature of the last access
   * - age
     - 7
     - accesses to the set since the last access of the line, saturating at
       127
   * - size
     - 3
     - size of the line in 16 B units: 4, 2 or 1, and 0 for a zero line

Lines whose partial tags are equal share one entry. A line that is not in the
history is inserted at the front, and when the history already holds 64 valid
entries the last one is removed. Ages take the place of a last access time.
Every access to the set adds 1 to the age of every valid entry, and an age
stops at 127, so an entry that was left for 127 accesses or more can never
count as a short reuse.

Occupancy vector
----------------

Each sampled set also has an occupancy vector of 128 counts, one for each of
its last 128 accesses, in 16 B units, and a position ``now`` (the set's access
count modulo 128). The count at position ``j`` is the
space taken, at that access, by the earlier lines that the greedy compressed
Belady chose to keep. The capacity is the set's data space, ``4 * NUM_WAYS``
units (64 at 16 ways).

A kept line is charged the space it takes in a way as the placement stores it,
that is with the other lines of its superblock and class only. Let ``k`` be the
number of other valid history entries of the set whose partial tag has the
same bits ``[15:2]`` (the same superblock) and, for a line of size 1, 2 or 4,
the same size. For a zero line ``k`` counts the entries of the superblock of
any size. The units ``u`` of a line of size ``z'`` are given below.

.. list-table::
   :header-rows: 1

   * - Size ``z'``
     - ``k`` = 0
     - ``k`` = 1 or 2
     - ``k`` of 3 or more
   * - 4
     - 4
     - 4
     - 4
   * - 2
     - 4
     - 2
     - 2
   * - 1
     - 4
     - 2
     - 1
   * - 0
     - 4
     - 1
     - 1

A compressed line without a sibling of its class therefore takes a whole way,
and a zero line without a line of its superblock takes a way for its tag.
Three lines of 16 B are charged 2 units each, because the count is rounded
down to a power of two, so the charge is never below the space the placement
needs. The greedy Belady thus runs on a model of the superblock-homogeneous
cache, as "Understanding Compressed Caching through the Compressed Optimal"
builds its greedy approximation (section 3.3.4), and not on a cache that would
hold any mix of sizes in a set.

Training
--------

A sampled access with partial tag ``p``, signature ``g`` and size class ``z``
is processed in these steps, in operation order.

1. ``p`` is looked up in the history.
2. When an entry with age ``a``, signature ``g'`` and size ``z'`` is found,
   the interval is ``n = a + 1`` and the units ``u`` follow from ``z'`` and
   the other entries of the history as "Occupancy vector" gives. The
   window is the ``n`` positions ``now - n`` to ``now - 1``, modulo 128. The
   reuse fits when ``a < 127`` and the highest count in the window plus ``u``
   is at most the capacity. When it fits, ``u`` is added to every count in the
   window and ``g'`` is trained up. Otherwise ``g'`` is trained down. The
   entry is removed.
3. When no entry is found and the history holds 64 valid entries, the last
   entry is removed and its signature is trained down, because that access
   was not reused while 64 other lines of the set were seen.
4. Every remaining valid entry ages by 1, saturating at 127.
5. A new entry is placed at the front with ``p``, ``g`` and age 0. Its size is
   ``z`` on a hit, ``z'`` on a miss whose line was found and 4 on a miss whose
   line was not.
6. The count at ``now`` is set to 0, and ``now`` advances by 1 modulo 128.

The size used in step 2 is the one recorded over the interval, from the fill
or the hit before it. A sampled fill with partial tag ``p`` sets the size of
the entry of ``p`` to its own size when the entry is found, and changes nothing
else, so a line that missed is counted at its stored size once it is filled. A
fill whose line is not found changes nothing.

Each sampled access trains at most one counter. A counter moves by 1 and
saturates at 0 and 7, and every training writes its counter even when the value
does not change. Reuses that exactly fill the capacity fit.

Signature counters
------------------

The 16-bit signature ``G`` of a request is hashed to the 11-bit table entry
``g = G[10:0] ^ {G[15:11], 6'b000000}``. A fill uses the signature of the
request that allocated its MSHR. Every counter is 3 after reset, which gives
the SRRIP values below until the counter has been trained.

.. list-table::
   :header-rows: 1

   * - Counter
     - Insertion RRPV
     - Promotion RRPV
   * - 0, 1
     - 7
     - 7
   * - 2, 3
     - 6
     - 0
   * - 4, 5
     - 2
     - 0
   * - 6, 7
     - 0
     - 0

A fill that places its line gives it the insertion RRPV of its signature, in
place of the fixed 6 of "Placement and replacement". A read or write hit sets
the line's RRPV to the promotion value of the signature, in place of 0. A miss
sets no RRPV. Aging and the placement costs are unchanged.

While ``CTRL.PRED_EN`` is clear, every lookup returns insertion 6 and
promotion 0 (plain SRRIP) and no new sample is queued. Samples already queued
are still processed. The histories and counters keep their values.
``PRED_EN`` should be changed only while the banks are idle, because a lookup
and the sample of the same operation read it in different cycles.

Lookup and sampler timing
-------------------------

An operation that may fill or hit asks for its values in cycle 3 of the tag
pipeline (``lk_valid``, ``lk_sig``) and receives both RRPVs in cycle 4, in time
for the decision. The fill way has a lookup port of its own (``lk_fill_valid``,
``lk_fill_sig``, ``lk_fill_insert_rrpv``) with the same timing, served by a
third copy of the counter table that takes every write. The counter table is
read in cycle 3, and a counter write made in the same cycle is forwarded to
both reads.

Every operation admitted to a sampled set that may be sampled (a read, write or
fill) takes a place in the sample queue at admission (``rsv_valid``), and
gives it back in cycle 5 when it is not sampled. Fills of sampled sets take
the operation way only (Fill way), so one place is taken per cycle and one
sample reaches ``hl_pred`` per cycle. The queue has 8 places.
The place is registered in the admission cycle and counted from the next, and
``sq_full`` adds that registered place, so the flag is exact while the path from
the admission choice ends at one register. While all 8 are taken or reserved,
``sq_full`` is asserted and admission holds
every read, write and fill to a sampled set, so no sample is ever dropped.
Samples enter the queue in cycle 5 order.

The sampler takes at most one sample every two cycles, in cycles of one parity.
Its pipeline is counted from the cycle the sample leaves the queue.

.. list-table::
   :header-rows: 1

   * - Cycle
     - Work
   * - P0
     - history and occupancy rows read
   * - P1
     - partial tag compare over the 64 entries, age and fields of the match,
       entries of the same superblock, trained entry chosen, rows registered
   * - P2
     - ``k`` counted up to 3 and ``u`` formed, window mask and compare of each
       count with the capacity less 1, 2 and 4, the compare of ``u`` selected
       and reduced to eight groups of 16, counter row of the trained entry
       read
   * - P3
     - fit, new rows written, counter written

The window maximum is computed as a compare of every count against the
capacity less ``u`` followed by an AND over the window, which is the same test
as the maximum plus ``u``, and is split over P2 and P3. The three compares
against constants are made in parallel with the count of ``k``, so ``u`` only
selects among them. Because the row written
in P3 is read again no earlier than the next P0 after it, a sample waits in the
queue while the sample that left two cycles before it is of the same set.
Samples of one sampled set therefore leave at most every four cycles, and
samples of different sets every two.

The history and occupancy rows sit in single-port RAMs, which read in P0 and
write in P3, so reads and writes fall in cycles of opposite parity. The counter
table is kept three times in 1R1W RAMs of 128 rows of 16 counters. Every copy
takes every write. One copy serves the lookups of the operation way, one those
of the fill way and one training. Rows and
counters are cleared to their reset values one row per cycle after reset, in
128 cycles, and ``init_done`` is then asserted. Samples are queued during the
sweep and leave the queue only after it, so no counter is trained before
``init_done`` and every counter holds its reset value until then. A lookup
during the sweep therefore returns the RRPVs of counter value 3 without using
the table, in both ways. This lets the banks open after the tag sweep alone,
which at set counts below 128 is the shorter one.

Pipeline hooks
--------------

The predictor and set dueling meet the tag pipeline at the cycles below.

.. list-table::
   :header-rows: 1

   * - Cycle
     - Stage
     - Hook
   * - 0
     - admission
     - ``rsv_valid`` for a read, write or fill admitted to a sampled set, and
       the hold of such operations while ``sq_full`` is set
   * - 3
     - check
     - ``lk_valid`` for every read, write and fill of the operation way, with
       ``lk_sig`` the signature of the request, or for a fill the signature of
       the request that allocated its MSHR, and ``lk_fill_valid`` with that
       signature for every fill of the fill way
   * - 4
     - decide
     - both RRPVs arrive and are registered with the decision, together with
       the field of the RRPV row that the decision sets
   * - 5
     - write
     - the field takes the predicted value, samples go to ``hl_pred``,
       requests go to ``hl_pwr``, and a miss or extraction takes
       ``duel_compress`` as its compression choice

The decision of cycle 4 writes the SRRIP constants into the RRPV row as
before. For a fill that places its line, and for a read hit or a write hit
performed in place, it also registers a one-hot select of the line's field.
In cycle 5 that field of the row is replaced by the insertion RRPV for a fill
or the promotion RRPV for a hit, through one 2:1 multiplexer per field whose
select comes from a flop. The replaced row is the one written to the RRPV
array and the one forwarded to the operations in cycles 2 to 4. An extraction,
a miss and every other operation set no field.

The placement costs of cycle 3 and the minimum of cycle 4 use the keep values
of resident lines only, and the new line is not resident before its tag write,
so the lookup result is used at the cycle-5 write alone. The counter RAM output
of cycle 4 therefore never enters the placement path, and the cycle-5 path adds
one multiplexer in front of the RRPV write and the forwarding.

The cycle-5 signals to ``hl_pred`` are set as follows.

.. list-table::
   :header-rows: 1

   * - Signal
     - Value
   * - ``op_valid``
     - any operation in cycle 5
   * - ``op_rsv``
     - a read, write or fill of a sampled set, the operations that took a
       place at admission
   * - ``op_access``
     - ``op_rsv``, a read or a write, result hit or miss
   * - ``op_fill``
     - ``op_rsv``, a fill that placed its line
   * - ``op_hit``
     - result hit
   * - ``op_set``, ``op_line_addr``, ``op_sig``
     - set, line address and signature of the operation
   * - ``op_size``
     - 4, 2, 1 or 0 from the class of the hit or placed line

A request with a tag error and a fill that is not placed (empty allocation
mask or tag error) therefore give their place back. ``hl_pwr`` receives
``duel_valid`` for every read or write with a hit or miss result, with its set,
``duel_hit``, ``duel_write`` and, for a read hit, the number of data macros the
hit enables (``duel_macros``, the same count as the hit-macro counter).

Operations to sampled sets are held at admission while ``sq_full`` is set.
Each port offers only its oldest request to a bank, so holding it also holds
every younger request of that port, and the hold keeps age order as the fill
buffer hold does. The offered fill is not taken either, and the fill buffer
offers no other entry until it is. This cannot deadlock, because the sample
queue drains without admission: the sampler takes a queued sample every two
to four cycles, and every place reserved by an operation in the pipeline comes
back or enters the queue by its cycle 5. Nothing in the sampler waits for the
fill buffer, an MSHR or a port, so ``sq_full`` falls within about 40 cycles,
and the fill, which is served ahead of port requests, takes the next place.

``CTRL.PRED_EN`` reaches every bank unchanged. Admission and
``STATUS.INIT_DONE`` wait for the tag sweep only (see "Lookup and sampler
timing" for the predictor sweep).

Counter-write record
--------------------

``hl_pred`` reports every counter write as an event (``cw_valid``,
``cw_entry``, ``cw_value``) two cycles after the table write. That is the cycle
in which the first operation whose lookup saw the new value makes its tag
write, so the operation log holds::

   pred cycle=C bank=B entry=0xEEE value=V

ahead of the ``op`` record of the same bank and cycle. Replayed in log order,
each record then applies exactly before the first operation that used it. The
entry is three hexadecimal digits and the value decimal.

Set dueling
-----------

Set ``s`` is a compressing leader when ``s mod 32 = floor(s / 32) mod 32``, and
a non-compressing leader when ``s XOR NUM_SETS / 2`` is a compressing leader.
At 1,024 sets there are 32 of each, and in general ``NUM_SETS / 32`` of each
with at least one. Reduced set counts down to 32 therefore keep one sixteenth
of the sets as leaders. Below 32 sets the leaders are set 0 and set
``NUM_SETS / 2``, and at 2 sets there is no follower. Above 1,024 sets the two
groups would overlap, so ``NUM_SETS`` is a power of two from 2 to 1,024. Every
other set is a follower.

A miss in a compressing leader compresses its fill and a miss in a
non-compressing leader does not. A miss in a follower compresses when the
bank's dueling state ``comp`` is set. The choice is taken when the miss
reaches the MSHR stage in cycle 5, and travels with the MSHR to the fill. An
extraction takes its choice in the same way, from the set it leaves.
``CTRL.ZERO_EN`` applies to every set alike. ``duel_compress`` is combinational
from the bank's cycle-5 set, so it is valid in the cycle it is used, at the
cost of a route from each bank to ``hl_pwr`` and back.

The epoch is 4,096 requests of the bank, counting every read and write with a
hit or a miss result. It is the same at reduced set counts, where the leaders
keep their share of the sets and so of the requests. Over an epoch six counters
are kept for the leaders.

.. list-table::
   :header-rows: 1

   * - Counter
     - Counts
   * - ``M_c``, ``M_n``
     - read and write misses in compressing and non-compressing leaders
   * - ``H_c``, ``H_n``
     - read hits in each group
   * - ``K_c``, ``K_n``
     - data macros enabled by those read hits (4, 2, 1 or 0 per hit)

The request that completes an epoch decides, with the margin
``D = (M_c + M_n) >> 3``:

1. When ``M_c + D < M_n``, ``comp`` is set.
2. Otherwise, when ``M_n + D < M_c``, ``comp`` is cleared.
3. Otherwise the misses are within the margin. When ``H_c`` and ``H_n`` are
   both above 0, ``comp`` is set only when
   ``4 * K_c * H_n + H_c * H_n <= 4 * K_n * H_c``, which says that the
   compressing leaders enable at least a quarter of a macro fewer per read hit.
4. Otherwise, when only ``H_c`` is above 0, ``comp`` is set, and when only
   ``H_n`` is above 0, it is cleared.
5. Otherwise neither group made a read hit, and the epoch gives no evidence.
   ``comp`` keeps its value, unless the bank's previous decision was also
   taken under this rule and kept ``comp``, in which case ``comp`` is
   cleared.

A flag (``quiet``) records that the last decision kept ``comp`` under rule 5.
Every other decision and reset clear it, and a mode change leaves it.

Every counter and the epoch count restart at 0 with the next request. A
request is counted in the cycle after its cycle 5, and the products of rule 3
are formed by shift and add, one bit of the hit count a cycle. When the
request that completes the epoch reaches cycle 5 in clock cycle ``T``, the
decision is reported in cycle ``T + 17`` and the new state applies from cycle
``T + 18``. The requests of the bank in cycles ``T + 1`` to ``T + 17``
therefore still take the old state. An epoch is far longer than the decision,
so a bank has at most one decision in flight. Each decision is logged after the
``op`` records of cycle ``T + 17``, which is its cycle ``C``::

   duel cycle=C bank=B comp=1 miss_c=M miss_n=M hit_c=H hit_n=H macro_c=K macro_n=K

Replayed in log order, a ``duel`` record applies to every later ``op`` record
of its bank.

Reset sets ``comp``, clears the counters and the epoch count and drops a
decision in flight, so a reset in mid-epoch starts a full epoch.
``CTRL.COMP_MODE`` 1 and 2 force every set, leaders included, off or on. While
the mode is 1 or 2 the counters and the epoch count stay at 0 and ``comp``
keeps its value, and a return to mode 0 starts a new epoch. A request counts
under the mode of its own cycle 5. A decision that is already in flight when
the mode changes still applies, because its epoch was completed in mode 0.

Counting macros as well as misses keeps compression on for a working set that
fits with or without it, where compression still saves data macro energy.

A cold epoch, in which both groups only miss, is not taken as a reason to stop
compressing. A working set that does not yet fit in either group, or that has
not been reused by the end of the first epoch, would otherwise lose
compression for a whole epoch, and the lines filled raw meanwhile stay raw
until they are evicted. Two such epochs in a row clear ``comp``, which bounds
the wait on traffic that is never reused.

On incompressible traffic every read hit in both groups enables 4 macros, so
``K_c = 4 * H_c`` and ``K_n = 4 * H_n``, and the test of rule 3 becomes
``17 * H_c * H_n <= 16 * H_c * H_n``, which fails. Unless the compressing
leaders miss fewer times by more than the margin, a bank clears ``comp`` at its
first decision when both groups hit in the epoch, and at its second when
neither does, 18 cycles after its 8,192nd request. With the accesses shared
equally by the four banks that is the 32,768th access. The requirement of
65,536 accesses is met while every bank receives at least one eighth of the
accesses, and at equal shares each bank then takes four decisions.

Ports of hl_pred
----------------

Cycles are those of the tag pipeline.

.. list-table::
   :header-rows: 1

   * - Signal
     - Dir
     - Width
     - Cycle
     - Meaning
   * - ``pred_en``
     - in
     - 1
     - level
     - ``CTRL.PRED_EN``
   * - ``init_done``
     - out
     - 1
     - level
     - rows cleared after reset, lookups and samples are accepted before
   * - ``rsv_valid``
     - in
     - 1
     - 0
     - a read, write or fill to a sampled set is admitted and takes a place
   * - ``sq_full``
     - out
     - 1
     - 0
     - every place is taken or reserved
   * - ``lk_valid``, ``lk_sig``
     - in
     - 1, 16
     - 3
     - lookup of a fill or a possible hit in the operation way, with its
       signature
   * - ``lk_insert_rrpv``, ``lk_promote_rrpv``
     - out
     - 3, 3
     - 4
     - RRPVs of the signature
   * - ``lk_fill_valid``, ``lk_fill_sig``
     - in
     - 1, 16
     - 3
     - lookup of the fill in the fill way
   * - ``lk_fill_insert_rrpv``
     - out
     - 3
     - 4
     - insertion RRPV of the fill's signature
   * - ``op_valid``, ``op_rsv``
     - in
     - 1, 1
     - 5
     - an operation leaves the tag pipeline, and it holds a place
   * - ``op_access``, ``op_fill``, ``op_hit``
     - in
     - 1, 1, 1
     - 5
     - sampled access, sampled fill, access that hit
   * - ``op_set``, ``op_line_addr``, ``op_sig``, ``op_size``
     - in
     - ``SET_W``, 34, 16, 3
     - 5
     - set, line address, signature, size in 16 B units
   * - ``cw_valid``, ``cw_entry``, ``cw_value``
     - out
     - 1, 11, 3
     - 5 of the first operation to see it
     - counter write

``op_access`` and ``op_fill`` are set only with ``op_rsv``, and an operation
with ``op_rsv`` set and neither of them gives its place back. ``op_size`` is
the size of the hit or filled line, 4, 2, 1 or 0 for a zero line, and is
ignored on a miss.

Ports of hl_pwr
---------------

``hl_pwr`` holds one dueling engine (``hl_pwr_duel``) per bank and the way
power sequencer (``hl_pwr_ways``). Every per-bank dueling
signal is a vector with one slice per bank, bank 0 in the low slice. Cycles are
those of the bank's tag pipeline, and ``T`` is the cycle of the request that
completed the epoch.

.. list-table::
   :header-rows: 1

   * - Signal
     - Dir
     - Width per bank
     - Cycle
     - Meaning
   * - ``comp_mode``
     - in
     - 2, shared
     - level
     - ``CTRL.COMP_MODE``
   * - ``duel_valid``
     - in
     - 1
     - 5
     - a read or write leaves the tag pipeline with a hit or miss result
   * - ``duel_set``, ``duel_hit``, ``duel_write``
     - in
     - ``SET_W``, 1, 1
     - 5
     - its set, whether it hit and whether it is a write
   * - ``duel_macros``
     - in
     - 3
     - 5
     - data macros enabled by a read hit (0, 1, 2 or 4), ignored otherwise
   * - ``duel_compress``
     - out
     - 1
     - 5
     - a miss of ``duel_set`` decided in this cycle compresses its fill
   * - ``duel_comp``
     - out
     - 1
     - level
     - the dueling state ``comp``
   * - ``duel_log_valid``, ``duel_log_comp``
     - out
     - 1, 1
     - ``T + 17``
     - a decision and the state it sets
   * - ``duel_log_miss_c``, ``duel_log_miss_n``, ``duel_log_hit_c``,
       ``duel_log_hit_n``
     - out
     - 13 each
     - ``T + 17``, held
     - ``M_c``, ``M_n``, ``H_c`` and ``H_n`` of the completed epoch
   * - ``duel_log_macro_c``, ``duel_log_macro_n``
     - out
     - 15, 15
     - ``T + 17``, held
     - ``K_c`` and ``K_n`` of the completed epoch

``duel_compress`` depends only on ``duel_set``, the mode and ``comp``, so the
bank can use it for an extraction as well as a miss. Fills, scrubs, poison and
maintenance operations and requests that end with a tag error must not assert
``duel_valid``. The counts stay on their outputs until the next epoch
completes.

The sequencer signals are shared by all banks and have one bit per way where
their width is ``NUM_WAYS``.

.. list-table::
   :header-rows: 1

   * - Signal
     - Dir
     - Width
     - Meaning
   * - ``pwr_start``, ``pwr_ways_off``
     - in
     - 1, ``NUM_WAYS``
     - a power change starts, with ``PWR_CTRL.WAYS_OFF`` as written
   * - ``pwr_busy``, ``pwr_done``
     - out
     - 1, 1
     - a change runs, and its last cycle
   * - ``sweep_start``, ``sweep_clear``, ``sweep_ways``
     - out
     - 1, 1, ``NUM_WAYS``
     - a sweep of every set of every bank starts, a clear (1) or a
       clean-and-invalidate (0), on these ways
   * - ``sweep_done``
     - in
     - 1
     - the generator completed the sweep
   * - ``drain``
     - out
     - 1
     - the sequencer waits for the operations decided before ``way_off`` rose
   * - ``bank_drained``
     - in
     - ``NUM_BANKS``
     - ``drained`` of each bank
   * - ``way_off``, ``way_sleep``
     - out
     - ``NUM_WAYS``
     - ways that lookups ignore, and the sleep pins of their RAMs
   * - ``ways_masked``
     - out
     - ``NUM_WAYS``
     - ways taken out of every effective partition mask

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
reordered. The line itself stays in the entry, so later requests and the
read targets of its MSHR are still served from it, and a fill that is not
placed is written back whole. A clean line whose memory read failed is not
queued at its move, because it may be released without an offer. A write
merged into it during the wait queues it.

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

Placement is decided in two stages, in each way by its own copy. In cycle 3
``hl_repl`` reduces the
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
sends them to the write-back unit one per cycle in list order from s3, each in
its stored form with its class, and a zero line as 64 zero bytes of class 64 B.
A victim operation waits at the head of the data queue while the victim
operation before it is in s1 or s2, and while that one still holds its fourth
victim in the cycle after s2. It therefore issues three or four cycles after
the one before it, and its first victim leaves in the cycle after the last
victim of the one before. A double-bit error in any macro that a victim
operation reads poisons every victim of that operation, because the lines of a
compressed way can share a failing macro.

The write-back unit takes all victim addresses of a fill in the cycle of its
tag write, each into its own victim-buffer entry, and enters them in the hazard
table at once. The fill reserved four entries at admission, and the decision
returns those it did not use. Victim data is stored as it arrives. A compressed
victim is decompressed when it is chosen for the master port. The unit's
``hl_dcmp`` holds one line at a time, so while a line is in it or waits for the
W channel, other compressed victims wait and uncompressed ones still leave.

Compressed victims take the decompressor in the order in which their data
arrived, and of two arriving in one cycle the victim of local bank 0 goes
first. A queue of slot numbers (``hl_bank_mpq``, ``2 * VB_ENTRIES`` deep, with
its head in a register) holds that order. A slot enters it with its victim
data and leaves it when it is issued, so the queue never fills. Only the slot
at the head may be chosen among the compressed entries, and it is chosen ahead
of the round robin of its bank, whose pointer then stays where it is.

Each bank of the pair keeps its next write-back in a pick register, chosen one
cycle ahead among the entries that may leave. Such an entry is loaded, or has
its victim data arriving in that cycle, and is not yet issued. No older entry
holds a write-back of its line, issued or not (the older entry leaves at its
B). A compressed entry must also be the head of the decompressor queue, or
arrive while the queue is empty and no victim of bank 0 enters it in that
cycle, and the decompressor must not be working on a line that it has not
finished. The head of the queue takes the pick when it may leave, and the
other entries are chosen by round robin. The choice leaves out the entry now
in the pick register, which may be issued in the same cycle. The pick register
also holds whether its entry is compressed. A pick that is not issued is kept,
unless it is compressed and the decompressor works on an unfinished line, in
which case it is replaced.

The issue takes the pick of one bank, by round robin between the banks, when
the output stage has room, and never takes a compressed pick while the
decompressor-busy register is set. That register is set from the cycle after a
compressed line is issued until that line moves on into the output stage, so
no second compressed line is issued meanwhile. Whether each pick may be issued
is registered from the values of the next cycle, so the busy register does not
reach the issue, and the arbitration over the entries ends at the pick
registers. A victim whose data arrives in cycle t is issued in cycle t + 1 at
the earliest, as with a choice made in the issue cycle, and the unit still
issues one write-back per cycle.

The wait of a compressed victim is bounded as follows when the master port
takes every AW and W in the cycle in which it is offered. A compressed line
issued in cycle s keeps the decompressor busy in cycles s + 1 to s + 10 and
has its AW offered in cycle s + 11. The head of the queue is issued at most 5
cycles after it is ready, that is loaded, not waiting for an older write of
its line, and with the decompressor idle or finished. A victim has at most
``2 * VB_ENTRIES - 1`` compressed lines ahead of it, counting the one in the
decompressor, so its AW is offered at most ``30 * VB_ENTRIES + 1`` cycles
(481 at the full size) after its data arrives. Every line in that order that
waits for the B of an older write of its line adds the wait for that B and 2
cycles. Uncompressed victims are chosen by round robin and do not wait for the
decompressor.

Synthesized alone (``make synth TOP=hl_wb``), the unit at its full size shows a
worst slack of -101.6 ps in the netlist report before buffering, on the search
for free victim-buffer entries into ``line_reg``. The synthesis tool's
placement-aware estimate shows +4 ps, from ``valid_reg`` through the hazard
search into ``mem_rd_ready``, in 13,011 um2. The unit without the decompressor
queue (commit 2f75077), synthesized the same way, gave -111.4 ps into
``tail_reg``, +60 ps on the same estimate path and 12,895 um2.

Each write-back unit has ``2 * VB_ENTRIES`` (32) victim-buffer entries, and
entry e of local bank k is slot ``VB_ENTRIES * k + e``, as in the low bits of
``m_axi_awid``. A whole-line write-back from the fill buffer takes an entry as
a victim does. For the completion of maintenance commands the unit reports two
vectors of one bit per slot to the register block. ``wb_busy`` is high from the
cycle after the slot is taken, by ``vic_alloc_*`` or by a ``wbq_*`` handshake,
until the cycle after its B handshake. ``wb_freed`` is high for one cycle, the
first cycle in which ``wb_busy`` of that slot is low again, so every slot that
is busy in some cycle gets a ``wb_freed`` pulse in a later cycle. A slot is
taken again at the earliest in its ``wb_freed`` cycle. Write-backs of
maintenance operations count in ``CNT[b][5]`` when they leave for the master
port, as every other write-back does.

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

Clock gating
============

The compressor, every decompressor, the signature predictor and the
prefetcher run on a clock that ``hl_clock_gate`` stops while the unit is idle. The enable of each
gate is the unit's work in flight or arriving in the current cycle, so the
edge at the end of a cycle reaches the unit exactly when one of its registers
may change at that edge. Reset opens every gate.

.. list-table::
   :header-rows: 1

   * - Unit
     - Instances
     - Enable
   * - ``hl_cmp``
     - one per bank, in the fill buffer
     - ``in_valid``, ``in_ready`` low, or any stage valid
   * - ``hl_dcmp``
     - one per bank and one per write-back unit
     - ``in_valid`` or any stage valid
   * - ``hl_pred``
     - one per bank
     - the sweep, ``rsv_valid``, ``lk_valid``, ``lk_fill_valid``,
       ``op_valid`` with ``op_rsv``,
       a queued or pushed sample, an issue decision, a sampler stage or a
       counter-write event in flight
   * - ``hl_pf``
     - one per bank
     - a change of ``pf_en`` from its registered copy, or ``pf_en`` with
       ``busy``, ``trig_valid``, ``op_ev_valid``, ``fill_ev_valid``,
       ``rel_ev_valid``, ``used_valid``, ``late_valid`` or a non-zero
       ``unused_count``

A gated unit holds the same state across a stopped period as it would with a
free clock. Every data register of these units loads only with the valid bit
of its stage, and every valid bit is low and stays low while the enable is
low. The predictor's issue phase toggles in every cycle, so it stays on the
free clock and keeps the parity of later issues unchanged. The lookup result
of ``hl_pred`` is combinational from registers that load only with
``lk_valid`` and from the counter RAM output, which changes only on a read,
so it stays valid while the clock is stopped.

The clock of ``hl_pf`` stops while the prefetcher is disabled, as it is from
reset, and while it is enabled and idle, because it takes no trigger and no
event while ``pf_en`` is low and empties itself when ``pf_en`` falls.

The enable of ``hl_pred`` includes ``rsv_valid``, which comes from the
admission choice late in the cycle, and so meets the gate latch with the same
path as the place counter it updates. The other enables are flops and port
valids.

RAM wrappers
============

Every array sits behind ``hl_ram_sp`` (one port) or ``hl_ram_1r1w`` (one read
and one write port). An array of up to 4,096 bits is kept in flops, and a
larger one is tiled onto the ASAP7 macro that gives the smallest total area,
counting a fixed overhead per macro for its halo, ring and pin access. Read
data appears in the cycle after the read and holds until the next read.

.. list-table::
   :header-rows: 1

   * - Parameter
     - Default
     - Meaning
   * - ``DEPTH``, ``WIDTH``
     - 256 by 32 (``hl_ram_sp``), 64 by 64 (``hl_ram_1r1w``)
     - words and bits per word
   * - ``WAKE_CYCLES``
     - ``HL_RAM_WAKE_CYCLES``, 16
     - cycles after the sleep pin falls during which the RAM must not be
       accessed

While ``sleep`` is high the wrapper takes the enables of the array away, and
every word is lost. After ``sleep`` falls the array needs ``WAKE_CYCLES``
cycles before its next access. The ASAP7 ``fakeram`` and ``fakeregfile``
macros have no sleep pin and state no wake-up time, so the default is a figure
chosen for the model, and it must be replaced by that of the macros taped out.
The power sequencer takes the same default (see Way power sequencer).

The simulation model of sleep sits in each wrapper and is left out of
synthesis, which defines ``SYNTHESIS``. Each word records the count of sleeps
at its last write. A read of a word that was not written since the latest
sleep returns X in a four-state simulator and a pattern from a seed in a
two-state one. The seed of each wrapper is drawn from the simulator's seed,
and a plusarg ``+ram_seed=N`` is mixed into it. A read during the wake-up
time returns the same, and a write then is dropped.

The bound checker ``hl_ram_chk`` fails a write while the RAM is asleep or
waking, and a read during the wake-up time.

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

A poison operation must not mark a line that a full-line write or a fill
replaced after the failing read. Each bank keeps 32 error records. Every read
hit, write hit and extraction read takes the next record at its decision, in
decision order, and the bank attaches that record's index to the operation as
it leaves the tag pipeline, in the same order. The index travels with the
operation through the data-operation queues and ``hl_data`` and comes back with
each of its error events.

A full-line write hit and a fill placed in the way clear their line in every
record and in every queued or in-flight poison operation for the same set and
way. The two can decide in one cycle, in the two ways, and each clears its
own set and way. The record of the deciding operation itself is not cleared. A partial
write hit clears nothing, because a partial write never ends the poison of a
line, also when it rewrites the failing macro whole. An extraction or an
eviction takes the line out of the way, and the poison operation leaves out
every line that is no longer held there. The refill of an extracted line is a
fill and clears it. The tag checker asserts both rules
(``a_full_write_clears_records``, ``a_partial_write_keeps_records``).

The first uncorrectable event of an operation queues exactly one poison
operation, whose mask is the set of lines still left in that operation's own
record. The poison operation then marks only the lines left in its mask that
are still in the way with the same superblock. A record is returned with the
last error event of its operation, or by ``done_valid`` when the operation
passes its check without an error, and records are reused in order.

Internal operation queues
-------------------------

Poison and scrub operations wait in two queues of the bank (``hl_bank_iq``).
The tag scrub queue holds 8 entries, one for each tag error reported in cycle
5, and takes the reports of both ways in one cycle, the operation way's first. A set gets no second entry while a scrub of it is queued or in cycles 1 to 5.
The data error queue holds 16 entries, one for each data operation whose check
found an error. The error events of one operation arrive back to back and all
go into the entry opened by the first. An uncorrectable event gives the entry
its poison operation and mask, and each corrected macro adds a scrub of that
macro. The entry is admitted as its poison operation first and then as one
data scrub per corrected macro, lowest macro first, and leaves the queue with
its last operation. Only operations with an error record (read hits, write
hits and extraction reads) open entries. The poison operation of an extraction
read marks the lines left in the way. A victim read queues nothing, because its
lines have left the way at its decision. Tag scrubs are admitted ahead of the
data error queue. A data scrub decides no data operation when its way is set
in ``way_off``, because the way can be asleep or waking by the time the scrub
reaches the macros.

No operation is admitted unless every place it may fill is held for it, so
neither queue can overflow. The places are held as follows.

.. list-table::
   :header-rows: 1

   * - Holder
     - Queue
     - Held from
     - Held until
   * - every admitted operation
     - tag scrub
     - admission
     - cycle 5, where its tag error report is queued or not
   * - every port request
     - data error
     - admission
     - cycle 5, or, when it takes an error record there, until the operation
       passes its check without an error or its first error event opens its
       entry

A maintenance operation, a port request, a poison operation or a data scrub is
admitted only while the queued tag scrubs and the admitted operations of both
ways in cycles 1 to 5 together number fewer than 8, and so is a fill. An
operation admitted beside a fill of the fill way needs them to number fewer
than 7, so the two find two places. A tag scrub frees its queue entry as it
takes its place, so a fill beside it needs no more. A port request also needs the queued data entries, the port
requests in cycles 1 to 5 and the records still waiting for their outcome to
number fewer than 16. Admission holds these sources, reads included, while a
place is missing. A tag scrub operation frees its entry as it takes its place.
A poison or data scrub operation is admitted only while the tag scrub queue is
empty. The operations in flight drain without admission, so its wait for a
place ends within five cycles. Each sum is
formed from registers and is at most the size of its queue in every cycle, which
``a_iq_tag_claim`` and ``a_iq_data_claim`` in the bank checker assert.

A victim read that finds a double-bit error sends the line to the write-back
unit with its poison flag set, so ``m_axi_wuser`` marks it in memory even when
the tag had no poison bit. A partial write whose read finds a double-bit error
writes nothing, answers SLVERR and queues a poison operation.

Maintenance and power control
=============================

The register block (``hl_csr``) holds the maintenance registers and
``PWR_CTRL``, and the command generator (``hl_csr_mnt``) that turns a command
into operations on the four maintenance channels and decides when it is
complete. The way power sequencer (``hl_pwr_ways``) sits in the power unit
(``hl_pwr``) beside set dueling. It holds the way state and asks the
generator for its sweeps over ``sweep_start``, ``sweep_clear`` and
``sweep_ways``, which ``hl_top`` routes back into ``hl_csr``. The generator
takes a sweep request in the cycle it arrives and reports its completion on
``sweep_done``. A software command and a power change never share the
generator, because ``START`` of either is rejected while one runs.

Command generator
-----------------

The command is registered in the cycle of the ``START`` access phase (cycle
A below), together with the scope registers.

For a range command a group register holds bits [31:2] of the superblock
address of the current aligned group of four. Whenever the stage ahead of the
queues is free, the group moves into it with its fold (the exclusive-or of the
fifteen 2-bit fields of bits [31:2]) and the mask of its superblocks that lie
in the range, and the group register increments. Bank ``b`` takes the
superblock of lane ``b ^ fold`` from the stage. The stage moves on only when
every bank it feeds has room, so each bank receives its superblocks in address
order. The increment and the fold are both registered, and the range test
needs only two equality compares, against the first and the last group.

For a set and way command each bank in ``BANKS`` has its own walker, a set
counter and the mask of ways left in that set. It queues one operation per
cycle, the lowest way left first, and reloads the mask at the next set.

Every bank has a four-entry queue whose head drives its channel. A bank that
refuses operations holds back the other banks of a range command only when its
queue is full, and never holds back a set and way command.

.. list-table:: First operation of a command
   :header-rows: 1

   * - Cycle
     - Range command
     - Set and way command
   * - A
     - command and scope registered
     - command and scope registered
   * - A + 1
     - first group in the stage
     - first operation written to the queue
   * - A + 2
     - first operations written to the queues
     - ``mnt_valid``
   * - A + 3
     - ``mnt_valid``
     -

An 8-bit counter per bank counts the operations handed over and not yet
passed. When the walkers, the stage and the queues are empty and every counter
is zero, the last ``mnt_passed`` lies at least one cycle back. The generator
then copies ``wb_busy`` of both write-back units, less that cycle's
``wb_freed``, into a pending vector, clears its bits on ``wb_freed`` and
completes in the cycle the vector is empty. ``WB_SLOTS`` is
``2 * VB_ENTRIES`` per write-back unit, so the vector is 64 bits at the full
size.

Synthesized alone (``make synth-hl_csr``), the register block with the
generator, the error log and the counters meets the 1,875 ps clock with
101.6 ps of slack in 1,569 um2. Its worst path runs from the stage's fold
through the queue-room test into the group increment. The power unit
(``make synth-hl_pwr``) meets it with 267.7 ps in 845 um2, and its worst path
lies in a dueling engine's product register, not in the sequencer.

Way power sequencer
-------------------

``way_off`` and ``way_sleep`` go to all four banks. The effective partition
mask of each port is ``PART_MASK[p]`` gated by the ways masked in the
sequencer, after the registers, so a register write or a ``START`` reaches the
tag pipeline in the next cycle. The read mux returns the register itself.

.. list-table:: Sequencer states
   :header-rows: 1

   * - State
     - Action
     - Next
   * - idle
     - at ``START``, ways down are ``WAYS_OFF`` and not off, ways up are off
       and not in ``WAYS_OFF``, and the masked ways become the ways off or in
       ``WAYS_OFF``
     - down request, up wake, or finish when nothing changes
   * - down request
     - starts a clean-and-invalidate of the ways down in every set of every
       bank
     - down sweep
   * - down sweep
     - at completion of the sweep sets ``way_off`` and ``drain``
     - down drain
   * - down drain
     - waits until every bank reports ``drained``
     - down sleep
   * - down sleep
     - sets ``way_sleep`` and clears ``drain``
     - up wake or finish
   * - up wake
     - clears ``way_sleep`` of the ways up, then waits ``WAKE_CYCLES``
       cycles
     - up request
   * - up request
     - starts a clear of the ways up in every set of every bank
     - up clear
   * - up clear
     - at completion clears ``way_off`` and sets the masked ways to
       ``WAYS_OFF``
     - finish
   * - finish
     - ``PWR_DONE``
     - idle

The ways going down leave the masks before their sweep starts, because a fill
admitted behind the sweep operation of its set must not place a line in them. A
sweep waits for its write-backs like a command, so the data of the last victim
has been read out of the way by then. Once the sweep operation of a set has
been decided, no later operation of that set hits the way, places a line in it
or writes its tag entry. The way is empty and out of every allocation mask, and
the forwarding of cycles 2 to 4 shows the empty entry to the operations right
behind the sweep operation. A data scrub of the way, which does not look at the
entry, decides no data operation once ``way_off`` is set (Internal operation
queues). When the sweep completes, only operations decided before its
completion can still reach the RAMs of the way: a data operation anywhere from
the tag pipeline's backlog to the late write of s4, or a tag write waiting in a
tag write queue. Completion of the sweep waits for neither.

Drain
~~~~~

The sequencer sets ``way_off`` and ``drain`` at the same edge, and the first
cycle with both set is called cycle ``D`` below. ``D`` is the cycle after the
one in which ``sweep_done`` is high. Each bank counts the operations decided
before ``D``, which are the operations in cycle 5 in ``D`` and every operation
ahead of them, and raises ``drained`` once none of them is left. Operations
decided in ``D`` or later are not waited for, so traffic cannot postpone the
sleep.

Every data operation of a bank follows one path in decision order: the tag
pipeline's backlog, the data-operation queue, the data arrays' queue and the
stages s1 to s4. The bank forms the number of data operations on this path
from registers alone (the backlog, which counts the data operations of cycle 5
and those queued behind the tag pipeline, the data-operation queue count, the
data arrays' queue count and the valid bits of s1 to s4). The s3 and s4
valid bits are registers that follow s2 and are kept for this count. In ``D``
the bank loads its older data count with that number less the operation that
leaves s4 in ``D``. In every later cycle in which an operation leaves s4 the
count goes down by one, and it stops at zero. The path keeps its order, so the
operations that leave s4 first are the older ones, and the count is zero from
the cycle after the last of them has left. An operation without a late write
is finished with the macros after s1, and counting it out in s4 costs at most
three cycles.

Each half of a tag write queue also writes in decision order. In ``D`` each
half loads its older write count with the number of writes it holds at the end
of ``D``, which are its queued writes and the cycle-5 write it takes, less the
write it makes in ``D``. The count goes down by one for each later write of the
half until it is zero. A cycle-5 write that goes straight to the RAM is
finished in its own cycle and is not counted. While the older write count of a
half is not zero, the half asserts its admission hold (``wq_hold``, and the registered copy that
admission reads), so cycle 1 stops reading the half one cycle later and the half writes one entry in
every cycle. Without this hold, lookups of one half in every cycle would keep
an older write queued for as long as they last.

``drained`` is high while ``drain`` has been set for at least one cycle and
the older data count and both older write counts are zero. It is low in
``D``, because the counts are loaded in that cycle. The sequencer registers
the four reports and leaves the down drain state in the cycle after it sees
all four high.

The wait is bounded:

* At most 15 data operations are older. Admission keeps the backlog and the
  data-operation queue at eight operations together. The data arrays' queue
  holds at most three (Data arrays), and s1 to s4 hold one each.
* At most eleven of them have not issued in ``D``. Whenever the data arrays'
  queue is empty, ``dq_ready`` is high and the oldest operation upstream is
  offered to the issue, so an older operation never waits for a place. The
  first of them issues by ``D + 3``, and each later one issues at most four
  cycles after the one before it, because a victim read issues at most four
  cycles after the victim read before it (Victims) and a late write holds its
  macro columns for two cycles.
* The last older data operation therefore issues by ``D + 43`` and leaves s4
  in ``D + 47``, and every older data count is zero in ``D + 48``.
* A half holds at most five older writes, because its queue never holds more
  than five at the end of a cycle. Cycle 1 does not read it from ``D + 2``, so
  they are written by ``D + 6``.
* The sequencer sees every report in ``D + 49``, is in the down sleep state
  in ``D + 50`` and has ``way_sleep`` set and ``pwr_done`` high in
  ``D + 51``.

``way_sleep`` therefore rises at most 52 cycles after ``sweep_done``, and a
change that powers no way up raises ``pwr_done`` in the same cycle. The
interface states 64 cycles. The data arrays stop issuing only while an error
event waits, and the event queue reports one macro in every cycle it holds one,
so every cycle of delay comes with an ``ecc_valid`` of that bank and
``way_sleep`` rises at most ``52 + E`` cycles after ``sweep_done``, where ``E``
counts those reports from ``D`` on. ``a_drain_bound`` allows ``D + 62 + E`` and
also counts the errors of operations decided in ``D`` or later. No step waits for a memory channel, because every victim read had
its victim-buffer entries reserved at admission. ``way_sleep`` still rises at
least three cycles after ``way_off``.

The up wake state lasts ``WAKE_CYCLES + 1`` cycles, so the clear sweep is
requested ``WAKE_CYCLES`` cycles after the first cycle with the sleep pins
low, and its first clear reaches a tag RAM some cycles later still.
``WAKE_CYCLES`` of ``hl_pwr`` defaults to ``HL_RAM_WAKE_CYCLES``, as that of
the RAM wrappers does, and the two must stay equal.

Superblock prefetcher
=====================

A read miss that takes a new MSHR names a superblock whose other lines are
often absent, and a compressed way of that superblock often has free slots of
its class. Each bank therefore has a prefetcher (``hl_pf``) that fetches the
other lines of such a superblock and places them only where they displace no
line that replacement would keep. Every line of a superblock maps to one bank
and one set, so ``hl_pf`` sits inside ``hl_bank`` beside the tag pipeline and
needs nothing from the other banks.

A prefetch passes through the bank in five steps:

1. A primary read miss hands its trigger record to ``hl_pf`` in cycle 5.
2. ``hl_pf`` evaluates the trigger against a signature counter and queues up
   to three lines of the superblock, or records them as shadow entries.
3. The head of the queue is admitted as a prefetch operation when admission
   has nothing else to do, looks up its set and, when its line is neither
   resident nor in flight, takes an MSHR marked as a prefetch.
4. The line is read from memory and moves into the fill buffer as any miss
   does. A demand that reaches it on the way clears the mark.
5. A fill that still carries the mark is placed only at a candidate of zero
   cost, with RRPV 6 and the line's prefetched bit set, or is dropped.

While ``PF_CTRL.EN`` is clear nothing triggers, the queue is empty and no
prefetch operation is admitted. Since the prefetched bits are cleared by the
initialization sweep, a bank that was never enabled after reset makes exactly
the decisions of a bank without the prefetcher in every cycle.

Trigger
-------

A read line request is a trigger when, in cycle 5 of the operation way, it has
the result miss and takes a new MSHR at the MSHR stage, the effective
allocation mask of its port read in cycle 4 is not empty, and ``PF_CTRL.EN``
and the port's bit of ``PF_CTRL.PORT_MASK`` are set in that cycle. A read that
joins an MSHR or is answered from the move stage or the fill buffer, a write,
a hit, a tag error, a fill and every internal or maintenance operation does
not trigger.

The tag pipeline forms the record from the corrected and forwarded entries
that its decision uses. In cycle 3 each way registers whether it holds the
request's superblock S, its line states and its free slots, and in cycle 4 the
candidate mask and the room count are formed and registered into cycle 5. The
record is driven from cycle-5 registers and the MSHR stage result, and
``hl_pf`` registers it at the end of cycle 5.

.. list-table::
   :header-rows: 1

   * - Field
     - Bits
     - Value
   * - ``trig_line_addr``
     - 34
     - line address of the demand, whose line index is ``d``
   * - ``trig_sig``
     - 16
     - signature of the request
   * - ``trig_port``
     - 2
     - slave port of the request
   * - ``trig_cand``
     - 4
     - bit ``i`` set when line ``i`` of S is neither valid nor zero in any
       readable way holding S, is not in flight and is not named by a younger
       operation (below), and ``i`` is not ``d``
   * - ``trig_room``
     - 2
     - ``min(max(F - 1, 0), 3)``, where ``F`` is the number of free slots in
       the ways of the mask that hold S with class 32 B or 16 B

A line of S is in flight when an MSHR, the move stage or a fill-buffer entry
holds it in cycle 5 of the trigger, and it is named by a younger operation when
a read, write or prefetch operation of the operation way in cycles 1 to 4 is
to it. In cycle 5 ``hl_mshr`` compares S with every MSHR, the move stage and
every fill-buffer entry, and ``hl_tag`` compares it with the operations in
cycles 1 to 4. The matching line indices are removed from the mask formed in
cycle 4 before the record is registered, so lines that a walk has already
requested are not candidates. ``F`` can reach 9, because a free way of a lower
number wins over a free slot and so S can hold three 16 B ways of one line
each, but no trigger has more than three candidates.

Signature counters and evaluation
---------------------------------

``hl_pf`` keeps 256 confidence counters of 3 bits in flops. The 16-bit
signature ``G`` selects counter ``h = G[7:0] ^ G[15:8]``. The table is written
by up to four training events in one cycle and is loaded whole when the
enable is set, which a RAM behind ``hl_ram_1r1w`` does not allow, and at 768
bits it is well below the size that the RAM wrapper keeps in flops anyway.

The bank also keeps a 5-bit accuracy counter ``A`` (below). It raises both
thresholds by ``r``, which is 0 while ``A`` is 16 or more, 2 while ``A`` is
from 8 to 15, and 4 while ``A`` is 7 or less. The effective thresholds are
``I = min(ISSUE_TH + r, 7)`` and ``R = min(ROOM_TH + r, 7)``. With the reset
values and ``A`` at 7 or less, a trigger queues all its selected candidates
only when its counter is 7 and up to its room count when it is 6, and the
other candidates become shadow entries, through which a signature can still
train up.

A trigger is evaluated in the cycle after it is registered, or later while the
candidate register still holds candidates of an earlier trigger. In the
evaluation cycle the counter ``v`` of ``h`` is read, and the superblock of the
trigger is compared with every filter entry, which gives the mask of
candidates that the filter already holds. An entry that F2 invalidates in the
same cycle is not counted as held. The evaluation then follows these
steps:

1. The candidates of ``trig_cand`` are put in order of their distance
   ``|i - d|`` from the demand line, the higher index first at equal
   distance. For ``d`` = 0, 1, 2 and 3 the orders are 1 2 3, 2 0 3, 3 1 0 and
   2 1 0.
2. Candidates held by the filter are removed from the list. They are skipped,
   and neither queued nor recorded.
3. The first ``DEGREE`` candidates of the list are selected, where a
   ``DEGREE`` of 0 acts as 1. The rest are discarded.
4. When ``v >= I`` every selected candidate is to be queued.
5. Otherwise, when ``v >= R``, the first ``trig_room`` selected candidates are
   to be queued and the others become shadow entries.
6. Otherwise every selected candidate becomes a shadow entry.

The selected candidates go into the candidate register in that order, each
with its action, and the trigger register is free at the end of the cycle. A
trigger that arrives while the trigger register is full and not evaluated in
that cycle is lost, and its demand proceeds as any miss. A trigger with no
selected candidate leaves the candidate register empty. A trigger that passes
cycle 5 in the first cycle with ``PF_CTRL.EN`` set is kept, because the
registers are emptied at the end of that cycle before the trigger is
registered.

The candidate register processes one candidate per cycle, starting in the
cycle after the evaluation. A candidate to be queued is pushed into the queue
and inserted into the filter as a prefetch entry when the queue held fewer than
8 lines at the start of the cycle and the filter has an entry to give. When
the queue is full it is dropped, and when the filter has no entry to give it is
dropped. A shadow candidate is inserted into the filter as a shadow entry when
the filter has an entry to give, and is discarded otherwise. The next trigger
is evaluated in the cycle after the last candidate, so a trigger with ``n``
selected candidates occupies the evaluation for ``n + 1`` cycles.

Recent-prefetch filter
----------------------

The filter holds 32 entries in flops. An entry holds a valid bit, its kind
(prefetch or shadow), a line address and the counter index ``h`` of its
trigger. A prefetch entry stands for a queued or issued prefetch whose outcome
is not known, and a shadow entry for a candidate that the thresholds held back.

A candidate takes the lowest entry that is invalid at the start of the cycle.
When there is none, it takes the first shadow entry at or after the
replacement pointer, counting cyclically, and the pointer moves to the entry
after it. Prefetch entries are never replaced, and an entry that an event
matched in F1 in the cycle before is not taken, so that its F2 update cannot
fall on the new entry. A shadow entry that is replaced trains nothing, so the
churn of the filter cannot take a signature down. A signature whose counter
has fallen earns its way back through shadow entries that a demand reaches.

Events reach the filter from cycle 5 of the tag pipeline, from admission and
from the fill buffer.
Each is registered, compared with every entry in the next cycle (F1), and the
one-hot match is registered. In the cycle after that (F2) the matched entry is
invalidated and its counter trained. An F1 compare leaves out the entries that
F2 invalidates in the same cycle, and also compares with the entry that the
candidate register inserts in that cycle, whose match then names the new
entry. An entry replaced in that cycle is compared as the new entry only, so an
event of the replaced line finds nothing. Selected candidate ``k`` (1 to 3) of
an evaluation in cycle ``E`` is inserted in cycle ``E + k``. A demand of its
line whose F1 compare falls in that cycle or later finds the entry, and one
whose F1 compare comes earlier misses it.

.. list-table::
   :header-rows: 1

   * - Event
     - Source
     - Effect on a matched entry
   * - demand read or write with result hit or miss, at its line
     - operation way, cycle 5
     - counter up by one, entry removed
   * - prefetch operation that does not take an MSHR
     - operation way, cycle 5
     - entry removed
   * - prefetch fill placed
     - either way, cycle 5
     - entry removed
   * - prefetch fill not placed
     - either way, cycle 5
     - counter down by one, entry removed
   * - queue head dropped at admission
     - admission, cycle 0
     - entry removed
   * - marked line released after a failed memory read
     - ``hl_mshr``, end of the fill-buffer wait
     - counter down by one, entry removed
   * - used event, with the signature of the demand
     - operation way, cycle 5
     - no entry, counter ``h`` of the demand's signature up by one

A demand that joins or is served by a prefetch in flight therefore trains its
signature up, and so does a demand that reaches the line of a shadow entry or
of a prefetch still in the queue. A placed prefetch has left the filter, so the
first demand hit on its line (a used event, Prefetched bit) trains the
counter of the demand's own signature up, which is the signature that the
accesses of one walk share. A prefetch operation that takes an MSHR leaves
its entry in place, and every way in which it can end removes the entry, so
no prefetch entry outlives its prefetch. A placed prefetch is judged at its
line from then on (Prefetched bit).

Counters saturate at 0 and 7. The changes that fall on one counter in one cycle
(from the op-way filter event, a used event, the fill-way event and a release)
are summed first and the sum is then saturated. When ``PF_CTRL.EN`` changes
from 0 to 1, every counter is loaded with ``ISSUE_TH`` and ``A`` with 24, and
the filter, the queue and both registers are empty. Reset loads every counter
with 4, the reset value of ``ISSUE_TH``, loads ``A`` with 24 and empties the
filter, the queue and the registers.

Prefetch queue and admission
----------------------------

The queue holds 8 lines in order, each with the port of its trigger. Its head
is offered to the operation way as the lowest source. It is admitted as an
operation of kind ``HL_OP_PREFETCH`` (the code 7) in a cycle in which all of
the following hold:

1. The operation way admits no other source and no port request is eligible.
   No fill is offered, or the offered fill is admitted in the fill way in the
   same cycle, and the prefetch then follows the parity and count rules of a
   port request admitted beside it (Fill way). A fill that waits for any
   reason therefore keeps prefetches out, so that a prefetch of its set
   cannot hold it back by the rule that no fill follows an operation of its
   set.
2. ``mshr_free``, less the MSHR reservations that a port request is counted
   against, is above ``PF_LIMIT.MSHR_RESERVE``.
3. The MSHRs that carry the prefetch mark, together with the prefetch
   operations in cycles 1 to 5, number fewer than ``PF_LIMIT.MSHR_MAX``.
4. The free fill-buffer entries at the start of the cycle, less the MSHRs
   that carry the prefetch mark and the prefetch operations in cycles 1 to
   5, number at least ``FILL_ENTRIES / 2``. Every marked MSHR will take an
   entry at its move, so prefetches never hold more than half of the fill
   buffer. At the default sizes this allows at most four marked MSHRs,
   below the default ``MSHR_MAX``.
5. The tag scrub places hold room for one more operation, and the half of the
   head's set is not under the tag write-queue hold.

A head that fails one of these waits. A head whose registered fill-buffer hold
or maintenance hold is set is dropped instead, in that cycle, whatever the
other sources do. The holds are formed in the cycle before and registered, as
for a port, from three views: the head, the second entry and the candidate
pushed in that cycle (``pf_second_*``, ``pf_push_*``). The prefetch operation
is not held by the sample queue, because it takes no sample place.

A prefetch operation reserves one MSHR and one place in the tag scrub queue,
and nothing else. It takes no read target, response place, error record, data
operation or sample place. It counts against the MSHR reservations of port
requests in cycles 1 to 5 exactly as a read does, ``plain_hit4`` included, and
for the tag scrub places as every admitted operation does. The tag write-queue
hold counts it as a read, because it writes no tag entry. It is an operation
on its set for the rule that no fill follows one in the next cycle, and the
maintenance compare (``block_reg``) counts it with the port requests in cycles
1 to 5.

Prefetch operation
------------------

The prefetch operation reads and checks its set like a read. Its decision in
cycle 4 writes no tag entry and no RRPV, ages nothing, takes no predictor
lookup and makes no sample or set-dueling event.

1. An uncorrectable tag error in the set is handled as for a read, with its
   report, log entry and scrub of the faulty ways, but no response is sent.
   The prefetch ends with the result ``tag_error``. A correctable error is
   corrected and scrubbed, and the prefetch goes on.
2. When its line is valid or zero in a readable way, it ends with the result
   ``hit``.
3. Otherwise the result is ``miss``. When the effective mask of its port read
   in cycle 4 is empty, it ends at the MSHR stage without taking an MSHR.
4. At the MSHR stage, a prefetch whose line an MSHR, the move stage or a
   fill-buffer entry holds ends without taking an MSHR, because it has nothing
   to merge and no target to serve.
5. Otherwise it takes a new MSHR with the prefetch mark and its port, no
   target and no written bytes, and with the compression choice of
   ``duel_compress`` in that cycle, as a miss does. The signature field is
   written only when a demand clears the mark.

Every ending other than step 5 is a drop before memory, and the reserved MSHR
is returned at the decision. A line therefore counts as in flight from the
MSHR stage of its miss to the tag write of its fill, and a prefetch never
reads memory for a line that is resident or in flight. The read of a marked
MSHR is chosen by the same round robin as any other read and waits for an
older write-back of its line in the same way.

Prefetch mark
-------------

The mark is a bit of the MSHR, carried into the fill-buffer entry at the move
and into the offer register. It is cleared, and the line becomes a demand line,
by the first demand read or write that reaches the line at the MSHR stage: a
read that adds a target to the MSHR or is answered from the move stage or the
fill-buffer entry, and a write that merges into any of them. The same clearing
write gives the MSHR or entry the port, the signature and the empty-mask flag
of the demand, as if the demand had been the primary miss, so the demand line
is placed with the demand's mask and insertion RRPV, and its fill record
carries the demand's port and ``index=0x00``. Every request admitted before the
move passes the MSHR stage within the fill-buffer wait, and later requests are
held at admission, so the mark of an entry is final when the entry is offered.

A demand line follows every ordinary rule from then on, including the rules
for a failed memory read (read targets answered SLVERR, a merged write placed
dirty and poisoned). A marked line whose memory read fails is a clean line that
is not placed, and it is released once its fill-buffer wait is over. The
release decision takes a mark cleared in its own cycle into account, as it
takes a write merged in that cycle. Such a line is released as a demand line,
so it counts as used late and not as dropped at the fill, and it sends no
release event, because the demand event removes its filter entry.

Prefetch fill
-------------

A fill whose entry carries the mark is a prefetch fill. It is admitted as a
fill and takes the way of any fill of its set. It takes no place in the sample
queue and is not held by ``sq_full``, because it is not sampled. Its
allocation mask is the effective mask of the port of its MSHR, read in cycle
3.

The candidates, their costs and their order are those of Placement and
replacement. A prefetch fill of class c is placed at the first candidate whose
cost is 0, in order of way and then of the candidate list. When such a
candidate is a free slot of a way that holds S in class c (32 B or 16 B) and
the free slots of class c are kept for demand lines (below), it is left out. A
prefetch fill with no such candidate, with an empty mask or with an
uncorrectable tag error in its set is not placed, and its fill-buffer entry is
freed at its tag write. A zero-cost candidate evicts only lines at RRPV 7. The
highest RRPV of the set is then 7, so a prefetch fill never ages the set.

The free slots of class c are kept when ``F_c <= D``. ``F_c`` counts the free
slots of the ways in the fill's mask that hold S in class c, so a prefetch
never takes the last slot of its class that a demand line of the same class
could use. ``D`` is the
number of demand lines of S in flight, which are the lines of S whose primary
miss, extraction or mark-clearing demand passed cycle 5 before the prefetch
fill and whose fill did not, leaving out lines whose demand had an empty mask.
In the log these are the lines of S with a read or write record that precedes
the fill, has a non-empty ``alloc`` and has ``result=miss`` with ``join=0``,
``extract=1``, or ``join=1`` on a line whose MSHR a prefetch took, with no
fill record and no ``fbrel`` record of the line between the two. A fill with
its record in cycle ``C`` counts a line whose ``fbrel`` record is in cycle
``C - 2`` or later, because the entry is valid in the cycle of its record and
the compare is made in cycle 3 of the fill.

``D`` is exact at cycle 3 of the fill. A fill is never admitted in the cycle
after an operation of its set, so every older operation of the set has reached
cycle 5 by then, and none passes cycle 5 between cycle 3 and cycle 5 of the
fill. In cycle 3, ``hl_mshr`` compares the fill's superblock with every MSHR
and fill-buffer entry that has no mark and no empty-mask flag and is not freed
by a tag write in that cycle, and with a read or write in cycle 5 of the
operation way that has a non-empty mask and takes a new MSHR, extracts or
clears a mark. The OR of the matching line indices is registered as a 4-bit
mask. One compare serves both ways, since at most one fill is in cycle 3. In
cycle 3 ``hl_repl`` keeps for each way, beside its cheapest candidate, the
earliest zero-cost candidate and the earliest zero-cost candidate that is not
such a free slot. In cycle 4 ``F_c`` is summed over the mask for the fill's
class, saturating at 4, and compared with the count of the registered mask, the
lowest way with a candidate of each kind is found, and the comparison selects
one of the two.

A placed prefetch line gets RRPV 6, in place of the predictor's insertion
value, and its prefetched bit set. The fill takes no predictor lookup. It is
clean and unpoisoned, because a line with a merged write or a failed read is
a demand line or is not offered. It clears its line in the error records and
in queued and in-flight poison operations, as every placed fill does. Its
victims are written back and counted as those of any fill, and it counts as a
fill in ``CNT[b][4]``. A prefetch operation counts in no ``CNT`` counter.

Prefetched bit
--------------

Each line has a prefetched bit beside its RRPV, in the same row of the RRPV
array. The row of a set grows from ``NUM_WAYS * 12`` to ``NUM_WAYS * 16`` bits
(192 to 256 at 16 ways). The RRPVs keep bits ``[NUM_WAYS*12-1:0]``, and the
prefetched bit of line ``i`` of way ``w`` is bit ``NUM_WAYS * 12 + 4w + i``,
so ``hl_repl`` reads the RRPVs at the same place. The bits are written,
forwarded and initialized with the row. They steer no decision, so they need
no check bits, as the RRPVs have none.

A placed prefetch fill sets the bit of its line, and every other placed fill
clears it. A read hit or a write hit, performed in place or extracting, on a
resident line with the bit set is a used event, and a hit that writes the row
clears the bit. A resident line with the bit set that an evicting fill or a
maintenance operation removes from the tags is an unused event. Only the unused
events of fills train the accuracy counter, and those of maintenance
operations, power-down sweeps included, are only counted, because they say
nothing about the prefetches. A line lost with a faulty way is neither. The bit
of a line that is not resident is never read, so a removal does not write it,
and a maintenance operation still writes no RRPV row.

Used and unused events come from the decision of cycle 4 and are registered
into cycle 5, and a used-late event (a demand that clears a mark) comes from
the MSHR stage in cycle 5. The operation way gives at most one used or
used-late event per cycle. Only one operation per cycle evicts, and it removes
lines of one way or of one superblock, so at most four unused events arrive in
one cycle.

Accuracy counter
----------------

The accuracy counter ``A`` (0 to 31) of the bank is trained at the line. The
used and used-late events and the unused events of fills in cycle 5 of one
clock cycle are registered into ``hl_pf``, which in the next cycle sets
``A = min(max(A + used + late - unused, 0), 31)``. An evaluation in clock cycle
``X`` therefore sees the events of the operations that were in cycle 5 in
cycle ``X - 2`` or earlier. Drops at the fill and before memory do not train
``A``. The signature counters learn from the filter and from used events
which signatures predict well, and ``A`` raises the thresholds of every
signature while the placed prefetches of the bank are mostly evicted unread.

Enable and limits
-----------------

Register fields reach the banks in the cycle after the APB access phase. The
port mask and the enable are read in cycle 5 of a trigger, the degree and the
thresholds at evaluation, and ``PF_LIMIT`` at admission. Lowering
``MSHR_MAX`` below the number of marked MSHRs cancels nothing and only stops
admission.

Only a change of ``EN`` from 0 to 1 reloads the counters, and a write of 1 to
a set ``EN`` changes nothing. In the first cycle with ``PF_CTRL.EN`` clear, no
head is offered and no
candidate is processed, and at the end of that cycle the trigger register,
the candidate register, the queue, the event registers and the filter are
emptied. The queued lines and the
candidates to be queued are counted as dropped before memory, and the trigger
is lost. The F2 stage still trains its counter in that cycle, which has no
later effect because the counters are loaded again when ``EN`` is set. The
filter's replacement pointer returns to entry 0 with the filter. Events that
reach ``hl_pf`` in the first cycle with ``EN`` set are taken and train the
counters after the load. Prefetch operations already admitted complete, marked MSHRs read
memory and are filled by the rules above, and the prefetched bits keep their
values and their events. While the enable is clear ``hl_pf`` takes no trigger
and no event.

Counting
--------

The six counters of ``PF_CNT[b][k]`` take these increments in one cycle, each
from registers of the bank.

.. list-table::
   :header-rows: 1

   * - Counter
     - Source
     - Increment per cycle
   * - issued
     - prefetch operation that takes an MSHR, cycle 5
     - 0 or 1
   * - used
     - used event, cycle 5
     - 0 or 1
   * - used late
     - used-late event, cycle 5
     - 0 or 1
   * - unused
     - unused events, cycle 5
     - 0 to 4
   * - dropped at the fill
     - prefetch fill not placed in either way, cycle 5, and a marked line
       released after a failed read
     - 0 to 2
   * - dropped before memory
     - prefetch operation ending without an MSHR, cycle 5, and from
       ``hl_pf`` (full queue, no filter entry, admission drop, disable)
     - 0 to 12

Every queued line ends in one of issued and dropped before memory, and every
issued prefetch in one of used late, dropped at the fill and placed.

Ports of hl_pf
--------------

Cycles are those of the tag pipeline.

.. list-table::
   :header-rows: 1

   * - Signal
     - Dir
     - Width
     - Cycle
     - Meaning
   * - ``pf_en``, ``pf_port_mask``
     - in
     - 1, 4
     - level
     - ``PF_CTRL.EN`` and ``PF_CTRL.PORT_MASK``
   * - ``pf_degree``, ``pf_issue_th``, ``pf_room_th``
     - in
     - 2, 3, 3
     - level
     - ``PF_CTRL.DEGREE``, ``ISSUE_TH`` and ``ROOM_TH``
   * - ``trig_valid``, ``trig_line_addr``, ``trig_sig``, ``trig_port``,
       ``trig_cand``, ``trig_room``
     - in
     - 1, 34, 16, 2, 4, 2
     - 5
     - trigger record. ``hl_pf`` takes a trigger only with ``pf_en`` and the
       port's bit of ``pf_port_mask`` set
   * - ``op_ev_valid``, ``op_ev_kind``, ``op_ev_line_addr``
     - in
     - 1, 2, 34
     - 5
     - filter event of the operation way: 0 demand, 1 prefetch ended without
       an MSHR, 2 prefetch fill placed, 3 prefetch fill not placed
   * - ``fill_ev_valid``, ``fill_ev_placed``, ``fill_ev_line_addr``
     - in
     - 1, 1, 34
     - 5
     - prefetch fill of the fill way
   * - ``rel_ev_valid``, ``rel_ev_line_addr``
     - in
     - 1, 34
     - end of wait
     - a marked line released after a failed memory read
   * - ``used_valid``, ``used_sig``
     - in
     - 1, 16
     - 5
     - a used event and the signature of its demand
   * - ``late_valid``, ``unused_count``
     - in
     - 1, 3
     - 5
     - a used-late event, and the unused events of an evicting fill
   * - ``pf_valid``, ``pf_line_addr``, ``pf_port``
     - out
     - 1, 34, 2
     - 0
     - queue head
   * - ``pf_second_valid``, ``pf_second_line_addr``
     - out
     - 1, 34
     - 0
     - second entry of the queue, low whenever ``pf_valid`` is
   * - ``pf_push_valid``, ``pf_push_line_addr``
     - out
     - 1, 34
     - 0
     - line pushed into the queue in this cycle
   * - ``pf_take``, ``pf_drop``
     - in
     - 1, 1
     - 0
     - the head is admitted, or dropped by a hold
   * - ``ev_pf_dropped``
     - out
     - 4
     - the cycle of the drops
     - lines dropped before memory inside ``hl_pf``
   * - ``busy``
     - out
     - 1
     - level
     - a register of ``hl_pf`` holds work: the trigger, lost or candidate
       register, the queue, an event register, or an F2 stage that holds a
       match or a used event. Filter entries alone are not work
   * - ``gate_enable``
     - out
     - 1
     - level
     - the enable of the clock gate of ``hl_pf``: reset, a change of
       ``pf_en``, or ``pf_en`` with ``busy`` or any input event
   * - ``log_*``
     - out
     -
     -
     - fields of the ``pft``, ``pfcand``, ``pfdrop``, ``pfflush``, ``pfload``
       and ``pfc`` records, with one ``pfcand`` slot and four ``pfc`` slots
       in each cycle. ``log_cand_action`` is 0 queue, 1 shadow, 2 full, 3
       nofilter. ``log_lost_*`` carries a trigger lost on arrival, and
       ``log_pft_*`` with ``log_pft_lost`` set one emptied by the disable

The MSHR count of condition 3 and the demand-line compare are in
``hl_mshr``, and the admission conditions in ``hl_bank_adm``.
``ev_pf_dropped`` and the ``log_*`` outputs are formed from the registers of
``hl_pf`` and its inputs for the cycle in which the events are decided, and
``hl_bank`` registers the counts on the free clock. They are zero in every
cycle in which the gate of ``hl_pf`` is closed, because every drop is decided
in a cycle in which ``busy`` or a change of ``pf_en`` holds the gate open, and
the bound checker of ``hl_pf`` (``hl_pf_chk``) asserts it.

Pipeline timing
---------------

Every step ends in a register, and the paths that a step adds in the tag
pipeline run beside those it already has.

.. list-table::
   :header-rows: 1

   * - Cycle
     - Unit
     - Work, registered at the end of the cycle
   * - trigger 3
     - ``hl_tag``
     - per way, S held, line states and free slots of class 32 B or 16 B
   * - trigger 4
     - ``hl_tag``
     - candidate mask, ``F`` over the mask read in cycle 4, ``trig_room``
   * - trigger 5
     - ``hl_tag``, ``hl_mshr``
     - MSHR stage, superblock compare with the MSHRs, the fill buffer and
       cycles 1 to 4, trigger record into the trigger register of ``hl_pf``,
       events into the event registers
   * - evaluation
     - ``hl_pf``
     - hash, counter read (256 to 1 of 3 bits), filter compare of S over 32
       entries, thresholds, order and split into the candidate register
   * - candidate
     - ``hl_pf``
     - filter victim choice (32-entry priority with rotation), insertion,
       queue push
   * - F1
     - ``hl_pf``
     - compare of up to four event lines with 32 entries and the inserted
       entry, one-hot matches and their counter indices, the hash of a used
       event
   * - F2
     - ``hl_pf``
     - entries invalidated, counters updated by summed, saturated changes
   * - admission 0
     - ``hl_bank_adm``
     - registered holds of the head, conditions 1 to 5, take or drop
   * - fill 3
     - ``hl_mshr``, ``hl_repl``
     - demand-line mask, the two zero-cost candidates of each way
   * - fill 4
     - ``hl_tag``
     - ``F_c`` and its compare with ``D``, the two lowest-way choices and the
       select

The evaluation is the longest step, a 256-to-1 read followed by a 3-bit
compare and the ordering of four lines, in parallel with a 32-bit compare over
32 entries. A trigger reaches the queue in the cycle after its evaluation, so
its first prefetch can be admitted in cycle 5 + 3 of the trigger at the
earliest.

Operation log
-------------

The prefetcher adds one operation kind and eight records to the bank's
operation log. Prefetch records of a bank and cycle follow its ``op`` and
``duel`` records, in the order ``pfreg``, ``pfload``, ``pfflush``, ``fbrel``,
``pft``, ``pfcand``, ``pfdrop``, ``pfc``.

A prefetch operation writes an ``op`` record with ``op=pf``, its line, the port
of its trigger, ``index=0x00``, ``result`` (``hit``, ``miss`` or
``tag_error``), ``way`` (the hit way, else 0), ``alloc`` and, with
``tag_error``, ``inval``. With ``result=miss`` it adds ``issued=1`` when it
took an MSHR and ``issued=0`` otherwise. Every fill record adds ``pf``, 1 for a
prefetch fill, and ``conv``, 1 when the fill's MSHR was taken by a prefetch and
a demand cleared its mark. A fill with ``pf=1`` adds ``free`` (``F_c``
saturated at 4) and ``keep`` (``D``), decimal.

.. list-table::
   :header-rows: 1

   * - Kind
     - Written
     - Fields
   * - ``pfreg``
     - in the first cycle in which a new value of ``PF_CTRL`` or
       ``PF_LIMIT`` reaches the bank, and at the end of reset
     - ``ctrl`` and ``limit``, eight hexadecimal digits each
   * - ``pfload``
     - in the first cycle with the enable set
     - ``value`` (``ISSUE_TH``), decimal
   * - ``pfflush``
     - in the first cycle with the enable clear, when the trigger register,
       the candidate register, the queue, the event registers or the filter
       holds anything
     - ``dropped``, the lines counted as dropped before memory, decimal
       (0 when only a trigger, shadow candidates or filter entries are
       discarded)
   * - ``fbrel``
     - in the last cycle of a fill-buffer entry that leaves without a fill
       (a line whose miss had an empty mask, or whose memory read failed),
       marked or not
     - ``line`` and ``pf`` (1 when the line still carries the mark)
   * - ``pft``
     - for every trigger, in its evaluation cycle, or in the cycle after its
       cycle 5 when it is lost, or in the first cycle with the enable clear
       when it is still in the trigger register then
     - ``line``, ``port``, ``entry`` (two hexadecimal digits), ``value``,
       ``acc``, ``issue`` (``I``), ``roomth`` (``R``), ``degree`` (the
       register field, 0 included), ``cand``,
       ``room``, ``held``, ``queue`` and ``shadow`` (one hexadecimal digit
       each), or ``line``, ``port`` and ``lost=1``
   * - ``pfcand``
     - for every selected candidate, in its cycle in the candidate register
     - ``line``, ``action`` (``queue``, ``shadow``, ``full`` or
       ``nofilter``) and ``slot``, the filter entry taken (decimal, or ``-``
       when none). A candidate to be queued that meets a full queue is
       ``full`` whatever the filter, and any other candidate that finds no
       filter entry is ``nofilter``
   * - ``pfdrop``
     - for a head dropped at admission
     - ``line`` and ``hold`` (``fill`` or ``maint``)
   * - ``pfc``
     - for every signature counter that one or more events train in a cycle,
       also when it saturates, as one record in the slot of the first of those
       events. The slots are in the order operation way, used event, fill
       way, release
     - ``entry``, ``value`` after the write and ``delta`` (signed decimal),
       the sum of the events' changes before saturation

Every record also has ``cycle`` and ``bank``. A ``pfc`` record of cycle ``C``
applies from the evaluations of cycle ``C + 1``, and a lost ``pft`` record
follows the evaluated ``pft`` record of its cycle.

Reference model
---------------

The model keeps its own copy of the prefetcher of each bank: the trigger and
candidate registers, the 256 counters, ``A``, the 32 filter entries with the
replacement pointer, the queue, the F1 and F2 stages and the marked lines. It
applies ``pfreg`` records from their cycle and steps the copy cycle by cycle
by the rules of this section, with the events taken at the cycles of the
``op`` and ``fbrel`` records that cause them. From the log it takes only what
depends on admission timing, as it does for every operation: the cycle of
each prefetch operation (its ``op`` record's cycle less 5) and of each
``pfdrop`` record, which pops the head of its queue. It predicts and checks
every other prefetcher record and field, which are the following:

1. which read records are triggers, which triggers are lost, the cycle of
   every evaluation and every field of every ``pft`` record, ``held``
   included,
2. every ``pfcand`` record with its action and filter entry, and the
   ``pfload``, ``pfflush`` and ``pfc`` records,
3. that each prefetch operation and each ``pfdrop`` names the head of the
   queue in its admission cycle, and each prefetch operation's ``result`` and
   ``issued``,
4. the ``pf``, ``conv``, ``free`` and ``keep`` fields of every fill, and the
   placement, victims and RRPVs of every prefetch fill,
5. every prefetched bit, ``A``, and the six ``PF_CNT`` counters of every bank.

The formal jobs ``tag`` and ``mshr`` must drive the prefetch operation kind,
the prefetch mark and prefetch fills from free inputs of their wrappers, as
they drive the other kinds, so that properties 1 and 4 (each line resident at
most once, no two MSHRs own one line) are proved for prefetches without the
register path. Each job must also cover a placed prefetch fill and a demand
that clears a mark, so that the proof is seen to reach them. The reset
``PF_LIMIT`` admits no prefetch at ``NUM_MSHRS`` of 8 or less, so a simulation
at such a size must write ``PF_LIMIT`` before it sets ``EN``.
