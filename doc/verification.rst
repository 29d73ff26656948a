Verification plan
=================

We verify Lumut-SCL against one transaction-level reference, the fixed-point Python model in dv/model. The model is written from the specification and is bit-exact in every decision, path metric and result record. Encoded inputs come from py3gpp (CRC, polar encoding and repetition rate matching), and the testbench builds the steps that py3gpp 0.6.0 lacks on py3gpp's own tables: the DCI payload, the puncturing and shortening frozen-set adjustment, rate matching below N and the coded-bit interleaver. Expected values come from the model or py3gpp and never from the design. Cycle counts in the records are checked against the bounds the specification states, never against the model, because the model has no notion of cycles.

All simulation runs under Verilator with assertions enabled (``--assert``) on fixed seeds. The top-level tests and every unit testbench are built with ``--x-assign unique --x-initial unique`` and run with ``+verilator+rand+reset+2``, so X values and uninitialized state start random. Each top is built once into build/sim_<top> and each unit testbench into build/unit/<top>_<key>, where the key is a hash of its sources, parameters and arguments. A build runs under a file lock, so the test modules that build the same testbench share it (the core and leaf benches both simulate lmt_core), and any case can run on any pytest-xdist worker. The workers take one case at a time, first one case of every testbench, so that every build starts early, and then the rest longest first (``--dist load --maxschedchunk 1`` and the duration list in dv/conftest.py). When ccache is installed, the Makefile hands it to Verilator's make, because every build and every mutant copy compiles the same Verilator runtime. Its cache is build/ccache.

The random initial state of a top-level case or a unit run comes from one of two seeds, 1 or 2 (``+verilator+seed``). The rule is fixed: a case runs under seed 1 when the CRC-32 of its name (as ``zlib.crc32`` computes it) is even and under seed 2 when it is odd, which puts about half of the cases of each module under each seed without running any case twice. ``LMT_INIT_SEED=n`` runs every case under seed n instead, for example to run the whole suite under the other seed.

Verilator runs an asynchronous reset only at an edge, so a reset that starts low in the random initial state would never take effect. Both top-level environments therefore drive rst_n high at time 0 and low from 1 ps, and start clk low at 2 ps, and under Verilator the stages of the reset synchronizer start deasserted, which gives the synchronized reset an edge whatever the initial state. The in-reset checks of the checkers wait for the first rising edge in reset, because Verilator's first evaluation of the random initial state can show them a falling clock edge before any flip-flop has been cleared. Every top-level case except the soak cases has been run under seeds 3 to 8 (``LMT_INIT_SEED=n make test-top JOBS=2``). Every lmt_dl case passed under every seed, and every lmt_ul case under seeds 5, 6 and 7. With the current checkers, every lmt_ul case (69, the soak cases left out) has been run again under seeds 3, 4 and 8 with ``LMT_INIT_SEED=n`` and passed. The five lmt_ul cases written later for the wide gather of ilv = 1 jobs (test_ul_stress[reset_after_last_llr_beat], [wide_and_narrow_gathers_alternating], [wide_gathers_on_a_wrapping_ring], [halt_and_enable_around_wide_gathers] and test_ul_jobs[ilv_read_errors_near_end]) have been run under seeds 3 to 8 and passed.

Model self-tests
----------------

The tests in dv/model/tests check the model against independent references before it is trusted as an oracle:

- CRC and encoding against py3gpp's nrCRCEncode and nrPolarEncode.
- Code construction, including the puncturing frozen prefix of 38.212 section 5.3.1.2, against an encoder that is built independently of the construction code.
- Decoding at high SNR against py3gpp's nrPolarDecode for repetition cases at N = 512 and 1024, and against a plain scalar SC and SCL decoder on the same inputs. The top-level case test_ul_jobs[py3gpp_sc_reference] checks the block's own payloads against nrPolarDecode in the same way.
- Blind search and uplink job handling on short directed cases.
- Repetition combining in both orders against a scalar reference (test_uplink.py). The case (K = 64, E = 3,000, ilv = 1) has 440 positions with six copies, and with five copies of +31 and a last copy of -31 those positions must read 124 with the interleaver and 96 without it.
- The bit-flip retry (test_retry.py): the candidate list's order, ties and drops, the gap rules with saturated and invalid children, the retry selection at every list size and with missing parents, retry steps inside decodes, codes with fewer candidates than ``flips``, early termination as a failure, and ``flips`` = 0 giving the results and traces of a decode without retries. The scalar SCL reference has its own retry, written from the rules, and the cross-check compares every attempt, candidate list and outcome with it.
- BLER of the fixed-point model against floating-point CA-SCL (marked ``bler``, run by ``make bler`` outside CI).

Unit testbenches
----------------

Unit testbenches are kept for the units that are hardest to reach from the top level, all against the model or against independent references:

.. list-table::
   :header-rows: 1
   :widths: 25 75

   * - Testbench
     - What it checks
   * - dv/unit/code_ctor
     - N, the rate-matching mode and the frozen map through both of its read ports for every N in each mode, near the puncture and shorten boundary (E = N - 1, N, N + 1), K near N, the downlink aggregation levels, punctured codes with the frozen prefix, table reuse and a reset in mid-build. On the downlink each job's column-table request and initial syndrome are checked, and the columns it is granted against nrCRCEncode. test_crc_cols checks lmt_crc_cols alone against the model: columns, check flags, payload indices and the initial syndrome for every K from 36 to 164, same-K grants in the request cycle, a K change held back by three users while the old copy stays readable, and a grant and a release in one cycle. Two schedule builders on the same frozen map, one with special leaves and one with bit leaves, must give the model's leaf_schedule exactly, one leaf a cycle after the first, for every case of the sweep, which covers every leaf class and both root leaves at N = 32 (K = 31 and 32).
   * - dv/unit/rate_recovery
     - Channel LLRs for puncturing, shortening and repetition up to E = 8,192 at every N, saturation of repeated LLRs, unaligned buffer bases, shared channel halves and a reset in mid-job. With ilv = 1, jobs at E = 8,192, 7,801, small and random E against the 38.212 section 5.4.1.3 layout (no bank address of 1,152 or more), the combining order (six copies of which the last is -31 give 124 with the interleaver and 96 without) and a reset in mid-gather. Reads that follow the loaded count in every mode, and the cycles from the last beat to the prepared job for the uplink target codes, checked against the figures of the microarchitecture (``tail_after_last_beat``). The bench is built twice, as lmt_ul builds the unit (``GATHER_WIDE = 1``) and as lmt_dl does. In the first, ``wide_gather`` runs ilv = 1 jobs at N = 512 and 1,024 up to E = 8,192 and at N = 256 with sixteen-lane writes and reads through both ports of the modelled buffer, which refuses a port-A read in any cycle in which the fetch may still write. The case requires a wide start in the middle of a row and a cut of the last N LLRs inside a group of sixteen columns.
   * - dv/unit/ch_mem
     - lmt_rate_recovery writing lmt_ch_mem, with the LLR buffer modeled in Python as in dv/unit/rate_recovery. Every half is read back through the decoder port in the cycle its job is handed over, all rows probed within that cycle, and again when it is released, against the model's recovered channel LLRs. The cases are every N in each mode, puncturing walks that start at an unaligned index, repetition at N = 32 up to E = 8,192, the repetition walk wrapping at N inside a group of eight, ilv = 1 jobs, random jobs with shared halves, and decoder reads of random rows of a held half in every cycle while combining writes the other half. It is built at N_MAX = 1024, and at N_MAX = 64 (one row a half) for the cases whose codes fit. The checkers of both units are bound in. test_ch_mem_lanes drives lmt_ch_mem alone at eight and sixteen write lanes (N_MAX = 1024 and 64): writes across two rows with the lanes in random order, combining writes that reach both saturation limits, every split of all lanes between the two rows, reads two cycles after a write, lanes in the sub-block order of the gather, and random traffic beside decoder reads of the other half.
   * - dv/unit/crc_result
     - The CRC unit and the result writer together: syndromes, failed marks, early termination, the final choice and PM gap at L = 1 on real codes and at L = 1, 2, 4 and 8 on synthetic decisions of leaves with up to 32 information bits, whose paths move between the slots in use at that list size. The traceback runs through random parent maps, and through the forking leaves of real special-leaf schedules, where the time from the end of decode to the last beat is also measured. It is built once per variant, without the interleaved CRC at N_MAX = 1,024 (N = 32 to 1,024) and with it at N_MAX = 512 (N = 128 to 512). The testbench plays code construction and the column table: frozen-map words from the information set of each job, with noise in the upper half of the word at N = 32, and on the downlink the payload index of each rank from the model's CRC interleaver, with noise past K. A released frozen-map half or column table reads as noise, and a table for another K is granted only after every job has released the old one.
   * - dv/unit/crc_column
     - lmt_crc_unit alone in both builds. Without the interleaved CRC, its running column against the model's x^-j mod g columns for every uplink K with CRC-6 and with CRC-11 (eight K a job, one per slot), leaves of 1 to 32 information bits per decision, decisions without information bits, forks and the first information bit of back-to-back jobs, with noise on the unused column port. The same running column with CRC-24 at seven K from 25 to 1,023, which no uplink job uses but the unit supports. With the interleaved CRC, a smoke case on a column table in the harness.
   * - dv/unit/psum
     - lmt_psum alone: the commits of real special-leaf schedules at L = 1, 2, 4 and 8, with every slot's path continuing a random path of the step before, and the left partial sums that each G step reads for every slot, against the polar transform of that path's bits. R0 leaves above 32 bits are committed whole, or in pieces of the largest size the leaf size field can carry.
   * - dv/unit/leaf
     - lmt_leaf_reduce against the reductions computed from the rules, for every class and size at every list split, with gaps, dropped paths, aborts, job starts and a reset, and one-block leaves on consecutive cycles. lmt_leaf_eval for both steps of every class and size, SPC leaves of odd and even parity, and equal magnitudes among the three smallest. test_leaf_core checks every leaf reduction inside lmt_core on decoded jobs against the model's leaf LLRs of each valid list position, with bit leaves and with special leaves at L = 1 and 8, and test_leaf_rules replays the testbench's leaf rules against every fork step of the model.
   * - dv/unit/core
     - lmt_core with a behavioral LLR buffer, against the model's trace at N_MAX = 512 and 1024. See below.
   * - dv/unit/survivor_sel
     - Two lmt_child_sort instances (kept and alternative list) feeding lmt_survivor_sel in a small harness, against a Python sort by the total key. Every input over PMs 0 to 2 with invalid children at L = 1, 2 and 4 (65,808 inputs, one a cycle), random inputs at L = 8, 4 and 2 back to back and with idle cycles, and a reset with children in flight. Each sorter must deliver its valid children in key order one cycle later, ``set_child`` must hold the first L children in any order one cycle after that, and ``out_child`` the same children in key order, renormalized to the first, one cycle later still.
   * - dv/unit/list_sel
     - The same two sorters and survivor selection on 4,000 lists, one a cycle, at L = 1, 2, 4 and 8 in shuffled input order: lists of up to L paths with many equal metrics, and lists with valid children anywhere, past L included. Every sorted list, the survivor set with its ranks and the renormalized output are checked against a key-order reference.
   * - dv/unit/msg_rows
     - The register and the macro form of lmt_msg_rows side by side at N_MAX = 1,024 and 512, against a model: masked leaf writes to one half, two reads a cycle of random slots and blocks of the other half (the same slot in about a third of the cycles), idle and junk cycles, and the halves swapping roles.
   * - dv/unit/dl_frontend, dv/unit/ul_frontend
     - Bring-up of each front end around a stand-in core: registers, error paths and resets. On the downlink also the duplicate table, the LLR reuse rule of every job token and a summary that waits for room in the result queue, and on the uplink the ring walk, halts and restart, the triangle layout of ilv = 1 and the last-beat mask.
   * - dv/unit/ram_wrappers
     - The behavioral and the SG13G2 macro paths of the RAM wrappers against each other on random traffic, using the project's own models of the macros. A list of array shapes, with and without ``MACRO_ALWAYS``, is linted with Verilator and slang in both forms, and the macros each shape maps to are compared with the expected ones. ``2p_read_a`` repeats the random traffic with the port-A read (``A_READ = 1``) on every two-port shape, including the three stacked macros of a 1,152-entry uplink bank, and requires reads of every macro of a stacked bank, a write to the address that rd_a_data holds, and both ports reading in one cycle. Without ``A_READ`` rd_a_data must stay 0.

Core testbench
--------------

The core testbench drives job tokens into lmt_core and answers the LLR buffer reads from a model of the buffer. Each job's LLRs are written into the buffer only when the span they need has been read by earlier jobs, so a test can hold any number of jobs. The result port sees random backpressure. The monitor samples five streams and matches each, job by job, with the model run with ``trace=True`` at the job's list size:

.. list-table::
   :header-rows: 1
   :widths: 25 75

   * - Stream
     - Checked against the model
   * - Leaf LLRs
     - The PE outputs of every leaf step at s1, gathered by list position from ``seq_dp_grp_valid_s1``, ``seq_dp_grp_chunk_s1`` and ``pm_seq_path_log2``, against the model's leaf LLRs of every valid list position.
   * - Selections
     - After every fork step, each list position's parent, kind, renormalized PM and validity (``sel_*`` of the PM unit).
   * - Leaf PMs
     - After every leaf, R0 leaves included, the PM and validity of each list position (``leaf_*`` of the PM unit).
   * - CRC state
     - After every decision the CRC unit applies, the failed mark and syndrome of each of the model's valid list positions. The CRC unit keeps its state by slot and applies a decision some cycles after the PM unit took it, when later fork steps may already have moved the list, so ``trace_list_pos`` can be newer than the decision. The monitor therefore maps slots to list positions with the PM unit's map (``pm_seq_pos_slot``) sampled with the leaf PM event of the same leaf, which comes the cycle after the decision. The valid slots must be exactly the slots of the model's valid positions.
   * - Commits
     - At L = 1 with bit leaves, the bit, fork flag and last flag of every commit.

Every result record must carry the model's status, PM gap, payload and attempt, and the cycle count that the sequencer reported at the job's end, which may not be below the PE bound (one cycle per 64 LLRs of every F and G step). A job that ends by early termination must produce every event up to its stopping leaf and may stop anywhere after it. A failure names the unit owner, the job (K, E, CRC, L, N, mode, seed and leaf kind), the leaf and step, and the expected and observed values.

.. list-table::
   :header-rows: 1
   :widths: 32 68

   * - Test
     - Case
   * - test_core_decisions, test_core_records, test_core_random, test_core_reset
     - The bring-up cases at L = 1 with bit leaves: every N, result backpressure, early termination on the downlink, random codes and a reset in mid-decode.
   * - test_core_list[list_random_lL]
     - At L = 1, 2, 4 and 8: a random code at every N and rate-matching mode the variant reaches, plus four more, with AWGN and noise LLRs.
   * - test_core_list[list_corners_lL]
     - At every list size: every LLR byte at +31 or -31 (a saturated codeword, all +31, random signs, and a codeword with one sign in 16 flipped), which forces ties in the sort and the merge, repetition deep enough to saturate the channel LLRs at 127, K near N (the rate-1 and single-parity-check roots at N = 32, K = N = 64 on the downlink) and E at N - 1, N and N + 1 for several N.
   * - test_core_list[special_leaves_lL]
     - Built with ``SPECIAL_LEAVES = 1`` and checked against the model with special leaves. A fixed set of codes brings every leaf class at every size the variant reaches (REP and R1 from 2 to 32, SPC from 4 to 32, R0 up to 128 on the downlink and 256 on the uplink, the largest that any code reaches), and the test checks that against the model's schedules. Each code runs with AWGN, noise and saturated LLRs, with the corner codes, and the test requires SPC leaves of odd and even parity and equal magnitudes among the three smallest of SPC and R1 leaves.
   * - test_core_small_roots
     - N = 32 and 64 in every mode the variant reaches at L = 1 and 8, with noisy, noise and saturated LLRs, so every root step reads its a- and b-chunks from channel row 0. Run with bit leaves at N_MAX = 512 and 1024 and with special leaves at N_MAX = 1024.
   * - test_core_macro
     - The L = 8 random case at N_MAX = 512 on a core built with ``IHP_MACRO = 1``, so the path LLR banks, the leaf schedule, the message rows and the slot log run on the macro models.
   * - test_core_perf
     - Marked ``perf``. Decode cycles per codeword for every N at L = 1, 2, 4 and 8 with bit and with special leaves, next to the PE budget (the sum of ceil(a M / 64) over the steps, with a the active paths, plus one cycle before an F step that reads RAM) and the sequencer's schedule waits (``sched_wait_cycles_q``). The table is printed and written to build/unit_core/<configuration>/perf_cycles. Nothing is asserted beyond the records, because the specification states no cycle figure per codeword.

Top-level tests
---------------

Each top-level test drives lmt_dl or lmt_ul through its real ports with AXI models that apply random backpressure, and a scoreboard compares every record with the model. The fifteen modules are dv/tests/test_dl_search.py, test_dl_tables.py, test_dl_control.py, test_dl_cover.py, test_dl_stress.py, test_dl_probe.py, test_dl_drop.py, test_dl_cores.py, test_dl_one_core.py, test_dl_perf.py, test_ul_jobs.py, test_ul_control.py, test_ul_cover.py, test_ul_stress.py and test_ul_probe.py. Each has its cases as pytest parameters, except test_dl_perf, which is a single test. lmt_dl is built with two decoder cores (``CORES = 2``) for every module but two. test_dl_one_core runs a subset of the other modules' cases on a build with ``CORES = 1``, and test_dl_perf builds both. The two cover modules hold the cases written for cover points and coverage holes that the others leave (see Coverage). The two stress modules hold random job mixes on fixed seeds over the whole parameter range of each top, with stalls, register traffic and resets, and the soak cases (see Soak). test_dl_drop holds the early drops with a decision queued in the PM unit and with a full result queue (see Targets). test_dl_cores holds the directed and random cases written for the two cores: which core takes a token and when it reuses LLRs, results that end out of order, full queues, the shared read port of the LLR buffer, the buffer's release, back-to-back searches, packet errors and a reset with both cores busy. Besides the scoreboard and the trace monitor, every case checks that the tokens of each search are its dispatchable candidates, each once and in the specified order, and that a token reuses LLRs exactly when its own core's last token of the same search had the same span. The probe behind these checks (dv/tb/cores_stimulus.py) follows the job handshakes, decode starts and ends, early drops and buffer reads of both cores, and it confirms the internal states that the ports do not show, such as the fill of the route FIFO and which core holds a result. The two probe modules hold short directed cases, written from the interface specification alone, for promises that the other modules leave unchecked: when the register port first takes a transfer after reset, the low address bits and the protection signals, interrupt edges and masks, staging registers, packet binding and the pausing packet timeout, ring registers at their limits, long stalls on every manager channel, what a halt shows and how it restarts, the fetch stop at a failed descriptor, the drain behind a write error (which jobs it holds, up to its bound of nine, and which reads and writes it may still start), status words one at a time, the summary bound of searches closed without a packet behind another search, and exact search cycles.

test_tb_cycles.py checks the testbench itself on both tops. The environments wait with ``cycles(n)``, which must return at the n-th rising edge after the call from any point in the clock period, because the polling intervals and the waits before a register check are counted in it. Each case calls it for n = 1 to 12 and 100 at seven points of the period, among them a rising and a falling edge, and counts the edges it took.

Every case of the fifteen modules runs the core trace monitor. This is the monitor of the core testbench (dv/tb/core_trace.py), placed on every core instance of the top (``g_core[c].u_core`` on lmt_dl, ``u_core`` on lmt_ul), and it compares the leaf LLRs, selections, leaf PMs and CRC state of every job the core decodes with the model's trace, with the same rules as in the core testbench. The environment hands it the model's decode of every job it expects the core to run: on lmt_dl every decoded candidate of a search in dispatch order, with early-dropped candidates checked up to their drop and candidates that reuse shared LLRs checked like any other, and on lmt_ul every decoded job, ilv = 1 included. The monitor pairs them with the job tokens the cores accept, by search tag and candidate on lmt_dl, whichever core takes the token, and in ring order on lmt_ul, and checks K, E and L of each token. Each core's events are then compared with the decodes of its own tokens. While every core is idle and no token waits, the monitor sleeps until a token is offered to one of them.

Three situations need more than this pairing:

- A reset ends the comparison of the jobs seen so far, where a decode in flight may stop anywhere, and the monitor starts again with the jobs submitted after it.
- A job whose LLR read fails is still decoded by the core, from whatever the LLR buffer holds. The monitor records every buffer read of the core (``core_buf_rd_en`` and ``core_buf_rd_addr``, and ``buf_core_rd_llr`` a cycle later) until the core releases the buffer (``core_fe_llr_done``), puts the values back in transmission order by the buffer layout (by address for ilv = 0, by the triangle for ilv = 1), and the model decodes those LLRs. The scoreboard still expects status 0x20 and no payload.
- After a halt, the jobs fetched behind the halted one are decoded and discarded, and after ``CTRL.RESTART`` the halted job and those behind it are decoded again. Every decode is compared from its start, so a replayed job is compared once per decode. The replay begins with the first read of the halted job's descriptor after the environment writes ``CTRL.RESTART`` (from the memory model's read log), so the ring order goes back to the halted job for the tokens after that read, and tokens of jobs still draining before it continue the old order.

The monitor does not follow a job with an LLR read error when a buffer entry the core read for it holds a value outside [-31, 31], which only an entry that no fetch has written since power-on can hold, or when a position of the job was never read. The specification leaves those LLRs undefined. The job is then skipped, with its trace events up to the first event of the next job, and counted with its reason. Every case writes one line (``core trace:``) to its log, which the pytest case prints, with the decodes followed, how many of them came from the buffer, were replays, ended early or were cut by a reset, and the decodes not followed with their reasons. Over the top-level cases the monitor does not follow one decode:

.. list-table::
   :header-rows: 1
   :widths: 35 65

   * - Case and job
     - Reason
   * - test_ul_control[status_priority_and_exokay], ring index 0 (K = 120, E = 1,600, ilv = 1, SLVERR on every LLR read)
     - The first LLR read was answered SLVERR, so the fetch issued no further LLR reads and most of the job's span was not loaded. It is the first job after power-on, so some buffer entries the core read had never been written and held values outside [-31, 31].

The monitor reads these signals below each core instance. All but the PM unit's and the CRC unit's trace signals are nets of lmt_core itself. It reads them every cycle through a private handle of cocotb 2.1.0 (``_handle``), which skips the conversion through a LogicArray, so .ci/run pins that version.

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - Signal
     - Used for
   * - ``fe_core_job_valid``, ``core_fe_job_ready``, ``fe_core_job``, ``core_fe_idle``
     - Job tokens, and sleeping while the core is idle
   * - ``seq_dp_start``, ``seq_crc_end``, ``seq_crc_cycles``
     - Decode starts and ends
   * - ``seq_dp_step_valid_s1``, ``seq_dp_step_leaf_s1``, ``seq_dp_step_last_s1``, ``seq_dp_leaf_s1``, ``seq_dp_grp_valid_s1``, ``seq_dp_grp_chunk_s1``, ``pm_seq_path_log2``, ``pe_dp_llr``
     - Leaf LLRs
   * - ``u_pm_unit.sel_*``, ``u_pm_unit.leaf_*``, ``pm_seq_pos_slot``
     - Selections, leaf PMs, and the slot of each list position at the decision
   * - ``u_crc_unit.trace_valid``, ``trace_first_bit``, ``trace_failed``, ``trace_syndrome``, ``trace_slot_valid``
     - CRC state by slot
   * - ``core_buf_rd_en``, ``core_buf_rd_addr``, ``buf_core_rd_llr``, ``core_fe_llr_done``, ``core_fe_llr_done_id`` (lmt_ul)
     - LLRs of a job whose fetch failed

.. list-table::
   :header-rows: 1
   :widths: 32 68

   * - Test
     - Case
   * - test_dl_search[smoke]
     - One search with one candidate at L = 1, descriptor to summary.
   * - test_dl_search[candidate_sweep], [awgn_mix]
     - Searches of 1 to 64 candidates, K from 36 to 164, overlapping spans, hits and misses.
   * - test_dl_search[mother_lengths_and_modes]
     - Every reachable N (64 to 512) in each rate-matching mode, E just above and below N, K near N.
   * - test_dl_search[saturated_llrs]
     - Equal-magnitude saturated LLRs.
   * - test_dl_search[stream_gaps], [fast_and_slow_streams_match]
     - Random stream gaps, and identical records for a fast and a slow stream.
   * - test_dl_search[low_half_then_bit_zero], [low_half_then_bit_zero_list_size_8]
     - A candidate whose first leaf is at bit 0 right after one with information bits in the low half, at L = 1 and L = 8.
   * - test_dl_search[early_stop_list_size_1]
     - Early termination at L = 1 on noise candidates.
   * - test_dl_search[list_size_2], [list_size_4], [list_size_8]
     - Low-SNR candidates at L = 2, 4 and 8.
   * - test_dl_search[early_termination], [duplicate_hits], [shared_llr_reuse]
     - Early termination at L = 8, the same DCI on several candidates (DUP and DUP_UNCHECKED), candidates that share their LLRs.
   * - test_dl_search[noise_only_list_size_8]
     - Noise and another RNTI's DCI on every candidate at L = 8, early_stop = 0 and 1, with the hit count checked against the model.
   * - test_dl_tables[k_change_64_to_140], [k_change_164_to_36], [k_change_and_back]
     - Searches of different K (64 then 140 at L = 1, 164 then 36 at L = 8, and 140, 64, 140 at L = 4), each descriptor written while the search before it decodes and its packet sent right behind. The test takes the summary times from ``irq`` and fails unless each submit came before the summary of the search ahead of it.
   * - test_dl_tables[edge_k_early_stop_list_size_1], [edge_k_early_stop_list_size_8]
     - K = 164 and K = 36 alternating with early_stop = 1 at L = 1 and L = 8, N = 64 to 512, every code once as a hit and once early-terminated by noise or another RNTI. At K = 164 the codes include SPC and R1 leaves of 32 bits (E = 164, 174, 180, 216, 257 and 432).
   * - test_dl_control[register_map], [command_strobes], [read_and_write_same_cycle], [irq_driven_reader]
     - Reset values, access types, strobes, SLVERR, interrupts.
   * - test_dl_control[write_orders]
     - Write address and data together, or either one ahead of the other by one to four cycles. Each write must be answered OKAY within 24 cycles and read back.
   * - test_dl_control[access_in_first_cycle_after_reset]
     - A register access and a stream beat in the first cycle after reset.
   * - test_dl_control[result_backpressure], [table_reuse_under_backpressure]
     - A full result queue stalls the decoder and no record is lost, also while two candidates share tables.
   * - test_dl_control[invalid_header_and_candidates], [submit_to_full_queue], [overflow_packet], [span_error]
     - The downlink error outcomes.
   * - test_dl_control[cfg_follows_submit], [identical_first_candidates], [new_length_mid_search]
     - Configuration taken at submit, two searches with the same first candidate and different LLRs, a new N mid-search.
   * - test_dl_control[reset_mid_search], [reset_mid_packet], [reset_with_full_result_queue]
     - Resets in mid-traffic, then normal searches.
   * - test_dl_control[reset_mid_search_list_size_8]
     - Reset while an L = 8 search decodes, STATUS read in the first cycle after reset, then a search with another N.
   * - test_dl_control[new_length_queued_list_size_8], [cfg_list_size_follows_submit]
     - A search with another N and two identical spans submitted while an L = 8 search decodes, and the list size taken at submit.
   * - test_dl_control[missing_packet_closed_by_next], [missing_packet_timeout], [packet_before_submit], [swapped_packets]
     - Searches without their packet are closed and the stream keeps going.
   * - test_dl_control[timeout_lowered_mid_count], [timeout_raised_mid_count]
     - ``PKT_TIMEOUT`` written while a search counts. Lowered from 0xFF to 0 at a count of about 600, the search must be summarized within 66 cycles of the write. Raised from 0 to 3 at a count of 100, it must wait 1,024 cycles. A normal search follows each.
   * - test_dl_control[random_traffic]
     - Random searches, gaps and reader stalls.
   * - test_dl_probe[waiting_hit_search_cycles]
     - Searches submitted behind sixteen records with the reader stopped, so that the first hit record waits for room: two hits at K = 64, a hit and a candidate without one at K = 64, and two hits at K = 164 (A = 140). After one pop the waiting record must be queued 8 cycles later, and the search cycles must end with the next candidate's result, handed over from the cycle after that record: 1 cycle later for a candidate without a hit, 2 for a hit at K = 64 and 4 at K = 164. The second hit's own wait for room must not be counted.
   * - test_dl_probe[timeout_written_at_limit_search_cycles]
     - ``PKT_TIMEOUT`` written in the cycle in which a search without a packet reaches its limit, and in the cycle before, raised from 0 to 3 and lowered from 3 to 0. Raised in that cycle, the old limit must close the search in it, and the search waiting behind must count to 1,024. Lowered in that cycle, the search must be closed in the next one. Search cycles are checked exactly from the stream and register handshakes and ``irq``.
   * - test_ul_jobs[firmware_example], [code_range], [crc6_jobs], [saturated_llrs]
     - The firmware example, every reachable N and mode, CRC-6 jobs, saturated LLRs.
   * - test_ul_jobs[random_memory], [interleaved_read_data], [placement_and_pages]
     - Random memory latency and backpressure, read data of both IDs interleaved, records across 4 KB pages.
   * - test_ul_jobs[traceback_overlap], [traceback_overlap_list_size_8], [ring_wrap]
     - Back-to-back jobs whose traceback overlaps the next decode, at L = 1 and L = 8, and the ring wrapping.
   * - test_ul_jobs[column_handover_l1], [column_handover_l8]
     - Jobs of different K back to back at L = 1 and 8 (K = 370 then 120, CRC-6 after CRC-11, K rising and falling, ilv = 0 and 1), each at an SNR where the model passes the CRC. Every job's LLR fetch must start before the record write of the job ahead of it, so each job is validated while the one ahead decodes.
   * - test_ul_jobs[ilv_decode]
     - ilv = 1 at E = 8,192, 7,801, small E and E = 3,000 with six copies a position, against the model.
   * - test_ul_jobs[ilv_n512_largest_e], [ilv_n256_largest_e], [ilv_unaligned_first_copy]
     - ilv = 1 at E = 8,192 with N = 512 (K = 64) and N = 256 (K = 32, and K = 25 with CRC-6), and at N = 1,024 with E = 5,000 and 7,801, where the last N LLRs of a repetition start inside a group of sixteen columns (K = 330 and 361). Every record against the model, and every job at N = 1,024 and 512 within 1,600 cycles of its last LLR beat.
   * - test_ul_jobs[ilv_large_jobs_back_to_back], [ilv_read_error_mid_span], [ilv_read_error_last_beat]
     - Two large ilv = 1 jobs back to back (E = 8,192 and 6,000), so that the second job's fetch waits for the first job to release the LLR buffer, and an E = 8,192 job whose LLR read gets SLVERR in mid-span or on the span's last beat (whose eight LLRs fall four into one bank) followed by a good job. Records and status words against the specification and the model, and the latency target for a job that finds the core idle.
   * - test_ul_jobs[ilv_read_errors_near_end]
     - LLR read errors near the end of ilv = 1 spans at E near 8,192, each failing job followed at once by good ilv = 1 jobs: DECERR on the second-to-last beat at N = 512, SLVERR on the first beat of the last burst at N = 1,024 with E = 8,191, and DECERR on the last sixteen beats at N = 1,024 under random memory timing, followed by jobs at N = 256 and 1,024. Each failing job must write word 0 alone with status 0x20 and its status word, and the ring must not halt.
   * - test_ul_jobs[ilv_combining_order]
     - The combining order of ilv = 1 at E = 8,192 and N = 1,024, eight copies a position, with (K = 361, CRC-11, L = 8). At ten positions six copies of 31 against the codeword and two copies of 31 with it sum to 65 or to 124 against it, depending on which come first. With the six last in t the job decodes in the specified order, and with the six first it fails its CRC. The test requires the model to give the opposite status for each job in ascending order, so the order decides both records.
   * - test_ul_jobs[interleaver_reference]
     - LLRs interleaved by the testbench's own coded-bit interleaver, written from the text of 38.212 section 5.4.1.3, at E on and beside triangle numbers up to 8,192 must decode to the sent payload.
   * - test_ul_jobs[list_sizes], [ilv_mixed_list_sizes]
     - L = 2, 4 and 8 at low SNR, and ilv = 1 and ilv = 0 jobs alternating at every list size under AXI backpressure and read-data gaps.
   * - test_ul_jobs[py3gpp_sc_reference]
     - Repetition codes at N = 512 and 1024 (ilv = 0, CRC-11) at Eb/N0 = 6 dB and L = 1 and 8. py3gpp rate-recovers the LLRs (nrRateRecoverPolar, repetition only) and decodes them with its SC decoder (nrPolarDecode). Its payload must be the one sent, and the payload the block writes must equal it.
   * - test_ul_control[register_map], [access_in_first_cycle_after_reset], [enable_cleared]
     - Registers, the first cycle after reset, disabling the engine.
   * - test_ul_control[descriptor_validation], [reserved_bits_ignored], [status_priority_and_exokay]
     - Descriptor checks at A = 359 and 360 around E = 1,088 and at A = 1,012 and 1,013, reserved bits, status priority.
   * - test_ul_control[llr_read_errors], [descriptor_read_error], [result_write_error], [status_write_error], [errors_under_random_memory]
     - SLVERR and DECERR on every phase, halts and restarts.
   * - test_ul_control[restart_needs_byte0], [restart_during_drain], [restart_before_discarded_descriptor_error], [restart_before_discarded_llr_error], [restart_before_discarded_write_error], [doorbell_during_fetch], [reordered_reads]
     - Restart rules, a doorbell during a fetch, reordered read data. In the three restart_before_discarded cases, RESTART is written in the drain while a descriptor read, an LLR read or a record write of a job behind the halt is still out, and it then fails. The error must go with the discarded job, and the engine must fetch again from CONS_IDX once the drain ends.
   * - test_ul_control[reset_mid_traffic]
     - Reset mid-fetch and mid-job with the memory model reset alongside.
   * - test_ul_control[reset_mid_ilv_list_size_8]
     - Reset in the LLR fetch and in the write-back of ilv = 1 jobs at L = 8, with a STATUS read and a doorbell in the first cycle after reset.
   * - test_ul_control[reset_mid_wide_gather]
     - Reset 100 cycles after the last LLR beat of an E = 8,192, ilv = 1 job at N = 1,024, while the wide gather still reads the buffer and before the buffer is released, then a new ring whose first job refills the banks through port A.
   * - test_dl_cover[reset_in_busy_states], test_ul_cover[reset_in_busy_states]
     - A reset in the busy state of every unit, taken from the unit's own state (for example the result writer out of its idle state), each followed by a STATUS read in the first cycle after reset. A new search or ring decodes at the end.
   * - test_dl_cover[table_reuse_with_full_result_queue]
     - 40 candidates of one code at L = 1 and 8, over their own spans and over one shared span, behind a result queue that is left full for 20,000 cycles. The test logs the peak number of jobs on one code table.
   * - test_dl_cover[early_stop_during_schedule_build]
     - Noise candidates near rate 1 at L = 1, 2 and 8 with early_stop = 1, alone on an idle core and eight over one shared span, among them the codes closest to the race, (K, E) = (73, 73) and (87, 87). Jobs that start on their own unfinished schedule and end by early termination must find their build done, and the test logs by how many cycles.
   * - test_dl_drop[drop_with_decisions_queued], [drop_with_full_result_queue]
     - Noise candidates dropped early at (K, E) = (80, 96) at L = 8 and (120, 192) at L = 4, where most drops find a decision in the PM unit's queue, and noise candidates behind sixteen hits that fill the result queue while the reader is stopped, at L = 8, 1 and 4. Each case fails unless a drop under its condition had the next candidate prepared, and unless every such drop took exactly eight cycles to the next first step.
   * - test_core_sched_build_cut (dv/unit/core)
     - Noise jobs at L = 1 on the bit-leaf core, each followed by a clean codeword, so that early termination cuts the job's own schedule build. Every job is checked against the model, and the case fails if no build is cut.
   * - test_ul_cover[codes_at_every_list_size]
     - At L = 1, 2, 4 and 8: (K, E) = (25, 31), which has every leaf class, noisy and at +-31, bit leaves at +-31, N = 1,024 punctured at E = 1,023, the rate-1 root K = N = 32 and a repetition code at +-31.
   * - test_ul_cover[writeback_queue_full], [halt_flushes_rejected_jobs]
     - Rejected descriptors queued faster than slow writes drain, so the queue from fetch to writeback fills. A result write error behind which rejected jobs wait, under four memory timings and once with 1,500-cycle write responses, so that a rejected job enters the record side in the cycle the engine halts.
   * - test_dl_stress[boundary_codes_set_1], [boundary_codes_set_2], [boundary_codes_set_3]
     - For K = 36, 100 and 164, one candidate at each E of the boundary list: E = K, K + 1, K + 2, N - 1, N and N + 1 for every N, the puncture and shorten boundary (16K = 7E) and one either side, and the aggregation levels. The twelve (K, L) pairs are split over three cases, each with every K and every list size, with early_stop on and off, RNTIs 0x0000, 0xFFFF, 0x8000 and 0x0001, and hits, other RNTIs and noise in turn.
   * - test_dl_stress[random_mix_with_stalls]
     - Random searches (the generator below) submitted two at a time, so that both job queue entries are taken, a third submit refused, and the reader stopped for 2,000 to 12,000 cycles on every other pair, under register and stream gaps.
   * - test_dl_stress[registers_during_decoding]
     - Random searches while a second task reads every register (constant ones are checked), reads unmapped offsets, writes IRQ_ENABLE, PKT_TIMEOUT and read-only registers, and writes random CFG and staging values between submits, which must not reach a search already submitted.
   * - test_dl_stress[resets_in_traffic]
     - Resets at random points of random traffic, each followed by a STATUS read and an orphan packet's first beat in the first cycle after reset (DROP_COUNT 1 and ERR.ORPHAN after it), then searches that drain.
   * - test_dl_stress[packets_while_search_decodes]
     - While a long L = 8 search holds the LLR buffer: the packet of a header-invalid search (200 and 1,100 beats) must pass at once and its summary follow the running one, a second packet with the running search's tag is dropped as an orphan, and a search without a packet (PKT_TIMEOUT = 0) is closed after the running search's summary.
   * - test_dl_stress[reset_with_packet_held]
     - Reset while the next search's first beat waits for the LLR buffer, then searches of another K and list size.
   * - test_dl_stress[largest_spans_and_full_counts]
     - Spans ending at LLR 8,192 (E = 8,192 at offset 0, E = 8,191 at offset 1) in a packet of exactly 1,024 beats at L = 1 and 4, and 64-candidate searches that are all invalid, all past the packet's end, or all on one span (64 hits of one DCI with LLR reuse).
   * - test_dl_stress[pop_and_submit_with_reads]
     - RES_POP presented with a RES_WORD read and SD_SUBMIT with a STATUS read in the same cycle. A read taken in the cycle of the write must return the value before it. The test pops every record itself and scores it.
   * - test_dl_stress[duplicates_in_dispatch_order]
     - One DCI on candidates whose dispatch order differs from their index order, so DUP must name the earliest hit in dispatch order, a second search with the same K, RNTI and DCI queued behind the first, whose first hit must not be a duplicate, and twelve hits of one DCI with another among them (DUP_UNCHECKED from the ninth), at L = 1 and 8.
   * - test_dl_stress[short_codes_alternating]
     - Searches of 64 back-to-back candidates at K = 36 and N = 64 whose E (36 to 72, so shortening and repetition) repeats or changes in runs of one to three, at every list size with early termination, and the reader stopped on every other search, so that code tables are reused, rebuilt and held behind a full result queue.
   * - test_ul_stress[boundary_codes_set_1], [boundary_codes_set_2]
     - For K = 18 and 25 (CRC-6, A = 12 and 19) and K = 31, 100, 371 and 1,023 (CRC-11, A = 20, 89, 360 and 1,012), one job at each E of the boundary list up to 1,100: E = K, K + 1, N - 1, N and N + 1 for every N from 32 to 1,024, the puncture and shorten boundary and one either side, and E = 1,087 and 1,088 for A of 360 or more (1,088 is segmented). The list size steps through 1, 2, 4 and 8 and ilv changes every four jobs. The second case adds E = 8,192 with ilv = 0 and 1.
   * - test_ul_stress[random_ring_with_stalls]
     - Random jobs (the generator below) in groups on a ring of five, the doorbell per job or per group, and new memory timing for every group: read and write latency up to 120 cycles, stalls on AR, AW and W, gaps on R and B, reordering and interleaving between IDs.
   * - test_ul_stress[registers_during_decoding]
     - Random jobs while a second task reads every register, writes RING_BASE and RING_SIZE while enabled and PROD_IDX of S or more (each SLVERR and ERR.REG_BUSY), rings the doorbell again at its current value, writes RESTART while running, and writes IRQ_ENABLE, IRQ_STATUS and read-only registers.
   * - test_ul_stress[enable_toggled_in_traffic]
     - ENABLE cleared and set again at random points of random traffic.
   * - test_ul_stress[resets_in_traffic]
     - Resets at random points of random traffic under random memory timing, each followed by a STATUS read and a RING_BASE write in the first cycle after reset and a new ring of random size.
   * - test_ul_stress[short_jobs_alternating_codes]
     - 48 short jobs (N = 32 and 64, CRC-6 and CRC-11) whose code repeats or changes in runs, at random list sizes and ilv, with fast reads and write responses 20 to 90 cycles late, so that decoded jobs wait for write-back while tables are reused and rebuilt.
   * - test_ul_stress[reset_after_last_llr_beat]
     - Resets of an ilv = 1 job at N = 1,024 or 512 and E of 8,000 to 8,192 while its last LLR beat is on the bus (so the beat is never taken), half a cycle after the edge that took that beat, and 30, 150 and 400 cycles after it, always before its result write. After each reset a STATUS read and the ring set-up are presented in the first cycle after rst_n rises, and one ilv = 1 job of the other N must decode against the model.
   * - test_ul_stress[wide_and_narrow_gathers_alternating]
     - Fifteen back-to-back jobs whose N runs through 1,024, 256, 512 and 32 with ilv 0 and 1 and E from 31 to 8,192 (punctured, shortened and repeated), so that every wide gather is followed at once by a narrow one and the reverse. The first group runs on a fast memory, and the second with read latency up to 60 cycles, gaps on R and B, stalls on AR, AW and W, and reordered and interleaved read data.
   * - test_ul_stress[wide_gathers_on_a_wrapping_ring]
     - Seven jobs, most of them ilv = 1 at N = 512 and 1,024 with E up to 8,192, on a ring of three that crosses a 4 KB page and wraps twice. LLR spans start one, 15 and 257 beats before a page, and two large jobs whose LLR address is not 8-byte aligned must get status 0x10 without an LLR read.
   * - test_ul_stress[halt_and_enable_around_wide_gathers]
     - ENABLE cleared half a cycle after the last LLR beat of an ilv = 1 job at N = 1,024 and E = 8,192. The jobs whose descriptor read had started must complete, and no other may be fetched until ENABLE is set again. Then a result write error halts the engine on such a job while an N = 512 ilv = 1 job is fetched behind it, RESTART is written during the drain, and both jobs are decoded and written back again.
   * - test_dl_cores[same_span_on_both_cores]
     - Two candidates on one span behind 0 to 7 candidates of their own spans, which carry another RNTI's DCI. Some pair must land on both cores, and then neither token may reuse LLRs, both cores decode the same DCI and the second hit must carry DUP.
   * - test_dl_cores[same_span_twice_on_one_core]
     - Runs of one span at L = 4, and the candidates c0 (E = 216 at offset 0), c1 (108 at 108) and c2 (216 at 0), where c2 reuses c0's LLRs only when the two share a core and c1 went to the other. At least one token must reuse its core's LLRs.
   * - test_dl_cores[short_behind_long]
     - One N = 512 candidate at L = 8 followed by ten short ones. A candidate on core 1 must end its decode before an older one on core 0, while the records still come in dispatch order.
   * - test_dl_cores[route_fifo_full]
     - Forty K = 36 candidates on one span with the reader stopped, so the result queue fills and both cores stall at their result ports. The route FIFO must hold its twelve tokens for at least 2,000 cycles with the next token waiting. Its fill is counted as tokens offered to a core less results merged.
   * - test_dl_cores[result_queue_full_both_holding]
     - Hits of mixed lengths at L = 8 with the reader stopped. For at least 1,000 cycles the result queue must be full while both cores hold an ended decode behind it, and then everything drains in dispatch order.
   * - test_dl_cores[early_drop_while_other_reads]
     - Noise candidates at L = 8 with early termination, between spans of 1,728 LLRs. At least one early drop (``seq_dp_abort``) on one core must come while the other core reads a span through the buffer's read port.
   * - test_dl_cores[both_cores_free_together]
     - Both cores raise their job ready in the same cycle while the next token waits. The token must go to core 0, because neither core had its span last, and no record may change. The case relies on the code construction latencies (26 cycles at N = 512 and 23 at N = 128) and on the router's three-cycle gap between the first two tokens, and it fails with the cycles it saw when either changes.
   * - test_dl_cores[packet_trails_decode]
     - 48 short candidates in a packet sent with gaps, and the next search's packet over the same LLRs with other values presented right behind it. A candidate must be decoded and a candidate must still wait for dispatch at the first packet's last beat, and the second packet's first beat may be taken only after the first search's last read. The probe must also find a cycle in which every span offered so far had been read while a later candidate still waited.
   * - test_dl_cores[different_k_back_to_back]
     - Searches of K = 140, 40, 164 and 36 at L = 4, each submitted while the one before it decodes. Every search but the last must use both cores, so each core rebuilds its column table at every K change.
   * - test_dl_cores[one_candidate_search]
     - One-candidate searches behind a search whose last span is theirs, back to back with different K (one at offset 8,156), and one at L = 8 on noise with early termination. The first token of a search never reuses LLRs.
   * - test_dl_cores[missing_packet_and_invalid_header]
     - Beside long L = 8 searches on both cores: a search without its packet, closed within 64 cycles of the next packet binding, a search with an invalid header whose packet is consumed at once, and a search without its packet closed by the timeout after the search ahead.
   * - test_dl_cores[reset_with_both_cores_busy]
     - Reset in the cycle after both cores were seen decoding, with a STATUS read or a CFG write in the first cycle after reset, then searches at L = 2 with early termination that must decode as if nothing came before. No search from before the reset may report.
   * - test_dl_cores[random_seed_701], [random_seed_702]
     - Ten random two-core searches each (below), under AXI4-Lite gaps that also hold back rready, stream gaps, and the reader stopped for 1,000 to 6,000 cycles after about a quarter of the searches. Both cores must take tokens.
   * - test_dl_one_core
     - The build with ``CORES = 1``. CAPS must show one core and the build must contain exactly one core instance, and 25 cases of the two-core modules run unchanged on it: test_dl_search[smoke] and [perf_search_mix_target], both cases of test_dl_drop, test_dl_control[reset_mid_search_list_size_8], test_dl_cover[reset_in_busy_states] and 19 test_dl_probe cases (the first register transfer after reset, low address bits and protection, interrupt masks, a first candidate that never reuses, the pausing timeout, a missing packet behind a decoding search and most search-cycle cases). Three search-cycle cases in which no decoder takes part, [no_decode_kinds_search_cycles], [timeout_rewritten_and_paused_search_cycles] and [timeout_written_at_limit_search_cycles], run at two cores only, to keep the CI time down.
   * - test_dl_perf
     - Marked ``perf``. The 36-candidate search mix at L = 8 on a one-core and on a two-core build, with early_stop = 1 and then 0 on the same stimulus (see Targets). It prints each core's tokens and busy cycles beside the figures.

The random downlink search draws K with 36 and 164 often, 1 to 12 candidates with E from the boundary list above, random E up to 3,000 and now and then an invalid E, spans back to back, overlapping or repeating the previous one (shared LLRs), a random list size, early_stop, pm_gap_min (0, 1 to 24, or 200 and 1,023) and RNTI (the edge values often), and per candidate a DCI to the RNTI (clean, or noisy from -1 to 4 dB), a DCI to another RNTI, noise, or nothing, with the same DCI repeated on some candidates. One search in 20 has a short packet, so some spans end past it. The random uplink job draws CRC-6 or CRC-11 with the edges of A often (12, 19, 20, 21, 359, 360, 1,011, 1,012), E from the boundary list, random E up to 2,200 and now and then up to 8,192, ilv, a list size, AWGN LLRs from -2 to 6 dB, noise-free, random or zero bytes, or bytes past +-31, and about one job in 14 invalid (E below K or past 8,192, a CRC length other than 6 or 11, A outside the CRC-6 range, or an LLR address that is not 8-byte aligned) or segmented. The random two-core search of test_dl_cores draws K from 36 to 164, a list size, early_stop and pm_gap_min, and up to 24 candidates of 108 to 1,728 LLRs, some of them overlapping earlier spans and about a quarter repeating the span before (reuse on one core or recovery on both). Each candidate carries a clean or noisy DCI to the RNTI, another RNTI's DCI or noise.

The top-level tests run with special leaves and list decoding at every list size, and none of them is an expected failure.

Bit-flip retry
--------------

The retry is checked at the top level against the model, which decodes a job in attempts by the rules of Lumut-SCL microarchitecture, Retry candidates and attempts, and returns the record of the last attempt with a trace of every attempt. Every existing case runs at the reset value ``flips`` = 0 and must keep passing unchanged, which checks that a job without retries is decoded and timed as before. Two modules hold the retry's directed and random cases, dv/tests/test_dl_retry.py and test_ul_retry.py, and none of their cases is an expected failure. The draws of ``flips`` in the stress and soak modules are still planned.

Directed cases
~~~~~~~~~~~~~~

Each case runs under the scoreboard and the trace monitor, so every record is bit-exact against the model, attempt field included, and its cycle count must be the sum of the decode cycles of the job's attempts as the monitor sees them. The stimulus is chosen with the model's finder (dv/model/lmt_model/retry_cases.py), which draws noisy codewords from a fixed seed and returns the first that passes at the first retry, at a later one, or never, and each case asserts from the records or the trace that it reached what it was written for.

.. list-table::
   :header-rows: 1
   :widths: 32 68

   * - Case
     - Covers
   * - A job that fails in attempt 0 and passes in a later attempt, at L = 1
       (SC-flip) and at L = 8, in both tops
     - The candidate list, the retry step, the fresh start of every unit at
       each attempt, the reported attempt and the cycles summed over the
       attempts.
   * - Retry steps at L = 2 and 4
     - The complemented keys and the reversal by list size where the lists are
       narrower than the network (the row on the retry selection with missing
       parents in the design review).
   * - Retry steps in both fork steps of SPC and R1 leaves, and at a step
       whose PMs tie at the split
     - The retry step in the second fork step of a leaf, which starts from the
       survivor set, and the reversed order of the child index on equal PMs.
   * - A job whose discarded children are saturated at 1023 next to a
       survivor below it
     - Steps with a saturated best discarded PM record nothing (the row on
       saturation in the design review).
   * - Jobs that fail every attempt with ``flips`` = 8, and jobs with fewer
       candidates than ``flips`` (an R1 root at N = 32 and L = 8 has none)
     - The end of the retries by ``flips`` and by the list, the reported
       outcome and attempt of the last attempt, and an uplink status 0x01
       with its payload.
   * - A job that passes in attempt 0, run with ``flips`` = 0 and 8
     - The same record, cycle count included.
   * - A downlink CRC match with its PM gap below ``pm_gap_min`` and
       ``flips`` > 0
     - No retry and no hit record.
   * - Noise candidates with ``early_stop`` = 1 and ``flips`` > 0
     - Early termination as a failed attempt, the retry after it, the early
       drop only after the last attempt, and the summary's count of
       early-terminated candidates.
   * - ``CFG.flips`` of 9 to 15 at a submit, and a descriptor with ``flips``
       of 9 to 15
     - The invalid header summary with its packet consumed, and status 0x10
       with no LLR read.
   * - A ``CFG`` write and a new search submitted while a core retries, and
       both cores retrying at once
     - The stored ``flips`` of each search and the records in dispatch order.
   * - Back-to-back uplink jobs with different ``flips``, each retried while
       the next job is prepared and the one before is traced back
     - The halves held until the verdict and the traceback of the last attempt
       only.
   * - A reset in mid-retry on each top
     - Nothing from before the reset reports, and the next jobs decode as if
       nothing came before.

The cases of test_dl_retry are [fail_once_then_pass_list_size_8], [sc_flip_list_size_1], [list_sizes_2_and_4], [fewer_candidates_than_flips], [retry_steps_in_spc_and_r1_leaves], [early_terminated_attempts_retried], [tied_metrics_at_retry_steps], [saturated_discarded_children], [retry_beside_held_result_and_prepared_job], [cfg_and_next_search_during_retry], [both_cores_retrying], [reset_mid_retry] and [flips_above_8]. Those of test_ul_retry are [back_to_back_with_retries], [back_to_back_without_retries], [flips_above_8], [reset_mid_retry], [fewer_candidates_than_flips] and [n1024_list_size_8]. An lmt_dl job cannot have an R1 root, since K is at least 36 and so N at least 64, so test_dl_retry[fewer_candidates_than_flips] reaches a job without candidates through early termination before its only candidate step, and lmt_ul reaches the R1 root (K = E = 32).

Random runs
~~~~~~~~~~~

test_dl_retry[random_seed_821] and [random_seed_822] and test_ul_retry[random_ring_seed_921] and [random_ring_seed_922] run random searches and rings with retries at SNRs just below the decoding threshold. The random generators of the stress and soak modules are to draw ``flips`` for every search and uplink job as well, 0 often, 1 to 8 otherwise and now and then 9 to 15 as an invalid value. The random searches keep their mix of hits, other RNTIs and noise, so most candidates with ``flips`` > 0 are retried, and the random uplink jobs at low SNR retry as well.

Trace monitor
~~~~~~~~~~~~~

The core trace monitor follows each attempt as a decode of its own. It takes every ``seq_dp_start`` of a job after the first as the start of its next attempt, checks ``seq_dp_attempt`` against the model, and compares the leaf LLRs, selections, leaf PMs and CRC state of each attempt with the model's trace of that attempt, with the same rules as for a job without retries. The selection of a retry step must show the L worst valid children. The monitor also checks the candidate list of every job with ``flips`` > 0 against the model's, from the candidates offered to the list, its entry count and the retry steps that follow (not from the list's registers), so that a wrong gap shows even when no retry follows (the row on the read past the kept list in the design review). An attempt that ends by early termination is compared up to its stopping leaf, like an early drop.

Checkers and unit tests
~~~~~~~~~~~~~~~~~~~~~~~

The bound checkers assert the retry in every simulation that includes the unit. lmt_tree_seq_chk asserts that attempts count up from 0 without a gap and never past the job's ``flips``, that a retry follows only a verdict that asks for it, that a job with ``flips`` > 0 holds its channel and schedule halves from its first start to a verdict without a retry and gives them back only then, and that a retry's first decode step comes at most eight cycles after its verdict. lmt_crc_unit_chk asserts one verdict per attempt after its end, in the end cycle itself for an early termination, a retry only for a failed attempt with retries and candidates left, and one final choice for each attempt that ends its job and none for one that is retried. lmt_flip_list_chk asserts the list's count and its ascending (gap, step) order, and lmt_pm_unit_chk that a later attempt starts only while the job has ``flips`` and candidates left, that the list holds still through it, and that every later attempt has exactly one retry step, with a full list, before its last leaf commits. lmt_survivor_sel_chk checks the exact merge, the set and the candidate gap in ordinary and retry steps, and lmt_core_chk that no job leaves a second final choice or record. On the downlink, lmt_search_ctrl_chk asserts that a token carries the ``flips`` of its search and that a hit record reports the attempt of its result. The downlink scoreboard (dv/tb/dl_env.py) checks every summary against the interface specification's bound with the search's stored ``flips``, 4,096 x (n x (flips + 1) + 2).

The unit testbenches carry the retry as well. dv/unit/survivor_sel and dv/unit/list_sel drive retry steps with complemented children into the sorters and survivor selection, at every list size and with at least L valid children, and check the survivors, their order and ranks and the candidate gap of ordinary steps against a key-order reference. dv/unit/crc_result gives jobs ``flips`` and a candidate count and checks the cycle and the retry flag of every verdict, two cycles after the end of an attempt with a final check and in the end cycle of an early termination, and the attempt in the result header. The front-end testbenches check ``flips`` in the job tokens, the invalid values and the attempt field of the records.

Performance and BLER
~~~~~~~~~~~~~~~~~~~~

The 32,000-cycle target of the search mix and the 1,600-cycle target of the uplink jobs are measured at ``flips`` = 0, where the retry must add no cycle to any figure of ``make perf``. ``make perf`` adds three measurements. The job (K = 512, E = 1,060) at L = 8 with ``flips`` = 8, passing in attempt 0 on an idle core, must still meet 1,600 cycles. The same job failing every attempt with ``flips`` = 8 is reported with its cycle count and the cost of each retry (the row on the retry cost in the design review), both in test_ul_perf[perf_retry], and the search mix at two cores with ``flips`` = 2 is reported for early_stop = 1 and 0 (test_dl_perf), both without a target. ``make bler`` adds the model's gain at BLER 1e-2 with ``flips`` = 8 against ``flips`` = 0 at L = 1 and L = 8 for the three (K, E) pairs, on the same noise and without a target (test_bler.py, test_retry_gain), and the false hits of the 36-candidate search mix on noise alone at L = 8 with ``early_stop`` = 1, with ``flips`` = 0 and 8, reported with a one-sided 95 % bound and the decodes a candidate (test_search_mix_false_alarms).

Formal
~~~~~~

Two proofs of ``make formal`` cover the retry (see Formal proofs). survivor_sel_l4_retry proves survivor selection at L = 4 in retry steps, with invalid children among the inputs, and flip_list proves the candidate list against its rule.

Cover points
~~~~~~~~~~~~

The retry adds 26 cover points, 13 in lmt_core_cov and 13 in lmt_pm_unit_cov, one of them excluded (see Cover points below).

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Points
     - Covered when
   * - u_core_cov.c_retry_l1 to c_retry_l8, u_pm_unit_cov.c_retry_l1 to c_retry_l8
     - A retry starts at each list size, and the PM unit runs a retry step at each list size.
   * - u_pm_unit_cov.c_retry_spc, c_retry_r1
     - A retry step falls in an SPC leaf and in an R1 leaf.
   * - u_pm_unit_cov.c_cand_saturated
     - A fork step of attempt 0 has a saturated best discarded PM, so it records nothing.
   * - u_pm_unit_cov.c_flip_insert_head, c_flip_insert_middle, c_flip_insert_tail, c_flip_drop
     - A candidate goes into a full list at its head, in its middle and at its tail, and one is dropped past its end.
   * - u_pm_unit_cov.c_flip_none_at_end
     - Attempt 0 ends with an empty list.
   * - u_core_cov.c_retry_pass_attempt_1, c_retry_pass_attempt_late
     - A job passes in attempt 1, and in attempt 2 or later.
   * - u_core_cov.c_retry_all_failed, c_retry_all_failed_flips_left, c_retry_no_candidates
     - A job fails after retries, fails with retries left because its list ran out, and fails with ``flips`` > 0 and no candidate.
   * - u_core_cov.c_retry_after_early_term
     - An early-terminated attempt is retried.
   * - u_core_cov.c_retry_during_prep, c_retry_during_traceback
     - A retry decodes while the next job is prepared, and while the job before is traced back.
   * - u_core_cov.c_retry_first_step
     - A retry takes its first decode step, which the sequencer's checker bounds.
   * - u_pm_unit_cov.c_retry_partial (excluded)
     - A retry step with fewer than L valid parents. Failed paths stay in the list, so the valid parents are the first 1, 2, 4 or 8 positions, and a retry step, a candidate of attempt 0, always has L of them. The survivor selection unit tests and the survivor_sel_l4_retry proof cover fewer parents.

Targets
-------

.. list-table::
   :header-rows: 1
   :widths: 55 20 25

   * - Target
     - Limit
     - Measured by
   * - lmt_dl, 36-candidate search mix at L = 8 with special leaves, early_stop = 0 and 1, first beat to summary (test_dl_search[perf_search_mix_target] at two cores and test_dl_one_core[perf_search_mix_target] at one, which also report the decoders' idle cycles and the schedule waits, and test_dl_perf at both)
     - 32,000 cycles
     - make perf
   * - lmt_dl, the two-core figure of the same mix against the one-core figure of the same run, early_stop = 1 and 0 (test_dl_perf)
     - at most 60 %
     - make perf
   * - lmt_ul, N = 1024, L = 8, idle core, last LLR beat to result write response, for (K, E) = (120, 1,600, ilv = 1), (370, 1,600) and (512, 1,060) (test_ul_perf[perf_target], which also reports the three jobs back to back)
     - 1,600 cycles each
     - make perf
   * - lmt_ul, the same at the largest E with the interleaver: E = 8,192, CRC-11, ilv = 1, L = 8, LLRs of magnitude 10 with Gaussian noise of standard deviation 3, one job at a time in a ring of 4 on a memory that answers 2 cycles after each request, at K = 370 (test_ul_perf[perf_ilv_largest_e_k370]) and at K = 361, the slowest decode of K = 65 to 370 at that E (test_ul_perf[perf_ilv_largest_e_slowest_k]). A record that differs from the model or a missing figure fails as well
     - 1,600 cycles each
     - make perf
   * - lmt_ul, the same for the slowest job that ``make perf-sweep`` found (below), K = 620 at E = 1,023, a shortened code with the slowest decode of every N = 1,024 code (test_ul_perf[perf_ilv_slowest_shortened]), and for its slowest job at E = 1,088 or more, K = 361 at E = 8,133, where the row gather ends latest (test_ul_perf[perf_ilv_longest_gather]), both CRC-11 and ilv = 1
     - 1,600 cycles each
     - make perf
   * - Fixed-point model against floating-point CA-SCL at L = 8, BLER 1e-2
     - 0.3 dB loss
     - make bler (outside CI)

``make perf`` also reports the search mix at L = 1 (test_dl_search[perf_search_mix]), the downlink decode cycles of six codes (test_dl_search[perf_cycles]), the three uplink jobs at L = 1, at L = 8 and at L = 8 with ilv = 1 (test_ul_perf[perf_target_l1], [perf_target_l8] and [perf_target_ilv]), the uplink decode cycles per N at L = 1 (test_ul_perf[perf_decode_by_length]) and the core's decode cycles per codeword (test_core_perf). dv/tests/ul_decode_by_k.py, run by hand, measures the uplink decode cycles for any list of K at E = 8,192, ilv = 1 and L = 8, one job at a time with every record checked against the model. Every tenth K from 65 and then every K from 346 to 370 found the slowest decode at K = 361.

``make perf-sweep`` runs test_ul_latency_sweep outside CI. Its cases are marked ``perf_sweep``, which ``make test`` and ``make test-top`` leave out. It runs 2,067 lmt_ul jobs at L = 8, each alone on an idle engine with the ring and memory of the target cases, and fails when a record differs from the model or a job at N = 1,024 takes more than 1,600 cycles. The decode of a repetition code depends on K alone, so every K from 65 to 1,023 runs once at E = 1,087 without the interleaver. Below N it runs a grid of K at 23 values of E from 513 to 1,023, the 24 slowest shortened codes with both ilv values, and every K from 600 to 640 at E = 1,023 with ilv = 1. We picked them by hand, outside the repository: every code below N was ranked by a least-squares fit of the decode cycles to its leaf schedule, which came within 1.5 cycles on 1,832 measured codes, and the first 100 of the ranking were measured. With ilv = 1 it runs K = 361 at every triangle size T(T + 1)/2 from 1,128 on, at the E after it, at the next multiple of 16 and the E before that, and at every E from 8,129 to 8,192. K = 620 runs at every E from 991 to 1,023 and K = 621 at every E from 1,024 to 1,087, and K from 65 to 370 runs at E = 8,192 and 8,133. The CRC-6 payloads run at their largest N, 256, which the target does not bind. The trace monitor is off for speed, while the scoreboard checks every record. Besides the latency, each job reports the cycles from its last beat to the core's release of the LLR buffer (``core_fe_llr_done``, the end of rate recovery), to its first decode step and to its decode end, taken from nets of lmt_core.

On this revision every record matched the model and every one of the 2,043 jobs at N = 1,024 met the target, in 19 minutes on two workers. The slowest was K = 620 at E = 1,023 with ilv = 1, at 1,572 cycles (decode 1,459, buffer released 41 cycles after the last beat), and 1,535 without the interleaver. At E = 1,088 and above the slowest was K = 361 at E = 8,133, and at every E from 8,129 to 8,192 that is 5 or 7 modulo 8, with 1,542 cycles, two more than at E = 8,192, because the gather ends 266 cycles after the last beat. The slowest repetition code, K = 621, takes 1,484 cycles without the interleaver and 1,523 with it. Four of these jobs, run again by hand with random, all-zero and low-SNR LLRs, took the same cycles, passing their CRC or not.

The early-termination timing that the specification states (the next candidate's first decode step at most eight cycles after the drop, when its preparation is done) is asserted in lmt_tree_seq_chk, so every simulation of the core checks it. The checker takes the three conditions at the drop from the sequencer's inputs for the next job: rate recovery's token (``rr_seq_prep_valid``), the other schedule half claimed with its first leaf written, and the free message half that the next job takes. The result writer frees that half at the end of its traceback, a little before the record's last beat leaves the core, so the checker bounds a few more drops than the specification does. Two cover points of the core (``c_early_drop_next_ready`` and ``c_early_drop_at_bound``) must be hit by ``make coverage``. The bound is tight: the shortest path from a drop to the next first step is eight cycles (drain, end, start grant, start, two cycles of schedule read, leaf load, issue), and every prepared drop takes exactly eight (in the coverage data of ``bash .ci/run``, 583 drops, 480 of them prepared, all 480 at eight cycles). With ``+define+LMT_DROP_LOG`` the checker prints one line per drop with its latency and conditions.

Two conditions at the drop are measured by their own cases in test_dl_drop, each of which requires a prepared drop under its condition and a first step at exactly eight cycles after every one of them:

- A decision is still in the PM unit's queue to the CRC unit (test_dl_drop[drop_with_decisions_queued]). Noise candidates of (K, E) = (80, 96) at L = 8 and (120, 192) at L = 4 are mostly dropped with the next leaf's decision already queued behind the one that failed. In its log on this revision, 41 of 60 drops had a decision queued, 39 of them with the next candidate prepared, all 39 at eight cycles.
- The result queue of csr_dl is full (test_dl_drop[drop_with_full_result_queue]). With the reader stopped, sixteen hits fill the queue and the noise candidates behind them are dropped. They need no record, so the core's result port stays open. In its log on this revision, all 60 drops found the queue full, 57 of them with the next candidate prepared, all 57 at eight cycles.

The abort empties the decision queue one entry a cycle, and the sequencer ends the job only once it is empty, so a decision left in the queue after the drop cycle would add a cycle to the bound. In every drop with a queued decision that the tests reach, the CRC unit takes that decision in the drop cycle itself and nothing is left to discard. No test leaves a decision for the discard, so that case is not measured. A hit record waiting on a full result queue stalls the core's result port, and then the queue holds the message rows of earlier candidates, so the next candidate is not prepared at the drop and the bound does not apply.

Soak
----

The soak cases are marked ``soak``, which ``make test`` and ``make test-top`` leave out, and run with ``make soak`` (``JOBS=2`` for two workers). test_dl_soak[soak_seed_1001], [soak_seed_1002] and [soak_seed_1003] run the random downlink searches of test_dl_stress with 4, 16 or 64 candidates, one in 50 with a packet past 1,024 beats, one in 33 without its packet (PKT_TIMEOUT = 31, so it is closed by the next packet or by the timeout of 8,192 counted cycles), one in ten with the tag of the search before it, and now and then the reader stopped for up to 20,000 cycles or a reset with the first-cycle accesses. Every 25 searches the test waits for the summaries and runs the scoreboard and the trace comparison. test_ul_soak[soak_seed_2001], [soak_seed_2002] and [soak_seed_2003] run random uplink jobs in groups of 1 to 11 on a ring of 8, with new memory timing for about a third of the groups, and now and then a reset (with a new ring of 2 to 16) or ENABLE cleared for a while. ``SOAK_SEARCHES`` (default 300) and ``SOAK_JOBS`` (default 600) set the length of each case, for example ``make soak JOBS=2 SOAK_SEARCHES=100 SOAK_JOBS=400``. test_dl_soak[drop_count_saturates] sends 65,540 one-beat orphan packets, after which DROP_COUNT must read 65,535 and a search must still decode. It takes about 130,000 cycles and five minutes, which is why it is a soak case.

The soak cases were run on two workers of a shared machine, each to its end, and all passed. ``make soak JOBS=2 SOAK_SEARCHES=300 SOAK_JOBS=1100`` ran soak_seed_1002, soak_seed_2001, soak_seed_2002 and drop_count_saturates. soak_seed_1001 was stopped by hand after its check at 50 searches, to free a worker, and then run alone with ``SOAK_SEARCHES=100``, and soak_seed_1003 and soak_seed_2003 were run with ``SOAK_SEARCHES=200 SOAK_JOBS=1000``.

.. list-table::
   :header-rows: 1
   :widths: 22 48 15 15

   * - Case
     - Stimulus and trace monitor
     - Cycles
     - Seconds
   * - soak_seed_1001
     - 100 searches, 1,292 candidates, 1,232 decodes followed (337 early-terminated)
     - 414,822
     - 679
   * - soak_seed_1002
     - 300 searches, 4,213 candidates, 3,492 decodes followed (1,134 early-terminated, 11 cut by a reset)
     - 1,060,900
     - 2,617
   * - soak_seed_1003
     - 200 searches, 2,863 candidates, 2,462 decodes followed (860 early-terminated, 3 cut by a reset)
     - 866,279
     - 1,303
   * - soak_seed_2001
     - 1,107 jobs (608 CRC pass, 413 CRC fail, 48 invalid, 38 segmented), 1,007 decodes followed (4 cut by a reset)
     - 582,070
     - 1,075
   * - soak_seed_2002
     - 1,109 jobs (558 CRC pass, 466 CRC fail, 45 invalid, 40 segmented), 1,016 decodes followed
     - 590,610
     - 1,594
   * - soak_seed_2003
     - 1,007 jobs (534 CRC pass, 402 CRC fail, 39 invalid, 32 segmented), 922 decodes followed (3 cut by a reset)
     - 549,198
     - 1,013
   * - drop_count_saturates
     - 65,540 orphan packets and one search
     - 131,754
     - 292

Each downlink soak case reached all 44 (N, mode, L) combinations of lmt_dl, and the uplink cases 154 to 162 (N, mode, L, ilv, CRC) combinations.

Formal proofs
-------------

``make formal`` runs nine SymbiYosys proofs and two cover runs on the harnesses in formal/. A harness instantiates the unit unchanged at a small size and plays its neighbours with free inputs, restricted only by the assumptions in the table. Each proof has its own timeout (300 s for survivor_sel_l4, survivor_sel_l4_retry, flip_list and the two cover runs, 600 s for llr_ptr, core_dispatch, core_dispatch_pdr and llr_port, 900 s for child_sort and 1,800 s for path_mgr), and any result other than a pass (a failure, an error, a timeout or an undecided induction) fails the target. The timeouts are set for a shared machine, and the inductions run their base case and step side by side on two cores. ``make -j2 formal`` runs two proofs at a time, the longest (path_mgr) first, and took 479 s on two cores at a load average of about 25 on eight cores. The path_mgr proof at L = 8 takes 2.5 to 13 minutes on two cores, depending on the load, for about 150 s of processor time. At a load average of about 40, llr_ptr reached its 600 s timeout in a serial ``make formal`` and passed after 570 s in ``make -j2 formal``, so a machine that busy can fail the formal stage on time alone. Yosys reads the design through read_slang, because its own SystemVerilog reader stops at the packed structs and functions of lmt_pkg. The metric width is the design's own (PM_W = 10 bits) throughout.

.. list-table::
   :header-rows: 1
   :widths: 16 24 20 40

   * - Proof
     - What is proved
     - Method
     - Assumptions
   * - child_sort
     - lmt_child_sort puts any eight children in key order, and its output is a permutation of its input, invalid children and their don't-care fields included. The permutation is stated as equal numbers of copies of a free probe child among the inputs and the outputs, which covers every child value.
     - BMC of 3 steps from reset. The unit is one register stage with no feedback, so this covers every input.
     - None.
   * - survivor_sel_l4
     - At L = 4, out_child is exactly the first L of all 16 children in the total key order (valid, pm, kind, parent), each PM less the first one's, with valid = 0 elsewhere. A cycle earlier, set_child holds the same children before renormalization in any order, as a multiset. For inputs whose valid children are all distinct, set_rank is a permutation and gives each survivor its place in that order.
     - BMC of 4 steps from reset, which covers every input of the two feed-forward stages.
     - Both lists in key order, which child_sort proves, and valid children only at the four list positions, as the PM unit builds them. Ties in PM, identical children and invalid children with any fields are allowed.
   * - survivor_sel_l4_retry
     - At L = 4 in a retry step, with complemented children at the inputs, out_child is exactly the L worst valid children in ascending key order, renormalized to the first, and set_child a cycle earlier holds the same children with their ranks.
     - BMC of 4 steps from reset, as survivor_sel_l4.
     - Both lists in key order as complemented, invalid children at any position of either list, and at least L valid children, which a candidate step of attempt 0 always has.
   * - flip_list
     - lmt_flip_list holds the smallest (gap, step) keys of the candidates of attempt 0 since the last clear, at most eight, valid from entry 0 in strictly ascending order, with the count of arrivals up to eight. A candidate stays unless eight smaller keys are held, no key that did not arrive gets in, and the read port returns the step of the entry it names. The harness watches one candidate and one key that the solver picks.
     - k-induction of depth 8, unbounded.
     - Steps that rise between clears, as the fork step count does. Reset only in the first cycle.
   * - path_mgr
     - The list map and the composed sources (below), at L = 1, 2, 4 and 8, through any sequence of fork steps, commits and job starts.
     - k-induction of depth 3, unbounded.
     - Survivor sets of the shape survivor selection delivers: min(L, 2a) children of the a valid positions with distinct (parent, kind), ranked with distinct ranks below that count.
   * - llr_ptr
     - The copy-on-write rule (below) in lmt_llr_mem at N = 32, at every list size, through any number of decodes.
     - Property-directed reachability (abc pdr), unbounded.
     - A depth-first walk of F and G steps over aligned leaves of 1 to 16 bits, every block covering all valid list positions, with any stalls. A forking leaf is followed by one commit whose paths come from any slots that held a path before the leaf, and the list grows by at most two fork steps a leaf.
   * - core_dispatch
     - lmt_core_dispatch at two cores and lmt_dl's route FIFO of 12 returns every result in dispatch order, each exactly once and whole, whatever core takes each token. A token offered to a core keeps valid and its fields until that core accepts, and only share_llr changes on the way. share_llr is set only when the core's own last token of the same search had the same span. Outstanding tokens and the FIFO count never exceed the depth, and nothing is taken or offered in reset.
     - One-step induction with smtbmc and Bitwuzla, unbounded, in about 10 s. The harness states what the route FIFO, the output slots and the cores hold, entry by entry in dispatch order, so that the induction closes in one step. The order is checked on one token that the solver picks anywhere in the stream. formal/core_dispatch_pdr.sby proves the same harness at a route FIFO of 4 and two tokens a core by property-directed reachability after scorr and dc2 (abc), which does not depend on those invariants (about 60 s). formal/core_dispatch_cover.sby reaches both cores busy, a full FIFO and a result of core 1 waiting behind core 0 at the size of 12 within 24 cycles.
     - Free cores that take tokens at will, hold at most six each (two in the proof at 4) and return one result per token in the order they took them, with the token's id, in one to a few beats with valid and data held. Tokens come with valid held and ids counting up. No search starts while a token is offered (lmt_dl_chk asserts this in every two-core simulation). Searches are counted modulo 4, and e, llr_base and the result data vary in a few bits only. Reset only in the first cycle.
   * - llr_port
     - lmt_llr_port at two cores has at most one owner, and the buffer sees exactly the owner's read enables and addresses. The owner keeps the port while its request is raised, a grant goes only to a requesting core and to the older of two waiting tokens (ids wrapping past 15 included), and a request waits for at most one span of the other core and two more cycles.
     - Property-directed reachability (abc pdr), unbounded. formal/llr_port_cover.sby reaches a handover with the other core waiting and the longest wait within 10 cycles.
     - Each request covers one span: it stays raised with the same id until the span's reads are done, reads come only while the core's loaded input is nonzero, and the request falls for at least a cycle between spans (lmt_llr_port_chk asserts the stable id in every simulation). The two ids differ and lie within 8 of the FIFO head's.

The list map is exact. After every fork step the valid positions are 0 to a-1 and sit on distinct slots, which are the first a of the order 0, 4, 2, 6, 1, 5, 3, 7, and a never falls within a codeword. From the first fork step of a leaf to its commit, src_slot of the slot that holds position p is the slot that p's ancestor held when the leaf began.

The copy-on-write rule is stated against a ghost. For every slot and stage the ghost keeps the copy holding the rows that the slot's path wrote or inherited, and whether another path has written that copy since. Every read of a stage by a valid group must use that copy (``copy_s1_q``), its rows must be intact, and ``ptr_q`` must name the same copy for as long as they are. For example, after a fork at L = 2 slot 4 shares slot 0's rows at every stage. The next G step writes both slots' own copies of its stage, and from then on slot 4 reads its own rows at that stage and slot 0's rows above it.

Each property of child_sort, survivor_sel_l4, path_mgr and llr_ptr is also a concurrent assertion in the unit's bound checker, which every simulation with the unit runs: the sorter order, count and permutation in lmt_child_sort_chk, the exact merge, the split set and the set ranks in lmt_survivor_sel_chk (at every list size), the list map and the composed sources in lmt_path_mgr_chk, and the copy-on-write rule in lmt_llr_mem_chk, where RAM stages are checked too. Yosys takes only single-expression properties, so the harnesses state the same properties as immediate assertions. The ghosts in the checkers build their next state in variables and register it whole, because Verilator let a later iteration of a loop of nonblocking writes to a packed array read an earlier iteration's value (seen in test_dl_search[list_size_8] after the second fork step of an SPC leaf). The two-core proofs are only partly repeated in simulation. lmt_core_dispatch_chk asserts the handshakes (an offer to a core and the merged result hold until taken), the FIFO bound, the head id of every merged result and each core's reuse rule. lmt_llr_port_chk asserts the single reader, the owner's hold, the older-first grant, a stable request id and a core's wait for the port. A waiting core sits out at most one span of the other core (8,192 LLRs at eight a cycle) plus the grant cycle and the cycle in which the owner drops its request, 1,026 cycles. Three proved properties have no copy in simulation: that a token's fields reach the core unchanged except share_llr, that nothing is taken or offered in reset, and that the buffer's read enables and addresses equal the owner's. The request staying raised until its span's last read is an assumption of the llr_port proof, and no simulation checks it either.

Two limits apply. A proof of both sorters and the merge together did not finish in 200 s with any of the solvers, so the sorter and the merge are proved apart, and the merge proof assumes ordered inputs. The set ranks are proved only for inputs with distinct valid children. With two identical children the network may order the copy that the split did not pick, and then a rank can be wrong. The PM unit never makes such inputs, and the path manager's checker asserts distinct (parent, kind) survivors.

Mutants
-------

The mutant table (Mutants) lists 51 deliberate one-line faults drawn by syn/mutants/draw.py across the RTL units, half in control logic: 30 with the first seed, and two, three and two more with seeds 2, 3 and 4, each time after rows had lost their lines, four with seed 5 from the two files of the two-core revision alone (lmt_core_dispatch and lmt_llr_port), which all fell in the core router, six with seed 6 from the lines of the bit-flip retry, and four with seed 7 from the lines of the wide row gather. Like seed 6, seed 7 drew only from the lines of rtl/ that its revision added or changed, but no one test reaches them all, so each of its rows runs the revision's test of its file: the port-A traffic case of the two-port RAM wrapper (M48) and the rate recovery bench built with GATHER_WIDE (M49 to M51). Six rows have left the table because their lines are gone from the RTL (M01, M02, M10, M11, M14 and M16). ``make mutants`` applies each of the other 45 to its own copy of the tree and runs the test named in its row, and CI runs it. 43 are killed, each as its row says, and two survive because they are equivalent to the RTL, which ``make mutant-proofs`` proves outside CI on a mutant copy of the module alone. Both are proved with eqy. M36 is proved by SAT at both sizes of N_MAX. M17 is proved unbounded by abc pdr with lmt_search_rec driving the search start as in lmt_search_ctrl, and the same target shows, with checks that must find a difference, that the mutant differs when those inputs are free and that a dispatch is reachable. So M17's proof must be run again after a change to lmt_search_rec. A row proved equivalent is not a waiver, so neither of the two waivers that the table allows is in use. The four rows of seed 7 took 30, 40, 8 and 16 s (M48 to M51, copy and build included, ``syn/mutants/run.py --ids M48 M49 M50 M51 --jobs 2`` with ccache, beside three layout builds), so they add little to the mutant stage.

The Verilator builds run from the tree's root on relative source paths, so a mutant copy generates the same C++ as the tree and ccache serves every object that the mutant leaves unchanged. In CI the mutant stage runs on the coverage builds of the tops, which the test stage left in ccache. The runner starts the rows of earlier survivors and the longest test families first, an order estimated from earlier runs.

The runner finds a row's line by its text and its occurrence column. When the line is no longer at the row's line number, it says only that the line moved. It fails before any run when the text occurs a different number of times than the occurrence column says, and such a row is then checked by hand against the line it was drawn on.

Planted bugs
------------

A planted bug is a deliberate test bug written by hand to show that one named check works, where the mutants are drawn at random. syn/planted/bugs.toml holds one row per bug: the file, the lines it replaces and their replacement, the test that must catch it, and a pattern for the check that must fire. ``make planted`` (syn/planted/run.py) copies the tree under build/planted/<id> as the mutant runner does, finds the old lines by their text with spacing ignored, so that edits elsewhere in the file do not matter, and runs the test. A row passes only when the test fails and its output names the expected check. A build error, a wall-clock time-out or a failure of some other check is not a catch, while the cycle watchdog counts like any other check when a row names it. ``run.py --baseline`` runs each test on an unchanged copy, where it must pass. The target runs outside CI.

.. list-table::
   :header-rows: 1
   :widths: 6 34 20 18 22

   * - Id
     - Change
     - Test
     - Check that must fire
     - Result
   * - P01
     - lmt_path_mgr: list positions 6 and 7 trade slots on the map output (``pos_slot``) after the 18th fork step of the sixth decode since reset, until the next step or job start. That is the last fork step of ring index 5 (K = 40, E = 8,192, N = 512), on its SPC leaf at bits 496 to 511, where both positions have PM 99 and their syndromes differ. The path manager's registers keep the right map.
     - test_ul_jobs[traceback_overlap_list_size_8]
     - The monitor's CRC state comparison at that leaf, naming list position 6
     - Caught, with ``list position 6 in slot 4: (failed, syndrome) expected (0, 0x249) observed (0, 0x6ff)`` as the only problem. Every record matched and no assertion fired. The unchanged copy passes.

We placed the swap so that the CRC comparison is the only check that can see it. After the last fork step of a job, only the CRC unit's final choice and the monitor read the map, and the final choice does not change, because the winner is list position 0 and both swapped paths fail the CRC. Two variants were run once from a table outside the repository and show what fires otherwise. With the same output swap after the ninth fork step of the same job (the REP leaf at bits 464 to 471), the leaf LLR, selection, leaf PM and CRC state streams all fail at list position 6, and the LLR stream is reported first although the CRC mismatch comes a leaf earlier in simulation. With the swap written into the map register at the 18th step, the path manager checker's lineage assertion (``g_lineage[6]``) stops the simulation at once.

P01 counts decodes and fork steps of this case's stimulus, so it must be updated when that stimulus changes. A stale row fails, because the swap then lands on another leaf or on none, and the expected line does not appear.

Coverage
--------

``make coverage`` runs the top-level tests (dv/tests) against coverage builds of both tops and merges what every case collected. With ``LMT_COVERAGE=1``, dv/tb/build.py adds ``--coverage-line --coverage-user``, ``-fno-split`` and the reset hook (see Counting from reset) to the top builds, which then live in their own build/sim_<top>_<hash> folders, and each case writes build/coverage/<module>.<case>.dat. dv/tb/coverage_report.py merges the files with verilator_coverage into build/coverage/merged.dat, writes annotated sources to build/coverage/annotated, prints one row per file of rtl/ and checks the cover points. It fails when a top-level case of the pytest report left no data file (unit benches are never built for coverage, so their cases in a report of the whole suite are not counted), when nothing under rtl/ was collected, when the total line or branch figure is below 90 %, when an exclusion is stale or hit, or when a cover point is missed or unaccounted for (below). build/coverage/missed.txt lists every line and branch point that was never hit, and build/coverage/cover_points.txt the count of every cover point.

The two figures count Verilator's points, summed over every instance of a file in both tops:

- A line point is a statement block, a case item or an else-if arm (Verilator's v_line points). Continuous assignments carry no point, so files made only of assignments and instances (lmt_dl, lmt_ul, lmt_axi_mgr and the packages without functions) have no row.
- A branch point is one arm of a decision: the if and the else of every if, both arms of every ``?:``, and every case item. An if without an else still has its else point.

Toggle and expression coverage are not collected. rtl/chk is left out because the checkers and cover modules are testbench code, and dv/macro_models because the SRAM models stand in for hard macros.

Cover points
~~~~~~~~~~~~

The test plan's cover points are SystemVerilog cover properties in four cover modules in rtl/chk: lmt_core_cov, bound to lmt_core in both tops, lmt_pm_unit_cov, bound to lmt_pm_unit, and lmt_dl_cov and lmt_ul_cov, bound to the tops. They sit in the tops' checker lists (rtl/chk/lmt_dl_chk.f and lmt_ul_chk.f), so every top-level simulation and both lint runs include them, and the unit testbenches do not. They read ports of lmt_core and the tops, and internal signals of the units below them, for example the sequencer's run state, the result writer's state and the column table's user count. lmt_dl_cov reaches each core (``g_core[c].u_core``) and the router by name. A one-core build ties the points of core 1 and of the router to 0, so only the two-core cases hit them. A property counts from the first reset on, because the state before it is random.

Verilator counts a cover property under ``--coverage-user`` on the page v_user/<module>, with its label as the comment. It merges the points of one source line over every instance, so a property that several units need (a reset while busy) is written once for each unit, and the points of lmt_core_cov and lmt_pm_unit_cov add up over both tops. The report names a point by its instance and label, for example u_core_cov.c_leaf_spc_l8.

dv/cover_points.txt lists every cover property of the tops, 167 in all, and ``make coverage`` requires the 164 that are not excluded. The report fails when a listed point was never hit, when a listed point is not in the data (a build without the cover modules), and when the data hold a point that the list does not name. A point that cannot be reached stays in the list, marked ``excluded`` with its reason, and the report fails if it is ever hit, because its reason is then wrong.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Points
     - Covered when
   * - u_core_cov.c_list_l1 to c_list_l8, c_n32 to c_n1024, c_mode_repeat, c_mode_puncture, c_mode_shorten
     - A job starts its decode with that list size, N or rate-matching mode.
   * - u_core_cov.c_n<N>_e_below_puncture, c_n<N>_e_below_shorten, c_n<N>_e_equal, c_n<N>_e_above
     - For every N from 32 to 1,024, a job decodes with E = N - 1 in each mode below N, with E = N and with E = N + 1.
   * - u_core_cov.c_rate1_root
     - A job has K = N, so its root is rate-1.
   * - u_core_cov.c_leaf_<class>_l<L>
     - The sequencer issues a leaf step of each class (R0, bit, REP, SPC, R1) at each list size.
   * - u_pm_unit_cov.c_tie_any, c_tie_boundary_l2, c_tie_boundary_l4, c_tie_boundary_l8, c_pm_saturated
     - Two valid children of a fork step share a PM. At each list size above 1, a PM is shared by children on both sides of the L-th place, so the tie-break by kind and parent picks the survivors. A child's PM is 1023.
   * - u_core_cov.c_status_crc_ok, c_status_crc_fail, c_status_early_term, c_early_drop
     - The CRC unit reports each outcome, and an early termination frees the decoder.
   * - u_core_cov.c_early_drop_next_ready, c_early_drop_at_bound
     - An early drop finds the next job prepared, and a prepared next job takes its first step exactly at the bound of eight cycles (see Targets).
   * - u_core_cov.c_early_drop_dec_queued, c_early_drop_dec_queued_at_bound
     - The same two with a decision in the PM unit's queue to the CRC unit in the drop cycle.
   * - u_dl_cov.c_early_drop_resq_full, c_early_drop_resq_full_at_bound, and the same with _core1
     - The same two with the result queue of csr_dl full in the drop cycle, on core 0 and on core 1. These read the sequencer's checker inside each core, because the core's cover module cannot see the result queue.
   * - u_core_cov.c_shared_llr, c_next_job_other_n, c_result_stall
     - A job reuses the channel LLRs of the one before. The next job, of another search or descriptor and with another N, is ready while a decode runs. The front end holds off a result beat.
   * - u_core_cov.c_compact_split_word
     - The result writer compacts a frozen-map word in pieces, because the traceback frontier lies inside the word and information bits below it are still to come.
   * - u_core_cov.c_reset_<unit>_busy, u_dl_cov.c_reset_<unit>_busy, u_ul_cov.c_reset_<unit>_busy
     - Reset is asserted in the cycle after one in which the unit was busy, for code construction, rate recovery, the sequencer, the datapath, the PM unit, the CRC unit and the result writer, the registers, search controller and ingest of lmt_dl, and the registers, fetch and writeback of lmt_ul.
   * - u_dl_cov.c_jobq_full, c_submit_full, c_submit_mid_search, c_resq_full
     - Both job queue entries are in use, a submit finds the queue full, a descriptor is submitted while a search runs, and a record waits on a full result queue.
   * - u_dl_cov.c_cols_same_k_grant, c_cols_same_k_grant_core1, c_cols_rebuild_waited
     - The column table of core 0 or core 1 is granted to a job of its K while another job still uses it, and a job of another K waits for the table's users to leave before the table is rebuilt, on either core (excluded, below).
   * - u_dl_cov.c_same_dci, c_dup_flagged, c_dup_unchecked
     - A hit's payload matches an earlier hit of its search, and a hit record carries the duplicate or the not-checked flag.
   * - u_dl_cov.c_summary_header_invalid, c_summary_overflow, c_summary_missing, c_summary_invalid_candidate, c_summary_span_error, c_orphan_packet, c_overflow_packet, c_missing_packet, c_axil_write_error, c_axil_read_error
     - The downlink error outcomes of the specification's error table, and SLVERR on a register write and read.
   * - u_dl_cov.c_cores_both_decoding
     - Both cores decode in the same cycle (neither sequencer is idle).
   * - u_dl_cov.c_port_handover_waiting
     - The read port of the LLR buffer passes to a core that asked for it while the other core owned it.
   * - u_dl_cov.c_share_llr_core1
     - Core 1 takes a token that reuses its channel LLRs. u_core_cov.c_shared_llr merges both cores, so it cannot show this.
   * - u_dl_cov.c_result_wait_core1
     - A result of core 1 waits while a result of core 0 is merged.
   * - u_dl_cov.c_route_full
     - The route FIFO is full.
   * - u_dl_cov.c_early_drop_other_owns_port, c_early_drop_other_owns_port_core1
     - An early drop on one core while the other core owns the LLR buffer read port, with the drop on core 0 and on core 1.
   * - u_ul_cov.c_axi_read_slverr, c_axi_read_decerr, c_axi_write_slverr, c_axi_write_decerr
     - The memory answers a read or a write with SLVERR or DECERR.
   * - u_ul_cov.c_jobq_full, c_job_decoded, c_job_invalid, c_job_segmented, c_job_llr_error, c_job_desc_error
     - The queue from fetch to writeback is full while the fetch side waits, and a job of each kind enters it.
   * - u_ul_cov.c_halt_desc_read, c_halt_result_write, c_halt_status_write, c_restart_halted, c_reg_busy_error, c_axil_write_error, c_axil_read_error
     - The engine halts with each cause, RESTART is written while halted, and a register write is refused while busy. SLVERR on a register write and read.
   * - u_ul_cov.c_read_port_a
     - Rate recovery reads a bank of the LLR buffer through port A (a wide gather).
   * - u_ul_cov.c_wide_gather_mid_row
     - The first wide group of a job continues a row that an eight-column group began, because the last LLR arrived while that row was being gathered.
   * - u_ul_cov.c_wide_gather_repeat_cut
     - A wide group is cut short where the last N LLRs of a repetition end.
   * - u_ul_cov.c_load_finish_write_wait, c_load_finish_write_wait_error
     - The fetch has every burst of a job answered but holds its load finish until its write stages are empty (``write_idle``), after a clean load and after an LLR read error.

Three points are excluded, u_pm_unit_cov.c_retry_partial for the reason given under Bit-flip retry and two more. u_core_cov.c_n32_e_below_puncture cannot be hit, because N = 32 comes only from lmt_ul, whose smallest K is 18, and E = 31 punctures only for K of 13 or less (K/E <= 7/16). u_dl_cov.c_cols_rebuild_waited is not reached by lmt_dl as built. The search controller takes a search only after the summary of the search before it, and that summary waits for the record of every dispatched candidate. A job releases the column table when its payload is scattered, before its record leaves the core, so the first job of a new K always finds the table without users. The candidates of one search share its K, so a K change never meets a job in flight. This is argued from the RTL, not proved. A K change while the table still has users is exercised only by the column table's unit testbench (k_change_waits_for_users in dv/unit/code_ctor).

Exclusions
~~~~~~~~~~

Line and branch points that can never be hit, or that Verilator cannot count, are listed with their reasons in dv/coverage_exclusions.txt. There are five groups: blocks that end in a function return, which Verilator 5.052 never counts even when they run, constant functions evaluated only at elaboration (the RAM wrappers' macro choice, the path LLR memory's bank depth and the CRC unit's x^-p matrices), an unused package function, default arms of state cases that the tops cannot reach, and five arms that the design's own limits keep out of reach:

- The A = 0 arm of the result writer. A is at least 12 in both tops, and a descriptor that fails its checks never reaches the core.
- The drain state of the CRC unit waiting for a decision (lmt_crc_unit). The sequencer ends a job only once the PM unit's decision queue is empty, and a decision leaves that queue with its last chunk, so the apply stage is empty two cycles before the drain starts.
- A write to stage 0 of the path LLR memory (lmt_llr_ctrl). A step whose output is stage 0 produces single bits, and a single bit is always a leaf, whose step writes nothing back.
- A match of the previous code table held back at its user limit of seven (lmt_code_ctor). The stages from code construction to the result writer's release of a table hold at most five jobs (code construction, the sequencer's two schedule halves, and the CRC unit and the result writer behind them). test_dl_cover[table_reuse_with_full_result_queue] keeps 40 jobs of one code behind a full result queue and measures a peak of five. This is argued from the pipeline and measured, not proved.
- The stop of the schedule build when its own job ends by early termination (lmt_sched_build). It cannot happen in either top, whose cores build special leaves. The builder writes one leaf a cycle, and a job that starts on its unfinished schedule spends at least a step a cycle, five cycles per forking leaf and ten cycles after its stopping leaf before it can end. Summed leaf by leaf over every downlink code (15,630 distinct frozen sets, ``make sweep``, outside CI), the build ends at least five cycles before the job can, at (K, E) = (68, 69) for example. lmt_tree_seq_chk asserts that the stop never comes with special leaves, and test_dl_cover[early_stop_during_schedule_build] runs the closest codes. Bit-leaf schedules are long enough to be cut, so the logic stays, and test_core_sched_build_cut reaches it in the core testbench.

Exclusions name source lines, so they must be moved with every edit above them. The report fails on an exclusion that matches no line or branch point (its line has moved, or the point kind is wrong) and on one that matches a point that was hit, and names the exclusion by its line in the file, for example ``coverage_exclusions.txt line 31 (rtl/lmt_crc_unit.sv:405) matches no line or branch point, so it is stale``. A file that only one top contains has points only in that top's data, so the report must be given the data of both tops.

Counting from reset
~~~~~~~~~~~~~~~~~~~

Every top-level case starts from random state (``+verilator+rand+reset+2``), and Verilator counts a point at every evaluation, also those before the first reset, when the flops hold random values. We checked this on the coverage build of lmt_dl with a case that drives rst_n high at time 0 and ends 1 ps later, before reset is asserted. Its data hold 295 of the 776 line points of lmt_dl under initialization seed 1 and 299 under seed 2, among them the pass-through arm of the PE array (lmt_pe_array.sv, line 46) 64 times under seed 1 and its other arm under seed 2. lmt_dl never decodes the N = 32 root leaf that needs that arm, and test_dl_search[list_size_8] runs under seed 1, which is where its 64 hits came from.

The coverage builds therefore bind lmt_coverage_start (dv/tb/coverage_start.sv) into the reset synchronizer of each top. When rst_n first rises after it was low, it calls a DPI function (dv/tb/coverage_start.cpp) that zeroes every counter through Verilator's coverage context, so a case counts only what the design does from that release on. The synchronized reset holds the design for two more cycles, so the reset arm of every register is still counted. The cover properties are not affected, because each is disabled until the first reset. With ``LMT_COVERAGE_BEFORE_RESET=1``, each case also writes what it counted up to the release to build/coverage/before_reset/<module>.<case>.dat, and merging those files with the others gives the figures of counting from time 0. Note that logic reading state without a reset (RAM contents and datapath registers) still sees random values after the release, so an arm that depends on such data can be counted before a job drives it.

Counting from the release at first left 76 points (70 line, 6 branch) unhit, although their logic runs in every case. Most were the bodies of ``for`` loops with a constant count in ``always_comb`` blocks, for example the row reads of lmt_ch_slice (lines 48 to 50). Four were the arms of an ``if`` on loop indices inside such loops (lmt_pkg line 252, lmt_sched_build line 158), and two were the arms of a ``?:`` on the parameter ``CRC_ILV`` in lmt_result_writer (line 206), one taken by each top. Verilator 5.052 splits an always block into one block for each variable that it assigns, so that each part is ordered on its own inputs. A counter increment assigns no design variable, so the increments of such a loop ended up in a block of their own that reads no signal, and Verilator evaluates a block like that only once, at time 0. In the generated C++ of both tops, the counters of lmt_ch_pack lines 144 to 147, for example, were incremented in ``_eval_initial__TOP`` and nowhere else, while the loop's logic was in the evaluation functions. Verilator's issue tracker describes the same effect in the open issue "Block splitting alters side effects".

The coverage builds therefore pass ``-fno-split``, which keeps every always block whole, so that its increments run whenever its logic does. With it, no line or branch counter of either top is incremented only in the initial evaluation, and the hit counts of these points grow with the evaluations of their blocks (lmt_ch_pack line 147 counted about 950,000 times on lmt_dl over the six cases below). Builds without ``LMT_COVERAGE`` keep the splitting, but CI's test and mutant stages run on the coverage builds, so we measured the cost there, under ``taskset -c 6,7`` while layout runs used the other cores:

.. list-table::
   :header-rows: 1
   :widths: 50 25 25

   * - Measurement
     - Without -fno-split
     - With -fno-split
   * - Clean build of lmt_dl without ccache, wall seconds (two builds each)
     - 57, 58
     - 53, 59
   * - test_dl_search[perf_search_mix_target] with its build done, processor seconds (two runs after each build)
     - 6.1 to 6.3
     - 6.1 to 6.8
   * - Lines hit by the six cases below, both tops
     - 778 of 883
     - 848 of 883
   * - Branches hit by the same cases
     - 1,479 of 1,593
     - 1,485 of 1,593

The difference in time is within the spread of repeated runs on this machine. The six cases were test_dl_control[register_map], test_dl_search[smoke] and [candidate_sweep], test_ul_control[register_map] and test_ul_jobs[firmware_example] and [code_range]. The option added the 76 points to what they hit and nothing else, and no point that they hit without it was missed with it.

One ``make coverage`` run with ``LMT_COVERAGE_BEFORE_RESET=1`` gave both counts:

.. list-table::
   :header-rows: 1
   :widths: 40 20 20 20

   * - make coverage, 159 top-level cases
     - Lines
     - Branches
     - Cover points
   * - Counted from time 0
     - 883 of 883
     - 1,593 of 1,593
     - 124 of 124
   * - Counted from the first reset release
     - 883 of 883
     - 1,593 of 1,593
     - 124 of 124

No cover property counted anything before the release. In the data of one top alone, four points were reached only before reset: in lmt_dl the pass-through arm above and the CRC-11 arm of lmt_code_ctor (line 119), and in lmt_ul the CRC-24 arm of lmt_code_ctor (line 120) and the shared-LLR arm of lmt_rate_recovery (line 289). The other top reaches each of them from reset, so the merged figures do not change.

Results
~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 40 30 30

   * - coverage report of ``bash .ci/run``, 259 top-level cases, 77 points excluded
     - Lines
     - Branches
   * - Less the exclusions
     - 949 of 949 (100 %)
     - 1,680 of 1,680 (100 %)

These are the figures of the test stage of ``bash .ci/run`` on this revision with eight workers, counted from the first reset release. Every line and branch point that is not excluded was hit, all 164 cover points that are listed and not excluded were hit, no excluded point was hit, and each of the 31 lines of dv/coverage_exclusions.txt matches at least one point. The one-core and two-core builds of lmt_dl are merged, so a point of lmt_dl counts when either reaches it. Only test_ul_cover[halt_flushes_rejected_jobs] reaches the arm of the uplink writeback that drops the record of a job that never reached the core when the engine halts (lmt_ul_writeback line 256).

Invariants
----------

.. list-table::
   :header-rows: 1
   :widths: 45 55

   * - Invariant
     - Checked in
   * - After each selection the survivors are distinct (parent, bit) pairs.
     - The model checks it under its debug flag, dv/unit/survivor_sel checks the selected set against the key order, and dv/unit/core compares every selection with the model. rtl/chk/lmt_path_mgr_chk.sv asserts distinct (parent, kind) survivors of valid parents in every simulation of the core. The survivor_sel_l4 proof proves the selection exact at L = 4.
   * - The path pointer map is a permutation of the list after every step.
     - rtl/chk/lmt_path_mgr_chk.sv asserts that the valid list positions are 0 to a-1 and map to distinct slots, the first a of the slot order, and the core trace monitor (dv/unit/core and the top-level cases) checks after every CRC decision that the valid slots are exactly those of the model's valid list positions in the PM unit's map at that decision. The path_mgr and llr_ptr proofs prove the map and the copy-on-write pointers unbounded.
   * - Renormalization never reorders metrics.
     - The model checks it under its debug flag, and dv/unit/survivor_sel checks every output list in key order after renormalization.
   * - Exactly one summary per descriptor (or one result per uplink descriptor), within the stated cycle bound.
     - rtl/chk/lmt_dl_chk.sv counts one summary per queued search, and the testbench scoreboards count records per descriptor and check each cycle count against its bound, with a watchdog on every test. The lmt_dl scoreboard takes the cycle in which each summary is queued from the job queue's pop, and counts the bound from the latest of the cycle the submit write was issued, the last beat and the queuing of the summary ahead, without slack. On a gate-level netlist, which has no pop to watch, it counts from the reader's sight of the summary with 200 cycles of slack and leaves out the summary ahead. The 64-cycle bound of a search closed for a missing packet is checked by test_dl_control[missing_packet_timeout], [timeout_lowered_mid_count] and [timeout_raised_mid_count] with no search ahead, and by four test_dl_probe cases from irq and the stream and register handshakes alone: behind a search that is still decoding, behind a search with an invalid header, behind another search without a packet, and closed by a younger search's packet.
   * - The uplink halt and drain (interface specification, Halt and drain): no descriptor read starts after the halt cycle, nothing behind a failed descriptor read is read, no status word and no record, except the second burst of one already started, is written after the halt, status words go out one at a time, and the drain holds at most nine jobs.
     - rtl/chk/lmt_axi_mgr_chk.sv asserts each rule at the manager port in every simulation of lmt_ul and of the uplink front-end testbench (see the table below). test_ul_probe[descriptor_error_positions], [result_error_positions], [status_error_positions], [discarded_errors_leave_halt], [llr_errors_at_batch_ends] and [drain_at_its_bound] check the same rules from the ports alone, the last one with a drain of exactly nine jobs.

The manager checker needs two internal signals besides the ports of lmt_axi_mgr. It tells status words from records by the write channel owner of lmt_ul_writeback (``owner_q``) and pairs every write with its response in address order. It takes the descriptor handover of lmt_ul_fetch (``desc_take``), because the port does not show which job an LLR read belongs to: once the failed descriptor has left the descriptor stage, the job ahead of it has finished its LLR reads. The halt region starts in the halt cycle, the first one with ``STATUS.halted``, and ends once a restart has cleared the halt and the drain has ended. Each assertion below was seen to fail on a copy of the RTL, kept outside the repository, in which its rule was broken, in a test_ul_probe case that reaches the rule.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Assertion
     - Rule
   * - ``desc_after_halt``
     - No descriptor read is presented after the halt cycle.
   * - ``desc_after_desc_error``, ``llr_after_desc_error``
     - After a descriptor read error outside a drain, no later descriptor read, and no LLR read once the failed descriptor has left the descriptor stage, until a restart.
   * - ``status_after_halt``
     - No status write address is presented while halted or draining.
   * - ``status_one_open``
     - A status write address is presented only when no earlier status write waits for its response.
   * - ``record_after_halt``, ``record_two_bursts``
     - After the halt cycle a record burst starts only as the second burst of a record whose first burst started by then, and no record has more than two bursts.
   * - ``jobs_in_flight``
     - At most ten jobs lie between their descriptor read and the OKAY response to their status word, so a halt leaves at most nine behind the halted one. The count is cleared when a drain ends.

The wide gather reads every bank of the lmt_ul LLR buffer through port A, which is the fetch's write port, so lmt_ul_top_chk checks who holds the buffer (Lumut-SCL microarchitecture, Uplink intake). It takes the owner from the fetch's load start (``load_start``, with the job's id and E) to the release by rate recovery (``core_fe_llr_done`` with that id), counts the LLRs the fetch writes in between, and reads rate recovery's current job. The LLR buffer's own checker adds that no bank writes and reads port A in one cycle (``a_read_a_no_write``).

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Assertion
     - Rule
   * - ``a_load_after_release``
     - A load takes the buffer only when no job holds it, or in the cycle in which rate recovery releases it.
   * - ``a_fetch_write_held``
     - The fetch writes only while a job holds the buffer, and at most E LLRs of that job.
   * - ``a_loaded_after_write``
     - The loaded count never runs ahead of the LLRs written. The last beat rounds it up to eight, and after a read error it is all ones, which is left out.
   * - ``a_fetch_quiet_loaded``
     - Once the loaded count covers E, the fetch writes nothing until rate recovery releases the buffer.
   * - ``a_read_held_job``
     - Every read, through port A or port B, is of the job that holds the buffer.
   * - ``a_wide_read_loaded``
     - A port A read comes only for a job whose whole E is loaded, while both write stages of the fetch are empty and no LLR burst is outstanding.

Running
-------

``make test`` runs the model, unit and top-level tests in one pytest run, except the soak, sweep, perf-sweep and bler cases, and ``make formal`` the proofs. ``make test-model``, ``make test-unit`` and ``make test-top`` run one group, ``make perf`` only the target measurements, ``make perf-sweep`` the uplink latency sweep (see Targets), ``make soak`` the soak cases, ``make coverage`` the top-level tests again on coverage builds of both tops, and ``make coverage-report`` only the report of the data already in build/coverage. CI runs ``make test`` with ``LMT_COVERAGE=1``, so that its top-level cases run once, on the coverage builds, and after the proofs reports their data with ``make coverage-report COVERAGE_JUNIT=build/pytest/test.xml``. A test that fails on a feature not yet built stays in the suite as an expected failure with its reason, and the README lists it as a known issue.

CI time
-------

``bash .ci/run`` on this tree passed every stage in 2,384 s beside three layout builds, 2,028 s of it in the test stage with elab beside it, where 754 tests ran (the top-level cases on the coverage builds), 112 s in formal and 209 s in mutants. It was not run alone on the machine. Alone on eight cores, the tree before the 19 tests and four mutant rows added since passed in 788 s, 519 s of it in the test stage with 735 tests, which misses the ten-minute aim by about three minutes and stays inside the half hour that CI aims at once every unit runs at the top level.

Because the test stage runs the top-level cases once, on the coverage builds, the coverage stage only reports their data, and the mutant stage reuses those builds from ccache. The test stage keeps every core busy throughout, so the time left is simulation. Each Verilator build writes its wall and processor seconds to ``build_seconds.txt`` in its folder. The model's C++ is compiled at -O1, which in one comparison on the 512 core built faster than -O2 and simulated as fast, where -O0 simulated several times slower.

Public signals
~~~~~~~~~~~~~~

The stage times of the revision before the list were taken while every signal of the testbench builds was public. cocotb's Verilator runner passes ``--public-flat-rw``, and Verilator then treats every signal as one that the testbench may write. It keeps each one as it is, and it evaluates the logic that reads such a signal again at every call into the model, as it does for the inputs of the top. The builds of both tops, of lmt_core for dv/unit/core and test_leaf_core, and of the lmt_dl front-end testbench now drop the flag and read the Verilator control file dv/tb/public_signals.vlt instead, and the lmt_core builds add dv/tb/public_core.vlt for the ports that the core testbench drives. The first file lists every signal that a testbench reaches through VPI. The top ports and the reset synchronizer stages, which the testbench drives, are ``public_flat_rw``. The signals that are only read (those of the core trace monitor, the cover points and the reset-state checks) are ``public_flat_rd``, so Verilator does not evaluate their fan-out again. A test that reaches a signal missing from the list fails on its lookup, and the trace monitor fails at its start when one of its signals is missing. One parameter of lmt_pkg and one of lmt_ilv_pkg are public as well, because without them Verilator drops the coverage points of the package functions. With them, the coverage builds have the same 2,552 points on lmt_dl and 2,523 on lmt_ul as before, and the four cases below hit the same points, except that test_dl_search[list_size_8] now hits the pass-through branch of the PE array (lmt_pe_array.sv, line 46) 64 times, once a PE. That was the evaluation of the random initial state at time 0 under initialization seed 1, which the former build happened to start with the branch off (see Coverage, Counting from reset). Coverage is now counted from the first reset release, so no build counts it.

The table gives processor seconds (user and system time of pytest and of the simulation together) for one case run alone under ``taskset -c 6,7`` with its build already done, and for each build without ccache. Other simulations shared cores 6 and 7 during these runs and the other cores carried layout runs, so wall times varied by a factor of two to four and are left out. The top-level cases ran on the coverage builds, as in CI. Each case figure includes about 1 s of pytest start-up and Python imports.

.. list-table::
   :header-rows: 1
   :widths: 60 20 20

   * - Case or build
     - Before (s)
     - After (s)
   * - test_dl_search[list_size_8]
     - 5.4
     - 2.5
   * - test_ul_jobs[list_sizes]
     - 6.0
     - 3.1
   * - test_dl_stress[boundary_codes_set_1]
     - 14.8
     - 5.2
   * - test_ul_stress[random_ring_with_stalls]
     - 11.6
     - 4.5
   * - test_core_list[list_random_l8-1024-bit]
     - 37.2
     - 11.7
   * - build of lmt_dl for coverage
     - 72
     - 88 to 98
   * - build of lmt_ul for coverage
     - 77
     - 96
   * - build of lmt_core at N_MAX = 1024 with bit leaves
     - 61
     - 86 to 87

The simulations take a third to a half of their former processor time, while each build takes about 15 to 25 s more, and Verilator writes about 60 % more C++ for it (49 MB against 31 MB for lmt_dl). With every listed signal ``public_flat_rw`` instead, the four top-level cases took 33.7 s against 37.8 s, so the saving comes from the read-only signals. Python is now the larger share of a core testbench case: perf, attached for 25 s to a running case of each, counted 37 % of the samples in the Verilated model and 56 % in Python and NumPy for a core testbench case, and 54 % in the model and 41 % in Python and NumPy for an lmt_dl case.

On the revision that made this change, before coverage was counted from reset, the 177 cases of dv/tests, dv/unit/core, dv/unit/leaf and dv/unit/dl_frontend passed in one pytest run with ``LMT_COVERAGE=1`` and two workers under ``taskset -c 6,7``, in 1,145 s of wall time and 842 s of processor time, with the builds of both tops and most lmt_core builds already done and at a load average of about 29 on the eight cores. ``make coverage-report`` on its data gave the same figures as before: 883 of 883 line and 1,593 of 1,593 branch points, 74 excluded and none of them hit, and 120 of 120 cover points. The other 160 unit cases, whose builds are unchanged, passed in a second run. ``bash .ci/run`` on the merged revision then took 1,017 s.

