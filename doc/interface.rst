Lumut-SCL interface specification
=================================

This document specifies everything that is visible at the ports and registers
of the two variants, ``lmt_dl`` and ``lmt_ul``. It is the contract for software,
for integration and for the testbench. The decoding itself (which payload a job
returns and with which PM gap) is specified in Lumut-SCL microarchitecture,
Decoding rules.

Both variants have one clock, ``clk`` (64 MHz nominal), and one active-low
asynchronous reset, ``rst_n``. There is no other clock domain. ``rst_n`` is
also the reset of the AXI peers of the block (the interconnect, the memory and
the stream source), so a transfer that started before a reset never completes
after it.

Reset
-----

While ``rst_n`` is low, every register takes its reset value, every queue is
emptied and every job, search and AXI transfer in flight is discarded. The
deassertion of ``rst_n`` is synchronized inside the block by two flip-flops, so
the logic leaves reset on the second rising edge of ``clk`` after ``rst_n``
rises. Until then no port accepts a transfer: ``s_axil_awready``,
``s_axil_wready``, ``s_axil_arready`` and ``s_axis_tready`` are low, and every
AXI4 manager valid signal of ``lmt_ul`` is low. The register port raises its
ready signals one cycle later, so the first register transfer is accepted on the
fourth rising edge at the earliest. A transfer that a peer presents in the first
cycle after ``rst_n`` rises is held by the AXI rules and completes normally once
the block has left reset. After reset the block is idle, with empty queues, and
``irq`` is low.

Common ports
------------

.. list-table::
   :header-rows: 1

   * - Port
     - Direction
     - Width
     - Description
   * - ``clk``
     - in
     - 1
     - Clock, rising edge
   * - ``rst_n``
     - in
     - 1
     - Asynchronous reset, active low
   * - ``s_axil_aw*``, ``s_axil_w*``, ``s_axil_b*``, ``s_axil_ar*``, ``s_axil_r*``
     - in/out
     - 12-bit address, 32-bit data
     - AXI4-Lite subordinate for the registers: ``awaddr``, ``awprot``,
       ``awvalid``, ``awready``, ``wdata``, ``wstrb``, ``wvalid``, ``wready``,
       ``bresp``, ``bvalid``, ``bready``, ``araddr``, ``arprot``, ``arvalid``,
       ``arready``, ``rdata``, ``rresp``, ``rvalid``, ``rready``
   * - ``irq``
     - out
     - 1
     - Interrupt, active high, level: the OR of ``IRQ_STATUS & IRQ_ENABLE``

AXI4-Lite rules
~~~~~~~~~~~~~~~

The register port accepts the write address and the write data in either order
and answers with one write response after both have arrived. A write is
accepted in the cycle of the later of its address and data handshakes. It
handles one write and one read at a time, and the read and write channels are
independent. When a read and a write are accepted in the same cycle, the read
returns the value before the write. A read accepted after that cycle but before
the write response can return either value, and after the write response it
returns the new one. ``awprot`` and ``arprot`` are ignored.

* Registers are 32 bits wide at 4-byte aligned offsets. The two low address bits
  are ignored.
* A write to a read/write register updates only the bytes whose ``wstrb`` bit is
  set. A write-1-to-clear register clears the bits set in the enabled bytes.
  A bit that is cleared and set by a new event in the same cycle stays set.
  A write to a command register (``SD_SUBMIT``, ``RES_POP``) acts when any
  strobe bit is set. The command bit ``CTRL.RESTART`` acts when byte 0 is
  written with bit 1 set.
* A write to a read-only register is ignored and answered OKAY. A read of a
  command register returns 0.
* Register bits outside the listed fields read 0, and writes to them are
  ignored. Bits of records and status words that no field names are 0.
* An access to an offset that is not in the register map is answered SLVERR.
  A read returns 0, a write has no effect, and ``ERR.UNMAPPED`` is set.
* Other SLVERR cases are listed with their registers.

Registers common to both variants
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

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
     - 0x4C4D5444 (dl), 0x4C4D5455 (ul)
     - ASCII "LMTD" or "LMTU"
   * - 0x004
     - ``VERSION``
     - RO
     - 0x00010002
     - [31:16] major, [15:0] minor
   * - 0x008
     - ``CAPS``
     - RO
     - 0x00008489 (dl), 0x00008289 (dl built with one core), 0x0000838A (ul)
     - [3:0] n_max (9 or 10), [7:4] largest list size (8), [8] variant (0 dl,
       1 ul), [11:9] decoder cores (1 or 2), [15:12] largest ``flips`` (8)
   * - 0x00C
     - ``STATUS``
     - RO
     - 0
     - Variant-specific, below
   * - 0x010
     - ``ERR``
     - W1C
     - 0
     - Sticky error bits, variant-specific, below
   * - 0x014
     - ``IRQ_STATUS``
     - W1C
     - 0
     - Interrupt events, variant-specific, below
   * - 0x018
     - ``IRQ_ENABLE``
     - RW
     - 0
     - One enable per ``IRQ_STATUS`` bit

Port timing
-----------

Ports are timed against the rising edge of ``clk``.

.. list-table::
   :header-rows: 1

   * - Ports
     - Timing
     - Drive or load
   * - Every input but ``clk`` and ``rst_n``
     - Changes no earlier than 0.3 ns and settles no later than 6.25 ns after
       the edge
     - Driven as by an ``sg13g2_buf_4``
   * - Every output
     - Valid 6.25 ns before the next edge and held at least 0.3 ns after it
     - 0.02 pF
   * - ``rst_n``
     - Asynchronous, untimed
     - n/a

The downlink variant, lmt_dl
----------------------------

``lmt_dl`` decodes a search space of PDCCH candidates. Software writes a search
descriptor into staging registers and submits it. The search's LLRs arrive as
one AXI4-Stream packet. The block returns one hit record for each candidate
whose CRC matches the RNTI mask and whose PM gap is at least ``pm_gap_min``,
and then exactly one summary record for the search. Records are read from the
result queue through registers. N is at most 512 (n_max = 9).

Stream port
~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Port
     - Direction
     - Width
     - Description
   * - ``s_axis_tdata``
     - in
     - 64
     - Eight LLRs a beat. LLR 8j + i of the packet is byte i of beat j
       (bits 8i+7 .. 8i), a signed byte. Values outside [-31, 31] saturate to
       -31 or +31.
   * - ``s_axis_tuser``
     - in
     - 8
     - Search tag, sampled on the first beat of a packet only
   * - ``s_axis_tlast``
     - in
     - 1
     - Last beat of the packet
   * - ``s_axis_tvalid``, ``s_axis_tready``
     - in, out
     - 1
     - AXI4-Stream handshake

The first beat after reset, and the first beat after a beat with ``tlast``,
starts a packet. Every beat of a packet carries LLRs, so a packet of B beats
carries 8B LLRs; the last beat is not partial.

Registers
~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Offset
     - Name
     - Access
     - Reset
     - Fields
   * - 0x00C
     - ``STATUS``
     - RO
     - 0
     - [1:0] searches in the job queue (0 to 2), [2] busy (a search is in the
       queue, a record is being produced or a decoder core holds a job), [12:8]
       records in the result queue (0 to 16), [16] a stream packet is in progress, from the decision on its
       first beat until its last beat is accepted, whether it is loaded, waits
       for the LLR buffer or is dropped
   * - 0x010
     - ``ERR``
     - W1C
     - 0
     - [0] ``SUBMIT_FULL``, [1] ``UNMAPPED``, [2] ``ORPHAN`` (a packet matched
       no search and was dropped), [3] ``OVERFLOW`` (a packet bound to a search
       was longer than 1,024 beats), [4] ``MISSING`` (a search was closed
       without its packet)
   * - 0x014
     - ``IRQ_STATUS``
     - W1C
     - 0
     - [0] ``HIT`` (a hit record was queued), [1] ``SUMMARY`` (a summary record
       was queued), [2] ``ERROR`` (an ``ERR`` bit was set)
   * - 0x01C
     - ``CFG``
     - RW
     - 0
     - [1:0] ``list_log2`` (list size 1, 2, 4 or 8), [4] ``early_stop``,
       [11:8] ``flips`` (largest number of retries of a candidate, 0 to 8,
       see `Bit-flip retry`_), [25:16] ``pm_gap_min``
   * - 0x020
     - ``PKT_TIMEOUT``
     - RW
     - 0x000000FF
     - [15:0] T: a search still waiting for its packet is closed after
       (T + 1) x 256 cycles, see `Missing packets`_
   * - 0x024
     - ``DROP_COUNT``
     - RO
     - 0
     - [15:0] packets dropped because they matched no search, saturating at
       65,535
   * - 0x040 to 0x05C
     - ``RES_WORD0`` to ``RES_WORD7``
     - RO
     - 0
     - The record at the head of the result queue, or 0 when it is empty
   * - 0x060
     - ``RES_POP``
     - WO
     - n/a
     - A write removes the head record. A write to an empty queue is ignored.
   * - 0x080
     - ``SD_ID``
     - RW
     - 0
     - [7:0] search tag, [31:16] RNTI
   * - 0x084
     - ``SD_CODE``
     - RW
     - 0
     - [9:0] K, [20:16] CRC length, [30:24] candidate count
   * - 0x088
     - ``SD_SUBMIT``
     - WO
     - n/a
     - A write submits the staged descriptor, see `Submitting a search`_
   * - 0x100 + 4c, c = 0 to 63
     - ``SD_CAND[c]``
     - RW
     - 0
     - [13:0] E, [28:16] LLR offset of candidate c

A register write of ``lmt_dl`` acts at the end of the cycle in which it is
accepted. Its new value or cleared bits apply from the next cycle, and the old
ones still apply in the cycle of the write. In the same way a submitted search
is in the job queue, and a popped record has left the result queue, from the
cycle after the write.

Submitting a search
~~~~~~~~~~~~~~~~~~~

Software writes ``SD_ID``, ``SD_CODE`` and the first n entries of ``SD_CAND``
in any order and then writes ``SD_SUBMIT``. The submit copies the staged
descriptor and the value of ``CFG`` at that moment into the job queue. Staging
registers keep their values, so a following search needs only the fields that
change. Entries of ``SD_CAND`` beyond the candidate count are ignored.

The job queue holds two searches, one running and one pending. A submit while
both entries are taken is answered SLVERR, sets ``ERR.SUBMIT_FULL`` and drops
the descriptor. The queue state before the submit decides, so a search that
leaves the queue in the same cycle does not make room for it. A search leaves
the job queue when its summary record has been queued.

``CFG`` only affects searches submitted after it is written. A search runs to
its end with the list size, ``early_stop``, ``flips`` and ``pm_gap_min`` that
were in force at its submit, including the retries of its candidates.

A search header is valid when the CRC length is 24, 36 <= K <= 164, the
candidate count is 1 to 64 and the stored ``CFG.flips`` is at most 8. A search
submitted with ``flips`` of 9 to 15 therefore has an invalid header. Candidate c is valid when K <= E <= 8,192 and
``offset + E <= 8,192``. Its LLRs are LLRs ``offset`` to ``offset + E - 1`` of
the search's packet, its span.

Binding packets to searches
~~~~~~~~~~~~~~~~~~~~~~~~~~~

When the first beat of a packet is presented, its tag is compared with the
searches in the job queue that are still waiting for a packet, which excludes
those closed as missing (see `Missing packets`_). The compare uses the queue as
it is in the cycle the beat is first presented, so a search submitted in that
cycle or later does not take part. The packet binds to the oldest of them with
the same tag. A packet whose first beat matches no such search is accepted and
dropped whole: ``DROP_COUNT`` is incremented and ``ERR.ORPHAN`` is set. A packet
bound to a search with an invalid header is accepted and dropped whole too,
without waiting for the LLR buffer, and that search returns an error summary
after the packet's last beat. Such a summary counts no invalid candidates. Its
``OVERFLOW`` flag is set when the packet was longer than 1,024 beats. An orphan
packet never sets ``ERR.OVERFLOW``.

The LLR buffer holds one search's packet. A bound packet loads when the buffer
is free, which is when the previous search has read its last candidate's LLRs.
Until then ``s_axis_tready`` stays low at the packet's first beat. Beats past
1,024 are accepted and dropped, and the search's summary carries the overflow
flag (``ERR.OVERFLOW`` is set as well).

Missing packets
~~~~~~~~~~~~~~~

Packets arrive in the order of their searches. When a packet binds to a search
behind an older search that has no packet yet, each such older search is closed
with a summary whose missing-packet flag is set, in queue order. They are
closed in the cycle in which the packet's first beat is first presented. A
search that is the oldest one still waiting for its packet (a search closed as
missing no longer waits, even before its summary) counts the cycles in which
the LLR buffer is free and no packet is presented or in progress. A packet is
presented or in progress from the cycle in which its first beat is first
presented up to and including the cycle in which its last beat is accepted. The
count pauses in other cycles and restarts from zero for each search. In the
counted cycle in which it reaches (``PKT_TIMEOUT.T`` + 1) x 256 the search is
closed with a missing-packet summary.

A write to ``PKT_TIMEOUT`` during a count applies to that count. When the new
(T + 1) x 256 is at or below the count already reached, the search is closed in
the next counted cycle, and a higher value extends the wait. A search that
reaches the old limit in the cycle in which the write is accepted is closed in
that cycle by the old limit, and a search behind it that still waits counts to
the new one from the next cycle. For example, with T = 0 a search whose submit
is accepted in cycle s reaches 256 in cycle s + 256 when nothing pauses its
count. A write of T = 3 accepted in cycle s + 255 makes it count to 1,024, and
the same write accepted in cycle s + 256 leaves it closed in that cycle.

A search closed in either way sets ``ERR.MISSING`` and decodes nothing. Its
summary still counts the invalid candidates of a descriptor whose header is
valid, and a search with an invalid header that is closed this way has both
``HEADER_INVALID`` and ``MISSING`` set.

Candidate order and records
~~~~~~~~~~~~~~~~~~~~~~~~~~~

Candidates are dispatched in ascending order of the end of their span
(``offset + E``), ties by candidate index, each as soon as its span has been
loaded. Invalid candidates are skipped and counted. A candidate whose span ends
past the packet's last LLR is skipped and counted as a span error once the
packet has ended. The order depends on the descriptor alone, never on stream
timing, and so do the records.

A hit record is queued for each decoded candidate whose CRC matches and whose PM
gap is at least ``pm_gap_min``, in dispatch order. The summary record is queued
after the packet's last beat and after the last candidate's result, so it is
always the last record of its search. Records of two searches never interleave.

``lmt_dl`` decodes with two cores unless it is built with one (``CAPS`` [11:9]).
The records come in dispatch order whatever order the cores finish in, and
which core decodes a candidate is not visible at the ports. A one-core and a
two-core build return the same records for the same searches, apart from their
cycle counts.

The result queue holds 16 records. When it is full the decoder stalls, and no
record is ever lost. ``RES_WORD0`` to ``RES_WORD7`` show the head record. While
the queue holds a record, the head changes only on ``RES_POP``. A record becomes
visible only when it is complete, so a read never returns a partly written
record. When the queue is empty every word reads 0, so ``RES_WORD0.VALID`` is
clear, and a read pops nothing.

Shared LLRs
~~~~~~~~~~~

Candidates of one search can cover the same LLRs, for example where the
candidates of two search space sets coincide. With one core, a candidate whose
offset and E equal those of the candidate dispatched just before it, in the same
search, reuses that candidate's channel LLRs and skips rate recovery. All
candidates of a search share K, so equal offset and E means the same code and
the same channel LLRs. The rule looks only at the previous dispatch: with the
order c0 (offset 0, E = 216), c1 (offset 108, E = 108), c2 (offset 0, E = 216),
candidate c2 has its own rate recovery. The first candidate of a search never
reuses anything, even when it equals the last candidate of the search before it,
because that search had other LLRs.

With two cores, a candidate reuses LLRs when the core that decodes it had the
same span for its own last candidate of the same search. In the example, c2
reuses the LLRs of c0 when both go to core 0 and c1 goes to core 1. Which core
takes a candidate depends on timing, and so does reuse. Reuse changes no record,
only the time the decoder waits for preparation.

Early termination
~~~~~~~~~~~~~~~~~

With ``early_stop`` = 1 a candidate whose every path has failed a check of the
interleaved CRC stops at that check. It gives no hit record, it is counted as
decoded and as early-terminated in the summary, and the decoder goes straight on
to the next candidate, whose preparation has run during the dropped decode.
Let the drop be in cycle t. When by then the next candidate's channel LLRs and
leaf schedule are ready and the result of the candidate before the dropped one
has left the core, the next candidate's first decode step is in cycle t + 8 at
the latest. Otherwise it waits for what is missing: a next candidate with a
larger N than the dropped one can wait for its leaf schedule, a full result
queue holds the message rows of earlier candidates, and the first candidate of
the next search waits for its packet. Inside the block the drop is the cycle in
which ``seq_dp_abort`` of ``lmt_tree_seq`` is high, and the first step is the
first cycle with ``seq_dp_step_valid_s0`` high from the following
``seq_dp_start`` on.

With ``flips`` > 0 an early termination ends only the current attempt, and a
candidate with retries left is decoded again (see `Bit-flip retry`_). The drop
described above is then the early termination of the candidate's last attempt,
and the summary counts the candidate as early-terminated only when its last
attempt ended that way.

Hit record
~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Word
     - Bits
     - Field
   * - 0
     - [31]
     - ``VALID`` = 1
   * - 0
     - [30]
     - ``TYPE`` = 0 (hit)
   * - 0
     - [29]
     - ``DUP``: the payload equals that of an earlier hit of this search
   * - 0
     - [28]
     - ``DUP_UNCHECKED``: this hit came after the first eight hits and was not
       compared
   * - 0
     - [23:16]
     - Search tag
   * - 0
     - [13:8]
     - Candidate index of the earlier hit when ``DUP`` is set, else 0
   * - 0
     - [5:0]
     - Candidate index
   * - 1
     - [9:0]
     - K
   * - 1
     - [25:16]
     - PM gap
   * - 1
     - [31:28]
     - Attempt that gave this hit, 0 to 8 (0 when the first decode gave it)
   * - 2
     - [31:0]
     - Decode cycles of the candidate, saturating at 65,535. Each attempt
       counts from its first decode step to the end of its last leaf, and the
       field holds the sum over the candidate's attempts
   * - 3 to 7
     - all
     - Payload: bit a[i] (a[0] first in transmission) is bit i mod 32 of word
       3 + i / 32. Bits past A = K - 24 are 0.

Each of the first eight hits of a search, duplicates included, is kept in the
duplicate table, which is empty when a search starts. Every hit among the first
eight is compared with all entries before it in one cycle. A hit whose payload
equals a kept one sets ``DUP`` and names the candidate of the earliest such
entry in dispatch order, which need not be the lowest candidate index. A hit
that matches two kept hits, one of them itself a duplicate, names the first.
The ninth and later hits are neither compared nor kept. They have
``DUP_UNCHECKED`` set and ``DUP`` clear, so a repeated DCI past the eighth hit
is not flagged.

The compare covers the A payload bits, with the bits past A at 0 on both sides.
The descriptor holds one K for the whole search, so every entry has the same K
and A as the hit. Hits of two different searches never meet in the table, even
when they have the same K and payload.

For example, candidates c0 and c1 both with offset 0 and E = 216 decode to the
same DCI. c0 gives a hit with ``DUP`` clear, and c1 a hit with ``DUP`` set and
field [13:8] = 0. The summary counts one hit flagged ``DUP``.

Summary record
~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Word
     - Bits
     - Field
   * - 0
     - [31]
     - ``VALID`` = 1
   * - 0
     - [30]
     - ``TYPE`` = 1 (summary)
   * - 0
     - [23:16]
     - Search tag
   * - 0
     - [3]
     - ``MISSING``: closed without a packet
   * - 0
     - [2]
     - ``OVERFLOW``: the packet was longer than 1,024 beats
   * - 0
     - [1]
     - ``HEADER_INVALID``: nothing was decoded
   * - 1
     - [6:0]
     - Candidate count of the descriptor
   * - 1
     - [14:8]
     - Hits
   * - 1
     - [22:16]
     - Invalid candidates
   * - 1
     - [30:24]
     - Span errors
   * - 2
     - [31:0]
     - Search cycles, a 32-bit count that wraps, see `Search cycles`_
   * - 3
     - [6:0]
     - Candidates decoded
   * - 3
     - [14:8]
     - Candidates ended by early termination
   * - 3
     - [22:16]
     - Hits flagged ``DUP``
   * - 4 to 7
     - all
     - 0

Candidates ended by early termination count as decoded. A candidate that is
invalid and whose span also ends past the packet counts as invalid only. The
summary of a search with an invalid header carries the candidate count, the
``HEADER_INVALID`` flag and, when they apply, ``OVERFLOW`` or ``MISSING``, and
its counts are 0.

Search cycles
~~~~~~~~~~~~~

The search cycles of a summary run from the cycle in which the first beat of
the packet is accepted, or from the submit when the search was closed without a
packet, to the first cycle in which the search is the oldest in the job queue
and is done. The field holds the difference of the two cycles. A search is the
oldest from the cycle after the summary of the search ahead of it is queued. It
is done once its packet has ended and every candidate that it decodes has
returned its result, or once it was closed without a packet. A packet has ended
from the cycle after the acceptance of its last beat. A closed search is done
from the cycle in which it is closed, so a search that counts 256 cycles
straight after its submit and is closed shows 256.

A candidate that gives no hit returns its result in the cycle in which the
decoder hands over the last part of it. A candidate that gives a hit returns
its result in the cycle after that, and from the next cycle its record is
written into the result queue, one word a cycle, so the record is queued 8
cycles after the return when the queue has room. A record that finds the queue
full waits until the cycle after a ``RES_POP`` and is queued 7 cycles later.
Its hit has still returned in the cycle after the hand-over, so that wait is
not counted, and neither is a wait for room after the search is done.

While a hit record waits or is being written, the decoder cannot hand over the
next result, so a wait for room before the search is done is counted. A result
that the decoder has finished by then is handed over from the cycle after the
record ahead of it is queued, one cycle for every 64 payload bits or part of
them (one cycle up to A = 64, three at A = 140), whether it gives a hit or not.
For example, at K = 64, when the record of a hit is queued in cycle q after a
wait for room and the next candidate in dispatch order has finished its decode
by then, that candidate returns its result in cycle q + 1 when it gives no hit
and in cycle q + 2 when it gives one.

Summary bound
~~~~~~~~~~~~~

With the result queue read whenever it holds a record, the summary of a search
that receives its packet is queued at most 4,096 x (n x (flips + 1) + 2) cycles
after the latest of its submit, the last beat of its packet and the summary of
the search ahead of it, where n is the candidate count and flips the value
stored with the search. With ``flips`` = 0 this is 4,096 x (n + 2). The last
of the three matters for a search with an invalid header, whose packet is
dropped at once while the search ahead can still be decoding. A search closed
for a missing packet is summarized within 64 cycles of the later of the closing
event and the summary of the search ahead of it.

Interrupts (lmt_dl)
~~~~~~~~~~~~~~~~~~~

``IRQ_STATUS.HIT`` and ``SUMMARY`` are set when such a record is queued, and
``ERROR`` when any ``ERR`` bit goes from 0 to 1. Each stays set until software
writes 1 to it.

A record is queued in the cycle in which its last word is written into the
result queue. An ``IRQ_STATUS`` bit is set at the end of the cycle of its
event. So from the cycle after a record is queued, ``STATUS`` counts the
record, its ``IRQ_STATUS`` bit reads 1 and, with the bit enabled, ``irq`` is
high.

The uplink variant, lmt_ul
--------------------------

``lmt_ul`` decodes uplink control codewords from a ring of descriptors in
memory. It fetches each descriptor and its LLRs through its AXI4 manager,
decodes, writes a result record and then a status word, and advances the
consumer index. N is at most 1,024 (n_max = 10). The variant covers a subset of
38.212 uplink control information: it has no parity-check bits, so a CRC-6 job
is a code without them, and it rejects payloads that 38.212 segments.

AXI4 manager port
~~~~~~~~~~~~~~~~~

The manager has 32-bit addresses, 64-bit data and 4-bit IDs. A response of
SLVERR or DECERR is an error, and EXOKAY is taken as OKAY. Every burst is
INCR with 8-byte beats (``axsize`` = 3), at most 16 beats long, and never
crosses a 4 KB boundary. ``axcache`` is 0b0011 and ``axprot`` is 0. Descriptor
reads use ID 0 and LLR reads ID 1, and writes use ID 0. The memory may return
read data of different IDs in any order, also interleaved beat by beat, and in
order within one ID. Each descriptor is read as one burst of four beats. At
most one descriptor read and four LLR read bursts are outstanding. The write
data of a burst is presented only after its address has been accepted.

.. list-table::
   :header-rows: 1

   * - Ports
     - Direction
     - Description
   * - ``m_axi_arid``, ``araddr``, ``arlen``, ``arsize``, ``arburst``,
       ``arcache``, ``arprot``, ``arvalid``, ``arready``
     - out (``arready`` in)
     - Read address
   * - ``m_axi_rid``, ``rdata``, ``rresp``, ``rlast``, ``rvalid``, ``rready``
     - in (``rready`` out)
     - Read data
   * - ``m_axi_awid``, ``awaddr``, ``awlen``, ``awsize``, ``awburst``,
       ``awcache``, ``awprot``, ``awvalid``, ``awready``
     - out (``awready`` in)
     - Write address
   * - ``m_axi_wdata``, ``wstrb``, ``wlast``, ``wvalid``, ``wready``
     - out (``wready`` in)
     - Write data, full strobes
   * - ``m_axi_bid``, ``bresp``, ``bvalid``, ``bready``
     - in (``bready`` out)
     - Write response

Registers
~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Offset
     - Name
     - Access
     - Reset
     - Fields
   * - 0x00C
     - ``STATUS``
     - RO
     - 0
     - [0] enabled, [1] busy (a job is between the cycle in which its
       descriptor read address is presented and the response to its status
       write, or jobs are draining after a halt),
       [2] halted, [7:4] halt cause (0 none, 1 descriptor read error, 2 result
       write error, 3 status write error), [31:16] ring index of the halt
   * - 0x010
     - ``ERR``
     - W1C
     - 0
     - [0] ``HALT`` (the engine halted), [1] ``UNMAPPED``, [2] ``REG_BUSY``
       (a ring register was written while enabled or busy, or ``PROD_IDX`` out
       of range)
   * - 0x014
     - ``IRQ_STATUS``
     - W1C
     - 0
     - [0] ``DONE`` (a job completed and ``CONS_IDX`` advanced), [1] ``HALT``
   * - 0x01C
     - ``CTRL``
     - RW
     - 0
     - [0] ``ENABLE``, [1] ``RESTART`` (a command, reads 0)
   * - 0x020
     - ``RING_BASE``
     - RW
     - 0
     - Byte address of descriptor 0; bits [4:0] read 0 (32-byte aligned)
   * - 0x024
     - ``RING_SIZE``
     - RW
     - 0
     - [15:0] number of descriptors S
   * - 0x028
     - ``PROD_IDX``
     - RW
     - 0
     - [15:0] producer index, the doorbell
   * - 0x02C
     - ``CONS_IDX``
     - RO
     - 0
     - [15:0] consumer index

Ring operation
~~~~~~~~~~~~~~

The ring holds S descriptors of 32 bytes at ``RING_BASE``. Indices run from 0 to
S - 1 and wrap to 0. Descriptors ``CONS_IDX`` up to ``PROD_IDX - 1`` (modulo S)
are pending. Equal indices mean an empty ring, so at most S - 1 descriptors can
be pending. While ``CTRL.ENABLE`` is set and the engine is not halted, it
fetches pending descriptors in ring order, decodes them, and for each writes the
result record and then the status word. When the status write is answered OKAY,
it advances ``CONS_IDX`` and sets ``IRQ_STATUS.DONE``. Result records and
status words are each written in ring order. A job's status word waits for the
OKAY response of its record, while the record of the next job can already be
written, so the two streams interleave (record n+1 before status n is normal).
Status words go out one at a time. The address of status word n+1 is presented
only after status word n has been answered OKAY, so at most one status write is
outstanding.

The engine prefetches the next descriptor and its LLRs while a job decodes. A
``PROD_IDX`` write during a fetch takes effect for the next fetch decision and
has no effect on the fetch in flight. ``PROD_IDX`` must never be moved back over
pending descriptors, because the engine may have fetched them already. Writing
``PROD_IDX`` with a [15:0] field of S or more is answered SLVERR, sets
``ERR.REG_BUSY`` and is ignored. ``RING_BASE`` and ``RING_SIZE`` can be written
only while ``CTRL.ENABLE`` is clear and the engine is not busy. Otherwise the
write is answered SLVERR, sets ``ERR.REG_BUSY`` and is ignored. A write to
either sets ``PROD_IDX`` and ``CONS_IDX`` to 0.

Clearing ``CTRL.ENABLE`` stops the engine from starting new descriptor fetches.
Jobs already fetched complete and write back. ``CTRL.RESTART`` is in byte 0 with
``ENABLE``, so a restart that should carry on writes both bits (0x3). A write to
``RING_BASE`` or ``RING_SIZE`` does not leave a halt.

Descriptor
~~~~~~~~~~

Descriptor i is the 32 bytes at ``RING_BASE + 32 i``, four little-endian 64-bit
words.

.. list-table::
   :header-rows: 1

   * - Word
     - Bits
     - Field
   * - 0
     - [10:0]
     - K, payload plus CRC bits
   * - 0
     - [29:16]
     - E, the number of LLRs
   * - 0
     - [35:32]
     - CRC length, 6 or 11
   * - 0
     - [36]
     - ``ilv``: coded-bit interleaver of 38.212 section 5.4.1.3
   * - 0
     - [41:40]
     - ``list_log2``
   * - 0
     - [47:44]
     - ``flips``, the largest number of retries, 0 to 8 (see `Bit-flip
       retry`_)
   * - 0
     - [63:48]
     - User tag, copied to the status word
   * - 1
     - [31:0]
     - LLR address, 8-byte aligned. LLR t is the signed byte at LLR address
       + t, in transmission order (after the coded-bit interleaver when
       ``ilv`` = 1). Values outside [-31, 31] saturate.
   * - 2
     - [31:0]
     - Result address; bits [2:0] are ignored
   * - 3
     - [31:0]
     - Status address; bits [2:0] are ignored

With ``ilv`` = 1 the block undoes the coded-bit interleaver for every E up to
8,192. Repeated LLRs are then combined from the last copy in the
de-interleaved sequence to the first, and with ``ilv`` = 0 from the first to
the last, each addition saturating to [-127, 127]. The architecture document's
decoding rules give the rule in full.

Other bits are reserved and ignored. A descriptor is valid when the CRC length
is 6 or 11, A = K - CRC length satisfies 12 <= A <= 19 for CRC-6 and A >= 20
for CRC-11, K <= E <= 8,192, ``flips`` is at most 8 and the LLR address is
8-byte aligned. A valid
descriptor with A >= 1,013, or with A >= 360 and E >= 1,088, is a payload that
38.212 segments and is rejected with its own status. The LLRs of an invalid or
segmented job are not read. LLRs are read in whole beats, so up to seven bytes
after the last LLR are read and ignored.

Result record
~~~~~~~~~~~~~

The result record is written to the result address as 1 + ceil(A / 64) words
when the job was decoded, or as word 0 alone otherwise. In a record that was not
decoded, the PM gap, the cycles, A and the attempt are 0. When several checks fail, the
status code is the first of 0x10, 0x11 and 0x20 that applies.

.. list-table::
   :header-rows: 1

   * - Word
     - Bits
     - Field
   * - 0
     - [7:0]
     - Status code
   * - 0
     - [25:16]
     - PM gap
   * - 0
     - [47:32]
     - Decode cycles, as in the downlink hit record
   * - 0
     - [57:48]
     - A
   * - 0
     - [63:60]
     - Attempt that gave this result, 0 to 8
   * - 1 to 16
     - all
     - Payload: bit a[i] is bit i mod 64 of word 1 + i / 64; bits past A are 0

Status word
~~~~~~~~~~~

The status word is one 64-bit word written to the status address after the
result record's write response was OKAY.

.. list-table::
   :header-rows: 1

   * - Bits
     - Field
   * - [0]
     - ``DONE`` = 1
   * - [15:8]
     - Status code
   * - [31:16]
     - Ring index
   * - [63:48]
     - User tag of the descriptor

.. list-table:: Status codes
   :header-rows: 1

   * - Code
     - Meaning
   * - 0x00
     - Decoded, CRC matched
   * - 0x01
     - Decoded, CRC failed (payload of the best path)
   * - 0x10
     - Invalid descriptor, not decoded
   * - 0x11
     - Segmented payload (A >= 1,013, or A >= 360 with E >= 1,088), not
       decoded
   * - 0x20
     - LLR read error, no result

Interrupts (lmt_ul)
~~~~~~~~~~~~~~~~~~~

``IRQ_STATUS.DONE`` is set each time ``CONS_IDX`` advances and ``HALT`` when the
engine halts. Each stays set until software writes 1 to it. ``ERR.UNMAPPED`` and
``ERR.REG_BUSY`` raise no interrupt.

Halt and drain
~~~~~~~~~~~~~~

An error response to a descriptor read, a result write or a status write halts
the engine at the ring index of that job, the halt index. The halt is taken
once every job ahead of it has had its status word answered OKAY, so
``CONS_IDX`` already equals the halt index when ``STATUS.halted`` first reads 1.
``STATUS.halted``, ``ERR.HALT`` and ``IRQ_STATUS.HALT`` are set in the same
cycle, and with ``IRQ_ENABLE.HALT`` set ``irq`` rises in it as well. We call it
the halt cycle below.

A descriptor read error stops the fetch at the failed descriptor. Until a
restart the engine reads no later descriptor and none of the failed job's LLRs,
while the jobs ahead of it finish their LLR reads and write-back as usual.
Nothing behind the halt index has been fetched, so there is nothing to drain.

A result or status write error is found only after the engine has prefetched
jobs behind the failing one. These jobs are discarded in a drain, and
``STATUS.busy`` stays set until it ends:

* No descriptor read starts after the halt cycle. The last one can raise
  ``m_axi_arvalid`` in the halt cycle itself. The jobs whose descriptor read
  started by then make up the drain. They are the next jobs in ring order after
  the halt index, at most nine of them.
* A job of the drain whose descriptor read is answered OKAY runs on as usual.
  Its LLRs are read as for any other job and it is decoded, and then its
  result is dropped.
* Records of jobs behind the halt index can already be in memory. A record
  whose first burst address was presented by the halt cycle is written in
  full, so its second burst can still start in the drain. No other record is
  started, and no status word is written after the halt.
* Error responses in the drain are ignored. They set no ``ERR`` or
  ``IRQ_STATUS`` bit and leave the halt cause and index unchanged.

The drain ends, and ``STATUS.busy`` clears, once every job of the drain has been
decoded and every read and write of the drain has been answered. The manager
port then stays idle until a restart. How long the drain takes depends on the
memory latency and on the decodes it contains, so the block gives no bound in
cycles. Note that until ``STATUS.busy`` clears the engine can still read the
LLRs and write the result records of discarded jobs, so software must not reuse
those buffers before then.

``CTRL.RESTART`` while halted leaves the halt and clears the halt cause and
index. Once ``CTRL.ENABLE`` is set, the engine starts again at ``CONS_IDX``. The
job at the halt index and every job behind it are fetched, decoded and written
back again, which overwrites any record of theirs written before the halt. A
restart during the drain clears the halt at once, and the fetch from
``CONS_IDX`` starts when the drain ends. Responses that arrive for discarded
jobs after the restart are still ignored.

Bit-flip retry
--------------

Both variants can decode a failing job again, which is SCL bit-flip decoding in
its shifted-pruning form, and SC-flip at L = 1. The first decode of a job,
attempt 0, notes up to eight fork steps at which the choice of survivors was
closest. When attempt 0 fails, attempt 1 decodes the job again from its first
step with the same channel LLRs and, at the closest of those steps, keeps the
paths that attempt 0 discarded. Attempt t does the same at the t-th closest
step. The job's ``flips`` limits the retries. ``lmt_dl`` takes it from
``CFG.flips`` as stored with the search, and ``lmt_ul`` from descriptor word 0.
A job therefore makes at most ``flips`` + 1 attempts, and fewer when attempt 0
noted fewer steps. The steps that are noted and the survivors that a retry keeps
are specified in Lumut-SCL microarchitecture, Decoding rules.

An attempt fails when no path matches the CRC at the final check, or when early
termination ends it (``lmt_dl`` with ``early_stop`` = 1). A CRC match is not a
failure, even when its PM gap is below ``pm_gap_min``. Such a candidate ends
there without a hit record and is not retried. After a failed attempt the next
one follows while the job has both retries and noted steps left, and otherwise
the job ends with the outcome of the failed attempt.

Only the last attempt of a job is reported. Its status, payload and PM gap go
into the hit record or the result record with its number in the attempt field,
and the decode cycles are the sum over all attempts of the job. For example, a
candidate with ``flips`` = 3 that fails in attempts 0 and 1 and matches in
attempt 2 gives a hit record with attempt 2 and the cycles of three decodes. An
uplink job that fails every attempt reports status 0x01 with the payload of its
last attempt. A job that passes in attempt 0 gives the same record, cycle count
included, whatever its ``flips``. With ``flips`` = 0 no job is retried, and
every record and cycle count is that of the first decode.

Note that a retry takes about as long as a first decode. In a blind search most
candidates fail, so ``flips`` > 0 makes a search up to ``flips`` + 1 times
longer and lets through roughly that many times more false hits. The `Summary
bound`_ counts the retries.

Errors and contention
---------------------

.. list-table::
   :header-rows: 1

   * - Condition
     - Outcome
   * - Submit while the job queue is full (dl)
     - SLVERR, descriptor dropped, ``ERR.SUBMIT_FULL``
   * - Invalid search header (dl), including ``CFG.flips`` > 8 at the submit
     - Nothing decoded, the packet is consumed, summary with
       ``HEADER_INVALID``
   * - Invalid candidate (dl)
     - Candidate skipped, counted in the summary
   * - Candidate span past the packet's end (dl)
     - Candidate skipped, counted as a span error
   * - Packet matching no waiting search (dl)
     - Dropped whole, ``DROP_COUNT`` incremented, ``ERR.ORPHAN``
   * - Packet bound to a search and longer than 1,024 beats (dl)
     - Extra beats accepted and dropped, ``OVERFLOW`` in the summary,
       ``ERR.OVERFLOW``
   * - Search without a packet (dl)
     - Closed by a later packet or the timeout, summary with ``MISSING``,
       ``ERR.MISSING``
   * - ``CFG`` written during a search (dl)
     - Affects later submits only
   * - ``CFG`` written, or a search submitted, while a core retries a
       candidate (dl)
     - The retries use the ``flips`` stored with the candidate's own search,
       and every later search its own. Records stay in dispatch order.
   * - ``RES_WORD`` read while a record is being queued (dl)
     - Returns the head record, or 0 when empty. Records appear whole.
   * - ``RES_POP`` or ``RES_WORD`` read on an empty queue (dl)
     - Ignored, reads 0
   * - Invalid or segmented descriptor (ul), including ``flips`` > 8
     - Result word 0 and status word with the error code (0x10 for
       ``flips`` > 8), no decode
   * - SLVERR or DECERR on an LLR read (ul)
     - The job's decode result is dropped, result word 0 and status with code
       0x20 are written, the ring continues
   * - SLVERR or DECERR on a descriptor read (ul)
     - Halt at that index, cause 1, ``IRQ_STATUS.HALT``, ``ERR.HALT``. No
       later descriptor is read, see `Halt and drain`_.
   * - SLVERR or DECERR on a result write (ul)
     - Halt at that index, cause 2. Its status word is not written, and the
       jobs behind it drain.
   * - SLVERR or DECERR on a status write (ul)
     - Halt at that index, cause 3. ``CONS_IDX`` does not advance, and the
       jobs behind it drain.
   * - ``CTRL.RESTART`` while halted (ul)
     - The halt is left, and once ``CTRL.ENABLE`` is set the engine starts
       again at ``CONS_IDX``
   * - ``CTRL.RESTART`` while not halted (ul)
     - Ignored
   * - ``PROD_IDX`` write during a fetch (ul)
     - Takes effect for the next fetch decision
   * - ``PROD_IDX[15:0]`` of S or more, ring registers written while
       enabled or busy (ul)
     - SLVERR, ignored, ``ERR.REG_BUSY``
   * - Unmapped register offset (both)
     - SLVERR, ``ERR.UNMAPPED``
   * - Reset during a search or job (both)
     - Everything in flight is discarded, and the block is idle with empty
       queues
