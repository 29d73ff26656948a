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

- Run-time K, E and CRC per job, with N from 32 to 512 (lmt_dl) or 1024 (lmt_ul), every 38.212 rate-matching mode, and the puncturing frozen prefix of 38.212 section 5.3.1.2.
- List sizes 1, 2, 4 and 8 per job. Both child lists are sorted by an eight-input network and merged by Batcher's odd-even merge network, pruned to the first eight outputs, in two pipeline stages, then renormalized to the best path. The survivor set comes a cycle early from L split comparisons at the job's list size. A fork step takes three cycles and the next step starts from the survivor set.
- Special leaves: rate-0 of any size, repetition, single-parity-check and rate-1 up to 32 bits, with the leaf sums and the three smallest magnitudes reduced in the step that produces the leaf's LLRs. SPC and R1 leaves take two fork steps.
- Code construction from generated 38.212 tables, double-buffered with a user count per half and reused when consecutive jobs share a code. The leaf schedule is built at one leaf a cycle, and a job can start on a schedule that is still being built.
- Rate recovery at eight LLRs a cycle with saturating soft combining, zero fill for punctured and +127 for shortened positions, into a double-buffered channel memory of 64-LLR rows that takes at most two row writes and gives two row reads a cycle per half.
- 64 min-sum PEs in eight groups shared by the active paths, path LLRs of every stage of 32 or more in eight banks of SRAM macros, odd and even stages apart, with copy-on-write pointers for eight slots, per-slot partial sums updated in a leaf's last cycle, double-buffered message rows and slot log in SRAM macros, so the traceback of one job overlaps the decode of the next.
- Per-path CRC-24C with the RNTI mask, CRC-11 and CRC-6, failed paths marked at the distributed checks, early termination on the interleaved CRC, CRC-aided final choice with a PM gap. The downlink keeps one copy of its syndrome columns and payload indices for the current K, shared by a search's candidates. The uplink needs no table, because its CRC unit steps a running column of x^-1 per information bit.
- lmt_dl: search descriptor through AXI4-Lite, LLR packets on AXI4-Stream bound to their search by tag, candidate dispatch by span end, shared LLR reuse within a search, early drop, a duplicate check against the search's first eight hits, hit records and exactly one summary per search, missing-packet closing.
- lmt_ul: descriptor ring walk with prefetch, jobs handed to the core at validation so code construction runs during the LLR fetch, LLR fetch with up to four bursts in flight, the coded-bit interleaver (ilv = 1) for every E up to 8,192, result and status write-back in ring order overlapping the next job, halt and restart on AXI errors.

## Status

Both tops decode at list sizes 1, 2, 4 and 8 with special leaves, bit-exactly against the model in every record. A trace monitor also compares every leaf LLR, selection, leaf metric and the CRC state of every list position with the model's trace, in the core testbench and in every job of every top-level test but one, whose LLRs the specification leaves undefined. Both cycle targets are met in simulation, and the fixed-point model meets the BLER target at the three (K, E) pairs of the requirements. The four SymbiYosys proofs pass, coverage is above its target and every listed cover point is hit. The full-size synthesis of both tops has no failing path at the slow corner before placement. The layout is routed unit by unit, and 26 of its 45 builds pass on this revision, so there is no release version yet (see the known issues). `lmt_core` keeps a build parameter `SPECIAL_LEAVES` (default 1). With 0 it decodes with bit leaves only, which the core testbench uses as a second configuration. Its parameter `CRC_ILV` is 1 in lmt_dl, whose jobs all have the interleaved CRC-24C, and 0 in lmt_ul.

## Running the checks

```
make lint test elab formal coverage
```

`lint` runs Verilator `-Wall` and slang on both tops and checks that the generated tables match their generator. `test` runs the model, unit and top-level tests in one pytest run. `elab` has Yosys look for latches, combinational loops and undriven or multiply driven nets. `formal` runs the SymbiYosys proofs in formal/ (`make -j2 formal` runs two at a time, the longest first), and `coverage` runs the top-level tests again on coverage builds of both tops and fails below 90 % of line or branch points or when a cover point of the test plan is missed. `bash .ci/run` installs the packages it needs (pinned Python versions, and ccache with apt when it is missing), then runs these five targets and `make mutants`, with as many workers, proofs and mutant copies at a time as the machine has cores. Its test stage runs `make test` with `LMT_COVERAGE=1`, so the top-level cases run once, on the coverage builds, and its coverage stage is `make coverage-report COVERAGE_JUNIT=build/pytest/test.xml`, which reports the data that run left and fails when a top-level case of the run left none. Verilator, slang, Yosys and SymbiYosys must already be on PATH, and eqy for `make mutant-proofs`.

These run outside CI. `make perf` runs the cycle measurements, `make soak` the long random runs of both tops (Verification plan, Soak) and `make bler` the bit-error-rate comparison (about four minutes on six workers). `make synth` runs the OpenROAD flow's synthesis of both tops at full size on IHP SG13G2 and times the netlist at the slow corner after fanout buffering (`make -j2 synth` runs the two tops side by side, and `make synth-unit UNIT=<module>` runs the same steps on one unit). `make pnr` runs the layout builds of syn/pnr/builds.mk on the port budgets committed in syn/pnr/budgets (`make pnr-budgets-<top>` writes them from a `make synth` netlist), and `make gl-reset` and `make gl-top` run the gate-level checks (Layout). `make mutant-proofs` proves the surviving rows of the mutant table equivalent to the RTL with eqy (Mutants), and `make sweep` runs the model checks that sweep every downlink code (the schedule build's margin over early termination). `make planted` applies each deliberate test bug of syn/planted/bugs.toml to its own copy of the tree and passes only when the named test fails on the named check (Verification plan, Planted bugs). The synthesis and layout targets need `FLOW_HOME` (the OpenROAD flow scripts) and `PDK_ROOT` (a folder holding ihp-sg13g2).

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
| coverage of rtl/ by the 146 top-level cases, line / branch points, 74 points excluded with reasons, none of them hit (`make coverage`, as the test and coverage stages of `bash .ci/run`) | 883 of 883 (100 %) / 1,593 of 1,593 (100 %) | 90 % |
| the test plan's cover points, two excluded with their reasons (`make coverage`) | 120 of 120 hit | every point |
| SymbiYosys proofs (`make formal`): sorter order and permutation (BMC of 3 steps, every input), exact merge and split set at L = 4 (BMC of 4 steps, every input), path manager list map at L = 1 to 8 (k-induction of depth 3, unbounded), copy-on-write pointers at N = 32 (PDR, unbounded) | 4 of 4 pass, 479 s with `make -j2 formal` on two cores at a load average of about 25 | all pass |
| full-size synthesis of lmt_dl (`make synth`): cells, flip-flops, SRAM macros, area with macros | 732,445 cells, 43,313 flip-flops, 70 macros of 4.06 mm², 12.48 mm², against about 14 to 15 mm² that the architecture expects | none |
| the same for lmt_ul | 796,759 cells, 47,074 flip-flops, 78 macros of 4.68 mm², 13.80 mm², against about 16 to 18 mm² that the architecture expects | none |
| largest units, lmt_dl / lmt_ul (`make synth`, area with macros, every unit in Lumut-SCL microarchitecture, Area by unit) | path LLR and channel memory 4.32 / 5.49 mm² (of which the channel memory 1.55 / 2.70 mm²), partial sums and message rows 2.09 / 2.75 mm², PM unit with survivor selection 1.00 / 0.99 mm², code construction with the downlink column table 1.18 / 0.77 mm², LLR buffer 0.92 / 1.38 mm² | code construction at most 1.5 mm² (architecture) |
| lmt_dl, slow-corner setup slack at 15.625 ns after fanout buffering, before placement (`make synth`): worst / register to register / input to register / register to output | +3.88 / +4.55 / +6.15 / +3.88 ns, no failing endpoint, no input-to-output path | no negative slack |
| lmt_ul, the same (`make synth`) | +4.53 / +4.53 / +7.14 / +6.82 ns, no failing endpoint, no input-to-output path | no negative slack |
| layout builds that pass with every net routed, no router DRC violation and no negative setup or hold slack at the slow and fast corners (`make pnr`, each build in Layout, Results) | 26 of 45 on this revision | all 45 |
| synthesized or routed build netlists that leave reset from X with every control output known (`make gl-reset`) | 30 of the 30 builds with a reset and a control output | all |
| the whole tops on their `make synth` netlists, the same check (`make gl-reset-lmt_dl`, `make gl-reset-lmt_ul`) | 9 and 16 control outputs, none unknown | all known |
| one L = 8 search test (low_half_then_bit_zero_list_size_8, 2,031 cycles) on the `make synth` netlist of lmt_dl in Icarus (`make gl-top`) | passes, 228 s of simulation | passes |
| mutant table, 31 rows (`make mutants`, in CI) | 29 killed, M17 and M36 proved equivalent (`make mutant-proofs`) | every row killed, or proved equivalent, at most two waived |
| lmt_dl, first decode step of the next candidate after an early drop with its preparation done | asserted in every simulation of the core (`make test`), and reached at the bound by `make coverage` (363 of 461 drops with the next candidate prepared, all 363 at 8 cycles) | 8 cycles (specification) |

The decode cycles come from `test_core_perf` in dv/unit/core (uplink codes, one code per N, schedule waits 3 cycles on the first job after reset and none after it). The search-mix and uplink figures come from `test_dl_search[perf_search_mix_target]` and `test_ul_perf[perf_target]`. In `make synth` the worst paths start at the result queue macro in lmt_dl (register to output through the AXI4-Lite read data) and in the leaf reduction in lmt_ul (register to register).

`make bler` runs the fixed-point model and a floating-point CA-SCL decoder, both at L = 8, on the same noise (AWGN, QPSK), and steps Es/N0 by 0.25 dB until both curves cross BLER 1e-2, where the loss is read by log-linear interpolation. The points around the crossing, with special leaves:

| (K, E) | Es/N0 (dB) | BLER fixed point | BLER floating point | crossing, fixed / floating (dB) |
|---|---|---|---|---|
| (64, 432), puncturing | −4.50 / −4.25 / −4.00 | 0.0185 / 0.0114 / 0.0059 | 0.0167 / 0.0084 / 0.0049 | −4.20 / −4.31 |
| (140, 240), shortening | +2.50 / +2.75 / +3.00 | 0.0437 / 0.0209 / 0.0073 | 0.0391 / 0.0182 / 0.0060 | +2.93 / +2.88 |
| (120, 1,600), repetition | −7.50 / −7.25 | 0.0194 / 0.0097 | 0.0144 / 0.0064 | −7.26 / −7.39 |

The payload check of each frame is the model's own (CRC and payload against the one sent). At high SNR, test_ul_jobs[py3gpp_sc_reference] also decodes repetition jobs at N = 512 and 1024 with py3gpp's own SC decoder and requires its payload and the block's to equal the one sent.

## Known issues

- Layout (`make pnr`): 26 of the 45 builds pass on this revision, so the routed builds do not cover the block and there is no release version (Layout, Results, gives every build's state).
- csr_dl routes with 0 DRC and every net on its third attempt, but misses hold by 0.071 ns (slow corner) and 0.022 ns (fast) at one endpoint, the address of the result queue macro.
- msg_rows and psum_slot missed on their second attempts: msg_rows was stopped in global routing with overflow between its macros, and psum_slot had −0.007 ns setup after global routing before it was stopped in detailed routing.
- pm_commit routes with 0 DRC on its first attempt but misses fast-corner hold by 0.060 ns at its pm_dp_commit output ports, and llr_ctrl (stopped in detailed routing) and llr_ctrl_dl (stopped in placement) have had one attempt.
- code_ctor, code_ctor_dl, search_cand and leaf_reduce have had one attempt on this revision, stopped in routing, and crc_unit one on an earlier revision, which missed setup on a port-to-port path that the port budgets now relax.
- pe_array, psum_ptr, result_writer_dl, result_writer, rate_recovery and ch_slice have had no run to the end on this revision, and crc_unit_dl and llr_slice no run at all.
- The lmt_dl builds that passed on an intermediate revision took their port budgets from its netlist and have not been timed again with this revision's, which are at most 0.23 ns tighter, less than each build's slack.
- Port budgets are one sample of the top's timing: a second `make synth` of this revision gave budgets that differ by up to 0.5 ns on most builds and are 4.6 ns tighter on one port of pm_ctrl, so a build that passes on the committed budget can miss on another.
- The path LLR bank builds need a 100 µm macro halo, because with 70 µm OpenROAD's global router stopped with GRT-0183 (a heap underflow) in its incremental route after hold repair.
- Both tops are routed only unit by unit, because each is well over 40,000 cells and has no N_MAX parameter for a reduced build, so the wires between units are routed by no build.
- leaf_reduce (43,320 cells) is a little over the 40,000-cell build size and is built whole, because it is one module.
- psum_ptr has a reset but no control output, so the gate-level reset check has nothing to look at in it.
- `make synth` times the netlist after fanout buffering only, before placement and timing repair, so its slack is an estimate.
- Reset recovery and removal are timed nowhere, because the constraints of `make synth` and of every layout build cut every path from rst_n.
- The channel memory stays in flip-flops by design and is the largest array outside the macros (1.55 mm² in lmt_dl, 2.70 mm² in lmt_ul).
- The downlink column table (5,040 bits of columns, 1,344 bits of payload indices) is in registers, 0.75 mm² with its walk, because the CRC unit reads eight columns a cycle.
- The path LLR banks sit on 64 x 64 macros whatever their fill, so the even banks of both tops leave 62 % of their macros empty and lmt_dl's odd banks 75 %.
- With ilv = 1, rate recovery ends about T²/32 cycles after the last beat (82, 121 and 550 cycles at E = 1,060, 1,600 and 8,192), because rows are gathered only once complete.
- Punctured and shortened uplink jobs can trail the fetch by up to (N - E)/8 cycles, because the fill positions are written first.
- A job's tables wait for the result writer of the job two places earlier to release its table half, which can stall a job after a very short decode.
- The schedule builder starts only after the information scan, about K/8 cycles later than it could.
- Bit-leaf decoding (`SPECIAL_LEAVES = 0`) at L = 1 takes 3,144 cycles at N = 1024, about three cycles a bit, because every information bit passes the two-cycle leaf reduction and a registered commit.
- In the core alone, a job of another K waits for the release of the downlink column table and its 24-cycle rebuild (schedule waits of 13 to 47 cycles in test_core_perf, `make perf`).
- lmt_dl never reaches that rebuild wait, because the search controller takes a search only after the summary of the one before, so only test_crc_cols exercises it and its cover point is excluded.
- The early-drop bound has no margin, because the shortest path from a drop to the next candidate's first step is eight cycles, so any added stall would miss it.
- No test has an early drop while decisions are still queued in the PM unit or while the result queue is full, so the bound is argued there, not measured.
- The trace monitor does not follow ring index 0 of test_ul_control[status_priority_and_exokay], because its failed fetch left buffer entries unwritten, whose LLRs the specification leaves undefined.
- The schedule build stopped by its own job's early termination (lmt_sched_build) cannot happen with special leaves, so its coverage point is excluded on an argument summed over every downlink code (`make sweep`) and is reached only in the bit-leaf core testbench.
- Four coverage exclusions and the excluded cover point of the column table rebuild are argued from the RTL, not proved.
- Blocks that end in a function return are excluded from coverage rather than measured, because Verilator 5.052 never counts them.
- dv/tb/coverage_report.py does not report an exclusion that matches no point, so a stale exclusion passes silently.
- The sorters and the merge network are proved apart, because a proof of both together did not finish, and the merge proof assumes ordered inputs.
- The survivor ranks are proved only for inputs whose valid children are distinct, which the PM unit always delivers.
- The pointer proof at N = 32 has no RAM stages and leaves out the 32-bit root leaf.
- The proof timeouts are set for a loaded machine, but at a load average of about 40 on eight cores llr_ptr reached its 600 s timeout in a serial `make formal`, so a busy CI machine can fail the formal stage on time alone.
- The eqy proof of mutant M17 holds only with lmt_search_rec driving the search start, so it must be run again after a change to that module.
- The planted bug of `make planted` is tied to the stimulus of its test case, so a change to that case needs the row updated (a stale row fails).
- The lmt_ul top-level cases have not all been run again under initialization seeds 3, 4 and 8 since their checkers' in-reset checks were changed.
- Verilator's lint-only mode does not report inferred latches, so only the simulation builds of the tests and `make elab` catch them.
- Coverage may count evaluations of the random initial state before reset: with the public signal list, test_dl_search[list_size_8] hits the pass-through branch of the PE array, which it did not before, and the cause was not confirmed.
- A descriptor read that answers OKAY in the drain after a halt still has its job's LLRs fetched and decoded before the job is dropped, which lengthens the drain.
- No test checks that no descriptor after a failed one is read before the halt shows; the specification does not forbid such a prefetch.
- The 64-cycle summary bound of a search closed for a missing packet is checked only by three test_dl_control cases, none with a search ahead.
- Search cycles in the summary are checked within a range of a few cycles, not exactly.
- The model's uplink run() defaults to ilv_supported=False and then returns a status 0x12, which the specification does not have. The testbench always passes True.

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
