Design review
=============

The architecture was reviewed before any design work by reviewers who had only the requirements and the plan. They worked concrete cases through it and reported the faults they could show, and each fault was fixed in the plan before the RTL was written. A budget review of the list, special-leaf and uplink-intake work recomputed both cycle targets at L = 8 from the model's frozen sets and found the rows on the margin at (512, 1,060), on preparation behind a short fetch and on the combining order of gathered rows. Four rows come from a review of the storage revision for synthesis, in which the channel memory became its own module of 64-LLR rows and survivor selection became an odd-even merge network. The next four come from a review of the storage area revision, which put the path LLRs and the downlink result queue into SRAM macros, gave the uplink CRC unit a running column instead of a table and left the downlink one column table sized by K. Five come from a review of the two-core revision of lmt_dl, which worked the router, the route FIFO, the result merge and the shared read port of the LLR buffer through the blind search. The reviews of the bit-flip retry revision and of the wide gather revision have their own sections below. Four rows were not found by a review but later, during the work: the dropped packet that blocks the stream, the shared tables released too early, the puncturing frozen prefix and the row gather behind the fetch. They are kept in the same form. The last column names the test or run that covers each row, by its pytest node or make target, or says what is missing. Every pytest node and unit test named here runs in make test and so in CI, where make formal runs as well. make synth and make pnr run outside CI.

.. list-table::
   :header-rows: 1
   :widths: 14 30 8 30 18

   * - Finding
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - Traceback against the next job
     - A downlink job at N = 128 (K = 64, E = 108) is followed by one at N = 256 whose first leaf is a rate-0 leaf at bit 0. The second job overwrites message row and slot-log entry 0 before the first job's traceback reads them, so a CRC-passing record carries wrong payload bits.
     - serious
     - Message rows and the slot log are double-buffered, and every double-buffered half is released by the last unit that reads it. The result writer releases the message rows and slot log, the code tables and the column table, and the sequencer releases the channel memory half after the root's last read.
     - test_dl_search[low_half_then_bit_zero] and test_ul_jobs[traceback_overlap] pass, and so do their L = 8 versions [low_half_then_bit_zero_list_size_8] and [traceback_overlap_list_size_8]. The checkers of code construction, rate recovery and the partial sums assert that no half with users is written, in every test.
   * - Unordered kept list into the merge
     - At L = 4 the survivors have metrics 0, 1, 2 and 9, and a rate-0 leaf adds 0, 9, 0 and 0. The kept list 0, 10, 2, 9 is out of order, and the merge keeps 10 instead of 9. A missing path in the middle of the list fails the same way.
     - serious
     - The PM unit sorts both child lists with an L-input sorting network each, and invalid children order last.
     - dv/unit/survivor_sel (every input over PMs 0 to 2 with invalid children at L = 1, 2 and 4, random inputs at L = 8, 4 and 2) passes, and so do test_dl_search[list_size_2], [list_size_4] and [list_size_8], test_ul_jobs[list_sizes] and the core list cases, which compare every selection with the model. The checkers of the sorter and survivor selection assert that their outputs are in key order, and survivor selection's checker that its output is exactly the first L of all 16 children. make formal proves the sorter's order and permutation for any input and the exact merge at L = 4 (formal/child_sort.sby, formal/survivor_sel_l4.sby). The merge proof assumes ordered inputs, which the sorter proof shows the sorters deliver, and survivor selection's checker asserts that its inputs are in key order in every simulation.
   * - Bank collisions after paths drop
     - At L = 8 a CRC check drops six paths, and the two survivors, now with four PE groups each, need banks 1 to 4 and 2 to 5 in the same cycle.
     - serious
     - The number of PE groups per path is never lowered within a codeword. Since then the CRC checks mark failed paths instead of removing them (see the decoding rules), so the number of valid paths no longer falls within a codeword at all.
     - The path LLR checker (lmt_llr_mem_chk, bound to lmt_llr_ctrl) asserts one address per bank and cycle in every test, now at L = 1, 2, 4 and 8, including test_dl_search[early_termination] and [noise_only_list_size_8] at L = 8, where paths are marked failed.
   * - Settings and reuse not tied to their search
     - Firmware sets L = 8, submits search A, sets L = 1 and submits B, and both run with L = 1. A search in the next slot that repeats the previous search's first candidate reuses the old channel LLRs and reports the old DCI.
     - serious
     - The configuration is stored with the descriptor at submit, every job token carries the search tag, configuration and RNTI, and reuse applies only within one search.
     - test_dl_control[cfg_follows_submit] and [identical_first_candidates] pass, and so does test_llr_reuse_rule of the front-end unit test (test_dl_frontend), which checks the reuse bit of every job token, including a search whose first candidate repeats the last one of the search before. test_dl_search[shared_llr_reuse] and test_dl_control[cfg_list_size_follows_submit] pass at L = 8.
   * - Stream packets bound by count
     - A submit is refused on a full queue but its packet still arrives, so every later search decodes the previous search's LLRs until reset. An invalid-header search or a reset in mid-packet shifts the binding the same way.
     - serious
     - Each packet carries its search tag on TUSER and binds to the oldest queued search with that tag. Unmatched packets are dropped whole and counted, and an invalid-header search consumes its packet.
     - test_dl_control[submit_to_full_queue], [invalid_header_and_candidates], [reset_mid_packet] and [packet_before_submit] pass.
   * - Uplink triangle layout overflow
     - With bank = (row + column) mod 8 at E = 8,192 the fullest bank needs 1,080 entries, past 1,024, and the last beat puts four LLRs into one bank.
     - serious
     - The lmt_ul banks hold 1,152 entries, and a beat is written over up to four cycles.
     - The rate recovery unit tests ilv_jobs (E = 8,192, 7,801, small and random E, every read checked against a layout written from the 38.212 section 5.4.1.3 loops, highest bank address below 1,152) and the front-end unit test ilv_layout pass. The checker bound to lmt_ul asserts every LLR buffer address below 1,152 and no read of an entry in the cycle it is written, in every top test. test_ul_jobs[ilv_decode] checks the decoded jobs against the model, whose de-interleaver is the independent one.
   * - Uplink latency target missed
     - For (K = 512, E = 1,060) the plan added a late row gather, combine steps, a read pass per leaf, the traceback and the write, about 1,650 to 1,740 cycles against 1,600.
     - serious
     - Rows are gathered as soon as they are complete, the partial-sum network updates all ancestors in a leaf's last cycle, the PM unit takes leaf sums and minima from the producing PE step, and the budget is written line by line.
     - test_ul_perf[perf_target] (make perf) measures 767, 1,270 and 1,400 cycles for (K = 120, E = 1,600, ilv = 1), (370, 1,600) and (512, 1,060) at L = 8 on an idle core, against 1,600, and fails above it. The line-by-line budget is in the architecture document.
   * - PM update and sort in one stage
     - A 10-bit saturating add plus six compare-exchange levels is about 60 gate levels, 9 to 18 ns against a 15.6 ns clock.
     - serious
     - The PM update of a fork step moves to the stage before the sort, so the sort stage holds only the compare-exchange levels.
     - The PM update sits in the stage before the sort, in the eight lmt_pm_lane instances of lmt_pm_unit. make synth of both tops at full size on this revision has no failing endpoint at 15.625 ns at the slow corner, timed after fanout buffering and before placement (worst setup slack +3.88 ns for lmt_dl and +4.53 ns for lmt_ul). The worst paths start at the result queue macro (lmt_dl) and in the leaf reduction (lmt_ul), so every path through the sort stage has at least that slack. make synth lists slack by unit only for failing endpoints, so the sort stage's own margin is not reported. Earlier unit figures (about 10 ns of logic in lmt_child_sort, +2.19 ns in lmt_pm_unit) came from an earlier revision and a constraints file that is not kept, and no make target reproduces them. Of the layout builds inside the PM unit (make pnr), pm_ctrl, leaf_eval, child_sort, pm_lane, survivor_sel and path_mgr pass on this revision, and pm_commit was stopped in detailed routing with +1.84 ns setup after global routing.
   * - Target job outside the subset
     - (K = 371, E = 1,600) has A = 360 and E ≥ 1,088, which the standard segments, and every standard CRC-6 payload has parity-check bits.
     - minor
     - The target uses K = 370, CRC-6 jobs are codes without parity-check bits, and descriptor validation rejects segmented payloads.
     - test_ul_control[descriptor_validation] (A = 359 and 360 around E = 1,088, A = 1,012 and 1,013) and test_ul_jobs[crc6_jobs] pass.
   * - Hit order follows stream timing
     - The same search gives its hits and duplicate flags in a different order when the stream is slower.
     - minor
     - Candidates are dispatched in ascending order of the end of their LLR span, ties by index.
     - test_dl_search[fast_and_slow_streams_match] passes. It runs two searches with a stream without gaps and again with 85 % gaps and requires the same records but for the cycle count. The second search sends two DCIs twice each, the copy with the higher candidate index on the span that ends first, so its duplicate flags follow the dispatch order and not the index order (asserted in the test).
   * - Status written before the result
     - The status word of an uplink job could be written while its result write still failed with SLVERR.
     - minor
     - The status word is written only after the result's OKAY response.
     - test_ul_control[result_write_error] passes, and the memory model's ordering monitor checks every job.
   * - Overflow flag against the summary bound
     - A packet longer than 1,024 beats is still arriving when its last candidate finishes, and the summary could go out without the overflow flag.
     - minor
     - The summary waits for the packet's tlast and the last candidate's result.
     - test_dl_control[overflow_packet] passes.
   * - Reset with AXI reads outstanding
     - A reset during an uplink fetch leaves read data in flight that would arrive after reset.
     - minor
     - rst_n is also the reset of the AXI peers, and the specification says so.
     - test_ul_control[reset_mid_traffic] passes, with the memory model reset alongside.
   * - Preparation longer than a short decode
     - An aggregation-level-16 rate recovery takes 216 cycles against 154 for an aggregation-level-1 decode, and read-modify-write combining in a single-port memory would take longer.
     - minor
     - The channel memory is built from registers with full-rate combining, and the waits are counted in the budget.
     - test_dl_search[perf_search_mix_target] (make perf) reports, for the 36-candidate mix at L = 8, 82 decoder idle cycles and 4 schedule wait cycles within 10,001 cycles (early_stop = 1).
   * - Channel memory in macros
     - Reading 1,024 bits a cycle needs 16 macros per copy, mostly empty.
     - minor
     - The channel memory is built from registers.
     - No test is needed. The channel memory is flip-flops in rows of 64 LLRs (lmt_ch_mem), and make synth puts it at 1.55 mm² in lmt_dl and 2.69 mm² in lmt_ul.
   * - Uplink latency against prefetch
     - With prefetch, the latency of a job depends on the job before it, so the target was undefined.
     - minor
     - The target is for a job that finds the core idle, and the back-to-back figure is reported separately.
     - test_ul_perf[perf_target] measures the three target jobs on an idle core and back to back (767, 1,735 and 2,935 cycles back to back at L = 8).
   * - Slot log missing from the memory plan
     - The memory table left out the slot log that traceback reads.
     - minor
     - Added at 2 × N_MAX entries.
     - No test is needed. The slot log is in lmt_psum_log, 34 bits an entry, two entries a word of a single-port RAM wrapper per half. Every traceback reads it, at L = 8 in test_dl_search[low_half_then_bit_zero_list_size_8] and test_ul_jobs[traceback_overlap_list_size_8], and the partial-sum checker asserts at most one entry per bit and entries in decoding order.
   * - Dropped packet blocks the stream
     - A packet that arrives before its submit, or two packets in swapped order, is dropped, and its search waits for it for good, so every later search behind it stalls.
     - serious
     - When a packet binds to a search behind the head, the older searches still waiting for their packets are closed with a missing-packet error summary. The oldest search without a packet is closed the same way once it has waited (PKT_TIMEOUT.T + 1) x 256 cycles with the LLR buffer free and no packet in progress.
     - test_dl_control[missing_packet_closed_by_next], [missing_packet_timeout], [packet_before_submit] and [swapped_packets] pass.
   * - Shared tables released too early
     - A job that reuses the previous job's tables and channel LLRs can see them released and rewritten by the earlier job's last reader while it still reads them.
     - serious
     - Each double-buffered half keeps a user count instead of an owner flag. Reuse adds a user, the last reader of each job removes one, and only a half with no users may be rewritten.
     - test_dl_control[table_reuse_under_backpressure] passes (two candidates share a code while the result queue is full), the code construction unit test reuse_chain and the rate recovery unit test random_jobs (shared halves and slow releases) pass, and the checkers assert that no half with users is written. The search controller now shares channel LLRs within a search, and test_dl_search[shared_llr_reuse] passes at L = 8.
   * - Puncturing frozen prefix missing
     - For K = 80, E = 216 (N = 256, puncturing) 38.212 section 5.3.1.2 also freezes bits 0 to 83, that is bits below ceil(3N/4 - E/2), or below ceil(9N/16 - E/4) when E < 3N/4. Without them the information set is wrong.
     - serious
     - The prefix is part of code construction and of the model, and punctured codes are checked against an encoder built independently of the construction code.
     - The code construction unit testbench (K = 80, E = 216 and a sweep of every N and mode) and the model's frozen-set test against a routine written from the 38.212 section 5.3.1.2 text pass, as does test_dl_search[mother_lengths_and_modes]. No encoder from outside the project was available to compare with.
   * - No margin at (512, 1,060)
     - Counting the pipeline cycles that the plan leaves out (a bubble per RAM step, deeper leaf reductions, a path-manager cycle per forking leaf, a 40-cycle write response) gives about 1,690 cycles against 1,600.
     - serious
     - The uplink token goes to the core when the descriptor is validated, rate recovery gets N and the mode without waiting for the table build and follows the loaded count, the sequencer starts on a schedule still being built, the first merge stage releases the survivor set to the path manager, and the result path reads two slot-log entries a cycle. The budget is written line by line in the architecture document.
     - test_ul_perf[perf_target] measures 1,400 cycles for (512, 1,060) at L = 8 on an idle core against 1,600. The rate recovery unit test tail_after_last_beat measures 4 cycles from the last beat to the prepared job without the interleaver.
   * - Preparation not hidden behind a short fetch
     - At (512, 1,060) the information walk, the scan and the schedule builder take about 240 cycles against a 133-beat fetch, so the schedule arrives about 108 cycles after the last beat even when built during the fetch.
     - serious
     - As above. lmt_ul_fetch hands the token over at validation, and rate recovery waits on the loaded count instead of on the whole job.
     - The front-end unit tests pass with a stand-in core that takes each token before its LLRs and reads only once the loaded count covers them. The rate recovery unit tests follow_loaded_count and ilv_jobs check that no LLR is read before it is loaded. make perf reports the schedule waits from the sequencer's counter: 3 cycles on the first job after reset and none after it in the core test at N_MAX = 1,024 (test_core_perf[1024-special]), and 4 in the search mix. In the core test at N_MAX = 512, whose jobs change K with every N, a job also waits 13 to 47 cycles for the downlink column table of the job ahead, which does not happen through lmt_dl, where the candidates of a search share one K and a search starts only after the summary of the one before.
   * - Combining order of gathered rows
     - Triangle rows complete from the bottom up, so repeated LLRs reach the combiner from the last copy to the first, while the model combined from the first to the last. Contributions +31 five times and then -31 give 96 one way and 124 the other, and (K = 64, E = 3,000, ilv = 1) has 440 positions with six contributions.
     - serious
     - One rule in the specification and the model: with ilv = 1 repeated LLRs are combined in descending order of their index in the de-interleaved sequence, with ilv = 0 in ascending order, saturating after each addition.
     - The rate recovery unit test ilv_combining_order (124 with the interleaver, 96 without) and the model's self-tests pass. test_ul_jobs[ilv_decode] decodes the job (K = 64, E = 3,000, ilv = 1) bit-exactly.
   * - Row gather behind the fetch
     - The plan expected only the last triangle row, about 10 cycles, after the last beat. The second half of the columns holds a quarter of the LLRs but completes rows 0 to T/2, which hold three eighths, so the gather ends about T²/32 cycles after the last beat: 82 cycles at E = 1,060, 121 at E = 1,600, 550 at E = 8,192.
     - serious
     - Once the job is loaded and N is at least 512, lmt_ul gathers sixteen columns a cycle in the same order, through both ports of each buffer bank (review of the wide gather revision, below). The tail still grows with T², to about 260 cycles at E = 8,192, and the README lists it.
     - The rate recovery unit test tail_after_last_beat checks the figures (47, 67 and 284 cycles at E = 1,060, 1,600 and 8,192). test_ul_perf[perf_target] includes them in the (K = 120, E = 1,600, ilv = 1) figure, and test_ul_perf[perf_ilv_largest_e_slowest_k] holds the largest E to the target.
   * - Split pairing at the run-time list size
     - The merge network is built for eight children a list. At L = 4, pairing kept[i] with alt[7-i] for the survivor set meets an invalid child in every pair, because both lists hold children only at positions 0 to 3. All eight valid children are then marked as survivors of a four-path list.
     - serious
     - The split pairs kept[i] with alt[L-1-i] for the job's list size L, through a small mux by list size, and the network's outputs at L and above are dropped.
     - test_survivor_sel[exhaustive_small_lists] (every input over PMs 0 to 2 with invalid children at L = 1, 2 and 4) and [random_lists] (L = 8, 4 and 2) pass against the odd-even merge. make formal's survivor_sel_l4 proves the split set and the exact merge at L = 4 for any two ordered lists, and the set ranks when the valid children are distinct, and the checker of survivor selection asserts the split set at every list size in every simulation.
   * - b-side chunk at N = 32 and 64
     - A root step of an N = 64 job pairs chunk 0 (positions 0 to 7) with chunk 4 (positions 32 to 39), and both sit in channel row 0. A group that took its b-chunk from the b-row at its own chunk index c mod 8 would read chunk 0 on both inputs, so every root step of an N = 32 or 64 job would combine the a-chunk with itself.
     - serious
     - Each group takes its b-chunk from the b-row at chunk index (c + N/16) mod 8. This differs from c mod 8 only when N <= 64, by 2 at N = 32 and by 4 at N = 64.
     - The channel memory unit test (dv/unit/ch_mem) reads back every position of every half that rate recovery writes, N = 32 and 64 included, and so checks the row layout that the rule relies on. test_core_small_roots runs N = 32 and 64 jobs in every mode the link reaches at L = 1 and L = 8, noisy and saturated, and the trace monitor compares their leaf LLRs, selections and PMs with the model.
   * - Four row reads in one cycle
     - A root G step of job n reads two rows of one channel half while repetition combining of job n+1 reads the two rows it adds into in the other half. That makes four row reads in one cycle, more than a memory with two row-read ports can serve.
     - minor
     - Each half has its own two row-read ports. The checker of lmt_ch_mem asserts at most two row reads a half in every cycle and no decoder read of a half that has a write in flight.
     - test_ch_mem[read_during_combining] holds a prepared half and reads two random rows of it every cycle while five repetition jobs (N = 32 to 1,024, E up to 8,192) combine into the other half, and compares every read with the held job's LLRs.
   * - Stale combining order and gather tail in the plan
     - The plan's number-format table still combined repeated LLRs in transmission order, while the specification combines them in descending index for ilv = 1. The plan also counted one triangle row of gathering after the last beat, but at E = 1,600 the last beat completes rows 0 to 3, about 29 cycles of gathering by itself.
     - minor
     - The plan now follows the specification (see the rows on the combining order of gathered rows and the row gather behind the fetch).
     - test_ul_perf[perf_target] (make perf) measures the job (K = 120, E = 1,600, ilv = 1) at L = 8 on an idle core at 767 cycles against 1,600.
   * - Uplink running column handed over between jobs
     - Job n (K = 370) is decoding when job n+1 (K = 120) is validated. If code construction restarted one shared running column at x^119 mod g for the new job, job n's later columns would be wrong and a correct codeword would fail its CRC.
     - serious
     - Every uplink job starts its own running column at x^0 inside the CRC unit, which steps it by x^-1 mod g per information bit, so nothing is handed over from code construction. The uplink syndrome becomes x^-(K-1) times the CRC register, zero exactly when the register is, and the model keeps the same value.
     - test_ul_jobs[column_handover_l1] and [column_handover_l8] pass: groups of jobs of different K and CRC (K = 370 then 120, CRC-6 after CRC-11), each job's LLR fetch starting before the job ahead writes its record (asserted in the test), every record bit-exact and every job followed by the trace monitor, syndromes included. test_crc_column (dv/unit/crc_column) checks the running column against the model for every uplink K with CRC-6 and CRC-11, leaves of 1 to 32 information bits, forks and the first information bit of a job, and the CRC unit's checker asserts that the column is 1 at each job's first information bit.
   * - Downlink column table against a 32-bit leaf
     - An R1 leaf of 32 information bits at K = 164 needs 32 columns of 24 bits within its fork steps, which one 64-bit macro word a cycle cannot give.
     - minor
     - The table stays in eight register banks by rank, so the CRC unit reads eight columns a cycle as before.
     - test_dl_tables[edge_k_early_stop_list_size_1] and [edge_k_early_stop_list_size_8] decode K = 164 candidates whose codes have 32-bit SPC and R1 leaves (the test asserts that they occur) bit-exactly under the trace monitor. make perf gave 10,007 and 10,855 cycles for the search mix (early_stop = 1 / 0) on the revision before and 10,001 and 10,845 on the revision itself, and 811, 1,284 and 1,428 cycles for the uplink target jobs before against 811, 1,270 and 1,400, so the revision added no cycles.
   * - Two downlink table copies over the area budget
     - Two copies of 164 columns of 30 bits, with the payload indices, cost about 1.4 mm² of registers before the frozen map and the logic.
     - minor
     - The tables depend on K alone, which every candidate of a search shares, so one copy is kept in lmt_crc_cols, whose control (lmt_crc_cols_ctrl) keeps a user count. A job of another K waits until the count is zero, then the copy is rebuilt. The result writer releases a job's use after its last read.
     - test_dl_tables[k_change_64_to_140], [k_change_164_to_36] and [k_change_and_back] pass, with the next descriptor written while the search ahead still decodes (asserted in the test), bit-exact under the trace monitor. test_crc_cols (dv/unit/code_ctor) checks every K from 36 to 164 against the model, a K change held back by three users with the old copy readable until the last release, and same-K grants in the request cycle.
   * - Area expectation
     - From the measured figures lmt_dl comes to about 14.1 to 14.4 mm², not 13 to 14.
     - minor
     - The expectation is about 14 to 15 mm² for lmt_dl and 16 to 18 mm² for lmt_ul.
     - make synth of both tops on the storage area revision gave 14.0 mm² for lmt_dl and 15.8 mm² for lmt_ul, with the per-unit table before and after in the architecture document. On this revision, after the unit splits, it gives 12.48 and 13.80 mm² (README), so lmt_dl is now below the expected range as well as lmt_ul. The architecture document gives the units that fell.
   * - A search whose packet never comes, at two cores
     - The plan gave no rule that closes a search whose packet never arrives, so with two cores the reviewer could not tell when its summary is written.
     - minor (not a fault of the revision)
     - The specification already closes such a search by the packet timeout, or at once when a packet binds to a later search, with a missing-packet summary. The plan now says so.
     - test_dl_cores[missing_packet_and_invalid_header] passes at two cores (a missing-packet summary within 64 cycles of the next packet binding, a timeout close and an invalid header), and so do the existing missing-packet cases of test_dl_control and test_dl_probe, which now run at two cores.
   * - Buffer release in mid-search
     - Candidates 1 to 20 are dispatched and read while 21 to 36 wait for their LLRs, so "every dispatched span has been read" holds and the next search's packet loads over spans 21 to 36.
     - serious
     - The buffer is released only when every candidate of the search has been dispatched or skipped and every dispatched span has been read, with the search controller counting up to two span-read pulses a cycle.
     - test_dl_cores[packet_trails_decode] passes: the first search's packet trails its early candidates' decode, the next search's packet is presented at once and is taken only after the first search's last read, and every record is bit-exact. The test asserts that in some cycle of the search, which may come before the first packet's last beat, every span dispatched so far has been read while a later candidate still waits. It does not assert such a cycle after the last beat and only logs how many it saw there. test_dl_stress[reset_with_packet_held] holds the next packet behind a 15-candidate search.
   * - Router valid depending on the cores' ready
     - Offering a token to whichever core is ready makes valid depend on ready. If core 0 drops ready without a transfer, the token moves to core 1, which breaks the handshake rule, or forms a loop when ready depends on valid.
     - serious
     - The router commits a token to one core when it fills that core's output slot, choosing from registered state (an empty slot, the core's ready of the previous cycle and no acceptance in the previous cycle), and the slot holds valid and data until the core accepts.
     - lmt_core_dispatch_chk asserts on both core inputs that valid and data hold until accepted, in every two-core simulation. make formal proves the same with free cores (formal/core_dispatch.sby, unbounded). test_dl_cores[both_cores_free_together] passes with both cores raising ready in the same cycle while a token waits, and dv/unit/core_dispatch checks every choice against a model of the rule.
   * - Cycle budget not derived
     - The per-candidate estimates give about 12,000 cycles for the mix, not 9,900, so 5,500 cycles at two cores looked better than halving.
     - minor
     - The plan derives the figure from the measured one-core run (10,001 cycles, 82 idle), about 5,500 to 6,000 at two cores, and keeps the 60 % bound.
     - test_dl_perf (make perf) runs the mix at one and two cores in one run and checks the 60 % bound and the 32,000-cycle target (README, Measured results).
   * - Area expectation at two cores
     - With one core at about 10 mm² and the one-core expectation of 14 to 15 mm², two cores come to 24 to 25 mm², not 22 to 23.
     - minor
     - The plan starts from the measured one-core 12.48 mm², about 11 mm² of it the core, so about 23 to 24 mm².
     - make synth of the two-core lmt_dl (README, Synthesis and layout) gives the area and the per-unit table.

Review of the bit-flip retry revision
-------------------------------------

One reviewer worked cases through the retry design and where it meets list management, the CRC unit, the double-buffered halves, the blind search and the uplink engine. Many cases held as designed: an L = 8 job that fails once and then passes, L = 1, a job with fewer candidates than its flips (an R1 root at N = 32 and L = 8 has none), retry steps inside SPC and R1 leaves, tied PMs at the split, a retry while the next job is prepared and the one before is traced back, a new search or a CFG write during a retry, both cores retrying, a reset in mid-retry, back-to-back uplink jobs, the eight-cycle start bound and the area. The four faults below were fixed in the plan before the RTL was written. The last column names the test or run that covers each row. The tests run in make test, and the proof in make formal.

.. list-table::
   :header-rows: 1
   :widths: 14 30 8 30 18

   * - Finding
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - Retry selection with missing parents
     - At L = 4 with three valid parents, the kept PMs are 10, 20 and 30 and the alternative PMs 15, 25 and 35, each list ending with an invalid child. Reversing the sorted lists puts the invalid children first, so the merge no longer gets ordered inputs and keeps the invalid child, 35, 25 and 30, losing 20. The split set holds two invalid children as well.
     - serious
     - In a retry step the PM unit complements the PM and child index of every valid child before the sort stage and leaves the valid flag alone, so the unchanged sorters, split comparisons and merge select the L worst valid children at any number of parents. Survivor selection reverses the outputs by list size and complements them back.
     - test_dl_retry[list_sizes_2_and_4], retry steps at L = 2 and 4, whose lists are narrower than the network, bit-exact at the top under the trace monitor, and the L = 4 merge proof in the retry mode with invalid inputs (formal/survivor_sel_l4_retry.sby), beside the retry steps of dv/unit/survivor_sel and dv/unit/list_sel. Failed paths stay in the list, so the top never reaches a retry step with fewer than L parents (the cover point u_pm_unit_cov.c_retry_partial is excluded for that reason), and only the proof and the unit tests cover that case.
   * - Retry cost below the plan's own estimate
     - The uplink latency budget puts the decode of (K = 512, E = 1,060) at about 1,150 cycles, while the plan gave 880 cycles for a retry.
     - minor
     - The plan now costs a retry at 900 to 1,300 cycles by K at N = 1,024 and L = 8.
     - test_ul_perf[perf_retry] (make perf) reports the job (K = 512, E = 1,060) at L = 8 failing every attempt with flips = 8, with its cycle count and the cost per retry.
   * - Saturation judged on the kept side only
     - With PM 1,020 at rank 7 and ranks 8 to 15 saturated at 1,023, the step recorded a gap of 3 and was retried early, and that retry kept eight children at 1,023 that only the child index told apart.
     - minor
     - A step whose best discarded PM is saturated records nothing.
     - test_dl_retry[saturated_discarded_children], bit-exact, and its cover point u_pm_unit_cov.c_cand_saturated.
   * - Read past the kept list
     - When all L survivors are kept children (a = L), the rule for the best discarded PM read kept[L], past the end of the list.
     - minor
     - kept[L] and alt[L] count as invalid.
     - The ordinary top-level jobs, where a = L is the usual case at high SNR, bit-exact under the trace monitor, which checks the candidate list of every job with flips > 0.

Review of the wide gather revision
----------------------------------

The uplink missed its 1,600-cycle target at E = 8,192 with the coded-bit interleaver, because the row gather ended about 500 cycles after the last LLR beat. The revision keeps the gather's order and, once every LLR of the job is in the buffer and N is at least 512, reads sixteen columns of a row a cycle through both ports of each buffer bank and writes them through a sixteen-lane channel memory port (Lumut-SCL microarchitecture, Uplink intake). One reviewer had the requirements, the plan and the microarchitecture, and checked a sixteen-lane version of the cycle model at every legal repetition, puncture and shorten pair with N ≥ 512 (16,382 cases) for distinct banks on each port, distinct positions, at most two channel memory rows, one kind of write per group and descending t. Those held, and so did the wide tail against today's at every pair, rows that straddle the switch, N = 256, back-to-back jobs and a reset in mid-job. The findings below were settled in the plan before the RTL was written.

.. list-table::
   :header-rows: 1
   :widths: 14 30 8 30 18

   * - Finding
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - Port A written after a read error
     - E = 8,192, ilv = 1, the last burst returns SLVERR and its last beat puts four LLRs in one bank. If the loaded count went to all ones at the error while the fetch still wrote that beat, the wide gather would read port A of a bank that is being written.
     - moderate
     - None needed. The fetch raises the all-ones count only when no read is outstanding and both of its write stages are empty (write_idle), so no write of the job follows it. The LLR buffer's checker asserts that no bank is written and read through port A in the same cycle.
     - test_ul_jobs[ilv_read_error_last_beat] and [ilv_read_error_mid_span] pass with the LLR buffer checker bound, and the rate recovery unit testbench's buffer model refuses a port-A read in any cycle in which the fetch may still write.
   * - Memory enable of port A
     - IHP_MACRO = 1, the first wide group. A read that raises A_REN and A_ADDR but leaves A_MEN on the write enable reads nothing, and lanes 8 to 15 take an old or unknown A_DOUT. The behavioral array would not show it.
     - moderate
     - Each stacked macro's A_MEN follows its write or its port-A read, and the macro select of the read is registered for A_DOUT, as for port B.
     - dv/unit/ram_wrappers (``2p_read_a``) on our models of the macros, for every two-port shape and every macro of a stacked 1,152-entry bank. ``make gl-top-lmt_ul`` (outside CI) runs the firmware example (E = 1,600, ilv = 1, N = 1,024) through the macros of the ``make synth`` netlist.
   * - Revisit spacing of a position
     - E = 1,600, N = 1,024: a copy at t comes 94 cycles after its copy at t + N, and at E = 8,192, N = 512 only 32 cycles, not the N/8 that the microarchitecture gave.
     - minor
     - The microarchitecture gives N/16 in wide groups, still at least 32 at N ≥ 512. The channel memory checker asserts four cycles at least, which holds.
     - The channel memory checker in every test. The combining needs no spacing beyond one cycle (Channel memory).
   * - Worst E
     - The last beat at E = 8,192 takes four cycles, so E = 8,190 and 8,191 end their gather up to 3 cycles later (259 and 260 cycles after the last beat in the cycle model, against 257).
     - minor
     - The figures are quoted at the worst E of the cycle model. About 1,543 cycles in all, 57 under the target.
     - test_ul_perf[perf_ilv_largest_e_slowest_k] and [perf_ilv_largest_e_k370], and test_ul_jobs[ilv_unaligned_first_copy] at E = 7,801, each within 1,600 cycles. The cycle model's ``--tails --load fetch`` gives the gather's end at each E.
