Lumut-SCL microarchitecture
===========================

Lumut-SCL decodes 5G NR polar codes by CRC-aided successive-cancellation list
(SCL) decoding. The code is a property of each job, so one datapath serves every
mother code length from 32 to ``N_MAX``, every rate-matching mode of 3GPP TS
38.212 and list sizes 1, 2, 4 and 8. Both variants, ``lmt_dl`` and ``lmt_ul``,
wrap the same decoder core, ``lmt_core``, and ``lmt_dl`` holds two of them by
default. They differ in how jobs and LLRs arrive and how results leave.
Everything runs on one clock, ``clk``, with one active-low asynchronous reset,
``rst_n``.

This document is written for a new colleague. The first part describes the
units and how jobs flow through them. The second part, `Decoding rules`_, gives
every rule that the RTL and the fixed-point model must share bit for bit.

Job flow
--------

A job is the decode of one codeword: one candidate of a downlink search or one
uplink descriptor. It passes four stages, and consecutive jobs overlap.

1. Intake. The front end (``lmt_search_ctrl`` or ``lmt_axi_mgr``) checks the
   parameters and hands a job token (``lmt_job_t``) to the core. The downlink
   does so once the job's E LLRs are in the LLR buffer, the uplink as soon as
   the descriptor is valid, and its LLRs follow (see `Uplink intake`_).
2. Preparation. ``lmt_code_ctor`` derives N and the rate-matching mode and
   builds the job's tables. ``lmt_rate_recovery`` reads the LLR buffer and writes
   N channel LLRs into one half of the channel memory. Both run for job n+1
   while job n decodes.
3. Decode. ``lmt_tree_seq`` walks the leaf schedule and drives the PE array,
   the partial sums, the PM unit and the CRC unit. A job that fails its CRC
   can be decoded again (see `Bit-flip retry`_).
4. Result. ``lmt_result_writer`` traces the winning path back, assembles the
   payload and hands the record to the front end while the next job decodes.

Every structure that a later stage still reads is double-buffered. Each half
carries a user count rather than an owner flag. Preparation adds a user when it
builds a half, a job that reuses a half adds another, and each job's last reader
removes one. A half is rewritten only when its count is zero. We need counts
because a reusing job can still be decoding when the job that built the half
has already released it.

Units
-----

.. list-table::
   :header-rows: 1

   * - Unit
     - Module
     - Job
   * - Control and status
     - ``lmt_csr_dl``, ``lmt_csr_ul``
     - AXI4-Lite registers and interrupt, and on the downlink the job queue
       and the result queue
   * - LLR ingest (dl)
     - ``lmt_llr_ingest``
     - AXI4-Stream to the LLR buffer, packet binding by tag, loaded length,
       missing-packet closing
   * - Memory manager (ul)
     - ``lmt_axi_mgr``, ``lmt_ul_fetch``, ``lmt_ul_writeback``
     - AXI4 manager: descriptor ring, LLR fetch, result and status write-back
   * - LLR buffer
     - ``lmt_llr_buffer``
     - Eight two-port banks. LLR p of a job sits in bank p mod 8, or in the
       triangle layout of the coded-bit interleaver (ul, ilv = 1). In lmt_ul
       rate recovery also reads through the write port once the job is loaded
   * - Blind search (dl)
     - ``lmt_search_ctrl``, ``lmt_search_cand``, ``lmt_search_order``,
       ``lmt_search_issue``, ``lmt_search_rec``, ``lmt_search_dup``
     - Header and candidate checks, candidate order, job tokens, hit and
       summary records, duplicate check
   * - Core dispatch (dl)
     - ``lmt_core_dispatch``, ``lmt_llr_port``
     - Job tokens to two cores, result merge in dispatch order, shared read
       port of the LLR buffer
   * - Code construction
     - ``lmt_code_ctor``, ``lmt_code_params``, ``lmt_info_walk``,
       ``lmt_info_scan``, ``lmt_crc_cols``, ``lmt_crc_cols_ctrl``
     - N, mode, frozen map; on the downlink one copy of the syndrome columns
       and payload indices for the current K
   * - Rate recovery
     - ``lmt_rate_recovery``, ``lmt_ilv_geom``
     - Coded-bit de-interleaving (ul), de-selection, combining, fill and
       sub-block de-interleaving into the channel memory
   * - Tree sequencer
     - ``lmt_tree_seq``, ``lmt_sched_build``
     - Leaf schedule per job, F and G steps at run time, attempts of a job
   * - LLR processing
     - ``lmt_pe_array``, ``lmt_llr_mem``, ``lmt_llr_ctrl``,
       ``lmt_llr_slice``, ``lmt_ch_mem``, ``lmt_ch_pack``, ``lmt_ch_slice``
     - 64 min-sum PEs, channel memory, banked path-LLR memory with
       copy-on-write pointers
   * - Partial sums
     - ``lmt_psum``, ``lmt_psum_slot``, ``lmt_psum_ptr``, ``lmt_psum_log``,
       ``lmt_msg_rows``
     - Partial sums per slot, message rows and slot log for the traceback
   * - Leaf reductions
     - ``lmt_leaf_reduce`` (``lmt_leaf_group``, ``lmt_leaf_fold``),
       ``lmt_leaf_eval``
     - Hard decisions, sums and three smallest magnitudes of every leaf,
       children and PM amounts of each fork step
   * - Path metrics
     - ``lmt_pm_unit``, ``lmt_pm_ctrl``, ``lmt_pm_lane``, ``lmt_pm_commit``,
       ``lmt_flip_list``
     - List state, PM update, fork steps, commits, the retry candidate list
       and the complemented keys of a retry step
   * - Survivor selection
     - ``lmt_child_sort``, ``lmt_survivor_sel``, ``lmt_path_mgr``
     - Sorting of both child lists, merge into the survivors, reversed
       outputs of a retry step, slots of the list positions
   * - CRC
     - ``lmt_crc_unit``, ``lmt_crc_min_tree``
     - Syndromes per slot, early termination, CRC-aided final choice, PM gap,
       the verdict of each attempt
   * - Result writer
     - ``lmt_result_writer``, ``lmt_rw_trace``, ``lmt_rw_compact``,
       ``lmt_rw_payload``
     - Traceback, payload assembly, result record

The units share a few building blocks: ``lmt_fifo``, the constant table
``lmt_rom``, the RAM wrappers ``lmt_ram_1p`` and ``lmt_ram_2p``, and
``lmt_reset_sync`` at each top. ``lmt_core`` itself only wires its units
together, apart from ``lmt_core_idle``, which counts the jobs between their
token and the last beat of their record for the core's idle flag.

Leaf reductions
~~~~~~~~~~~~~~~

A special leaf needs more than its LLRs one at a time: a REP leaf needs the sums
P0 and P1, and SPC and R1 leaves need the three smallest magnitudes. We reduce
the LLRs as they leave the PE array in the step that produces the leaf, so a
leaf needs no read pass of its own. ``lmt_leaf_reduce`` registers the PE
outputs of each block, reduces every group of eight PEs to its hard decisions,
two sums and three smallest magnitudes, joins the groups of one list position
in a fixed tree and adds the result to a running total per position. The
per-group reduction is ``lmt_leaf_group`` (eight instances) and the join,
running total and leaf-done stage are ``lmt_leaf_fold``, so that each has a
layout build of its own. A leaf of
32 bits arrives in four blocks when eight paths share the array, and an R0 leaf
of N/2 bits in up to 64.
The minima go into the running total only when a path has one or two groups,
because with four or eight groups a leaf of up to 32 bits fits in one block and
the larger R0 leaves need only the sums. This keeps the running merge off the
end of the eight-group join, which is the longest path of the reduction.

.. list-table::
   :header-rows: 1

   * - Property
     - Value
   * - Result
     - ``red_pm_valid`` two cycles after the leaf's last block is at s1, for
       every leaf of every class
   * - Validity
     - ``red_pm_red`` and ``red_pm_leaf`` hold only in the cycle of
       ``red_pm_valid``
   * - Sums
     - Saturate at 4,095, which only R0 leaves over 32 bits reach
   * - Equal magnitudes
     - The lower position comes first
   * - Abort or job start
     - Every result not yet presented is dropped

``lmt_leaf_eval`` is combinational, and the PM unit has one in each of its eight
lanes.
It turns a path's reduction into the kept and alternative words of one fork
step, in the code domain, and the amounts they add to the parent's PM, as
`Path metrics and forks`_ defines them. The PM unit adds each amount with one
saturation.

The second cycle of the reduction holds its longest path: the magnitude, three
merge levels inside a group and three levels of the position tree. Registering
the group results would split it at the cost of one more cycle.

List management
~~~~~~~~~~~~~~~

The PM unit keeps the list: a PM and a valid bit per list position, and,
through ``lmt_path_mgr``, the slot that holds each position's path. With a
paths in the list, the valid positions are always 0 to a-1, and their slots are
the first a of the order 0, 4, 2, 6, 1, 5, 3, 7. A path that fails a CRC check
stays in the list, so a only grows. An R0 leaf commits its zero bits at s1 as a
frozen bit always did and adds its amount to every path when its reduction
arrives two cycles later. A forking leaf runs its fork steps through one pipeline, with one
step in flight at a time.

.. list-table::
   :header-rows: 1

   * - Cycle
     - Stage
     - Work
   * - c0
     - Front
     - ``lmt_leaf_eval`` per path, kept and alternative PMs with one saturation
       each, registered as two child lists
   * - c1
     - Sort
     - One ``lmt_child_sort`` per list, six compare-exchange levels
   * - c2
     - Merge one
     - First two levels of the odd-even merge; split comparisons, survivor set
   * - c3
     - Merge two
     - Last two merge levels, survivor ranks and renormalization; the path
       manager maps the survivors to slots; the front of the next fork step of
       the same leaf
   * - c4
     - Commit
     - After the leaf's last step: one ``lmt_dec_t`` to the partial sums, the
       path LLR pointers and the CRC queue, and the new PMs

The merge is Batcher's odd-even merge of the two ordered lists, pruned to the
first eight outputs. Of the full 8 + 8 network's 25 compare-exchanges in four
levels, the 20 whose lower position is below eight remain: 8 and 4 in the first
two levels (c2) and 4 and 4 in the last two (c3). A compare-exchange moves the
child with the smaller key to the lower position and leaves equal keys where
they are. One network serves every list size, because both lists hold invalid
children past L and those order last. Stage two drops the outputs at L and
above and subtracts the PM of output 0 from every output.

The path manager needs the survivor set in c3, before the network has ordered
it. The set comes from L split comparisons beside the first two levels:
position i takes the smaller of kept[i] and alt[L-1-i], the kept child on equal
keys. One list ascends and the other descends, so the L winners are the L
smallest of all children. L is the job's list size, so the pairing goes through
a small mux by list size. At L = 4, with kept PMs (0, 2, 9, 10) and alternative
PMs (3, 5, 12, 15), the pairs are (0, 15), (2, 12), (9, 5) and (10, 3), the set
in split order is (0, 2, 5, 3), and the network outputs 0, 2, 3, 5. Pairing for
eight instead would meet an invalid child in every pair, and all eight valid
children would survive.

Every network entry carries its split position, so in c3 the outputs give each
survivor its rank, which is its list position after the step. The ranks are
combinational from the c2 registers through the last two levels, because the
path manager and the next front use them in c3. Invalid children leave the
network in no fixed order, so an invalid survivor, always a kept child since
the kept child wins ties, takes its index plus the number of valid alternative
children. Positions past L take ranks L to 7. This is the same rank a stable
merge gives, so the ranks stay a permutation.

``make synth-unit UNIT=lmt_survivor_sel`` synthesizes the unit alone and times
it at the slow corner with the SDC's port delays. The network takes 76,790 µm²
(6,968 cells, 425 flip-flops, the extra ones holding the network between the
stages) with +10.76 ns of worst register-to-register slack. Its worst path is
the rank output (+4.76 ns against the SDC's output budget), because the ranks
come through the last two levels.

The second fork step of an SPC or R1 leaf starts from the survivor set in c3
rather than from the ordered list in c4: each survivor takes its parent's
reduction, its own word and its rank as list position, and its PM less the best
survivor's PM. Fork steps of one leaf therefore issue every three cycles. The
sequencer holds from the leaf's last block at s1 through the commit and issues
again in the cycle after it. A one-step leaf therefore costs seven cycles more
than a frozen bit, whose next step issues while it is at s1, and every further
step three more.

The path manager works in c3 on the survivor set. A parent's kept child keeps
the parent's slot when it survives, since it never orders after its
alternative, and otherwise the alternative does. Every other survivor takes a
free slot, the k-th of them the k-th free slot in the fixed order, where slots
of parents without survivors count as free. The slot each path came from is
composed over the leaf's fork steps, so the leaf commits once.

Beside the sorters, the survivor selection and the path manager, the PM unit
has three more kinds of submodule and no logic of its own in the netlist.
``lmt_pm_ctrl`` holds the pipeline control, the job state, the count of leaves
in flight with the sequencer hold, the choice of the survivor set at L = 1,
and the fork step count with the retry candidate of each step (see
`Bit-flip retry`_).
The trace registers that the testbench reads stay in ``lmt_pm_unit``, and
synthesis removes them because no port reads them. The front sits in eight
``lmt_pm_lane`` instances, one per lane. Lane i evaluates the path at list position i, or
survivor i at a following step, and registers both children. It also holds the
state of list position i: the PM and the reduction and words that the path
there carries into the next step. Those are written by whichever lane's child
ranks at position i, so every lane sees every other lane's step. ``lmt_pm_commit``
gathers the survivors' message bits by slot, forms the commits, keeps the
decision queue to the CRC unit and orders the PMs by slot for it.

At L = 1 the kept child is the only survivor, except at a retry step, and the
unit skips the sort and both merge stages. A fork step then takes one cycle, and
the commit comes two cycles after the front of the last step.

Two decoder cores (lmt_dl)
~~~~~~~~~~~~~~~~~~~~~~~~~~

``lmt_dl`` has a parameter ``CORES`` (1 or 2, default 2) and builds that many
identical cores, ``g_core[c].u_core``. The register block, the LLR ingest, the
LLR buffer and the search controller stay single. With two cores,
``lmt_core_dispatch`` (``g_two_cores.u_dispatch``) routes the job tokens to the
cores and merges their results, and ``lmt_llr_port``
(``g_two_cores.u_llr_port``) shares the buffer's read port between them.
Software, the stream and the records see the same block as with one core, and
only the timing differs.

.. list-table::
   :header-rows: 1

   * - Signal
     - From
     - To
     - Meaning
   * - ``ctrl_disp_search_start``
     - search controller
     - router
     - A new search starts, so the router forgets both cores' last spans
   * - ``core_fe_llr_req``, ``core_fe_llr_req_id``
     - each core
     - read port
     - Rate recovery walks a span that reads the buffer and has not issued its
       last read, and that job's id
   * - ``fe_core_llr_loaded``
     - read port
     - each core
     - All ones for the core that owns the port, 0 for the other
   * - ``core_fe_llr_done``
     - each core
     - search controller
     - One pulse per core when a job's span has been read (``[CORES_MAX-1:0]``)

Router
^^^^^^

The search controller still dispatches at most one token a cycle, in the order
that Lumut-SCL interface specification, Candidate order and records, gives. The
router has an output slot per core and commits a token to a core when it takes
the token into that core's slot. The slot then holds valid and data until the
core accepts, so a core's valid comes from a register and never moves to the
other core. The choice uses registered state only. A core is free when its slot
is empty, its ready was high in the previous cycle and it took no token in the
previous cycle. When both cores are free,
the token goes to the core whose last token of this search had the same span
(offset and E), and otherwise to core 0.

The router sets ``share_llr`` itself, exactly when the chosen core's own last
token had the same span, because only that core holds those channel LLRs. The
search controller's flag looks at the previous dispatch, which may have gone to
the other core, and is overwritten. A search start clears both last spans, and
a token that arrives in the same cycle already sees them cleared. For example,
c0 and c1 of one search both have offset 0 and E = 216. c0 finds both cores
free and goes to core 0. If
core 0 is free again when c1 arrives, c1 goes there and reuses the LLRs. If
only core 1 is free, c1 goes to core 1 with its own rate recovery. Both give the
same record.

Note that the registered ready lags by a cycle. A core that accepted a token
in the previous cycle would still look free, so the router also waits for one
cycle after every acceptance before it counts that core as free again. Each
core can therefore take a token every third cycle at most, far more than its
decode rate. Which core decodes a candidate depends on timing alone.

Route FIFO and result merge
^^^^^^^^^^^^^^^^^^^^^^^^^^^

When the router takes a token into a slot, it pushes the core and the job id
into the route FIFO, so the FIFO holds every token in flight in dispatch order.
The merge passes result beats only from the core at the FIFO head and pops the
entry with the last beat. The search controller therefore sees the results in
dispatch order, and hit records, duplicate flags, counts and summaries are
those of one core. A checker asserts that every merged result carries the job
id of the FIFO head.

A core whose result is complete while the other core is at the head holds it
at its result port. This head-of-line wait stalls its result writer and later
its decoder, as a full result queue does. A core waits only for an
older token, so the waits cannot form a cycle.

The FIFO is as deep as the number of tokens that both cores and their slots can
hold, so that it never fills while a core could still take a token. The router
stops dispatch when it is full. We count the tokens that one core and its slot
can hold from the push into the FIFO to the handshake of the last result beat.
A core's ready is its code construction's idle state (``ctor_fe_job_ready``),
and the router loads a slot only when the core is free, so code construction is
idle whenever its slot holds a token. Code construction takes tokens from the
slot alone, and the two therefore hold at most one token between them. Code
construction keeps its token until rate recovery and the tree sequencer have
both taken their prepared tokens. Rate recovery keeps an in-flight count from
its token to the decode start and takes no token at two. Every job that has
left code construction but not started decoding is therefore in rate recovery,
and the sequencer's second schedule half adds nothing. From the decode start a
job holds a message half of the partial sums until the result writer's
traceback releases it, and there are two halves. The CRC unit's output queue of
two lies inside that span. The result writer takes one job at a time and keeps
it after the traceback until the last beat has left.

.. list-table::
   :header-rows: 1

   * - Where
     - Tokens
     - Bound
   * - Router slot or code construction
     - 1
     - The slot is loaded only while code construction is idle
   * - Rate recovery, walk to output queue
     - 2
     - In-flight count, ``PREP_DEPTH`` = 2
   * - Tree sequencer, waiting schedule
     - 0
     - Its job is still in code construction or rate recovery
   * - Decode, CRC unit and its output queue, result writer up to the
       traceback
     - 2
     - One message half each
   * - Result writer after the traceback
     - 1
     - One job at a time
   * - One core with its slot
     - 6
     - Sum of the rows above
   * - Both cores, ``ROUTE_DEPTH``
     - 12
     - Twice one core

The rows of one core are all reached at once when the merge takes nothing from
it (the other core is at the head, or the result queue is full). Job A is in the
result writer after its traceback, B and C wait in the CRC unit's output queue
with both message halves, D and E are recovered with their schedules built, and
F is in code construction waiting for rate recovery. The slot stays empty,
because the core has not been ready since it took F, so the next token waits in
the search controller's issue register until the other core is free or F moves
on. test_dl_cores[route_fifo_full] holds the result reads back and measures
twelve tokens in the FIFO with a token waiting, and the cover point
``c_route_full`` of ``make coverage`` records the full FIFO. The read port
computes ages modulo 16 from the 4-bit job id. That is exact while at most 16
tokens are in flight, and here there are at most 13, the 12 in the FIFO and one
in the search controller's issue register. A FIFO deeper than 15 would need a
wider ``JOB_ID_W``.

LLR buffer read port
^^^^^^^^^^^^^^^^^^^^

The buffer keeps one read port, one word per bank per cycle. The port belongs to
one core at a time, from the first read of a span to the last. A core that does
not own it sees ``fe_core_llr_loaded`` = 0 and holds its reads, as rate recovery
does for a span that is still being written, so its pipeline needs nothing new.
A walk that reads nothing never asks for the port: a job that reuses LLRs, and
the fill walk of a shortened job.

When the port is free, or in the cycle the owner drops its request after its
last read, the port goes to the requesting core with the oldest token. Age is
the job id minus the id at the route FIFO head, modulo 16. The new owner reads
from the next cycle, so a handover leaves one cycle without a read. The read
data go to both cores, and only the core that issued the read takes them.

Buffer release
^^^^^^^^^^^^^^

Every job reports its span with one ``core_fe_llr_done`` pulse of its core, and
a job that reuses LLRs reports at once. Both cores can report in one cycle, and
the search controller adds both pulses to its count. The buffer passes to the
next search once the packet has ended, every candidate has been dispatched or
skipped, no token waits in the issue register and the count of reported spans
equals the count of dispatched tokens. A token in a router slot has read nothing
yet, so it holds the release. Spans that are read while later candidates still
wait for their LLRs therefore never release the buffer.

Everything else stays per core. Early termination frees only its own core, and
the early-drop bound holds per core. Each core builds its own column table when
K changes. A candidate's decode cycles are counted by the core that decodes it.
``STATUS.busy`` stays set while either core holds a job.

With ``CORES`` = 1 there is no router, route FIFO or read port. The search
controller is wired straight to the core as in release 1.0, the core's loaded
count is tied to all ones, and the second bit of ``core_fe_llr_done`` is 0.

Bit-flip retry
~~~~~~~~~~~~~~

When a job fails its CRC, the core can decode it again from the start and, at
one fork step where the first decode was least sure, keep the children that the
first decode threw away. This is SCL bit-flip decoding in its shifted-pruning
form, and at L = 1 it is SC-flip. It lives in ``lmt_core``, so both tops and
both core counts have it. We call each decode of a job an attempt. Attempt 0 is
the ordinary decode and notes where its choices were close, and attempt t
decodes the job again with the choice reversed at the t-th closest of those
steps. The job token carries ``flips`` (0 to 8), which bounds the retries. With
``flips`` = 0 no job is retried, and the retry logic changes no decision and no
cycle count.
The rules that the model shares are in `Retry candidates and attempts`_.

Candidate list
^^^^^^^^^^^^^^

The PM unit counts the fork steps of every attempt from ``seq_dp_start``. In
attempt 0, a fork step that has to discard valid children (2p > L with p valid
parents) is a candidate, and its gap is the PM of the best discarded child
minus the PM of the worst survivor, both taken before renormalization. The
worst survivor is output L - 1 of the merge network. The best discarded child
needs no extra output. The split comparisons tell how many kept children
survive, say a, so the best discarded child is the smaller key of kept[a] and
alt[L - a] in the two sorted lists, where an entry at index L counts as
invalid. At L = 1 the gap is the alternative child's PM minus the kept child's.
A step whose best discarded PM has saturated at 1023 is not noted. Its gap says
nothing about how close the choice was, and a retry there would keep children
at 1023 that only the child index tells apart.

``lmt_flip_list`` keeps the eight candidates with the smallest gaps as (gap,
step) pairs in ascending order, 8 x 21 bits a core (a 10-bit gap and an 11-bit
step). A new candidate is compared with every entry at once and goes in after
every entry whose gap is at most its own, and the entries behind it move down
one place. Steps arrive in increasing order, so among equal gaps the earlier
step stays first. A candidate that would land past the last entry of a full
list is dropped. The list is cleared when attempt 0 starts and is left alone by
the retries, which note nothing. Its entry count goes to the CRC unit as
``pm_crc_flip_count`` and is final once the last fork step of attempt 0 is done.

Retry step
^^^^^^^^^^

In attempt t the PM unit compares its fork step count with the step of list
entry t - 1. At that step the lanes complement the PM and the child index (kind
and parent position) of every valid child as they form the children at the
front, and they leave the valid flag alone. The complement of the PM sits beside
the saturation check, ahead of its mux, so the front gets no deeper. The
sorters, the split comparisons and the pruned merge then run unchanged. The L
smallest complemented keys are the L worst valid children, and invalid children
still order last. The network delivers them worst first, so survivor selection
reverses its outputs by list size (output r goes to list position L - 1 - r),
complements the keys back and renormalizes by the new position 0. The survivor
set that the path manager takes a cycle early is complemented back the same way,
with rank r becoming L - 1 - r, which is r XOR (L - 1) with a mask taken from
registers. We need no second network, only the complement and reversal muxes
around the one we have. At L = 1, where the unit skips the sort and the merge,
the alternative child survives instead of the kept child.

Reversing the two sorted lists, without the complement, picks the same children
only while every child is valid. Take L = 4 with three valid parents, kept PMs
10, 20 and 30, alternative PMs 15, 25 and 35, and an invalid child at the end of
each list. Reversed, both lists start with the invalid child, so they are no
longer in order for the merge, and the network keeps the invalid child, 35, 25
and 30 where it should keep 20, 25, 30 and 35. Failed paths stay in our list,
so a candidate step always has L valid parents (2p > L only when p = L), but
the complemented keys keep the selection exact at any p.

Attempts and the verdict
^^^^^^^^^^^^^^^^^^^^^^^^

The sequencer pulses ``seq_dp_start`` at the start of every attempt, so every
unit starts afresh. PMs, the slot map and pointers, partial sums, syndromes and
the early-termination state are set up as at a job start, while ``seq_dp_prep``
stays the job's. The CRC unit decides an attempt once its winner search has run,
or, when early termination has stopped it, in the cycle in which the sequencer
ends it. A job whose last attempt stops early therefore frees the decoder
exactly as before. The CRC unit pulses ``crc_seq_verdict`` with each decision
and raises ``crc_seq_retry`` with it when the attempt failed and the attempt
number is below both the job's ``flips`` and ``pm_crc_flip_count``. A CRC match
is never a failure, even with a PM gap below ``pm_gap_min``.

On a retry the CRC unit sends nothing to the result writer. The sequencer of a
job with ``flips`` > 0 waits after the attempt's last leaf until the verdict. On
a retry it takes one cycle to count the attempt up and then starts the same job
again from its first leaf, on the halves it holds. Otherwise the final choice
goes out as before, with the attempt number in ``lmt_final_t.attempt``, which
the result writer copies into ``lmt_res_hdr_t.attempt``. The sequencer adds the
decode cycles of each attempt into the job's count.

.. list-table::
   :header-rows: 1

   * - Signal
     - From
     - To
     - Meaning
   * - ``seq_dp_start``, ``seq_dp_prep``
     - tree sequencer
     - every unit of the decode
     - A pulse at the start of every attempt. ``seq_dp_prep`` is the job's and
       does not change between attempts
   * - ``seq_dp_attempt``
     - tree sequencer
     - PM unit, partial sums, CRC unit
     - Attempt number, valid from ``seq_dp_start`` to the end of the attempt
   * - ``pm_crc_flip_count``
     - PM unit
     - CRC unit
     - Number of entries in the candidate list, 0 to 8, final after the last
       fork step of attempt 0
   * - ``crc_seq_verdict``
     - CRC unit
     - tree sequencer
     - One-cycle pulse when the CRC unit has decided the current attempt
   * - ``crc_seq_retry``
     - CRC unit
     - tree sequencer
     - With the verdict, the attempt failed and the next attempt follows. No
       final choice goes to the result writer

Holding the job
^^^^^^^^^^^^^^^

A retry needs the job's channel LLRs, leaf schedule and tables again. The
sequencer of a job with ``flips`` > 0 therefore keeps the channel memory half
and the schedule half until a verdict that asks for no retry, and takes the next
job only then. With ``flips`` = 0 the sequencer releases them as before. The
code tables, and on ``lmt_dl`` the claim on the column table, are released by
the result writer, which sees the job only after its last attempt, so they are
held in any case. Preparation of the next job into the other halves goes on
meanwhile, so a job that passes in attempt 0 delays the next one only by the few
cycles from its last leaf to its verdict, and the uplink latency target still
holds for it.

Every attempt writes the message rows and the slot log of the job's own message
half, which the job takes once, at attempt 0, and the retries use without taking
it again. The result writer traces back only the last attempt, and the traceback
of the job before, which reads the other half, is not disturbed. A retry reads
nothing from the LLR buffer. On ``lmt_dl`` it leaves the read port, the buffer
release and the route FIFO alone, and a retrying core just keeps its token
longer, which the route FIFO's depth already allows. The early drop applies only
when early termination ends a job's last attempt.

A retry's first decode step comes at most eight cycles after the verdict, the
same bound as for an early drop. The verdict is the cycle of
``crc_seq_verdict``, and the first step is the first cycle with
``seq_dp_step_valid_s0`` high from the following ``seq_dp_start`` on. Nothing
has to be prepared for a retry, so the bound has no conditions. The shortest
path takes six cycles (the retry cycle, the start, two cycles of schedule read,
the leaf load and the issue), and the sequencer's checker asserts the bound in
every simulation of the core.

Cost
^^^^

A retry costs one more decode of the job. At N = 1,024 and L = 8 that is about
900 to 1,300 cycles depending on K, and the job (K = 512, E = 1,060) of the
`Uplink latency budget`_ decodes in 1,328, so a failing job with ``flips`` = 8
takes about nine decodes. In a blind search most candidates carry noise or
another RNTI's DCI and fail, and each of them is then decoded ``flips`` + 1
times. The search takes up to that many times longer, and since every retry is
one more chance of a false CRC match, the false-alarm rate grows roughly
(``flips`` + 1)-fold as well. The specification's summary bound counts the
retries, and the 32,000-cycle target of the search mix is for ``flips`` = 0.
The added logic is the candidate list, the attempt state and the complement and
reversal muxes, which we expect to stay well under 0.1 mm² a core.

Uplink intake
~~~~~~~~~~~~~

``lmt_axi_mgr`` hands an uplink job's token to the core as soon as the
descriptor is valid, before any of its LLRs have arrived. Code construction and
the leaf schedule are then built while the LLRs stream in, and rate recovery
follows the fetch through ``fe_core_llr_loaded``, the number of the current
job's LLRs already written to the LLR buffer. The count is cleared when the
buffer passes to the next job and grows by eight with every beat written, and a
rate recovery walk that needs an LLR past it waits. The downlink dispatches only
loaded spans, so ``lmt_dl`` ties the input to all ones.

A job whose LLR read fails has reached the core already. The fetch then sets
its loaded count to all ones, the core decodes whatever the buffer holds, and
the writeback drops that result and reports status 0x20.

With the coded-bit interleaver (ilv = 1) the fetched LLRs are the columns of the
38.212 section 5.4.1.3 triangle, one after the other, while rate recovery wants
its rows. T is the smallest size with T (T + 1) / 2 >= E, and the empty places
of the triangle are its last T (T + 1) / 2 - E places in row order. So the rows
below a last row ``row_last`` are empty, row ``row_last`` ends at column
``col_last``, and column c holds ``min(T - c, row_last + (c <= col_last))``
LLRs from row 0 down. The LLR in row r of column c is stored in bank
(r + c) mod 8 at address base(c) + r / 8, where base(c) counts ceil(length / 8)
over the columns before c. Eight neighbours in a column, and eight in a row, then
sit in eight different banks. ``lmt_ilv_pkg`` has base(c) in closed form, so
neither side keeps a table, and ``lmt_ilv_geom`` finds T by successive
approximation and the other constants in ten cycles. The fetch and rate
recovery each run one while the job waits for them. At E = 8,192 (T = 128) the
fullest bank needs 1,080 entries, so the ``lmt_ul`` banks hold 1,152.

A beat of eight LLRs spans at most four columns. The fetch places each LLR from
a column cursor in a first stage and writes from a second one, which each cycle
writes the first pending LLR of every bank. R is held while the second stage
still has LLRs of a beat. The last beat at E = 8,192 puts four LLRs in one bank
and takes four cycles; most beats take one.

Row r is complete once column T - 1 - r has arrived, so rows complete from the
bottom of the triangle up. For a punctured or shortened job, rate recovery first
writes the fill positions, which need no LLRs. It then gathers the rows from
``row_last`` up to row 0, each from its last column down to column 0, eight
columns a cycle from the eight banks, and starts a row once the loaded count
covers every column up to the row's last one. That walks the de-interleaved
sequence e from its end to its start, which is the combining order of the
decoding rules. A group of columns is also cut where the last N LLRs of a
repetition end, so that a group either writes or accumulates.

Eight columns a cycle do not keep up at the end of a job. The second half of
the columns holds only a quarter of the LLRs, so the rows 0 to T/2 complete
within the last T²/64 cycles of the fetch, and gathering them takes about
3T²/64 cycles. At E = 8,192 that would leave about 500 cycles of gathering after
the last beat. So once the loaded count covers the whole job, and N is 512 or
more, lmt_ul gathers sixteen columns a cycle in the same order. Lane l reads
column c - l, and lanes l and l + 8 fall into the same bank, so lanes 0 to 7
read the banks' read ports and lanes 8 to 15 their write ports. The fetch
writes the buffer only for the job that owns it, and it raises the loaded count
to the job's end only after its last write (or, after a read error, once its
write stages are empty), so from then until rate recovery releases the buffer
nothing else uses the write ports. Sixteen consecutive indices fall into at most
two sub-blocks of N/32 ≥ 16 positions, so the channel memory still takes at
most two rows a cycle. At N = 256 a sub-block is eight positions long and
sixteen lanes could touch three rows, so smaller codes keep eight lanes, and so
does lmt_dl, whose jobs have no interleaver (``GATHER_WIDE``).

The case ``tail_after_last_beat`` of the rate recovery unit testbench
(``make test-unit``) measures 47 cycles after the last beat at E = 1,060
(T = 46), 67 at E = 1,600 (T = 57) and 284 at E = 8,192 with the wide gather,
against 82, 121 and 550 with eight lanes throughout, and 4 cycles without the
interleaver. Its loads come eight a cycle. With the fetch's pace the cycle model
dv/unit/rate_recovery/gather_schedule.py (``--tails --load fetch``) gives 257
cycles at E = 8,192 and at most 260 at E = 8,190 and 8,191, whose last beats
take fewer cycles.

Uplink write-back
~~~~~~~~~~~~~~~~~

The writeback has a record side and a status side. The record side takes jobs
from the writeback queue in ring order and writes each result record as soon as
the core presents it, without waiting for earlier write responses. The job then
waits in a pending table of four entries. The status side writes status words
in ring order, one at a time, each once every burst of its record was answered
OKAY. So the status write of job n overlaps the record and decode of job n+1,
and the fetch of job n+2 goes on meanwhile. Every write uses ID 0, so write
responses arrive in the order the write addresses went out, and the status
word in flight is the response that follows the record bursts still open when
its address went out.

An error response halts the engine at the job's ring index once every job ahead
of it has its status written. The records of jobs behind it may already be in
memory, but their status words are not written, and a restart runs those jobs
again.

The jobs behind a halt drain before the engine can fetch again, and the drain
lasts until the fetch side and the writeback are both idle. So every read or
write response that arrives in the drain belongs to a discarded job, even after
a restart, which clears the halt at once. We ignore its errors there: a failed
descriptor read does not stop the fetch side while the writeback drains, an LLR
read error only marks its own job, and a record response finds no pending job
to mark. Without the first rule, a descriptor read that was out at the halt and
failed after the restart would leave the fetch side stopped at the end of the
drain, idle with descriptors pending.

Uplink latency budget
~~~~~~~~~~~~~~~~~~~~~

The uplink target counts from the last LLR beat of a job that finds the core
idle to the write response of its result record. The table gives the plan's
estimate for (K = 512, E = 1,060, L = 8) line by line, next to what
test_ul_perf[perf_target] (``make perf``) and the unit testbenches
(``make test-unit``) measure for that job.

.. list-table::
   :header-rows: 1

   * - Line
     - Estimate
     - Measured
   * - Last beat into the LLR buffer and the loaded count
     - 3
     - 3 by construction (stage 1, stage 2 write, count)
   * - Rate recovery after the last beat, ilv = 0
     - 4
     - 4 for repetition (rate recovery unit testbench,
       ``tail_after_last_beat``)
   * - Rate recovery after the last beat, ilv = 1
     - 10
     - 47 (67 at E = 1,600, 284 at E = 8,192) in the unit testbench. At
       the top, ilv = 1 adds 57, 57 and 38 cycles to the three target jobs
       at L = 8 (test_ul_perf[perf_target_l8] against [perf_target_ilv])
   * - Decode, including the wait for the schedule
     - 1,150
     - 1,328, the cycle count of the job's record
   * - Traceback
     - 100
     - 51 with the payload beats, from the final choice to the last beat
       (CRC and result unit testbench, ``final_to_last_beat``)
   * - Payload beats and write response
     - 15 plus the memory's response time
     - The remaining 14 cycles of the total, which also hold the handovers
       between these lines
   * - Total
     - about 1,280 (ilv = 0)
     - 1,400. The other target jobs take 1,270 (K = 370, E = 1,600) and 767
       (K = 120, E = 1,600, ilv = 1), and at L = 1 the three jobs with
       ilv = 0 take 360, 662 and 744 (test_ul_perf[perf_target_l1])

A punctured or shortened job writes its fill positions first, while its LLRs
are still arriving. When the fetch delivers eight LLRs a cycle from the start,
the reads then trail it by about the fill, (N - E) / 8 cycles. At E = 700 and
N = 1,024 the same testbench prepares the job 44 cycles after the last beat
when punctured and 45 when shortened. The three target codes are repetitions.

The review of the list and special-leaf work counted the pipeline cycles that
this estimate leaves out and found about 1,690 cycles at (512, 1,060). The
measured 1,400 cycles stay below that count.

The largest E with the interleaver has the longest gather. At E = 8,192 the
wide gather ends about 260 cycles after the last beat, and the slowest decode of
K = 65 to 370 at that E (K = 361, 1,215 decode cycles) finishes its record in
1,540 cycles, K = 370 in 1,530 (test_ul_perf[perf_ilv_largest_e_slowest_k] and
[perf_ilv_largest_e_k370]).

Interfaces between units
~~~~~~~~~~~~~~~~~~~~~~~~

Jobs move between units as tokens with valid/ready handshakes. Valid never
depends on ready, and a token is held stable until it is accepted. The types
are in ``rtl/lmt_pkg.sv``.

* ``lmt_job_t`` goes from the front end to code construction. It carries the
  search tag, candidate index, K, E, the buffer index of the first LLR, the CRC
  type, the RNTI, the search's configuration, the two interleaver flags,
  ``flips`` and whether the job reuses the previous job's channel LLRs, so no
  unit needs to look back at a register.
* ``lmt_prep_t`` adds the code parameters (``lmt_code_t``) and the halves of the
  tables, the channel memory and the message rows that the job uses. Code
  construction hands it to rate recovery and to the tree sequencer, rate
  recovery hands it on when the channel LLRs are written, and the CRC unit hands
  it to the result writer with the final choice of the job's last attempt
  (``lmt_final_t``, which carries the attempt number).
* Tables are read through ports with a one-cycle latency: the frozen map 64
  positions a word, and on the downlink the syndrome columns and the payload
  index of each information bit eight entries a read.
* The PM unit reports the decisions of each forking leaf, after its last fork
  step, to the CRC unit as ``lmt_dec_t``: the valid slots, the slot each path
  came from, the leaf's bits and which of them are information bits. An R0
  leaf moves no path and decides no information bit, and it is reported only
  when it is the job's last leaf.
* The result writer reads the slot log (``lmt_slot_log_t``, one entry per
  forking leaf, two entries a read) and the message rows (two 32-bit blocks a
  read), and sends the record as a header that stays constant over 64-bit
  payload beats.

Channel memory
~~~~~~~~~~~~~~

``lmt_ch_mem`` holds the channel LLRs of two jobs, one half each, as 8-bit
internal LLRs. It is built from flip-flops because a root step reads 128 LLRs
(1,024 bits) a cycle. A half is organized in rows of 64 LLRs, N_MAX/64 rows, and
row r holds positions 64r to 64r + 63. A job with N = 32 uses the low half of
row 0. No port selects a single LLR by its full position. The decoder reads
whole rows, and a written LLR is routed to its column by the low six bits of its
position.

.. list-table::
   :header-rows: 1

   * - Port
     - Per cycle
     - Used by
   * - Row read
     - Two rows of each half, combinational
     - Root steps of the decoder, or the combining read of a write to that half
   * - Row write
     - Up to two rows of one half, with an enable per LLR
     - Rate recovery, eight LLRs a cycle, sixteen in lmt_ul's wide gather

The decoder reads the half of the job it decodes, and rate recovery writes the
other one, because a half is rewritten only when its user count is zero. Each
half therefore has its own two read ports, and a root step of job n reads half A
in the same cycle in which the combining of job n+1 reads two rows of half B.
The bound checker asserts that no half is read by the decoder while a write to
it is presented or in flight.

The sequencer gives the groups of a root step chunks of eight positions that lie
in one aligned 64-position window. The a-side LLRs of chunk c (positions 8c to
8c + 7) are in row c / 8, and the b-side LLRs, N/2 further on, are in row
(c + N/16) / 8, so a step reads exactly two rows of its half: the a-row and the
b-row. Each group takes its a-chunk from the a-row at index c mod 8 and its
b-chunk from the b-row at index (c + N/16) mod 8. For N of 128 or more N/16 is a
multiple of eight and both indices are c mod 8. For smaller codes both chunks
come from row 0, and the b-chunk is two chunks further on at N = 32 and four at
N = 64. For example, at N = 64 group 0 takes positions 0 to 7 and 32 to 39 of
row 0. The pass step of a root leaf at N = 32 reads the same way.

Rate recovery writes eight LLRs a cycle, each stored as it is or added with
saturation to the stored value. For N of 256 or more, eight consecutive
circular-buffer indices map to at most two runs of positions, one per sub-block,
and a sub-block never crosses a row. A smaller code has at most two rows. So the
eight lanes of a cycle touch at most two rows. The fill walk, the repetition
walk and the row gather of the coded-bit interleaver keep this too, and so do
the sixteen lanes of lmt_ul's wide gather, which runs only at N of 512 or more
(``WR_LANES``).
A write passes two stages:

1. Packing. The first enabled lane names the first row, and the first lane in
   another row names the second. For every column of the two rows, a decode of
   each lane's row and low six bits gives the enable and the lane that writes
   it. The stage registers the enables, the lane numbers and the eight LLRs.
2. Read-modify-write. The two rows are read through the read ports of the
   written half, each column adds its lane's LLR with saturation (or takes it
   as it is), and the enabled columns are written back.

A write presented in cycle t is therefore visible to a read from cycle t + 2.
Rate recovery drives the port straight from its read stage, and it pushes a
job's token into its output queue in the cycle the memory stores the job's last
write, so the token reaches the sequencer once the LLRs are visible.

The combining read sits in the same stage as the write of the row, so a write
in the next cycle already reads the stored value, and no write is ever in flight
behind a read. There is no forwarding path and none is needed. Rate recovery
also brings a position back only N/8 cycles later, or N/16 in the wide gather,
four at least, and the checker asserts four, which a deeper pipeline would rely
on.

No column of a row ever needs the data of another column, so the memory is cut
by columns. ``lmt_ch_pack`` holds the packing stage and the registers between
the two stages, and it decodes, once for the whole memory, the row that each
read port of each half selects and the rows that the second stage writes.
Eight ``lmt_ch_slice`` instances hold eight columns each, in every row of both
halves. For example, slice 2 holds columns 16 to 23, which are positions
64r + 16 to 64r + 23 of row r. A slice contains its part of the four row
multiplexers, the half selection of the decoder's rows and of the combining
read, the lane selection and saturating add of its columns, and the write
enables of its flip-flops. The slices share one set of parameters (N_MAX), so
one layout build stands for all eight, and ``lmt_ch_mem`` itself contains only
the wiring.

At N_MAX = 1,024, ``make synth-unit UNIT=lmt_ch_mem UNIT_PARAMS='N_MAX 1024'``
gives 218,574 cells before OpenROAD's buffering, 16,973 of them flip-flops.
Each slice has between 26,707 and 26,801 cells, most of them its 2,048
flip-flops with the write multiplexer in front of each and its share of the row
multiplexers, and ``lmt_ch_pack`` has 4,481. The worst path runs from a
decoder row address to a decoder output row, with 0.53 ns of slack at the slow
corner after buffering.

Path LLR memory
~~~~~~~~~~~~~~~

``lmt_llr_mem`` holds the channel memory, the 16 bank wrappers of the RAM
stages and two kinds of submodule. ``lmt_llr_ctrl`` does all the addressing:
the copy lookup through the copy-on-write pointers, the bank and word address
of every group's read and write, the bank port requests, the channel rows, and
the selects of the register stages. The data is carried by four instances of
``lmt_llr_slice``, and each of them handles two bits of every LLR (slice i
takes bits 2i and 2i + 1). A slice holds its bits of the register stages,
selects the PE operands from the channel rows, the bank words or the register
stages, and builds the bank write data. All four slices get the same selects.

When several groups write one half word of a bank or one register chunk, the
last group wins. The controller works out which group that is and hands the
slices a one-hot pick per half word and per register chunk, so that a slice
selects its data with an AND-OR and not with a priority chain on every bit.
For the banks, the bound checker asserts that no two groups write the same
half word.

The checker ``lmt_llr_mem_chk`` is bound to ``lmt_llr_ctrl``, where the bank
addresses and the pointers are. In ``make synth-unit UNIT=lmt_llr_mem
UNIT_PARAMS='N_MAX 1024 IHP_MACRO 1'`` the controller comes to 12,958 cells and
the four slices to 22,067 to 22,100 each, not counting buffers (the
``sg13g2_buf`` cells of each module in the flow's ``synth_stat.txt``), 101,259
in all. With buffers the parts come to 118,805 cells.

Memories
~~~~~~~~

The table lists every array of 2 kbit or more in ``lmt_ul`` (N_MAX = 1,024)
and ``lmt_dl`` (N_MAX = 512), with its form in the IHP SG13G2 build
(``IHP_MACRO`` = 1). Ports are what the array serves in one cycle. Apart from
the downlink job queue, no FIFO or queue reaches 2 kbit: the largest, the PM
unit's decision queue, holds 4 x 341 bits. The retry candidate list of
``lmt_flip_list`` is 8 x 21 bits of registers a core.

.. list-table::
   :header-rows: 1

   * - Array
     - Size
     - Form
     - Ports per cycle
     - Reason
   * - LLR buffer
     - 8 banks x 1,152 (ul) or 1,024 (dl) x 6 bits
     - Two-port macros, three 512 x 8 per bank (ul) or two (dl)
     - Per bank one write and one read
     - The intake writes one job while rate recovery reads another, one LLR
       per bank each way
   * - Channel memory
     - 2 x N_MAX x 8 bits, in rows of 64 LLRs
     - Registers
     - Per half two row reads and at most two row writes
     - A root step reads 1,024 bits a cycle, which no macro organization of
       this size serves
   * - Path LLRs, RAM stages (32 LLRs and more)
     - 8 banks x (24 + 48) (ul) or (24 + 16) (dl) words x 128 bits
     - Single-port wrapper per bank and stage parity, each on two 64 x 64
       macros, 32 in either top (1.62 mm² by the datasheets)
     - One access per bank and parity
     - Odd and even stages sit apart, so a step's reads and the writes of the
       step ahead meet different arrays. The wrappers are built with
       ``MACRO_ALWAYS``, because the 24- and 16-word arrays (3,072 bits or
       less) would otherwise be registers, 4.2 mm² for the sixteen dl banks
   * - Path LLRs, register stages (below 32 LLRs)
     - 8 slots x 30 x 8 bits (1,920 bits)
     - Registers
     - Reads and writes of several stages a cycle
     - Small stages turn around within a leaf
   * - Partial sums
     - 8 slots x (N_MAX - 1) bits
     - Registers, one ``lmt_psum_slot`` per slot, copy-on-write pointers
     - A commit reads up to N_MAX/2 - 1 bits of the parent path's stages and
       writes one stage in every slot, a G step reads 64 bits
     - Every ancestor stage is combined in the commit cycle
   * - Message rows
     - 2 x 8 slots x N_MAX bits
     - Two copies a half in sixteen 64 x 64 single-port macros (dl padded
       to 32 words a copy)
     - One masked 256-bit write to the half being decoded, two 32-bit reads
       from the other half
     - Two reads of one slot in a cycle, see `Message rows`_
   * - Slot log
     - 2 x N_MAX/2 words x 68 bits, two entries a word
     - One 512 x 64 and one 512 x 8 single-port macro a half (dl padded to
       512 words)
     - One write or one read of a word per half
     - Decode writes one half while the traceback reads the other
   * - Leaf schedule
     - 2 x N_MAX x 18 bits
     - Two-port macros, two 1,024 x 32 (ul) or one (dl)
     - One write and one read
     - Built for the next job while the sequencer reads the current one
   * - Syndrome columns (dl)
     - 8 banks x 21 x 30 bits (5,040 bits), one copy
     - Registers in ``lmt_crc_cols``
     - Eight consecutive ranks a read
     - They depend on K alone, so the candidates of a search share one copy,
       rebuilt when K changes and no job uses it. Eight banks give the eight
       columns a cycle that a 32-bit R1 leaf needs. lmt_ul has no column table
   * - Payload indices (dl)
     - 8 banks x 21 x 8 bits (1,344 bits), one copy
     - Registers in ``lmt_crc_cols``
     - Eight consecutive ranks a read
     - As the syndrome columns. lmt_ul has none, its payload is the first A
       information bits
   * - Frozen map
     - 2 x N_MAX bits, 64 a word, in two copies
     - Registers
     - One word a read from each copy, the schedule builder's and the
       result writer's, written together
     - 1,024 bits a half at most. The result writer compacts the winner's
       bits by it while the next job's schedule is built from the same half
   * - Reliability ROM
     - 252 (ul) or 124 (dl) words x 80 bits
     - Logic (``lmt_rom``)
     - One word a read
     - Constant table
   * - CRC interleaver ROM (dl)
     - 21 words x 264 bits
     - Logic (``lmt_rom``)
     - One word a read
     - Constant table
   * - Job queue (dl)
     - 2 searches x 64 candidates x 27 bits (3,456 bits), and the descriptor
       being written (1,728 bits)
     - Registers in ``lmt_csr_dl``
     - Every candidate of the head search at once, one candidate a register
       write
     - The search controller compares the spans of all candidates of the
       head search every cycle to dispatch them by span end
   * - Result queue (dl)
     - 16 records x 8 words x 32 bits
     - One 256 x 32 two-port macro, half used (0.096 mm² by the datasheet)
     - One write and one read
     - Built with ``MACRO_ALWAYS``, because the 4,096 bits sit exactly at the
       wrappers' macro threshold and took 0.39 mm² in registers. The queue
       reads only finished records and takes none while full, so a read never
       meets the record being written

The slot log entry holds the first bit of its leaf next to the eight parent
slots, 34 bits rather than 24, so the traceback needs no access to the leaf
schedule. An even entry and the odd entry after it share a word, and a write
masks the other half, so the traceback reads two entries a cycle. A macro log
is padded to 512 words. At N_MAX = 512 the wrapper would otherwise tile the
256 x 68 bits of a half onto eight 64 x 64 macros (0.40 mm²) rather than one
512 x 64 and one 512 x 8 (0.18 mm²), because it turns down a plan that leaves
more than half of its macro bits empty.

The RAM wrappers hold a behavioral model in simulation. For the IHP SG13G2
build a wrapper maps an array to the PDK's SRAM macros. The two-port macros have
no collision logic, so no unit may read an address in the cycle it is written.
The checkers bound to both tops assert this for every LLR buffer bank.
lmt_ram_2p writes through port A and reads through port B. With ``A_READ`` set
it can also read through port A in a cycle without a write, which only
lmt_ul's LLR buffer uses, and its checker asserts that no bank is written and
read through port A in the same cycle.

Area by unit
~~~~~~~~~~~~

The tables give every unit of both tops before and after the storage revision, which put the path LLRs and the downlink result queue into SRAM macros, dropped the uplink's column table and payload-bit map, and left the downlink one column table sized by K. Both columns come from ``make synth`` runs of the whole top at full size (the flow's synthesis with IHP SG13G2 macros, before buffering): the before column from the revision before the storage revision, and the after column from the storage revision itself, before the PM unit, the partial sums, the search controller and the result writer were split into submodules. The ``make synth`` figures of this revision, taken after every split, follow the tables. The timing step of the lmt_ul run for the before column had not finished when the tables were written, so its column is read from the flow's synthesis statistics, the same file that the report's unit table reads. Area includes the macros by their Liberty area. A unit's row includes everything below it, so ``lmt_llr_mem`` holds the channel memory (2.18 mm² in lmt_dl) and ``lmt_csr_dl`` the result queue.

.. list-table:: lmt_dl, area in mm² with macros, flip-flops and macros, before and after (``make synth``)
   :header-rows: 1

   * - Unit
     - Before
     - After
   * - Path LLRs and channel memory (``lmt_llr_mem``)
     - 8.18 mm², 53,980 flip-flops, no macros
     - 5.59 mm², 10,972 flip-flops, 32 macros
   * - Code construction (``lmt_code_ctor``)
     - 5.07 mm², 45,901 flip-flops, no macros
     - 0.43 mm², 3,461 flip-flops, no macros
   * - Downlink column table (``lmt_crc_cols``)
     - none
     - 0.75 mm², 7,037 flip-flops, no macros
   * - Partial sums and message rows (``lmt_psum``)
     - 2.08 mm², 4,339 flip-flops, 20 macros
     - 2.09 mm², 4,339 flip-flops, 20 macros
   * - PM unit and survivor selection (``lmt_pm_unit``)
     - 1.27 mm², 3,923 flip-flops, no macros
     - 1.27 mm², 3,923 flip-flops, no macros
   * - Leaf reduction (``lmt_leaf_reduce``)
     - 0.56 mm², 1,427 flip-flops, no macros
     - 0.54 mm², 1,427 flip-flops, no macros
   * - Tree sequencer (``lmt_tree_seq``)
     - 0.35 mm², 922 flip-flops, 1 macro
     - 0.35 mm², 922 flip-flops, 1 macro
   * - Result writer (``lmt_result_writer``)
     - 0.22 mm², 1,430 flip-flops, no macros
     - 0.22 mm², 1,538 flip-flops, no macros
   * - CRC unit (``lmt_crc_unit``)
     - 0.24 mm², 1,210 flip-flops, no macros
     - 0.24 mm², 1,210 flip-flops, no macros
   * - Rate recovery (``lmt_rate_recovery``)
     - 0.20 mm², 999 flip-flops, no macros
     - 0.20 mm², 999 flip-flops, no macros
   * - PE array (``lmt_pe_array``)
     - 0.18 mm², 0 flip-flops, no macros
     - 0.17 mm², 0 flip-flops, no macros
   * - LLR buffer (``lmt_llr_buffer``)
     - 0.92 mm², 8 flip-flops, 16 macros
     - 0.92 mm², 8 flip-flops, 16 macros
   * - Registers and queues (``lmt_csr_dl``)
     - 0.97 mm², 9,636 flip-flops, no macros
     - 0.71 mm², 5,508 flip-flops, 1 macro
   * - Blind search (``lmt_search_ctrl``)
     - 0.55 mm², 1,839 flip-flops, no macros
     - 0.53 mm², 1,839 flip-flops, no macros
   * - LLR ingest (``lmt_llr_ingest``)
     - 0.02 mm², 125 flip-flops, no macros
     - 0.02 mm², 125 flip-flops, no macros
   * - Whole top
     - 20.81 mm², 125,745 flip-flops, 37 macros
     - 14.03 mm², 43,314 flip-flops, 70 macros

.. list-table:: lmt_ul, area in mm² with macros, flip-flops and macros, before and after (``make synth``)
   :header-rows: 1

   * - Unit
     - Before
     - After
   * - Path LLRs and channel memory (``lmt_llr_mem``)
     - 8.89 mm², 44,790 flip-flops, 16 macros
     - 7.26 mm², 19,190 flip-flops, 32 macros
   * - Code construction (``lmt_code_ctor``)
     - 9.23 mm², 88,442 flip-flops, no macros
     - 0.76 mm², 6,033 flip-flops, no macros
   * - Partial sums and message rows (``lmt_psum``)
     - 2.75 mm², 8,459 flip-flops, 20 macros
     - 2.75 mm², 8,459 flip-flops, 20 macros
   * - PM unit and survivor selection (``lmt_pm_unit``)
     - 1.27 mm², 3,923 flip-flops, no macros
     - 1.27 mm², 3,923 flip-flops, no macros
   * - Leaf reduction (``lmt_leaf_reduce``)
     - 0.53 mm², 1,427 flip-flops, no macros
     - 0.54 mm², 1,427 flip-flops, no macros
   * - Tree sequencer (``lmt_tree_seq``)
     - 0.62 mm², 935 flip-flops, 2 macros
     - 0.62 mm², 935 flip-flops, 2 macros
   * - Result writer (``lmt_result_writer``)
     - 0.49 mm², 2,784 flip-flops, no macros
     - 0.32 mm², 2,673 flip-flops, no macros
   * - CRC unit (``lmt_crc_unit``)
     - 0.24 mm², 1,210 flip-flops, no macros
     - 0.24 mm², 1,341 flip-flops, no macros
   * - Rate recovery (``lmt_rate_recovery``)
     - 0.20 mm², 1,007 flip-flops, no macros
     - 0.20 mm², 1,007 flip-flops, no macros
   * - PE array (``lmt_pe_array``)
     - 0.18 mm², 0 flip-flops, no macros
     - 0.17 mm², 0 flip-flops, no macros
   * - LLR buffer (``lmt_llr_buffer``)
     - 1.38 mm², 16 flip-flops, 24 macros
     - 1.38 mm², 16 flip-flops, 24 macros
   * - Registers and queues (``lmt_csr_ul``)
     - 0.02 mm², 168 flip-flops, no macros
     - 0.02 mm², 168 flip-flops, no macros
   * - AXI4 manager (``lmt_axi_mgr``)
     - 0.25 mm², 1,897 flip-flops, no macros
     - 0.25 mm², 1,897 flip-flops, no macros
   * - Whole top
     - 26.05 mm², 155,064 flip-flops, 62 macros
     - 15.79 mm², 47,075 flip-flops, 78 macros

Code construction with the downlink column table comes to 1.18 mm² in lmt_dl and 0.76 mm² in lmt_ul. The column table is 0.75 mm², of which 6,384 bits of columns and payload indices are registers, because the CRC unit reads eight columns a cycle. The 32 path LLR macros take 1.62 mm² in either top, against 4.2 mm² of registers for lmt_dl's banks before. The totals, 14.0 mm² for lmt_dl and 15.8 mm² for lmt_ul, compare with the 14 to 15 mm² and 16 to 18 mm² the plan expected. lmt_ul comes out lower, because code construction fell from 9.23 to 0.76 mm², more than the 8.1 mm² of tables that the expectation removed.

On this revision, after those splits and the later ones of the channel memory (``lmt_ch_pack``, ``lmt_ch_slice``), the path LLR memory (``lmt_llr_ctrl``, ``lmt_llr_slice``), the column table (``lmt_crc_cols_ctrl``), the PM unit's control (``lmt_pm_ctrl``) and the core's job count (``lmt_core_idle``), ``make synth`` of release 1.0 came to 12.48 mm² for the one-core lmt_dl (732,445 cells, 43,313 flip-flops) and 13.80 mm² for lmt_ul (796,759 cells, 47,074 flip-flops). The path LLR memory with the channel memory fell to 4.32 and 5.49 mm², the channel memory in it being 1.55 and 2.70 mm², and the PM unit to 1.00 and 0.99 mm². The other units stayed within 0.01 mm² of the after column. The wide gather of this revision gives lmt_ul's channel memory sixteen write lanes, and ``make synth`` now gives 14.63 mm² for lmt_ul (865,297 cells, 47,743 flip-flops), with 6.25 mm² for the path LLR memory and the channel memory and 3.46 mm² for the channel memory alone.

Partial sums
~~~~~~~~~~~~

Every slot keeps its partial sums in its own ``lmt_psum_slot``, so synthesis
maps eight slot-sized blocks of one module. A slot's row holds N_MAX - 1 bits.
Stage t takes bits 2^t - 1 to 2^(t+1) - 2 and holds the 2^t partial sums of the
last finished left child at stage t. Which slot's row holds a stage for a path
is given by a 3-bit pointer per slot and stage in ``lmt_psum_ptr``.
``lmt_psum`` itself only connects the slots, the pointers, ``lmt_psum_log``
(message half users, message row write alignment and the slot log) and
``lmt_msg_rows``.

On a commit, each valid slot takes its parent's pointers. Inside the slot, the
parent path's stages below the top one are read through those pointers from all
eight rows and combined with the leaf's partial sums up the chain of right
children. The result is written at the lowest stage at or above the leaf where
the node is a left child, and that stage's pointer is set to the slot itself.
For example, if slot 3 continues the path of slot 6 after a 4-bit leaf at bit
12 (binary 1100), the nodes at stages 2 and 3 are right children, so slot 3
combines the leaf with stages 2 and 3 of slot 6's path and writes its stage 4.
The pointers are next-state logic computed from the old pointers.

The combine is built from XOR chains with one XOR level per stage. The leaf
size does not steer them. It only masks their side inputs, so every sibling
below the leaf's stage reads as zero, the chain stays zero up to the leaf's
stage, and the leaf's transform enters there. The transform itself is a fixed
five-level butterfly without muxes. Stages 0 to 5 form one chain and the
siblings at stages 5 to 8 a second one, and the two are joined in one XOR per
bit, so no path crosses more than six XOR levels. The late inputs (the parent
pointers and the leaf size) then meet short cones. This matters most in the
unit's own layout, where the hold repair puts delay cells on every long chain
that also carries short paths from the rows.

A G step at stage s reads stage s - 1 of each group's path. All groups of a
step read the same stage, and their chunks differ only in the low three bits,
so every slot offers one 64-bit word of that stage, and a group picks its copy
and its eight bits from the eight words. The checker asserts the shared word.

Message rows
~~~~~~~~~~~~

A leaf of up to 32 bits lies in one aligned 32-bit block. A commit writes that
block of every valid slot's row in the half being decoded, under the leaf's
information-bit mask. The result writer reads two blocks a cycle from the other
half, of any two slots and possibly of the same slot, with a latency of one
cycle.

In macros, ``lmt_msg_rows`` keeps two copies a half, one for each
read. A copy is a 32 x 256 single-port array with one word per block and the
eight slots side by side, tiled onto four 64 x 64 macros. A commit writes the
same word of both copies of its half, and a read takes one word of its copy and
selects the slot's 32 bits behind the macro with the slot index registered at
the read. The result writer sees the same latency as with registers. A half is
never written and read in the same cycle, which the checker asserts, so
single-port macros are enough. Two reads of one slot rule out a single copy,
and the two-port macros have no bit write mask in the wrapper.

At N_MAX = 512 a copy has only 16 words. We pad it to 32, because the wrapper
keeps arrays of 4,096 bits or less in registers, and the sixteen macros, a
quarter used, are still smaller than one register copy with its two block
multiplexers. Builds without ``IHP_MACRO`` keep that register copy.

``make synth-unit`` synthesizes a module alone. The table gives the cells,
flip-flops and area of each run before OpenROAD's buffering, macros included,
as Yosys reports them.

.. list-table::
   :header-rows: 1

   * - Command
     - Area (mm²)
     - Cells
     - Flip-flops
     - Macros
   * - ``make synth-unit UNIT=lmt_msg_rows UNIT_PARAMS='N_MAX 1024 IHP_MACRO 1'``
     - 0.843
     - 3,523
     - 7
     - 16 x 64 x 64
   * - ``make synth-unit UNIT=lmt_msg_rows UNIT_PARAMS='N_MAX 512 IHP_MACRO 1'``
     - 0.843
     - 3,516
     - 7
     - 16 x 64 x 64
   * - ``make synth-unit UNIT=lmt_msg_rows UNIT_PARAMS='N_MAX 512 IHP_MACRO 0'``
       (registers)
     - 1.340
     - 113,958
     - 8,256
     - none
   * - ``make synth-unit UNIT=lmt_psum UNIT_PARAMS='N_MAX 1024 IHP_MACRO 1'``
     - 2.764
     - 142,535
     - 8,459
     - 20

By the unit table of the ``lmt_psum`` run, each of the eight ``lmt_psum_slot``
instances takes 0.169 to 0.171 mm² (1.358 mm² together), ``lmt_msg_rows``
0.843 mm², of which its 16 macros are 0.808 mm², ``lmt_psum_log`` 0.384 mm², of
which the slot log's four macros are 0.353 mm², and ``lmt_psum_ptr``, the
pointers with the G-step select, 0.179 mm². ``lmt_psum`` itself is only wiring. The same
run reports -1.11 ns on the port-to-port path from ``seq_dp_step_stage_s1`` to
``psum_pe_beta``, because the SDC's own port delays leave such a path 3.125 ns.
``make synth`` times that path inside the top, where nothing fails. The
register form at N_MAX = 1,024 was not synthesized, since it holds twice the
bits of the 512 case, which is already larger than the macros.

Traceback and payload
~~~~~~~~~~~~~~~~~~~~~

A slot's message row holds, at the positions of each leaf, the bits of the path
that was in that slot when the leaf was decided, and the slot log says for every
forking leaf which slot each path came from. The result writer starts at the
winner's slot and walks the log from the last entry down, two entries a cycle.
For each entry it copies the leaf's 32-bit block of message bits from the slot
the path held after that leaf into a winner row, masked to the positions from
the leaf's first bit up to the next entry's first bit. It then steps to the
parent slot. For example, if the winner sits in slot 5 and the last entry maps
slot 5 to slot 1, the last leaf's bits come from row 5 and the leaf before it
from row 1.

Beside the traceback the result writer reads the job's frozen map, one word of
64 positions a read from the top word of the code down, and compacts the
information bits of the winner row into rank order (rank r is the r-th
information bit in decoding order). A word is taken in pieces. Each time the
traceback has passed more of its information bits, those bits are moved to the
bottom of the word in position order and written to a rank buffer, at the ranks
that the count of bits already placed gives, counting down from K. Reads stop
once all K ranks are placed, so the all-frozen words below the first
information bit cost nothing. At N = 32 the upper half of word 0 is masked.

Without the interleaved CRC (lmt_ul) the rank buffer holds ranks 0 to A - 1 and
is the payload. With it (lmt_dl) the buffer holds all K ranks, and the writer
reads the payload indices of eight consecutive ranks a read from
``lmt_crc_cols``, one group ahead of the compaction. Once a group's ranks are
placed, each rank whose index is below A sets that payload bit, and the CRC bits
are dropped. The first beat leaves in the cycle of the last payload write. In
the unit testbench at L = 8 (``final_to_last_beat`` in dv/unit/crc_result, run
by ``make test``), the last beat of (K = 512, E = 1,060), with the 73 forking
leaves of its special-leaf schedule, leaves 51 cycles after the final choice is
taken.

The three steps are submodules of ``lmt_result_writer``, which keeps the job's
state, header and halves. ``lmt_rw_trace`` walks the log and holds the winner
row, ``lmt_rw_compact`` holds the frontier, the frozen-map reads and the
compaction, and ``lmt_rw_payload`` holds the rank buffer, the scatter and the
beat queue. The row, the copy stage and the compacted pieces cross between them
straight from registers.

Step issue
~~~~~~~~~~

The tree sequencer expands each leaf into the G step that produces its
subtree and the F steps down to the leaf, all derived from the leaf's first
bit and size. A step at stage s produces 2^(s-1) LLRs per path, eight per PE
group, and the a active paths share the eight groups, so it takes
ceil(a x 2^(s-1) / 64) cycles, one block a cycle. The step that produces the
leaf's own LLRs (the leaf step) feeds the leaf reduction and writes nothing
back. A block waits one cycle when it reads a RAM stage (32 entries or more) of
the parity that the block ahead writes, which happens once between an F or G
step and the F step that reads its result. The root is read from the channel
memory and never waits.

The PM unit holds the issue (``pm_seq_hold``) from the cycle in which a forking
leaf's last block is at s1 until the cycle after that leaf's commit, so the
next step reads the new slot map and partial sums. R0 leaves never hold. The
PM unit also holds the issue while its decision queue to the CRC unit has
three or more of its four entries filled.

Reset and clocking
~~~~~~~~~~~~~~~~~~

``rst_n`` is synchronized by ``lmt_reset_sync`` at each top, and every unit
sees the synchronized reset. Control state is reset and datapath registers are
not. Nothing relies on an initial value.

Three kinds of register have no reset: datapath and payload registers (LLRs,
partial sums, child metrics in flight, job tokens, result headers and beats),
the contents of RAMs, register arrays and queue entries, and the stages of a
pipeline whose valid is reset. Each of them is read only while a valid, an
enable or an occupancy count with a reset says that it holds live data, so an
unknown value after power-up or a stale one after a reset is never used. A
few flags and identifiers that leave a unit beside their valid are reset all
the same (the half and accumulate flags of the channel memory write and its
read-modify-write stage, and the job number of the LLR-done report of rate
recovery), so that every control output of the unit is known when the reset
ends.

.. _Decoding rules:

Decoding rules
--------------

The rules below are shared by the RTL and the model in ``dv/model``. A
deviation in either is a bug.

Number formats
~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Quantity
     - Format
     - Rule
   * - Channel LLR
     - 6-bit two's complement, carried in a byte
     - A byte outside [-31, 31] saturates to -31 or +31 at the input. Positive
       means bit 0.
   * - Internal LLR
     - 8-bit two's complement
     - Every result saturates to [-127, 127]. The value -128 never occurs.
   * - Path metric (PM)
     - 10-bit unsigned
     - Every addition saturates at 1023.

Rate recovery
~~~~~~~~~~~~~

Let ``J`` be the sub-block interleaver of 38.212 section 5.4.1.1, so that the
rate matcher's circular buffer holds ``y[n] = d[J(n)]``. With
``U = N - E``, the received LLR ``e[t]``, t = 0 .. E-1, goes to the mother-code
position below. Positions that receive nothing are filled.

.. list-table::
   :header-rows: 1

   * - Mode
     - Received LLR ``e[t]``
     - Positions without an LLR
   * - Repetition (E >= N)
     - Added to ``d[J(t mod N)]``
     - None
   * - Puncturing
     - Written to ``d[J(U + t)]``
     - ``d[J(n)] = 0`` for n < U
   * - Shortening
     - Written to ``d[J(t)]``
     - ``d[J(n)] = +127`` for n >= E

For the uplink coded-bit interleaver (ilv = 1) the received sequence is first
de-interleaved by 38.212 section 5.4.1.3, and ``e[t]`` above is the
de-interleaved sequence.

Repeated LLRs of a position are combined one at a time. The first one in the
combining order is written as it is, and each later one is added with
saturation to [-127, 127] after each addition. With ilv = 0 the order is
ascending t. With ilv = 1 it is descending t, from the last copy to the first,
because the hardware gathers the triangle's rows from the bottom up and each row
from its last column to its first. The order matters only when a sum saturates.
For example, copies +31, +31, +31, +31, +31 and -31 in ascending t give 96 in
ascending order (the fifth copy takes the sum to 127) and 124 in descending
order.

Code construction
~~~~~~~~~~~~~~~~~

N, the mode and the frozen set follow 38.212 sections 5.3.1 and 5.4.1.1, with
n_max = 9 for ``lmt_dl``, n_max = 10 for ``lmt_ul`` and n_min = 5. The mode is
repetition when E >= N, puncturing when E < N and 16K <= 7E, and shortening
otherwise. The forced-frozen set is:

* puncturing: ``J(n)`` for n < U, and also every position below
  ``ceil(3N/4 - E/2)`` when E >= 3N/4, or below ``ceil(9N/16 - E/4)`` when
  E < 3N/4;
* shortening: ``J(n)`` for n >= E;
* repetition: none.

The information set is the K most reliable positions below N, by the
reliability sequence of 38.212 Table 5.3.1.2-1, that are not forced frozen. The
uplink variant sends no parity-check bits, so every position is frozen or
information.

Rate recovery needs only N and the mode, so code construction hands them on
two cycles after it takes a job, before the tables are built. The information
walk then reads the reliability ROM eight entries a cycle, and the scan writes
the frozen map a word a cycle together with one summary bit per word that is
set when the word is frozen throughout. The schedule builder reads both.

The K information positions in increasing order carry ``c'[0] .. c'[K-1]``. On
the downlink, ``c'[k] = c[Π(k)]`` with the CRC interleaver Π of 38.212 section
5.3.1.1 (I_IL = 1). On the uplink, ``c' = c``. In both cases ``c`` is the
payload ``a[0] .. a[A-1]`` followed by the CRC bits ``p[0] .. p[L_crc-1]``.

The downlink column table is ``lmt_crc_cols``. Its submodule
``lmt_crc_cols_ctrl`` walks the interleaver ROM, runs the LFSR of the initial
syndrome, keeps the user count and turns a read of eight ranks into one row per
bank. ``lmt_crc_cols`` itself holds only that submodule and the sixteen RAM
wrappers in flip-flops, eight banks of 21 columns of 30 bits and eight of 21
payload indices of 8 bits, so that the control and each bank shape can be
synthesized on their own.

Polar transform and tree
~~~~~~~~~~~~~~~~~~~~~~~~

The decoder works on the binary tree of the polar transform ``x = u G_N`` with
``G_N`` the n-fold Kronecker power of ``[[1, 0], [1, 1]]`` and no bit reversal,
as in 38.212 section 5.3.1.2. A node at stage s covers M = 2^s bits. Given the
node's LLRs ``α[0 .. M-1]``, the left child receives
``f(α[i], α[i + M/2])`` and, once the left child's partial sums ``β_left`` are
known, the right child receives ``g(α[i], α[i + M/2], β_left[i])``. The node's
partial sums are ``β[i] = β_left[i] xor β_right[i]`` and
``β[i + M/2] = β_right[i]``. The root's LLRs are the channel LLRs ``d[0 .. N-1]``.

* ``f(a, b) = sign(a) sign(b) min(|a|, |b|)``, where the result is 0 when
  either input is 0.
* ``g(a, b, u) = sat(b + a)`` when u = 0 and ``sat(b - a)`` when u = 1, with
  ``sat`` clamping to [-127, 127].
* The hard decision of an LLR α is 0 when α >= 0 and 1 otherwise.

Leaves
~~~~~~

A node becomes a leaf by the first rule that applies, checked from the root
down.

.. list-table::
   :header-rows: 1

   * - Class
     - Condition
     - Size
   * - R0
     - every bit frozen
     - any
   * - R1
     - every bit information
     - 2 to 32
   * - REP
     - only the last bit is information
     - 2 to 32
   * - SPC
     - only the first bit is frozen, size at least 4
     - 4 to 32
   * - BIT
     - one information bit
     - 1

A node that matches none of these is split. A frozen bit on its own is an R0
leaf of size 1. The leaf schedule lists the leaves in decoding order, each with
its class, size and first bit index.

The schedule builder (``lmt_sched_build`` in ``lmt_tree_seq``) applies this
rule at one leaf a cycle while it reads the frozen map a word of 64 positions a
cycle. A word that is frozen throughout is never read. It starts a rate-0 leaf
of 64 bits or more, and the summary bits of the following words give its size,
the largest aligned group of frozen words that fits in the code. For example,
if words 0 to 3 of an N = 1024 code are frozen and word 4 is not, the schedule
starts with one R0 leaf of 256 bits. Every other word is read ahead into a
two-word queue. For each aligned node of 2 to 32 bits in the word we form four
flags (all frozen, all information, repetition pattern, parity-check pattern),
and at the current position the builder takes the largest aligned node that is
a leaf. That node is the one the rule reaches first from the root, because
every larger node that starts at the same position is not a leaf, and every
node that starts earlier has already been split to reach earlier leaves.

The first leaf is written two or three cycles after the builder takes the
job's token, and the others follow one a cycle, so the schedule is complete
within its leaf count plus three cycles. The bound we state, and check, is
N/64 plus the leaf count. The sequencer starts a job on a schedule half as soon as its
build has started and reads only entries that are already written, so a job
waits for its schedule only while the builder is behind. Those waits, and the
cycles in which a job has its channel LLRs but its schedule half has not been
claimed, are counted in ``sched_wait_cycles_q``. A bound checker asserts that
a started job waits no longer than N/64 plus its leaf count in total.

When early termination ends a job whose own schedule is still being built, the
builder stops, so it can take the next job's token at once.
Only bit-leaf schedules are long enough for that. With special leaves the
builder writes a leaf every cycle, while the job spends at least a cycle on every
step and holds for at least five more after every forking leaf, so on every
downlink code the schedule is complete before the first CRC check can end the
job. The tree sequencer's checker asserts this in every build with special
leaves.

A leaf can be the whole code. At N = 32 and E = 32 the codes with K = 31 and
K = 32 are one SPC or R1 leaf of 32 bits, and the sequencer issues it as one
leaf step one stage above the root, which reads the channel LLRs.

A core built with ``SPECIAL_LEAVES = 0`` makes every bit a leaf (R0 or BIT of
size 1), which the model gives with ``leaves="bit"``. The product uses the
default, ``SPECIAL_LEAVES = 1``, and the core testbench builds both.

Path metrics and forks
~~~~~~~~~~~~~~~~~~~~~~

The PM of a path grows by ``|α|`` for every bit whose value differs from the
hard decision of its LLR α. All additions saturate at 1023.

* An R0 leaf sets its bits to 0 and adds the sum of ``|α|`` over its negative
  LLRs, saturated once at the end.
* A BIT leaf takes one fork step on its LLR α. The kept child takes the hard
  decision with an unchanged PM, and the alternative child takes the other bit
  with PM + ``|α|``.
* A REP leaf takes one fork step. Let P0 be the sum of ``|α|`` over the negative
  LLRs and P1 the sum over the others. The kept child has every bit equal to 0
  when P0 <= P1 and to 1 otherwise, and adds the smaller sum. The alternative
  child takes the other value and adds the larger sum.
* An SPC leaf takes two fork steps. Let i1, i2 and i3 be the positions of the
  smallest, second smallest and third smallest ``|α|``, taking the lower index
  on equal magnitudes. Bit i1 is the parity bit. Every bit is first set to its
  hard decision, and bit i1 is flipped when the parity of the hard decisions is
  odd. In each fork step the kept child keeps its parent's word, and the
  alternative child flips bit i1 together with bit i2 in the first step or bit
  i3 in the second, so parity stays even. Each child's PM is the parent's PM plus the
  amount below, saturated once. In the first step the kept child adds
  ``|α[i1]|`` when parity was odd and nothing when it was even, and the
  alternative adds ``|α[i2]|`` when parity was odd and ``|α[i1]| + |α[i2]|``
  when it was even. In the second step the kept child adds nothing, and the
  alternative adds ``|α[i3]| - |α[i1]|`` when bit i1 differs from its hard
  decision and ``|α[i3]| + |α[i1]|`` otherwise. The first amount is never
  negative because ``|α[i3]| >= |α[i1]|``.
* An R1 leaf sets every bit to its hard decision and takes two fork steps: the
  first on bit i1, whose alternative flips i1 and adds ``|α[i1]|``, the second
  on bit i2, whose alternative flips i2 and adds ``|α[i2]|``.

An SPC leaf forks twice because a single fork on i2 alone loses about as
much as the 0.3 dB limit allows against floating-point CA-SCL at L = 8. The
model has only the two-step rule, so ``make bler`` measures no other. The
second step costs one more fork step per SPC leaf, and the PM unit finds the
three smallest magnitudes of a leaf with comparator trees. The full
comparison at 10,000 frames a point (``make bler``)
gives a loss of +0.11 dB at (64, 432), +0.04 dB at (140, 240) and +0.13 dB at
(120, 1,600) with special leaves.

Between fork steps a leaf works on each surviving path's own LLRs, so the second
fork step of an SPC or R1 leaf finds its positions again on the LLRs of each
survivor. A survivor of the first step has the same LLRs as its parent, and so
the same i1, i2 and i3. The PMs that R0 leaves and frozen bits add between forks
are added to each path without reordering the list.

Survivor selection
~~~~~~~~~~~~~~~~~~

The list is an ordered sequence of up to L valid paths, each at a list position
0 .. a-1. Every comparison of children uses the total key below, in this order,
and a smaller key wins.

1. Validity: invalid children (children of missing paths) order after every
   valid child.
2. The child's PM.
3. The kind: a kept child orders before an alternative child.
4. The parent's list position.

In a fork step every valid path at position i yields a kept and an alternative
child. The first L children by key survive, and their key order becomes the new
list order. The survivors are then renormalized: the PM of the first survivor is
subtracted from every survivor's PM, so the first survivor has PM 0. At L = 1
the only survivor is the kept child of the only path, so the PM returns to 0
after every fork step. A retry step is the one exception to both rules (see
`Retry candidates and attempts`_).

The list starts with one valid path at position 0 with PM 0. At L = 1, and
until the list is full, no child is discarded except by the L limit.

CRC
~~~

Every decided information bit updates its path's syndrome. On the downlink the
syndrome is the CRC register, computed over the decided payload bits after 24
leading ones (38.212 section 7.3.2), XORed with the decided CRC bits. On the
uplink it is that register (without leading ones) times x^-(K-1), as described
below. A path's CRC matches when its syndrome equals the mask. The mask is zero on the
uplink. On the downlink it has the RNTI in its last 16 bits: RNTI bit 15 lines
up with ``p[8]`` and RNTI bit 0 with ``p[23]``.

The uplink uses CRC-11 and CRC-6 of 38.212 section 5.1 and the downlink CRC-24C.
A syndrome is held with bit i as the coefficient of x^i, so bit L_crc - 1 lines
up with ``p[0]``.

On the downlink, the column table (``lmt_crc_cols``) holds one syndrome column
per information bit in decoding order, and the initial syndrome covers the 24
leading ones. The table depends on K alone, so the candidates of a search share
one copy.

The uplink has no CRC interleaver, so its information bits are decided in CRC
order and the true column of the information bit of rank j (j = 0 for the
first information bit of the job, in decoding order) is x^(K-1-j) mod g. We use
x^(-j) mod g instead, which needs no table: the CRC unit starts a running
column at 1 with the job's first information bit and multiplies it by x^-1 mod
g for each information bit after it (g has a constant term, so x^-1 mod g
exists). The uplink syndrome is therefore x^-(K-1) times the CRC register
above, with an initial syndrome of 0. It is zero exactly when the CRC register
is, which is the only test the uplink makes, and it is the value that the model
keeps for every uplink path. For example, with CRC-6 (g = x^6 + x^5 + 1) the
columns of ranks 0, 1 and 2 are 1, x^5 + x^4 and x^4 + x^3, that is 0x01, 0x30
and 0x18.

Syndrome bit m is final after the last information bit, in decoding order,
whose column has bit m set. A path fails when one of its final syndrome bits
differs from the mask bit. On the downlink with early_stop = 1, the checks are
made after the fork step of each such bit, and when every valid path has
failed, the job ends at once with status early-terminated. A leaf with several
information bits updates the syndromes and makes its checks after its last fork
step. A failed path is not removed from the list. It keeps competing in
survivor selection and it can never win the final choice, because its syndrome
cannot match. With early_stop = 0 only the final check applies, and the list
and the final choice are the same as with early_stop = 1 up to the point where
the job would have stopped. Every syndrome bit of the downlink CRC is checked
once it is final, so with early_stop = 1 a downlink job that fails its CRC
always ends as early-terminated, and exactly those jobs do.

We mark failed paths rather than remove them. Every fork on a CRC bit leaves
one child whose bit agrees with its syndrome, so a list that dropped failed
paths would refill with paths that pass every check, and on noise the CRC would
stop detecting errors. Marking keeps the false-alarm rate of plain CA-SCL and
still stops a candidate that cannot pass.
It also means the number of valid paths never falls within a codeword.

Final choice and PM gap
~~~~~~~~~~~~~~~~~~~~~~~

After the last leaf the winner is the valid path with the smallest list key
(PM, then list position) among those whose CRC matches. The PM gap is the
smallest PM among the other valid paths minus the winner's PM, saturated to
[0, 1023], and 1023 when no other valid path exists. When no path matches, the
job reports a CRC failure, the payload of the path at list position 0 and a PM
gap of 0. A job ended by early termination reports an all-zero payload and a PM
gap of 0. A downlink hit needs a CRC match and a PM gap of at least
pm_gap_min.

Retry candidates and attempts
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

A job is decoded in attempts 0, 1, 2 and so on, at most ``flips`` + 1 of them.
Every attempt starts from the job's first step with the same channel LLRs,
schedule and tables, and with the PMs, the list, the partial sums, the
syndromes and the failed marks set up as at a job start.

The fork steps of an attempt are numbered from 0 in decoding order. A fork step
is a step in which the PM unit forms a kept and an alternative child of every
valid parent, which is the fork step of a BIT or REP leaf and each of the two
fork steps of an SPC or R1 leaf, at every list size, L = 1 included. Frozen
bits and R0 leaves take no fork step. The fork steps are exactly the steps that
give a selection in the model's trace, and at L = 1 the forking steps, where
the kept child survives.

Only attempt 0 records candidates. A fork step with p valid parents has 2p
valid children and keeps L of them. When 2p > L it is a candidate with the gap
g = PM(rank L) - PM(rank L - 1). Ranks count from 0 in the total key order of
`Survivor selection`_, and the PMs are those the children carry before
renormalization, the parent's PM plus the step's amount, saturated at 1023.
PM(rank L), the best discarded child, is the smaller key of kept[a] and alt[b],
where kept and alt are the two child lists in key order, a and b (a + b = L)
are the numbers of kept and alternative children among the L best, and kept[L]
and alt[L] count as invalid. When PM(rank L) is 1023 the step records nothing.
At L = 1 there is no sort or merge. Rank 0 is the kept child and rank 1 the
alternative child, so g = PM(alt) - PM(kept), and nothing is recorded when
PM(alt) is 1023.

The candidate list has eight entries of (gap, step), in ascending order of gap
and then step. A new candidate goes in after every entry whose gap is at most
its own. Steps arrive in increasing order, so an equal gap keeps the earlier
step first. When the list is full, a candidate that would land past entry 7 is
dropped, and otherwise entry 7 falls off. The list is cleared at the start of
attempt 0 and stays unchanged through the job's retries, which record nothing.

Attempt t (t >= 1) is identical to attempt 0 up to its retry step s_t, the step
of list entry t - 1 (entry 0 holds the smallest gap). At s_t the survivors are
the L worst valid children, ranks 2p - L to 2p - 1, instead of the L best. They
take list positions 0 to L - 1 in ascending key order, and their PMs are
renormalized by the smallest of them, so position 0 has PM 0. At L = 1 the
alternative child survives, with PM 0. Every other fork step of an attempt is
an ordinary one.

An attempt fails when the final check finds no path whose CRC matches (status
CRC fail), or when early termination has marked every path failed (status
early-terminated, ``lmt_dl`` with early_stop = 1). A CRC match whose PM gap is
below pm_gap_min is not a failure and is not retried. After a failed attempt t,
attempt t + 1 follows when t is below both ``flips`` and the number of entries
in the list. Otherwise the job ends with the outcome of attempt t. Only the
last attempt is reported, with its status, the winner's payload, its PM gap and
its number t, which is 0 for a job decided by its first decode.

A job's decode cycle count is the sum of the decode cycles of its attempts.
Each attempt is counted as a job without retries is, from its first decode step
to the end of its last leaf, and the sum saturates at 65,535. A job that passes
in attempt 0 therefore reports the same count whatever its ``flips``.
