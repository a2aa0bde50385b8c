=========================
Harstad-LLC interface
=========================

Harstad-LLC is a 4 MiB, 16-way memory-side system-level cache. It sits between
the SoC interconnect and the memory controller, sees physical addresses and is
not coherent. Requests arrive on four 256-bit AXI4 slave ports, misses and
write-backs leave on two 512-bit AXI4 master ports, and software reaches the
control and status registers through an APB4 port. Everything runs on one
clock, ``clk``, with one synchronous active-low reset, ``rst_n``.

Lines are stored uncompressed (64 B) or compressed to 32 B or 16 B, and an
all-zero line is held in its tag alone. A signature predictor chooses the
replacement priority of every placed line and hit, and set dueling decides per
bank whether lines are compressed. A superblock prefetcher, off at reset, can
read the other lines of a superblock in which a read misses. Software can clean
and invalidate lines by address range or by set and way, and can power down
ways.

Parameters
==========

.. list-table::
   :header-rows: 1

   * - Parameter
     - Default
     - Meaning
   * - ``NUM_SETS``
     - 1024
     - sets per bank, a power of two from 2
   * - ``NUM_WAYS``
     - 16
     - ways per set, 4 to 16
   * - ``NUM_MSHRS``
     - 32
     - miss status holding registers per bank, 2 to 32
   * - ``FILL_ENTRIES``
     - 8
     - fill-buffer entries per bank
   * - ``NUM_TARGETS``
     - 64
     - read targets per bank shared by its MSHRs
   * - ``VB_ENTRIES``
     - 16
     - victim-buffer entries per bank, at least 4
   * - ``RSPQ_DEPTH``
     - 16
     - bank response queue depth
   * - ``ROB_LINES``
     - 64
     - read reorder-buffer lines per slave port
   * - ``WR_LINES``
     - 16
     - assembled write lines per slave port
   * - ``QOS_WAIT_LIMIT``
     - 32
     - cycles a port may wait at a bank, and lost turns of a read or write
       line at a port's splitter, before it is promoted

The fixed sizes are four slave ports, four banks, two master ports, 40-bit
addresses, 256-bit slave data, 512-bit master data, 8-bit IDs and 16-bit
AxUSER. Every unit elaborates at 2 sets, 4 ways and 2 MSHRs per bank.

Ports
=====

Signals of the four slave ports and the two master ports are packed into
vectors, port 0 in the least significant field. For example ``s_axi_araddr``
is ``4*40`` bits wide and bits ``[79:40]`` belong to slave port 1.

.. list-table:: Clock, reset and interrupt
   :header-rows: 1

   * - Signal
     - Dir
     - Width
     - Description
   * - ``clk``
     - in
     - 1
     - clock, 533 MHz target
   * - ``rst_n``
     - in
     - 1
     - synchronous reset, active low
   * - ``irq``
     - out
     - 1
     - level interrupt, ``IRQ_STATUS & IRQ_ENABLE`` is non-zero

.. list-table:: Slave port p (AXI4), width per port
   :header-rows: 1

   * - Signal
     - Dir
     - Width
     - Description
   * - ``s_axi_awid``, ``s_axi_arid``
     - in
     - 8
     - transaction ID
   * - ``s_axi_awaddr``, ``s_axi_araddr``
     - in
     - 40
     - byte address
   * - ``s_axi_awlen``, ``s_axi_arlen``
     - in
     - 8
     - beats minus one
   * - ``s_axi_awsize``, ``s_axi_arsize``
     - in
     - 3
     - bytes per beat, 1 to 32 B (0 to 5)
   * - ``s_axi_awburst``, ``s_axi_arburst``
     - in
     - 2
     - FIXED, INCR or WRAP
   * - ``s_axi_awlock``, ``s_axi_arlock``
     - in
     - 1
     - ignored, answered OKAY
   * - ``s_axi_awcache``, ``s_axi_arcache``
     - in
     - 4
     - ignored
   * - ``s_axi_awprot``, ``s_axi_arprot``
     - in
     - 3
     - ignored
   * - ``s_axi_awqos``, ``s_axi_arqos``
     - in
     - 4
     - priority, 15 highest
   * - ``s_axi_awregion``, ``s_axi_arregion``
     - in
     - 4
     - region, part of the default signature
   * - ``s_axi_awuser``, ``s_axi_aruser``
     - in
     - 16
     - load-PC signature
   * - ``s_axi_awvalid``, ``s_axi_awready``, ``s_axi_arvalid``, ``s_axi_arready``
     - in, out
     - 1
     - address handshakes
   * - ``s_axi_wdata``
     - in
     - 256
     - write data
   * - ``s_axi_wstrb``
     - in
     - 32
     - byte strobes
   * - ``s_axi_wlast``, ``s_axi_wvalid``, ``s_axi_wready``
     - in, in, out
     - 1
     - write data handshake
   * - ``s_axi_bid``
     - out
     - 8
     - response ID
   * - ``s_axi_bresp``
     - out
     - 2
     - OKAY or SLVERR
   * - ``s_axi_bvalid``, ``s_axi_bready``
     - out, in
     - 1
     - write response handshake
   * - ``s_axi_rid``
     - out
     - 8
     - read ID
   * - ``s_axi_rdata``
     - out
     - 256
     - read data
   * - ``s_axi_rresp``
     - out
     - 2
     - OKAY or SLVERR
   * - ``s_axi_rlast``, ``s_axi_rvalid``, ``s_axi_rready``
     - out, out, in
     - 1
     - read data handshake

.. list-table:: Master port m (AXI4), width per port
   :header-rows: 1

   * - Signal
     - Dir
     - Width
     - Description
   * - ``m_axi_awid``, ``m_axi_arid``
     - out
     - 8
     - transaction ID, see Master port transactions
   * - ``m_axi_awaddr``, ``m_axi_araddr``
     - out
     - 40
     - 64 B aligned line address
   * - ``m_axi_awlen``, ``m_axi_arlen``
     - out
     - 8
     - always 0
   * - ``m_axi_awsize``, ``m_axi_arsize``
     - out
     - 3
     - always 6 (64 B)
   * - ``m_axi_awburst``, ``m_axi_arburst``
     - out
     - 2
     - always INCR
   * - ``m_axi_awcache``, ``m_axi_arcache``
     - out
     - 4
     - always 4'b0011 (normal, bufferable)
   * - ``m_axi_awprot``, ``m_axi_arprot``
     - out
     - 3
     - always 0
   * - ``m_axi_awvalid``, ``m_axi_awready``, ``m_axi_arvalid``, ``m_axi_arready``
     - out, in
     - 1
     - address handshakes
   * - ``m_axi_wdata``
     - out
     - 512
     - write-back data
   * - ``m_axi_wstrb``
     - out
     - 64
     - always all ones
   * - ``m_axi_wuser``
     - out
     - 1
     - poison, the line holds data that failed ECC or a memory read
   * - ``m_axi_wlast``, ``m_axi_wvalid``, ``m_axi_wready``
     - out, out, in
     - 1
     - write data handshake, ``wlast`` always 1
   * - ``m_axi_bid``, ``m_axi_bresp``, ``m_axi_bvalid``, ``m_axi_bready``
     - in, in, in, out
     - 8, 2, 1, 1
     - write response
   * - ``m_axi_rid``, ``m_axi_rdata``, ``m_axi_rresp``, ``m_axi_rlast``, ``m_axi_rvalid``, ``m_axi_rready``
     - in, in, in, in, in, out
     - 8, 512, 2, 1, 1, 1
     - read data

.. list-table:: APB4 register port
   :header-rows: 1

   * - Signal
     - Dir
     - Width
     - Description
   * - ``s_apb_psel``, ``s_apb_penable``, ``s_apb_pwrite``
     - in
     - 1
     - APB control
   * - ``s_apb_paddr``
     - in
     - 12
     - byte address, bits [1:0] ignored
   * - ``s_apb_pwdata``, ``s_apb_pstrb``, ``s_apb_pprot``
     - in
     - 32, 4, 3
     - write data, strobes (partial writes honoured), protection ignored
   * - ``s_apb_prdata``, ``s_apb_pready``, ``s_apb_pslverr``
     - out
     - 32, 1, 1
     - read data, ready, error on an unmapped address

Address mapping
===============

A 40-bit address ``A`` splits into the byte offset ``A[5:0]``, the line index
within its 256 B superblock ``A[7:6]`` and the 32-bit superblock address
``S = A[39:8]``. The line address is ``A[39:6]``.

The bank is the exclusive-or of the sixteen 2-bit fields of ``S``::

   bank = S[1:0] ^ S[3:2] ^ S[5:4] ^ ... ^ S[31:30]

With ``SET_W = log2(NUM_SETS)`` the set index is ``S[2 +: SET_W]`` and the
stored tag is ``S[31 : 2+SET_W]`` (20 bits at the full size). Bank, set and
tag give back the whole address because
``S[1:0] = bank ^ S[3:2] ^ ... ^ S[31:30]``. The four superblocks of an
aligned group of four fall in four different banks, and a stride of any power of
two superblocks visits all four banks.

Banks 0 and 1 send their misses and write-backs to master port 0, banks 2 and 3
to master port 1.

Slave port behaviour
====================

Bursts
------

Every AXI4 burst type is accepted: INCR of up to 256 beats, WRAP of 2, 4, 8 or
16 beats, and FIXED of up to 16 beats, at any size from 1 to 32 B, with any
start address. Beats of a narrow or unaligned transfer use the byte lanes that
AXI4 assigns to their address. A burst is split into line requests, one for
each run of consecutive beats in one 64 B line. A WRAP burst that starts inside
a line and wraps back into it therefore requests that line twice, once before
and once after the wrap. A FIXED read burst makes one line request whose data
is returned on every beat. A FIXED write burst makes one line request in which
later beats overwrite the bytes of earlier ones. Bursts that cross a 4 KiB
boundary are not legal AXI4 and are not checked; they are split by line as
usual.

Write strobes are honoured byte by byte. A write line request with no strobe
set is still performed as a write of zero bytes, marks the line dirty like any
other write and is acknowledged.

AxLOCK is treated as a normal access and answered OKAY, never EXOKAY. AxCACHE
and AxPROT are ignored: every access is cacheable.

Signature
---------

Each line request carries a 16-bit signature. When bit p of ``SIG_SRC`` is set
the signature of port p is AxUSER. When it is clear, the signature is
``{p[1:0], AxREGION[3:0], A[39:30]}``. The signature is used only by the
replacement predictor and never changes a result.

Quality of service
------------------

Inside a port, AR and AW compete for the burst splitter by AxQOS, higher first,
and alternate when equal. The splitter places at most one line request per
cycle, and a direction whose next line request can be placed in its bank queue
is placed in every cycle in which the other's cannot. A direction whose next
line request could have been placed in its bank queue but lost the splitter to
the other direction ``QOS_WAIT_LIMIT`` times since it was last placed is placed
first in the next cycle in which both could go, whatever the two AxQOS values,
so each line of a burst waits behind at most ``QOS_WAIT_LIMIT`` lines of the
other direction.
``QOS_WAIT_LIMIT`` must be at least 1. At each bank the four ports compete by the AxQOS of
their oldest waiting line request, round robin among equal values. A port that
has waited ``QOS_WAIT_LIMIT`` cycles at a bank is promoted. Promoted ports are
served ahead of every port that is not, round robin among themselves whatever
their AxQOS, so a promoted port that can be admitted in consecutive cycles is
admitted after at most three admissions of other ports. A port's wait count
clears when its request is admitted or while it has none. Maintenance and
internal operations of the bank are served ahead of port requests, with one
admission slot in eight guaranteed to maintenance except while poison and
scrub operations take those slots (Maintenance commands gives the bound).

Responses
---------

.. list-table::
   :header-rows: 1

   * - Event
     - Response
   * - normal read or write
     - OKAY
   * - read of a line that is poisoned in the cache
     - SLVERR on every beat from that line
   * - read that finds an uncorrectable data error
     - SLVERR on every beat from that line, the line is then poisoned
   * - read or write whose set has an uncorrectable tag error
     - SLVERR, the access is not performed
   * - partial write to a line whose old data is uncorrectable
     - SLVERR, no byte is written, the line is poisoned
   * - read miss answered by a master read with SLVERR or DECERR
     - SLVERR on every beat from that line
   * - write merged into a miss whose master read fails
     - OKAY at the merge, the line is kept poisoned
   * - full-line write to a poisoned line
     - OKAY, the poison is cleared
   * - partial write to a poisoned line
     - OKAY, the bytes are written and the line stays poisoned
   * - memory write-back answered with an error
     - no slave response, logged with an interrupt

A write burst is answered SLVERR when any of its line requests was answered
SLVERR. Each R beat carries the response of the line it reads. DECERR and
EXOKAY are never returned.

Ordering
--------

The block behaves as a memory. The rules below give the outcome wherever
requests can meet on one address or one resource. Where a rule says the order is
free, either outcome is correct and the testbench accepts both.

.. list-table::
   :header-rows: 1

   * - Requests that meet
     - Outcome
   * - reads with one ARID on one port
     - R data returns in AR order, each burst's beats in address order
   * - reads with different ARIDs on one port
     - order free, beats of different IDs may interleave at line boundaries
   * - writes with one AWID on one port
     - performed in AW order, B returned in AW order
   * - writes with different AWIDs on one port, same bytes
     - performed in AW order, B order free
   * - writes from different ports, same bytes
     - order free, the later one in bank admission order wins, and every
       later read returns that winner
   * - a read and a write to the same bytes
     - a read whose AR handshake follows the write's B handshake returns the
       written data or newer data. Otherwise the order is free, and the read
       returns either the old or the new bytes, each byte from one of the two
   * - read after read on one line
     - a later read never returns older data than an earlier read whose R was
       complete before the later AR handshake
   * - a write racing a clean or clean-and-invalidate command
     - for a command that is not empty, a write whose B handshake precedes
       the command's start is in memory when the command completes. A write
       whose B handshake follows the start may be in memory or only in the
       cache at completion, and a later read returns its data in either case
   * - a write racing an invalidate command
     - a write whose B handshake precedes the start is dropped when its line
       is dirty in the tags as the operation passes, which is the purpose of
       the command. A write whose line request passes the tag pipeline after
       the operation is kept. For a write between the two the order is free,
       and each of its line requests is kept or dropped as a whole
   * - a read racing a maintenance command
     - the read returns the data it would return without the command, except
       for a line that an invalidate drops. A read of such a line that passes
       the tag pipeline before the operation returns the cached data, and one
       that passes after it returns memory's data
   * - a request to a superblock or set whose maintenance operation waits
     - the request is held at bank admission and admitted after the
       operation, in age order with the other held requests, so requests to
       one line keep their order
   * - a request racing a partition-mask change
     - the mask of the requesting port is sampled when a miss passes the tag
       pipeline, and an empty mask means the line will not be placed. The mask
       is sampled again when the fill passes the tag pipeline, and an empty
       mask then also leaves the line unplaced. The change never loses or
       duplicates data

Misses to one line
------------------

A miss takes a miss status holding register (MSHR) for its line, and a later
miss to the line joins the MSHR while one is held. An MSHR whose line is placed
is held until its fill passes the tag pipeline. Some MSHRs leave without a
fill: those of a miss whose port's effective mask was empty when it passed the
tag pipeline, and those whose memory read fails with no write merged. A read
miss or a partial write miss reads memory and holds its MSHR at least until
the R handshake of that read. A miss that writes the whole line reads nothing
and may leave at once. No time is stated by which an MSHR that leaves without a
fill has left, because it can wait for a fill-buffer entry, which in turn can
wait for room in the victim buffer while the master W channel is stalled.

In this section an MSHR stands for the whole stay of the line in the miss path.
The MSHR number that ``m_axi_arid`` carries can be taken again by another
miss once the line's data is complete and the line has moved into the fill
buffer, which is never before the R handshake of its read.

A later read miss that joins such an MSHR ends with it, so its line is not
placed either and the read is answered with the MSHR's data and response. A
write that joins an MSHR whose memory read has failed, before the MSHR has
left, is merged as one that joined before the R handshake: the line is filled
dirty and poisoned, the write is answered OKAY and its bytes are written back
with the line (Responses). This holds for a full-line write too, so no
written byte is lost. A later miss that passes the tag pipeline after the MSHR has left
takes a new MSHR, reads memory again and is placed by its own mask. Which of the
two happens is free for a miss that passes the tag pipeline after the R
handshake of that read, or after the AW handshake of the write-back of a miss
that wrote the whole line. A later read of the line then hits only if the
second miss took a new MSHR.

Latency and bandwidth
---------------------

An unloaded read hit on an uncompressed line gives its first R beat at most
14 cycles after the AR handshake, and on a compressed line at most 23 cycles
after it. A read hit on a zero line is no slower than one on an uncompressed
line. Each port sustains one R beat per cycle. At the default parameters, four
ports reading hits spread over the banks keep at least 90% of R cycles busy
when their masters never stall R.

Every accepted burst is answered exactly once, by its last R beat or its B. A
slave port answers within a stated time when these conditions have held in
every cycle since the port was last idle, with no burst outstanding and no
line request open:

* R and B are ready.
* W is valid whenever an accepted write burst still owes W beats.
* Every line request of the port is answered at most ``L`` cycles after the
  port places it in its bank queue. A bank may hold a request at the head of
  the queue for part of that time.

Let ``R`` be ``ROB_LINES``, ``W`` be ``WR_LINES``, ``P`` the largest number of
beats of a burst accepted since the port was last idle and ``Q`` the smaller of
``P`` and 64. When every one of those bursts has had the same AxQOS, a read
burst is answered at most ``T_R`` cycles after its AR handshake, and a write
burst at most ``T_W`` cycles after its AW handshake:

.. code-block:: none

   T_R = 4Q(2L + Q + 2) + L + Q(R(R + 1)/2 + 1) + 1
   T_W = 4P + 8Q(L + 1) + 5W(L + 1) + 5L + W(W + 1)/2 + 9

``P`` is at most 256, so ``Q`` = 64 and ``P`` = 256 give the bound for bursts
of any length, at the default sizes ``T_R`` = ``513L + 150081`` and ``T_W`` =
``597L + 1761``. With bursts of at most two beats (``Q`` = ``P`` = 2) they are
``17L + 4195`` and ``101L + 249``.

With any mix of AxQOS values the bound is ``T_RM`` for a read burst and
``T_WM`` for a write burst, where ``K`` is ``QOS_WAIT_LIMIT``:

.. code-block:: none

   T_RM = 4Q((K + 2)L + Q + K + 1) + L + Q(R(R + 1)/2 + 1) + 1
   T_WM = 4P + 4Q(K + 2)(L + 1) + 5W(K + 1)(L + 1) + 5L + W(W + 1)/2 + 9

At the default sizes they are ``8705L + 158017`` and ``11349L + 12513`` for
bursts of any length, and ``273L + 4443`` and ``2917L + 3065`` with bursts of
at most two beats. Each line request can lose the splitter to ``K`` line
requests of the other direction, and each of those can fill its bank queue
again for up to ``L`` cycles. ``T_RM`` and ``T_WM`` are at least ``T_R`` and
``T_W``, so they also hold when every burst has the same AxQOS. The AxQOS
values of the other ports act on the port only through ``L``.

A line request is answered when the response crossbar takes its response
from the bank. Every source of a bank is admitted within a bound in cycles
under any traffic, and a port request within ``W_P`` cycles of reaching the
head of its bank queue (microarchitecture, Wait limits). A request has at most
three older requests of its port ahead of it in that queue. After admission a
miss reaches its MSHR stage within 5 cycles and has its memory response ``M``
cycles later. Its line moves into the fill buffer within 10 cycles once an
entry is free. Entries are freed, after the read targets of the fill buffer
have taken up to 308 cycles, by the tag writes of up to ``NUM_MSHRS`` fills
ahead of it, each within ``W_F + 6`` cycles. Its read target is then served
within 308 cycles, and the response leaves the queue within 64 more. A hit is
answered sooner. Therefore

.. code-block:: none

   L = 4W_P + M + 695 + NUM_MSHRS(W_F + 6)

At the default parameters (4 banks, 1,024 sets, 16 ways, 32 MSHRs, 8
fill-buffer entries, 64 read targets, 16 victim-buffer entries, a 16-place
response queue and ``QOS_WAIT_LIMIT`` = 32) this gives, in cycles,

.. code-block:: none

   L = 165307 + 21M + 1916V

Two terms depend on the memory and hold once the master ports drain. ``M`` is
the most cycles from the MSHR stage of a miss to its memory response (for an
extraction, to its old data), and ``V`` the most cycles the master port takes
to write back ``NUM_MSHRS + FILL_ENTRIES + 4`` lines of the bank. With ``L``
in the formulas above, the bounds for bursts of any length are:

.. list-table::
   :header-rows: 1

   * - Bound
     - Cycles at the default parameters
   * - ``T_R``
     - 84,952,572 + 10,773M + 982,908V
   * - ``T_W``
     - 98,690,040 + 12,537M + 1,143,852V
   * - ``T_RM``
     - 1,439,155,452 + 182,805M + 16,678,780V
   * - ``T_WM``
     - 1,876,081,656 + 238,329M + 21,744,684V

These bounds leave out the cycles taken by poison and scrub operations after
data or tag errors, by maintenance operations that a bank takes during the
wait, and by the drain of a way power-down, as the microarchitecture lists.
They are derived from the admission rules and are not proved. No bound is
stated for the block as a whole.

Master port transactions
========================

Every master transaction is a single 64 B beat. ``m_axi_arid`` is
``{1'b0, bank[0], mshr[5:0]}`` and ``m_axi_awid`` is
``{1'b1, bank[0], entry[5:0]}``, where ``bank[0]`` selects between the two banks
of the master port. Reads may return in any order. Write-backs of one line leave
in order, and a later one is issued only after the earlier B. A read of a line is
issued only after every earlier write-back of that line has its B. ``m_axi_wuser``
is set when the written line is poisoned. An R or B with SLVERR or DECERR is an
error. The memory model in the testbench must answer every transaction once.

Line compression
================

A line is compressed when it is placed by a fill or a refill. It is coded as
sixteen 32-bit words, where word ``i`` is bytes ``4i`` to ``4i + 3`` of the
line, least significant byte first. The words are coded in order, word 0 first,
and each word takes the first code of the table below that applies to it. The
table is ordered by code length, so every word gets its shortest code.

.. list-table::
   :header-rows: 1

   * - Code
     - Prefix
     - Fields after the prefix
     - Bits
     - Applies when
   * - zero
     - ``00``
     - none
     - 2
     - the word is 0
   * - match
     - ``01``
     - index (4)
     - 6
     - the word equals an earlier word of the line
   * - byte
     - ``100``
     - sign (1), value (8)
     - 12
     - the word is its low byte extended with zeros (sign 0) or with copies of
       bit 7 (sign 1)
   * - upper three
     - ``101``
     - index (4), low byte (8)
     - 15
     - bits [31:8] equal those of an earlier word
   * - upper two
     - ``110``
     - index (4), low half (16)
     - 23
     - bits [31:16] equal those of an earlier word
   * - raw
     - ``111``
     - word (32)
     - 35
     - always

The dictionary of word ``i`` is words 0 to ``i - 1`` of the same line, as they
are in the line, whatever codes they took. The index field of a match, upper
three or upper two code is the lowest ``j`` below ``i`` for which the code
applies, so word 0 can take neither. A word that is its low byte extended with
zeros takes sign 0 even when bit 7 is clear and sign 1 would also apply.

The codes of the sixteen words are packed into a payload one after another,
word 0 at payload bit 0. Each code is laid out from its lowest bit: the prefix
bits in the order written above (the leftmost at the lowest position), then the
fields in the order listed, each field least significant bit first. Payload
bits above the last code are 0.

The length ``L`` of the payload is the sum of the code lengths, from 32 to 560
bits. A line is stored in the smallest class that holds it:

.. list-table::
   :header-rows: 1

   * - Class
     - Condition
     - Data macros
     - Stored data
   * - zero line
     - every byte is 0 and zero detection is on
     - 0
     - nothing, the tag marks it
   * - 16 B
     - compression is on and ``L <= 128``
     - 1
     - payload bits [127:0]
   * - 32 B
     - compression is on and ``128 < L <= 256``
     - 2
     - payload bits [255:0]
   * - 64 B
     - otherwise
     - 4
     - the line itself

A 64 B line keeps bytes ``16m`` to ``16m + 15`` in macro ``m`` of its way. A
32 B line in slot ``s`` keeps payload bits [127:0] in macro ``2s`` and
[255:128] in macro ``2s + 1``. A 16 B line in slot ``s`` keeps its payload in
macro ``s``. With zero detection off an all-zero line is coded like any other
line (32 zero bits, a 16 B line when compression is on).

Whether a line is compressed and whether zero detection applies are decided
when its miss or extraction is decided in the tag pipeline, from
``CTRL.COMP_MODE``, ``CTRL.ZERO_EN`` and the bank's dueling state as they are
then, and travel with the line to its placement. Mode 1 stores every data line
as 64 B and mode 2 compresses every line. In mode 0 the leader sets of each
bank compress or not by their group, and the other sets follow the bank's
dueling state, which is decided from the leaders' misses and data-macro use at
the end of every epoch of 4,096 requests of the bank. The two fields are
independent, so with mode 1 and
``ZERO_EN`` set an all-zero line is still a zero line. A write performed in
place in a 64 B line leaves it a 64 B line, even when its data becomes
compressible or zero.

A read hit enables the data macros of its class and adds that number to
``CNT[b][6]``. A read hit on a compressed line is decompressed before its
response and takes at most 9 cycles more than a hit on a 64 B line. A read hit
on a zero line returns zeros without a data read.

A write hit on a 64 B line is performed in place. A write hit on a 16 B or 32 B
line or on a zero line extracts the line. The line leaves its way, a miss
status holding register takes it with the write merged, the old data is read
from the data array and decompressed into the register (zeros for a zero line,
no read for a full-line write), and the line is then placed again, dirty, by a
refill that compresses it afresh. The write is acknowledged when it is merged,
as a write miss is. A line whose data has become all zero comes back as a zero
line, and one that has grown takes a larger slot or another way. The line keeps
its poison bit through extraction and refill unless the write is a full-line
write, and an uncorrectable error on the read of the old data poisons it like a
master read error. That error also poisons the other data lines of the way, as
Error detection says.

Where requests meet
-------------------

Operations of one bank take effect in tag-pipeline order. An extraction takes
the line out of the tag in its decision, and every later operation on the line
finds the miss status holding register, exactly as for a miss: a later read is
answered from the merged line and a later write merges into it. The read of the
old data is performed before any later data write in the bank, so a fill that
takes the freed slot never overwrites data that the extraction still needs.

A fill can evict up to four lines, all from one way. Every evicted line leaves
the tag in the fill's decision, a dirty one is read from the data array before
the fill writes its data, and its address enters the write-back hazard table in
the same cycle, so a later miss to it reads memory only after its write-back
has its B response. A fill for a superblock whose way is emptied by another
fill meets it in tag-pipeline order. Whichever is decided first, the second sees
its result, and both outcomes are allowed.

Reset
=====

One clock domain means one reset, so resetting it resets the whole block. While
``rst_n`` is low every valid and ready output is low and ``irq`` is low. The
registers take their reset values in the first clock edge with ``rst_n`` low.

After ``rst_n`` rises each bank waits out the wake-up time of the RAMs, 16
cycles, because reset takes every way out of sleep. It then invalidates every
tag and clears every replacement row, one set per cycle. The slave ports accept
nothing until all four banks have finished, ``NUM_SETS + 32`` cycles after
reset at most, and
``STATUS.INIT_DONE`` reads 1 from then on. The APB port works from the first
cycle after reset. Reset asserted in mid-traffic discards every request in
flight and the whole cache contents, dirty lines included. The masters and
memory must be reset with the block.

Registers
=========

All registers are 32 bits at word addresses. Bits outside the listed fields
read 0 and ignore writes. An access to an address not listed completes with
``PSLVERR`` set, writes nothing and reads 0. Access types are RO (read only,
writes ignored), RW, W1C (write 1 to clear), W1S (write 1 to start, reads the
busy state) and RC (write any value to clear).

.. list-table::
   :header-rows: 1

   * - Offset
     - Name
     - Access
     - Reset
     - Fields
   * - 0x000
     - ``ID``
     - RO
     - 0x484C4C43
     - block identifier
   * - 0x004
     - ``VERSION``
     - RO
     - 0x00010000
     - [31:16] major, [15:0] minor
   * - 0x008
     - ``CTRL``
     - RW
     - 0x0000000C
     - [1:0] ``COMP_MODE`` (0 dueling, 1 off, 2 on, 3 acts as 1),
       [2] ``ZERO_EN``, [3] ``PRED_EN`` (0 gives fixed SRRIP values). Line
       compression says when the fields take effect. ``PRED_EN`` should be
       changed only while no request is in flight.
   * - 0x00C
     - ``STATUS``
     - RO
     - 0x00000000
     - [0] ``INIT_DONE``
   * - 0x010
     - ``SIG_SRC``
     - RW
     - 0x00000000
     - [3:0] bit p set: port p carries its signature in AxUSER
   * - 0x014
     - ``PARAMS``
     - RO
     - see fields
     - [7:0] log2 ``NUM_SETS``, [12:8] ``NUM_WAYS`` - 1,
       [21:16] ``NUM_MSHRS`` - 1
   * - 0x020 + 4p
     - ``PART_MASK[p]``
     - RW
     - 0x0000FFFF
     - [15:0] ways that port p may allocate into. Bits at or above
       ``NUM_WAYS`` read 0.
   * - 0x040
     - ``IRQ_STATUS``
     - W1C
     - 0x00000000
     - [0] ``ECC_CORRECTED``, [1] ``ECC_UNCORRECTABLE``, [2] ``MEM_READ_ERROR``,
       [3] ``MEM_WRITE_ERROR``, [4] ``MNT_DONE``, [5] ``PWR_DONE``
   * - 0x044
     - ``IRQ_ENABLE``
     - RW
     - 0x00000000
     - same fields as ``IRQ_STATUS``
   * - 0x050
     - ``ERR_STATUS``
     - W1C
     - 0x00000000
     - [0] ``VALID``, [1] ``OVERFLOW``. Clearing ``VALID`` frees the log for
       the next error.
   * - 0x054
     - ``ERR_INFO``
     - RO
     - 0x00000000
     - [3:0] ``TYPE``, [5:4] ``BANK``, [11:8] ``WAY``, [13:12] ``MACRO``,
       [24:16] ``SYNDROME``
   * - 0x058
     - ``ERR_SET``
     - RO
     - 0x00000000
     - [9:0] set index
   * - 0x05C
     - ``ERR_ADDR_LO``
     - RO
     - 0x00000000
     - address bits [31:0]
   * - 0x060
     - ``ERR_ADDR_HI``
     - RO
     - 0x00000000
     - [7:0] address bits [39:32], [31] address known
   * - 0x064
     - ``ERR_CORRECTED``
     - RC
     - 0x00000000
     - count of corrected errors, saturating
   * - 0x068
     - ``ERR_UNCORRECTABLE``
     - RC
     - 0x00000000
     - count of uncorrectable errors of any type, saturating
   * - 0x070
     - ``INJ_CTRL``
     - RW
     - 0x00000000
     - [0] ``ARM``, cleared by hardware when the flip is done,
       [1] ``TARGET`` (0 tag, 1 data), [5:4] ``BANK``
   * - 0x074
     - ``INJ_MASK_LO``
     - RW
     - 0x00000000
     - codeword bits [31:0] to flip
   * - 0x078
     - ``INJ_MASK_HI``
     - RW
     - 0x00000000
     - codeword bits [63:32] to flip
   * - 0x080
     - ``MNT_CTRL``
     - RW, W1S
     - 0x00000000
     - [1:0] ``OP`` (1 clean, 2 invalidate, 3 clean-and-invalidate),
       [2] ``RANGE`` (0 by set and way, 1 by address range), [31] ``START``
       (W1S, reads 1 while a command runs)
   * - 0x084
     - ``MNT_STATUS``
     - W1C
     - 0x00000000
     - [0] ``ERROR``, [1] ``REJECTED``
   * - 0x088
     - ``MNT_SETS``
     - RW
     - 0x00000000
     - [9:0] ``FIRST``, [25:16] ``LAST``, set indices. Bits at or above
       log2 ``NUM_SETS`` read 0.
   * - 0x08C
     - ``MNT_WAYS``
     - RW
     - 0x00000000
     - [15:0] ``WAYS``, [19:16] ``BANKS``. Bits of ``WAYS`` at or above
       ``NUM_WAYS`` read 0.
   * - 0x090
     - ``MNT_BASE_LO``
     - RW
     - 0x00000000
     - [31:8] address bits [31:8] of the first superblock
   * - 0x094
     - ``MNT_BASE_HI``
     - RW
     - 0x00000000
     - [7:0] address bits [39:32] of the first superblock
   * - 0x098
     - ``MNT_LIMIT_LO``
     - RW
     - 0x00000000
     - [31:8] address bits [31:8] of the last superblock
   * - 0x09C
     - ``MNT_LIMIT_HI``
     - RW
     - 0x00000000
     - [7:0] address bits [39:32] of the last superblock
   * - 0x0A0
     - ``PWR_CTRL``
     - RW, W1S
     - 0x00000000
     - [15:0] ``WAYS_OFF``, the ways to be powered down, [31] ``START`` (W1S,
       reads 1 while a power change runs). Bits of ``WAYS_OFF`` at or above
       ``NUM_WAYS`` read 0.
   * - 0x0A4
     - ``PWR_STATUS``
     - RO
     - 0x00000000
     - [15:0] ways asleep
   * - 0x0B0
     - ``PF_CTRL``
     - RW
     - 0x000243F0
     - [0] ``EN``, [7:4] ``PORT_MASK``, [9:8] ``DEGREE``, [14:12]
       ``ISSUE_TH``, [18:16] ``ROOM_TH`` (Prefetcher)
   * - 0x0B4
     - ``PF_LIMIT``
     - RW
     - 0x00080008
     - [5:0] ``MSHR_MAX``, [21:16] ``MSHR_RESERVE`` (Prefetcher)
   * - 0x100 + 0x20b + 4k
     - ``CNT[b][k]``
     - RW
     - 0x00000000
     - counter k of bank b, 32 bits, wrapping. k = 0 read hits, 1 read misses,
       2 write hits, 3 write misses, 4 fills and refills, 5 write-backs,
       6 data macros enabled on read hits (Counters)
   * - 0x180 + 0x20b + 4k
     - ``PF_CNT[b][k]``
     - RW
     - 0x00000000
     - prefetch counter k of bank b, 32 bits, wrapping, k = 0 to 5
       (Prefetch counters)

Error log
---------

The log holds the first error after ``ERR_STATUS.VALID`` was last cleared.
``TYPE`` is 1 tag corrected, 2 tag uncorrectable, 3 data corrected, 4 data
uncorrectable, 5 memory read error, 6 memory write error. Fields that do not
apply to a type read 0, and ``ERR_ADDR_HI[31]`` says whether the address is
known. While ``VALID`` is set a further error sets ``OVERFLOW`` and only counts.
Every error counts in ``ERR_CORRECTED`` or ``ERR_UNCORRECTABLE`` and sets its
``IRQ_STATUS`` bit (types 1 and 3 ``ECC_CORRECTED``, 2 and 4
``ECC_UNCORRECTABLE``, 5 ``MEM_READ_ERROR``, 6 ``MEM_WRITE_ERROR``).

Memory errors (types 5 and 6) come from the write-back unit of a bank pair and
log only the address, with ``BANK``, ``WAY``, ``MACRO``, ``SYNDROME`` and
``ERR_SET`` reading 0. A read that finds an uncorrectable data error logs it
each time, also when the line is already poisoned. A read that finds errors in
several macros reports them one per cycle, lowest macro first. When several
errors arrive in one cycle, the lowest bank is logged first, then write-back
unit 0, then 1, and the others set ``OVERFLOW``. An error arriving in the cycle
that software clears ``VALID`` is logged. A new ``IRQ_STATUS`` event wins over
a write-1-to-clear of the same bit in the same cycle. The error counts follow
the log one cycle later. A write with no strobe set to ``ERR_CORRECTED`` or
``ERR_UNCORRECTABLE`` clears nothing.

Error detection
---------------

Tag entries and data macros are checked when they are read. Every lookup reads
the tag entries of all ways of its set. Requests, fills and maintenance
operations look up their set, and a clear does not. Each 16 B data macro is
checked on its own, and data is read as follows.

.. list-table::
   :header-rows: 1

   * - Operation
     - Macros read and checked
   * - read hit
     - the macros of the line's class and slot, none for a zero line
   * - write hit performed in place
     - the macros that the write covers only in part
   * - write hit that extracts a line
     - the macros of the line, none when the write covers the whole line
   * - eviction of a dirty line, clean of a dirty line
     - the macros of the line
   * - eviction of a clean line, invalidation
     - none

Each macro in error is one error, logged and counted on its own, so a read of
a 64 B line with a flipped bit in all four macros reports four corrected
errors. A corrected data error is written back corrected, and later reads do
not find it. An uncorrectable data error stays in its macro until the macro is
written whole, and every read that finds it reports it again.

A corrected tag error is reported once, by the first operation that finds it,
and the entry is then rewritten. Operations that read the entry before it is
rewritten report nothing more. An uncorrectable tag error is reported by every
request, fill or maintenance operation that meets it, and the first of them
invalidates the faulty ways.

A partial write performed in place whose read finds an uncorrectable error
writes nothing and is answered SLVERR, also when the line is already poisoned.
A partial write that extracts its line is merged and answered OKAY whatever its
read finds.

An uncorrectable data error found by a read hit, by a write performed in place
or by the read of an extraction poisons the data lines that its way held when
the failing operation passed the tag pipeline, the line read included. A
double-bit error in one macro of a 4x way therefore poisons all four lines.
Zero lines of the way keep their data in the tag and are not poisoned. A line
is left out when, between that operation and the poison, a full-line write
replaced it, or a fill, an extraction or an eviction placed it in the way or
took it out. A line placed in the way after the failing operation is never
poisoned by it. A partial write that follows the failing operation does not
prevent the poison, also when it rewrites the failing macro whole, because a
partial write to a poisoned line leaves it poisoned. Each poisoned line keeps
its poison through a later extraction and refill unless a full-line write
clears it.

Error injection
---------------

With ``INJ_CTRL.ARM`` set, the next tag write (``TARGET`` 0) or data-macro write
(``TARGET`` 1) in bank ``BANK`` stores its codeword with the bits of
``INJ_MASK`` flipped, and ``ARM`` clears. For a tag write the mask applies to the
entry of every way written. For a data write it applies to every macro written.
A tag codeword is the entry followed by its check bits, and a data codeword is
128 data bits followed by 9 check bits, bit 0 first. One bit set gives a
corrected error when the entry is next read, two give an uncorrectable one.

Partition masks
---------------

A fill or refill is placed only in the ways of its port's effective mask, which
is ``PART_MASK[p]`` without the ways that are powered down or being powered
down. The register reads back as written. A write to ``PART_MASK[p]`` takes
effect in the cycle after its APB access phase. The bank reads the effective
mask of the port twice. A miss reads it in cycle 4 after its admission to the
bank and decides whether its line will be placed, and a fill reads it in cycle
3 after its admission and chooses the way from it. A fill admitted two cycles
before the access phase or later, and a miss admitted three cycles before it or
later, therefore use the new mask. With an empty effective mask the line is not
placed and its merged data is written back by its fill. Lines held in a way
that leaves a mask stay valid and are hit as before.

Maintenance commands
--------------------

Software writes the scope registers and then ``MNT_CTRL`` with ``START`` set
and the operation in ``OP`` and ``RANGE`` of the same write. The command starts
in the APB access phase of that write, and ``OP``, ``RANGE`` and the scope
registers are sampled then, so they may be rewritten while the command runs.
``START`` reads 1 until the command completes. Completion clears ``START`` and
sets ``IRQ_STATUS.MNT_DONE``, which raises ``irq`` when enabled.

One command or power change runs at a time. A write of ``START`` while a
command or a power change runs, or with ``OP`` 0, starts nothing and sets
``MNT_STATUS.REJECTED``, and the running command or change goes on. The write
still updates ``OP`` and ``RANGE``.

A range command acts on every superblock whose address bits [39:8] lie from
``MNT_BASE`` to ``MNT_LIMIT``, both included, and becomes one operation per
superblock in the bank the superblock hashes to. A range whose limit is below
its base is empty, and the command completes without an operation. Each bank
receives its operations in increasing address order. The four superblocks of an
aligned group of four go to four different banks in the same cycle, one group
per cycle, and each bank has a queue of four operations, so a bank that admits
slowly holds the others back only once its queue is full.

A set and way command acts on the sets from ``FIRST`` to ``LAST``, both
included, and the ways set in ``WAYS``, in each bank set in ``BANKS``. It
becomes one operation per bank, set and way, which acts on the lines the way
holds when the operation passes the tag pipeline. Each bank receives its
operations set by set in increasing order and, within a set, way by way in
increasing order, at most one per cycle and independently of the other banks.
Ways that are powered down (``PWR_STATUS``) are left out. A command with
``FIRST`` above ``LAST``, or with no way or no bank left, is empty, and
completes without waiting for writes still in the miss path.

.. list-table:: Effect on a line in the scope
   :header-rows: 1

   * - Line
     - Clean
     - Invalidate
     - Clean-and-invalidate
   * - dirty in the tags
     - written back, stays resident and clean
     - dropped without write-back
     - written back and dropped
   * - dirty and poisoned in the tags
     - written back with ``m_axi_wuser`` set, stays resident, clean and
       poisoned
     - dropped without write-back
     - written back with ``m_axi_wuser`` set and dropped
   * - clean in the tags
     - unchanged
     - dropped
     - dropped
   * - held by an MSHR or the fill buffer
     - the operation waits until the fill has passed the tag pipeline, then
       acts on the tags as above
     - as for clean
     - as for clean
   * - in the victim buffer
     - written to memory by its eviction
     - written to memory by its eviction
     - written to memory by its eviction

A compressed line is written back as its whole 64 B line. A miss whose line is
not placed writes its merged data back as part of its fill, so that data
reaches memory before the operation passes, also for an invalidate.

An operation is admitted to its bank only when no request in the tag pipeline,
no MSHR and no fill-buffer entry remains for its superblock (range) or set
(set and way). From the moment it waits, new port requests to that superblock
or set are held behind it. Each bank admits at least one maintenance operation
in every eight cycles while one is waiting and admissible, also under full
port load, with one exception. Poison and scrub operations are served ahead of
maintenance, so each one admitted while a maintenance operation waits adds one
cycle to the eight. When the maintenance operation starts to wait, at most 88
of them are queued or owed: 8 tag scrubs and 16 data error entries of one
poison operation and up to four data scrubs each. Only a tag error that these
operations find in a further set can add to them.

A command completes when every one of its operations has passed the tag
pipeline and every write-back that was in the victim buffer one cycle after
the last of them passed has its B response. Memory then holds every line the
command cleaned and every line evicted before its last operation passed.

An invalidate can run while its scope takes reads and writes. It acts on each
line when the line's operation passes the tag pipeline, and a request to the
line falls on one side of that operation. A request held at admission behind
the waiting operation falls after it. The outcome on each side is as follows:

* A write that passes the tag pipeline before the operation is dropped with
  the line when the line is still dirty in the tags as the operation passes.
  When the line was evicted in between, its write-back takes the write to
  memory.
* A write that passes after the operation is kept. It misses and is placed as
  any write miss.
* A read that passes before the operation returns the cached data, and a read
  that passes after it returns memory's data with the kept writes merged.

A set-and-way operation acts only on the lines its way holds as it passes, so a
line of the same set placed in another way, or placed in the way after the
operation, stays. Ordering gives which side a request may fall on. An invalidate
writes nothing to memory itself, apart from the merged data of a miss that is
not placed. At completion memory therefore holds, for every line of the scope,
the data it held at the start or a write-back made while the command ran, and a
line dropped by the command reads that data until it is written again.

Errors do not stop a command. Every error reported between the start and the
completion, one that only sets ``OVERFLOW`` included, sets
``MNT_STATUS.ERROR``, whatever request met it, and is logged and counted as any
other. An uncorrectable tag error met by an operation invalidates the faulty
ways, whose dirty lines are lost, and the operation acts on the other ways of
the set. A dirty line whose data read finds an
uncorrectable error is written back with ``m_axi_wuser`` set. A write-back
answered with an error counts as answered for completion.

A partition-mask change during a command applies to allocations as the
partition masks section says, and the command completes. Reset discards a
running command with the rest of the cache, and ``START`` reads 0 after it.

Way power-down
--------------

A way can be powered down in all four banks at once. A way that is powered
down holds no line, is ignored by every lookup and is left out of every
effective allocation mask, and its tag RAMs and data macros are held in sleep.
``PWR_STATUS`` shows the ways asleep. After reset every way is powered up.

Software writes ``PWR_CTRL`` with ``START`` set and, in ``WAYS_OFF`` of the
same write, every way that is to be powered down afterwards. The change starts
in the APB access phase of that write, and ``WAYS_OFF`` is sampled then. Ways
set in ``WAYS_OFF`` that are powered up are powered down, and ways clear in
``WAYS_OFF`` that are powered down are powered up. ``START`` reads 1 until the
change completes. Completion clears ``START`` and sets ``IRQ_STATUS.PWR_DONE``,
which raises ``irq`` when enabled. A change that changes no way completes
without an operation. ``START`` is rejected as for a maintenance command,
setting ``MNT_STATUS.REJECTED``, and the write still updates ``WAYS_OFF``.

A way is powered down in three steps:

1. In the cycle after the access phase the way leaves every effective
   allocation mask.
2. Every set of every bank receives a clean-and-invalidate set and way
   operation for the way, issued and admitted as for a set and way command, so
   dirty lines reach memory and the way is emptied.
3. When these operations have completed by the rule for a command, write-backs
   included, lookups ignore the way. Its RAMs are put to sleep, and
   ``PWR_STATUS`` shows it, once every data operation and tag write decided
   before that point has reached the RAMs. Operations decided after that point
   are not waited for. A read that passed before the way's clean-and-invalidate
   operation therefore returns the cached data.

A way is powered up in three steps:

1. Its RAMs leave sleep and ``PWR_STATUS`` clears the way.
2. After the wake-up time of the RAMs, 16 cycles, every set of every bank
   receives a clear operation for the way, which writes its tag entry empty
   without using what the RAM read, because the contents are lost in sleep. A
   clear reports no error and writes nothing back.
3. When every clear has passed the tag pipeline, lookups use the way again and
   it returns to the effective masks.

``PWR_STATUS`` therefore clears a way at least 16 cycles before its first
clear is issued, and a clear ``PWR_STATUS`` bit does not mean that the way is
in use again. Completion is shown by ``START`` and ``PWR_DONE`` only.

A change that powers down some ways and powers up others performs the
power-down first, and ``PWR_DONE`` is set once at the end.

The sleep of step 3 follows the completion of step 2 within a bound. Let cycle
``C`` be the cycle in which the operations of step 2 are found complete by the
rule for a command (``sweep_done``, Harstad-LLC microarchitecture, Way power
sequencer). ``PWR_STATUS`` shows the ways asleep by ``C + 64 + E``, and a change
that powers no way up sets ``IRQ_STATUS.PWR_DONE`` and clears ``START`` by
``C + 64 + E``. A power-down completes, and ``START`` clears, only once
``PWR_STATUS`` shows its ways asleep. ``E`` is the largest number of data macro
errors that one bank reports from ``C + 1`` until the ways sleep, counted per
macro and per read, so a read of a 64 B line with an error in every macro
counts four. The bound holds
under any traffic on the slave ports and any backpressure on the master
ports. Step 2 itself has no bound, because its completion waits for the B
responses of its write-backs. While step 3 waits, a bank admits no operation on
the even or the odd sets (``set[0]``) for as long as a tag write of that parity
decided before ``C`` is still queued, which is at most seven cycles.

Cycle ``C`` is not visible at the ports or registers, because it also depends
on write-backs of other traffic still waiting for their B responses. The
testbench takes it from the power unit, and the power checker asserts the bound
in every simulation.

Requests keep flowing during a change. A line in a way being powered down is hit
until its operation passes, and misses are placed in the other ways of their
masks. A port whose effective mask becomes empty has its lines not placed, as
with an empty ``PART_MASK``. Every error reported between the start and the
completion of a change sets ``MNT_STATUS.ERROR``, as for a command. An
uncorrectable tag error met by a clean-and-invalidate loses the dirty lines of
the faulty ways. Reset discards a running change, and every way is powered up
after it.

Counters
--------

A read or write line request counts as a hit or a miss once, when it passes the
tag pipeline, except that a request that meets an uncorrectable tag error counts
as neither. A request that finds its line in a miss status holding register or
in the fill buffer counts as a miss. Fills and refills count when their tag
write is made. Write-backs count when they leave for the master port, also
those of the merged data of a line that is not placed.

Prefetcher
----------

Each bank can prefetch the other lines of a superblock in which a read misses.
A prefetch is an extra 64 B read on the bank's master port, with an
``m_axi_arid`` of the same form as that of a miss, and its line is placed only
where it displaces no line that replacement would keep. The prefetcher is
disabled at reset. While ``PF_CTRL.EN`` has been clear since reset, the block
behaves in every cycle exactly as release 1.0 does at every slave and master
port and at every register that release has, and ``PF_CNT`` reads 0. The
offsets of ``PF_CTRL``, ``PF_LIMIT`` and ``PF_CNT`` are the only difference at
the APB port. Release 1.0 answers them with ``PSLVERR``, which tells software
whether the prefetcher is present, and ``VERSION`` is not changed.

A read line request triggers a prefetch when it misses, takes a new MSHR, has a
non-empty effective allocation mask and comes from a port whose bit of
``PORT_MASK`` is set. The prefetcher then reads the lines of the superblock
that are neither valid nor zero in the cache, at most ``DEGREE`` of them and
nearest the missed line first, as far as a per-signature confidence counter
compared with ``ISSUE_TH`` and ``ROOM_TH`` allows. The exact rules are given in
the microarchitecture specification (Superblock prefetcher). A prefetch is
admitted to a bank only in a cycle in which no line request can be, never
uses the last ``MSHR_RESERVE`` free MSHRs of a bank, and the bank holds at
most ``MSHR_MAX`` prefetches in MSHRs and never more than half of its
fill-buffer entries for them. A prefetch sends no slave response. Its line
does take an MSHR and a fill-buffer entry, passes the compressor, and is
admitted as a fill ahead of line requests, so a line request can wait longer
behind prefetches than without them, for which no bound is stated.

.. list-table:: ``PF_CTRL`` fields
   :header-rows: 1

   * - Bits
     - Field
     - Reset
     - Meaning
   * - [0]
     - ``EN``
     - 0
     - prefetcher enabled
   * - [7:4]
     - ``PORT_MASK``
     - 0xF
     - bit p set: read misses of slave port p trigger prefetches
   * - [9:8]
     - ``DEGREE``
     - 3
     - most lines prefetched per trigger, 1 to 3, where 0 acts as 1
   * - [14:12]
     - ``ISSUE_TH``
     - 4
     - confidence at or above which every selected line is read
   * - [18:16]
     - ``ROOM_TH``
     - 2
     - confidence at or above which as many lines are read as the superblock
       has free compressed slots beyond the one its missed line needs

.. list-table:: ``PF_LIMIT`` fields
   :header-rows: 1

   * - Bits
     - Field
     - Reset
     - Meaning
   * - [5:0]
     - ``MSHR_MAX``
     - 8
     - most MSHRs of a bank held by prefetches
   * - [21:16]
     - ``MSHR_RESERVE``
     - 8
     - MSHRs of a bank that a prefetch never takes

A write to ``PF_CTRL`` or ``PF_LIMIT`` takes effect in the cycle after its APB
access phase. A change of ``EN`` from 0 to 1 resets the prefetcher's
confidence state and loads every confidence counter with ``ISSUE_TH``, so the
thresholds are written before ``EN`` or with it. A write of 1 to a set ``EN``
changes nothing. ``EN`` and ``PORT_MASK`` are sampled when a
trigger passes the tag pipeline and the other fields when the prefetcher
evaluates it, so a trigger in flight during a write can see the old value of
some fields and the new value of others. ``PF_LIMIT`` is sampled at each
admission, and lowering ``MSHR_MAX`` cancels no prefetch.

Outcomes
~~~~~~~~

A prefetch never changes the data that a read returns, never loses or delays
a write and never returns a response. It reads memory for a line only when
the line is neither in the cache nor held by an MSHR or the fill buffer, and
only after every earlier write-back of that line has its B response. From then
until its line has passed the tag pipeline as a fill, every request to the
line joins it or is held, as a miss to a line with an MSHR does (Misses to one
line). The response order and the ordering rules of line requests are those
of the block without the prefetcher. Prefetches take no part in the bounds of
Latency and bandwidth, and the waits they add to line requests are given
above.

.. list-table::
   :header-rows: 1

   * - A prefetch of line X meets
     - Outcome
   * - a request to X that passes the tag pipeline before the prefetch
     - the request is served as without the prefetch, and the prefetch then
       finds X in the cache or in flight and reads nothing
   * - a read or write to X that joins the prefetch's MSHR (Misses to one
       line)
     - the read is answered with the fetched data, and the write is merged
       and acknowledged. X becomes a demand line, placed by the ordinary rules
       with the port and signature of the first request that joined, and the
       prefetch counts as used late
   * - a request to X that is held at admission until the prefetch's fill
       has passed the tag pipeline, or arrives later
     - as after the fill. The first read or write hit on a placed prefetched
       line counts as used
   * - the same, after a prefetch fill that was not placed
     - a miss, which fetches X again
   * - a range maintenance operation on X's superblock, or a set and way
       operation on X's set
     - the operation waits for the prefetch's MSHR and fill as for a miss. A
       queued prefetch of that superblock or set is dropped when it reaches
       the head of its queue while the operation waits, and is performed
       when it reaches the head after the operation has passed. A placed
       prefetched line is cleaned or dropped like any clean line, and a
       dropped one counts as unused
   * - a way power-down
     - the ways leave the masks first, so no prefetch fill is placed in them.
       Prefetched lines removed by the sweep count as unused
   * - a partition-mask change
     - the mask of the triggering port is read when the prefetch passes the
       tag pipeline, and an empty mask then drops it. The fill reads the mask
       again, as a fill does, and an empty mask leaves the line unplaced. A
       prefetched line is clean, so no data is lost either way
   * - ``EN`` cleared
     - queued prefetches are dropped at once and counted as dropped before
       memory. Prefetches that have passed admission complete, their lines
       are placed or dropped as above, and lines already prefetched keep
       counting as used or unused
   * - a failed memory read (SLVERR or DECERR) with no request to X joined
     - logged as a memory read error and counted, with ``MEM_READ_ERROR``
       set, as for a miss. Nothing is placed, and the prefetch counts as
       dropped at the fill
   * - a failed memory read with a request to X joined
     - the rules of a failed miss (Responses, Misses to one line)
   * - an uncorrectable tag error in X's set
     - reported, logged and counted as for a request, and the faulty ways are
       invalidated. The prefetch is dropped, and no response is sent

A placed prefetched line is clean and takes only a place that costs nothing
in the replacement scores (Harstad-LLC microarchitecture, Placement and
replacement): a free slot of its class in a way of its superblock, a way that
is free or whose lines all have the highest replacement priority value (RRPV
7), a single slot whose line has RRPV 7, or, for a zero line, a way that
already holds its superblock. It is inserted with RRPV 6. The dirty lines it evicts are written back as for any fill. It is
never placed in the last free slots of its superblock while as many demand
misses of the superblock are in flight.

Prefetch counters
~~~~~~~~~~~~~~~~~

``PF_CNT[b][k]`` counts the prefetch events of bank ``b``. The counters are 32
bits, wrap, can be written and count whether or not ``EN`` is set.

.. list-table::
   :header-rows: 1

   * - k
     - Counter
     - Counts
   * - 0
     - issued
     - prefetches that take an MSHR and so read memory or are joined first
   * - 1
     - used
     - read and write line requests that hit a prefetched line for the first
       time since it was placed
   * - 2
     - used late
     - prefetches that a read or write line request joined before their fill
   * - 3
     - unused
     - prefetched lines that leave the cache, by eviction or by a maintenance
       operation, without having been hit. Lines lost with a way that has an
       uncorrectable tag error are not counted
   * - 4
     - dropped at the fill
     - issued prefetches not joined whose line is not placed, for want of a
       free place, for an empty mask or a tag error at the fill, or after a
       failed memory read
   * - 5
     - dropped before memory
     - prefetches chosen for the queue that never take an MSHR: a full queue,
       a full filter, a hold at admission, the line found in the cache or in
       flight or an empty mask at the tag pipeline, an uncorrectable tag
       error, and ``EN`` cleared

Every prefetch chosen for the queue ends as issued or dropped before memory.
Every issued prefetch ends as used late, dropped at the fill or placed, and
every placed line as used, unused, lost with a way that has an uncorrectable
tag error, or still in the cache.
