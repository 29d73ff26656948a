# Lumut-SCL: 5G NR polar list decoder

Lumut-SCL is a CRC-aided successive-cancellation list decoder for 5G NR polar codes, written in SystemVerilog for IHP SG13G2 at 64 MHz. The code is a run-time property of each job: list size 1, 2, 4 or 8, mother code length 32 to 1024 and any 3GPP TS 38.212 rate-matching mode (puncturing, shortening, repetition). It comes in two variants around one decoder core. lmt_dl serves a UE modem and decodes a whole downlink control search space from one descriptor. lmt_ul serves a base-station receiver and walks a ring of uplink control jobs in memory. A fixed-point Python model is the bit-exact reference for every decision, metric and result.

```
        lmt_dl                                        lmt_ul
  AXI4-Lite   AXI4-Stream                      AXI4-Lite    AXI4 (manager)
      |            |                               |           ^
      v            v                               v           v
  +--------+  +------------+                   +--------+  +-------------+
  | csr_dl |  | llr_ingest |                   | csr_ul |->| axi_mgr     |
  +--------+  +------------+                   +--------+  | ring, fetch,|
      ^            |                                       | write-back  |
      v            v                                       +-------------+
  +-------------+  +------------+                             |        ^
  | search_ctrl |  | llr_buffer |                      +------------+  |
  +-------------+  +------------+                      | llr_buffer |  |
         ^               |                             +------------+  |
         |               |                                   |         |
  +------v---------------v-----------------------------------v---------v-+
  | lmt_core                                                             |
  |                                                                      |
  |  code construction ---> rate recovery ---> channel memory            |
  |          |                                       |                   |
  |          v                                       v                   |
  |  tree sequencer ------> PE array <-------> path LLR memory           |
  |                          ^    |                                      |
  |                          |    v                                      |
  |  partial sums,           |  leaf reduction                           |
  |  message rows -----------+    |                                      |
  |  and slot log                 v                                      |
  |    ^    |             PM unit: sorters, survivor                     |
  |    |    |             selection, path manager ---> CRC unit          |
  |    |    |                     |                        |             |
  |    +----|---------------------+                        |             |
  |         v                                              |             |
  |  result writer <---------------------------------------+             |
  +-------|--------------------------------------------------------------+
          v
  hit records and summaries (search_ctrl into the result queue of csr_dl),
  or result records and status words (axi_mgr)
```

## Features

- Run-time K, E and CRC per job, with N from 32 to 512 (lmt_dl) or 1024 (lmt_ul), every 38.212 rate-matching mode, and the puncturing frozen prefix of 38.212 section 5.4.1.1.
- List sizes 1, 2, 4 and 8 per job. Both child lists are sorted by an eight-input network and merged by Batcher's odd-even merge network, pruned to the first eight outputs, in two pipeline stages, then renormalized to the best path. The survivor set comes a cycle early from L split comparisons at the job's list size. A fork step takes three cycles and the next step starts from the survivor set.
- Special leaves: rate-0 of any size, repetition, single-parity-check and rate-1 up to 32 bits, with the leaf sums and the three smallest magnitudes reduced in the step that produces the leaf's LLRs. SPC and R1 leaves take two fork steps.
- Code construction from generated 38.212 tables, double-buffered with a user count per half and reused when consecutive jobs share a code. The leaf schedule is built at one leaf a cycle, and a job can start on a schedule that is still being built.
- Rate recovery at eight LLRs a cycle with saturating soft combining, zero fill for punctured and +127 for shortened positions, into a double-buffered channel memory of 64-LLR rows that takes at most two row writes and gives two row reads a cycle per half.
- 64 min-sum PEs in eight groups shared by the active paths, path LLRs of every stage of 32 or more in eight banks of SRAM macros, odd and even stages apart, with copy-on-write pointers for eight slots, per-slot partial sums updated in a leaf's last cycle, double-buffered message rows and slot log in SRAM macros, so the traceback of one job overlaps the decode of the next.
- Per-path CRC-24C with the RNTI mask, CRC-11 and CRC-6, failed paths marked at the distributed checks, early termination on the interleaved CRC, CRC-aided final choice with a PM gap. The downlink keeps one copy of its syndrome columns and payload indices for the current K, shared by a search's candidates. The uplink needs no table, because its CRC unit steps a running column of x^-1 per information bit.
- lmt_dl: search descriptor through AXI4-Lite, LLR packets on AXI4-Stream bound to their search by tag, candidate dispatch by span end, shared LLR reuse within a search, early drop, a duplicate check against the search's first eight hits, hit records and exactly one summary per search, missing-packet closing.
- lmt_ul: descriptor ring walk with prefetch, jobs handed to the core at validation so code construction runs during the LLR fetch, LLR fetch with up to four bursts in flight, the coded-bit interleaver (ilv = 1) for every E up to 8,192, result and status write-back in ring order overlapping the next job, halt and restart on AXI errors.

## Status

Both tops decode at list sizes 1, 2, 4 and 8 with special leaves, bit-exactly against the model in every record. A trace monitor also compares every leaf LLR, selection, leaf metric and the CRC state of every list position with the model's trace, in the core testbench and in every job of every top-level test, except one job whose LLRs the specification leaves undefined (see the known issues). Both cycle targets are met in simulation, and the fixed-point model meets the BLER target at the three (K, E) pairs of the requirements at 10,000 frames a point (`make bler`). Four SymbiYosys proofs pass (`make formal`), and `make coverage` reaches 99.9 % of the line and of the branch points of rtl/ after the listed exclusions and hits every listed cover point. The full-size synthesis of both tops (`make synth`) comes to 12.5 mm² for lmt_dl and 13.8 mm² for lmt_ul, macros included, with the path LLRs and the downlink result queue in SRAM macros, and after fanout buffering no path fails 15.625 ns at the slow corner (worst setup slack +3.88 ns and +4.45 ns, before placement). The layout flow (`make pnr`) lists unit builds of at most about 40,000 cells that together contain every module shape of both tops (`make pnr-cover`), but only ten of them pass on this revision, so the routed builds do not yet cover the block (see the known issues). One L = 8 search test passes on the synthesized netlist of the whole of lmt_dl (`make gl-top`). `lmt_core` keeps a build parameter `SPECIAL_LEAVES` (default 1); with 0 it decodes with bit leaves only, which the core testbench uses as a second configuration. Its parameter `CRC_ILV` is 1 in lmt_dl, whose jobs all have the interleaved CRC-24C, and 0 in lmt_ul.

## Running the checks

```
make lint test elab formal coverage
```

`lint` runs Verilator `-Wall` and slang on both tops and checks that the generated tables match their generator. `test` runs the model, unit and top-level tests in one pytest run. `elab` has Yosys look for latches, combinational loops and undriven or multiply driven nets. `formal` runs the SymbiYosys proofs in formal/ (`make -j2 formal` runs two at a time, the longest first), and `coverage` runs the top-level tests again on coverage builds of both tops and fails below 90 % of line or branch points or when a cover point of the test plan is missed. `bash .ci/run` installs the packages it needs (pinned Python versions, and ccache with apt when it is missing), then runs these five targets and `make mutants`, with as many workers, proofs and mutant copies at a time as the machine has cores. Its test stage runs `make test` with `LMT_COVERAGE=1`, so the top-level cases run once, on the coverage builds, and its coverage stage is `make coverage-report COVERAGE_JUNIT=build/pytest/test.xml`, which reports the data that run left and fails when a top-level case of the run left none. Verilator, slang, Yosys and SymbiYosys must already be on PATH.

These run outside CI. `make perf` runs the cycle measurements, `make soak` the long random runs of both tops (doc/verification.rst, Soak) and `make bler` the bit-error-rate comparison (about four minutes on six workers). `make synth` runs the OpenROAD flow's synthesis of both tops at full size on IHP SG13G2 and times the netlist at the slow corner after fanout buffering (`make -j2 synth` runs the two tops side by side, and `make synth-unit UNIT=<module>` runs the same steps on one unit). `make pnr` runs the layout builds of syn/pnr/builds.mk, `make pnr-cover` lists the builds that contain each module shape of both tops, and `make gl-reset` and `make gl-top` run the gate-level checks (doc/layout.rst). `make planted` applies each deliberate test bug of syn/planted/bugs.toml to its own copy of the tree and passes only when the named test fails on the named check (doc/verification.rst). The synthesis and layout targets need `FLOW_HOME` (the OpenROAD flow scripts) and `PDK_ROOT` (a folder holding ihp-sg13g2).

## Measured results

The cycle figures are clock cycles in simulation, measured by `make perf` (whose tests are also part of `make test`).

| what | measured | target |
|---|---|---|
| lmt_dl, 36-candidate search mix, L = 8, special leaves, first beat to summary, early_stop = 1 / 0 | 10,001 / 10,845 (decoder idle 82, schedule waits 4) | 32,000 |
| lmt_ul, idle core, L = 8, last LLR beat to result write response, (K, E) = (120, 1,600, ilv = 1), (370, 1,600), (512, 1,060) | 811 / 1,270 / 1,400 | 1,600 |
| lmt_ul, the same jobs back to back | 811 / 1,735 / 2,935 | reported only |
| decode cycles per codeword, special leaves, N = 32 / 64 / 128 / 256 / 512 / 1024, L = 1 | 60 / 74 / 85 / 150 / 263 / 441 | none |
| the same at L = 8 | 85 / 107 / 132 / 248 / 470 / 877 | none |
| decode cycles at N = 1024, special leaves, L = 2 / 4 | 615 / 697 | none |
| decode cycles per codeword, bit leaves (`SPECIAL_LEAVES = 0`), N = 32 ... 1024, L = 1 / L = 8 | 156 / 255 / 462 / 828 / 1,664 / 3,144 and 193 / 310 / 559 / 996 / 2,031 / 3,860 | none |
| fixed-point model against floating-point CA-SCL at L = 8, loss at BLER 1e-2, 10,000 frames a point, (K, E) = (64, 432, puncturing), (140, 240, shortening), (120, 1,600, repetition) (`make bler`) | +0.11 / +0.04 / +0.13 dB with special leaves, +0.06 / +0.01 / +0.08 dB with bit leaves | 0.3 dB |
| coverage of rtl/ by the 118 top-level cases, line / branch points, 73 points excluded with reasons, none of them hit (`make coverage`, as the test and coverage stages of `bash .ci/run`) | 880 of 881 (99.9 %) / 1,589 of 1,590 (99.9 %) | 90 % |
| the test plan's cover points, two excluded with their reasons (`make coverage`) | 118 of 118 hit | every point |
| SymbiYosys proofs (`make formal`): sorter order and permutation (BMC of 3 steps, every input), exact merge and split set at L = 4 (BMC of 4 steps, every input), path manager list map at L = 1 to 8 (k-induction of depth 3, unbounded), copy-on-write pointers at N = 32 (PDR, unbounded) | 4 of 4 pass, 479 s with `make -j2 formal` on two cores at a load average of about 25 (823 s for `make formal` run just before it, 315 s in the earlier serial `bash .ci/run` on a quieter machine) | all pass |
| full-size synthesis of lmt_dl (`make synth`): cells, flip-flops, SRAM macros, area with macros | 733,267 cells, 43,313 flip-flops, 70 macros of 4.06 mm², 12.48 mm², against about 14 to 15 mm² that the architecture expects (14.03 mm² before the memory and control splits, 20.81 mm² before the path LLRs and the result queue went into macros and the column tables were sized by K) | none |
| the same for lmt_ul | 798,650 cells, 47,074 flip-flops, 78 macros of 4.68 mm², 13.81 mm², against about 16 to 18 mm² that the architecture expects (15.79 mm² before the splits, 26.07 mm² before the storage changes) | none |
| largest units, lmt_dl / lmt_ul (`make synth`, area with macros; doc/architecture.rst has every unit before and after) | path LLR and channel memory 4.32 / 5.48 mm² (of which the channel memory 1.55 / 2.69 mm²), partial sums and message rows 2.09 / 2.76 mm², PM unit with survivor selection 1.00 / 1.00 mm², code construction with the downlink column table 1.18 / 0.76 mm², LLR buffer 0.92 / 1.38 mm² | code construction at most 1.5 mm² (architecture) |
| lmt_dl, slow-corner setup slack at 15.625 ns after fanout buffering, before placement (`make synth`): worst / register to register / input to register / register to output | +3.88 / +4.55 / +6.31 / +3.88 ns, no failing endpoint, no input-to-output path | no negative slack |
| lmt_ul, the same (`make synth`) | +4.45 / +4.45 / +7.18 / +6.75 ns, no failing endpoint, no input-to-output path | no negative slack |

The storage revision left the decode cycles as they were and shortened preparation and the result path, so the search-mix and uplink figures went down from 10,007 / 10,855 and 811 / 1,284 / 1,428 (back to back 811 / 1,749 / 2,961). The decode cycles come from `test_core_perf` in dv/unit/core (uplink codes, one code per N, schedule waits 3 cycles on the first job after reset and none after it). The search-mix and uplink figures come from `test_dl_search[perf_search_mix_target]` and `test_ul_perf[perf_target]`.

`make bler` runs the fixed-point model and a floating-point CA-SCL decoder, both at L = 8, on the same noise (AWGN, QPSK), and steps Es/N0 by 0.25 dB until both curves cross BLER 1e-2, where the loss is read by log-linear interpolation. The points around the crossing, with special leaves:

| (K, E) | Es/N0 (dB) | BLER fixed point | BLER floating point | crossing, fixed / floating (dB) |
|---|---|---|---|---|
| (64, 432), puncturing | −4.50 / −4.25 / −4.00 | 0.0185 / 0.0114 / 0.0059 | 0.0167 / 0.0084 / 0.0049 | −4.20 / −4.31 |
| (140, 240), shortening | +2.50 / +2.75 / +3.00 | 0.0437 / 0.0209 / 0.0073 | 0.0391 / 0.0182 / 0.0060 | +2.93 / +2.88 |
| (120, 1,600), repetition | −7.50 / −7.25 | 0.0194 / 0.0097 | 0.0144 / 0.0064 | −7.26 / −7.39 |

The payload check of each frame is the model's own (CRC and payload against the one sent). At high SNR, test_ul_jobs[py3gpp_sc_reference] also decodes repetition jobs at N = 512 and 1024 with py3gpp's own SC decoder and requires its payload and the block's to equal the one sent.

## Known issues

- `make synth` of this revision ran end to end as `make -j2 synth SYNTH_CORES=3`, both tops side by side on a machine shared with layout runs (load average 20 to 28 on eight cores): about 76 minutes of Yosys for each top and 114 minutes in all, with the buffering and timing step. Against the revision before the memory and control splits, the path LLR memory went from 5.59 to 4.32 mm² (lmt_dl) and from 7.26 to 5.48 mm² (lmt_ul), and the PM unit from 1.27 to 1.00 mm², with the same flip-flops (one fewer in each top), while every other unit stayed within 0.01 mm². Those splits moved logic into submodules with the same behaviour, and where in the mapping the saving comes from has not been traced. The worst paths start at the result queue macro (lmt_dl, register to output through the AXI4-Lite read data) and in the leaf reduction (lmt_ul, register to register). Before buffering the worst slack is now +3.88 ns (lmt_dl) and +4.69 ns (lmt_ul), where the revision before had −73.9 and −117.2 ns on the unbuffered select nets of wide multiplexers.
- Area: the channel memory stays in flip-flops by design and is the largest array outside the macros (1.55 mm² in lmt_dl and 2.69 mm² in lmt_ul, and lmt_llr_mem with it 4.32 and 5.48 mm², of which 1.62 mm² are the 32 path LLR macros). The downlink column table, 5,040 bits of columns and 1,344 bits of payload indices, is registers (0.75 mm² with its walk), because the CRC unit reads eight columns a cycle. The path LLR banks are on 64 x 64 macros whatever their fill, so the even banks of both tops (24 words of two 64 x 64 macros) leave 62 % of their macros empty, and lmt_dl's odd banks (16 words) 75 %.
- Layout (`make pnr`, doc/layout.rst): both tops are well over 40,000 cells and have no N_MAX parameter for a reduced build, so units are routed one by one. The units above the build size are split, and `make pnr-cover` finds every module shape of both tops with logic of its own in at least one of the 45 builds (the three units that are only wiring between their parts, the search controller, the partial sums and the PM unit, are synthesized but not routed, like lmt_core). On this revision ten builds pass with every net routed, no router DRC violation and no negative setup or hold slack at the slow and fast corners: reset_sync, llr_ingest, csr_ul, crc_pay_ram, crc_col_ram, search_rec (second attempt, larger hold buffer cap), search_issue (second attempt, core sized for its 1,905 pins), search_order, search_dup and llr_buffer_ul (second attempt, 2,300 µm core). The lmt_dl builds among them took their port budgets from the netlist of an intermediate revision, which differ from this revision's by less than each build's slack (not timed again). llr_buffer_dl, leaf_eval and child_sort passed on earlier revisions, before port budgets, and have not been routed again. csr_dl missed its first attempt (global routing overflow around its result queue macro), and its second attempt, with a wider macro halo, was in detailed routing at the cut, as were search_cand, axi_mgr and code_ctor_dl. crc_unit, path_mgr and msg_rows missed in an earlier round with the constraints' own port delays (msg_rows's second attempt, with a wider halo, is set up and not run). Of the other 35 builds, 13 were started in this round and not finished, and 22 have had no layout run on this revision, so the routed builds do not cover the block, and there is no release version.
- Gate-level checks: `make gl-top` passes. The L = 8 searches of low_half_then_bit_zero_list_size_8 (2,031 cycles) ran on this revision's make synth netlist of lmt_dl in Icarus, in 1,579 s on a loaded machine. Started from X in Icarus, the netlists of 29 builds of this revision leave reset with every control output known (`make gl-reset-<build>`): reset_sync, llr_ingest and csr_ul routed, and csr_dl, axi_mgr, the four clocked parts of the search controller, code_ctor_dl, core_idle, pm_ctrl, crc_cols_ctrl, llr_ctrl_dl, ch_pack (whose two flags now have a reset), llr_ctrl, crc_unit, leaf_reduce, result_writer, result_writer_dl, tree_seq, psum_log, pm_lane, pm_commit, survivor_sel, path_mgr, child_sort, code_ctor and crc_unit_dl synthesized, which is every build with a reset but one. rate_recovery fails: rr_ch_wr_half, rr_ch_wr_acc and rr_fe_llr_done_id come from registers without a reset that load with their stage's payload, and stay unknown for six to seven cycles after the reset is released, while the enables and valids that qualify them are known. They need a reset like ch_pack's flags. psum_ptr has no control output to check, and the other builds have no reset. The whole tops passed this check on the make synth netlists of an earlier revision (9 control outputs of lmt_dl and 16 of lmt_ul, none unknown, `make gl-reset-lmt_dl` and `-lmt_ul`), and have not been checked on this revision's, which take about 10 GB each in Icarus.
- `make synth` times the netlist after OpenROAD has buffered it for fanout only (no placement and no timing repair), so the raw slack before buffering, which the report keeps as one line, means little. Reset recovery and removal are not checked before placement, and the constraints cut every path from rst_n.
- `bash .ci/run` on a clean clone of this revision's RTL and tests (CI=true, no HOME), run under `taskset -c 0-3` while the other four cores carried layout and gate-level runs, took 2,931 s: lint 23 s, test 2,312 s for 453 tests (elaboration beside it), formal 131 s, coverage report 4 s and mutants 454 s (29 killed, M17 and M36 waived). On two cores it was last timed on an earlier revision, at 4,451 s (test 2,442 s, formal 315 s, coverage 863 s, mutants 805 s), inside CI's 120 minutes but far from the half hour CI aims at, and three stages have been shortened since. The test stage now runs with `LMT_COVERAGE=1`, so the top-level cases run once, on the coverage builds, and the coverage stage only reports their data. Side by side on two cores each, at a load average that fell from 37 to 15 on eight cores, `make test-top` on the plain builds took 3,451 s (1,609 s of CPU) and `make coverage` 3,586 s (1,877 s of CPU, of which the report is about 10 s), so CI saves about the first figure and its top-level cases take about 4 % longer. The proofs run two at a time, the longest first: back to back on two cores at a load average of about 25, `make formal` took 823 s and `make -j2 formal` 479 s. M05 is now killed by a directed test, and `syn/mutants/run.py --ids M05` took 43 s instead of 473 s, with the plain downlink top already in ccache. In CI no plain build of a top is left in ccache, so M05 builds one first, and the mutant runner starts only one row of each test file in its first round, so that the second downlink row reuses its objects. Most of the remaining time is in the test stage. Its Verilator builds took about 1,500 s of the previous 2,442 s (summed over 29 builds that overlap with simulations), and a core simulation spends about half its time in the Verilated model. A build of the 512 core with OPT_FAST at -O1 instead of -Os took 125 instead of 146 s of CPU, and its list_random_l8 case ran in 27 to 36 s of CPU against 30 to 36 s, which has not been tried on the whole suite.
- With ilv = 1, rate recovery ends about T²/32 cycles after the last beat (82, 121 and 550 cycles at E = 1,060, 1,600 and 8,192), because rows are gathered only once complete, at the rate the channel memory takes them.
- Punctured and shortened uplink jobs can trail the fetch by up to (N - E)/8 cycles.
- The trace monitor does not follow one job: ring index 0 of test_ul_control[status_priority_and_exokay] (K = 120, E = 1,600, ilv = 1), whose LLR reads end in SLVERR. Its fetch stopped at the first error, so as the first job after reset it decoded buffer entries that were never written, which the specification leaves undefined. The monitor reads its per-cycle signals through a private handle of cocotb 2.1.0, which .ci/run pins.
- A job's tables wait for the result writer of the job two places earlier to release its table half, which can stall a job after a very short decode. The schedule builder starts only after the information scan, about K/8 cycles later than it could.
- Bit-leaf decoding at L = 1 got slower with the list PM unit (2,143 to 3,144 cycles at N = 1024), because every information bit now passes the two-cycle leaf reduction and a registered commit.
- The sorters and the merge network are proved apart (the merge assumes ordered inputs, which the sorter proof shows), and the survivor ranks are proved only for inputs whose valid children are distinct, which the PM unit always delivers. The pointer proof at N = 32 has no RAM stages and leaves out the 32-bit root leaf. The proof timeouts are set for a loaded machine, and the path manager proof at L = 8 takes 2.5 to 13 minutes on two cores depending on the load. At a load average of about 40 on eight cores, llr_ptr reached its 600 s timeout in a serial `make formal` and passed after 570 s in `make -j2 formal`, so a CI machine that busy can fail the formal stage on time alone.
- One line point and its branch point of rtl/ have neither a hit nor an exclusion: the schedule build stopped because its own job ended by early termination (lmt_sched_build). test_dl_cover[early_stop_during_schedule_build] aims at it without reaching it, and whether it can be reached is not settled. Four exclusions of the coverage list and one excluded cover point (the column table rebuild that waits for users) are argued from the RTL, not proved. Verilator 5.052 never counts a block that ends in a function return, so those blocks are excluded rather than measured.
- Mutants (`make mutants`): of the 37 rows of doc/mutants.rst, 29 are killed and two survive under waivers, M17 on reasoning without an equivalence proof and M36 on a Yosys SAT proof, run outside the repository and not committed, that its mutant is equivalent. M10, M14 and M16 left the table earlier, and M01, M02 and M11 left it because their lines are gone since code construction lost its column table and the RAM wrappers gained MACRO_ALWAYS. Two rows were drawn with seed 4 so that 31 rows stay in the table. M05 (the held write address) is killed by test_dl_control[write_orders], which requires every write to be answered within 24 cycles, at its first address-first write (43 s for the row on a loaded machine, against 473 s when only the 400,000-cycle watchdog caught it), and M23 (the reset value of the leaf queue read pointer) only by test_core_reset, which reads the queue registers during its reset in mid-job. M23 had been applied to the wrong copy of its repeated line since an earlier revision, because syn/mutants/run.py takes the nearest match of a row's text without a warning, and that rule is unchanged.
- In the core alone, a job whose K differs from the job ahead waits for that job's result writer to release the downlink column table and then for the 24-cycle rebuild: test_core_perf at N_MAX = 512, whose jobs change K with every N, shows schedule waits of 13 to 47 cycles (make perf). Through lmt_dl this does not happen (see the next entry).
- lmt_dl never makes a job wait for the downlink column table: the search controller takes the next search only after the previous summary, which follows every candidate's release of the table. So the top-level cases that change K between overlapping searches (test_dl_tables) never reach the rebuild that waits for users, and only test_crc_cols does. The cover point for it is excluded with that reason, argued from the RTL.
- dv/tb/coverage_report.py does not report an exclusion that matches no point, so stale exclusions pass silently. Three exclusions of lmt_pkg had gone stale when the result writer's split added eight lines to the package. They are corrected, and the only miss left in the coverage row above is the schedule build point listed above (lmt_sched_build).
- The planted bug of `make planted` (doc/verification.rst) is tied to the stimulus of its test case (the decode and fork step it swaps at), so a change to that case needs the row updated. A stale row fails rather than passing.
- The result writer's frozen-map read enable depends combinationally on the traceback position. The frontier register that holds it sits in lmt_rw_compact beside the compaction, so the path stays inside that module. The read enable had +5.3 ns of slack in the unit synthesis of lmt_result_writer before the split, and has +4.68 ns in that of lmt_rw_compact (`make synth-unit`), where its worst path starts at the read pointer of the frozen-map queue.
- Initialization seeds: Verilator runs an asynchronous reset only at an edge, so both top-level environments drive rst_n high at time 0 and low from 1 ps, start clk low at 2 ps, and under Verilator start the stages of the reset synchronizer deasserted, which gives the synchronized reset an edge whatever the random initial state. Before this, with `LMT_INIT_SEED=6` the synchronized reset of lmt_dl started low with no edge to come, and test_dl_search[low_half_then_bit_zero_list_size_8] failed at the first clock edge (bvalid high while rst_n is low, and the ingest's a_no_ready_in_reset). Every top-level case except the soak cases was then run with seeds 3 to 8 (`LMT_INIT_SEED=n make test-top JOBS=2`). Every lmt_dl case passed under every seed, and so did every lmt_ul case under seeds 5, 6 and 7. Under seeds 3, 4 and 8 every lmt_ul case failed at time 0, because the in-reset checks of lmt_csr_ul_chk and lmt_axi_mgr_chk, sampled on the falling clock edge, saw a falling edge in Verilator's first evaluation of the random initial state, before any rising edge in reset had cleared the flip-flops. Those checks now wait for the first rising edge in reset, like the checkers' other assertions. With that change, test_ul_jobs[firmware_example] and test_dl_search[list_size_8] pass under seeds 3, 4 and 8. The whole set of top-level cases has not been run again under those seeds.
- The specification bounds lmt_dl's early drop at 8 cycles from the drop to the next candidate's first decode step, when that candidate's preparation is done. No test measures or asserts that bound, so it is a design figure only.
- Verilator's lint-only mode does not report inferred latches. The simulation builds of the tests do, and fail on them.

## Test inputs and py3gpp

Encoded test inputs come from py3gpp 0.6.0, whose tables also feed the generated ROMs. That version has no DCI encoder, no puncturing or shortening adjustment of the frozen set, no rate matching below N and no coded-bit interleaver. The testbench builds those steps itself on py3gpp's own tables.

## Uplink subset

lmt_ul covers only the uplink control payloads that need neither parity-check bits nor segmentation. 3GPP TS 38.212 gives every CRC-6 payload three parity-check bits, which are not built, so a CRC-6 job here is a code without them. Payloads that the standard segments (A ≥ 1013, or A ≥ 360 with E ≥ 1088) are rejected with an error status.

## Repository layout

| folder | contents |
|---|---|
| rtl/ | RTL, one module a file, and the file lists lmt_core.f, lmt_dl.f and lmt_ul.f |
| rtl/gen/ | generated constant tables and the script that writes them |
| rtl/chk/ | bound checker modules with the concurrent assertions, and their file lists for each top |
| dv/model/ | fixed-point Python model and its self-tests |
| dv/tb/ | cocotb testbench components shared by the tests (builds, case runs, environments, core trace monitor, coverage report) |
| dv/tests/ | top-level cocotb tests; every input is generated by the tests from py3gpp and the model, so no input files are kept |
| dv/unit/ | unit testbenches of the hardest units |
| dv/gl/ | gate-level checks of synthesized and routed netlists |
| dv/macro_models/ | simulation models of the SRAM macros, for the tests and the gate-level checks |
| doc/ | specification, architecture, verification plan, design review, mutant table and layout |
| syn/ | lint waivers, elaboration script, synthesis configuration, constraints and report script, layout builds and scripts (syn/pnr/), mutant scripts, and the deliberate test bugs of make planted (syn/planted/) |
| formal/ | SymbiYosys proofs and their harnesses |
| sw/ | register header for software |
