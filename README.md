# Lumut-SCL: 5G NR polar list decoder

Lumut-SCL is a CRC-aided successive-cancellation list decoder for 5G NR polar codes, written in SystemVerilog for IHP SG13G2 at 64 MHz. The code is a run-time property of each job: list size 1, 2, 4 or 8, mother code length 32 to 1024 and any 3GPP TS 38.212 rate-matching mode (puncturing, shortening, repetition). Two variants share one decoder core. lmt_dl serves a UE modem and decodes a whole downlink control search space from one descriptor. lmt_ul serves a base-station receiver and walks a ring of uplink control jobs in memory. A fixed-point Python model is the bit-exact reference for every decision, metric and result.

This is release 1.2, which the VERSION register reports as 0x00010002. Its new feature is SCL bit-flip retry in the decoder core, so both tops and both core counts of lmt_dl have it. A job that fails its CRC is decoded again from the start, up to `flips` times (0 to 8, set per search in lmt_dl and per descriptor in lmt_ul), and each retry keeps the other survivors at one of the fork steps where the first decode was least sure. With `flips = 0` the block decodes as release 1.1 bit for bit. Its cycle counts are those of release 1.1, except that lmt_ul's jobs with the coded-bit interleaver at N ≥ 512 finish sooner with the wide row gather, and that a downlink search that decodes nothing reports its search cycles as the interface specification defines them. The second decoder core of release 1.1 is the default in lmt_dl (`CORES = 2`), and the one-core lmt_dl of release 1.0 stays a tested configuration. Every feature is built and tested at the top level, and no data corruption or hang is known. The layout on the current port budgets is not complete, which Known issues lists.

```
  lmt_dl                                       lmt_ul

  AXI4-Lite         AXI4-Stream                AXI4-Lite      AXI4 manager
      |                  |                         |               ^
  +---v------+     +-----v------+              +---v----+   +------v------------+
  | csr_dl   |<--->| llr_ingest |              | csr_ul |<->| axi_mgr           |
  | job and  |     +------------+              +--------+   | ring walk,        |
  | result   |       |        |                             | LLR fetch,        |
  | queues   |       |        v                             | write-back        |
  +----------+       |  +------------+                      +-------------------+
    ^     |          |  | llr_buffer |                        |     |          ^
    |     v          v  +------------+                        |     v          |
  +-------------------+      |                                | +------------+ |
  | search_ctrl       |      |                                | | llr_buffer | |
  +-------------------+      |                                | +------------+ |
    ^     |                  |                                |     |          |
  +-------------------+  +----------+                         |     |          |
  | core_dispatch     |  | llr_port |                         |     |          |
  +-------------------+  +----------+                         |     |          |
    ^     |                  |                                |     |          |
  results jobs             LLRs                             jobs  LLRs     results
    |     |                  |                                |     |          |
   to and from two lmt_core (one with CORES = 1)       to and from one lmt_core


  lmt_core

      jobs              LLRs
        |                 |
        v                 v
    code_ctor -----> rate_recovery
    frozen map            |
        |                 v
        |             llr_mem  <------------+
        v             channel memory,       |
    tree_seq  ----->  path LLR banks        |
    leaf schedule,        |                 |
    F and G steps         v                 |
                      pe_array  ------------+
                      64 PEs     <--------- psum
                          |                 partial sums,
                          v                 message rows,
                      leaf_reduce           slot log
                          |                   ^     |
                          v                   |     |
                      pm_unit  ---------------+     |
                      sorters, merge,               |
                      path manager                  |
                          |                         |
                          v                         v
    crc_cols (dl) --> crc_unit  ----------> result_writer ---> results
```

The names are RTL modules without their `lmt_` prefix. Each top has one clock and one active-low asynchronous reset, whose release lmt_reset_sync synchronizes. In the core, code construction and rate recovery prepare job n+1 while the tree sequencer steps job n through the path LLR memory, the PE array, the leaf reductions, the PM unit and the CRC unit, and the result writer traces job n-1 back. The LLR memory holds the double-buffered channel memory and the path LLR banks, and the PE array reads both. Only lmt_dl has crc_cols, the CRC column table that code construction builds for the interleaved CRC. lmt_dl hands its cores one job per candidate and turns their results into hit and summary records in the result queue of csr_dl. With two cores, core_dispatch commits each job to one core, preferring the core that already holds the candidate's LLRs, and returns the results in dispatch order, and llr_port gives the LLR buffer's read port to one core's span at a time, so the records are those of one core. lmt_ul writes each result and status word back to memory.

| module | parameter | value |
|---|---|---|
| lmt_dl | `CORES` | 2 (default) decoder cores behind one search controller, or 1, the datapath of release 1.0 |
| lmt_dl, lmt_ul | `IHP_MACRO` | 0 (default) simulates the RAM wrappers as arrays, 1 maps them onto SG13G2 SRAM macros (`make synth`, `make pnr`) |
| lmt_core | `N_MAX` | 512 in lmt_dl, 1024 in lmt_ul |
| lmt_core | `CRC_ILV` | 1 in lmt_dl, whose jobs all use the interleaved CRC-24C and the column table crc_cols, 0 in lmt_ul |
| lmt_core | `SPECIAL_LEAVES` | 1 (default). With 0 the core decodes with bit leaves only, which the core testbench runs as a second configuration |

The interface specification gives the ports, registers and records. sw/lmt_regs.h has the register map for software, and the testbench reads its offsets and fields from that header.

## Features

- Run-time K, E and CRC per job, with N from 32 to 512 (lmt_dl) or 1024 (lmt_ul), every 38.212 rate-matching mode, and the puncturing frozen prefix of 38.212 section 5.3.1.2.
- List sizes 1, 2, 4 and 8 per job. Both child lists are sorted by eight-input networks and merged by Batcher's odd-even merge, pruned to eight outputs, in two pipeline stages, then renormalized to the best path. A fork step takes three cycles.
- Special leaves: rate-0 of any size, and repetition, single-parity-check and rate-1 up to 32 bits, reduced in the step that produces the leaf's LLRs. SPC and R1 leaves take two fork steps.
- Code construction from generated 38.212 tables, reused when consecutive jobs share a code. The leaf schedule is built at one leaf a cycle, and a job can start on a schedule that is still being built.
- Rate recovery at eight LLRs a cycle with saturating soft combining, zero for punctured and +127 for shortened positions, into a double-buffered channel memory of 64-LLR rows.
- 64 min-sum PEs in eight groups shared by the active paths. Path LLRs of every stage of 32 or more sit in eight banks of SRAM macros with copy-on-write pointers for eight slots. Message rows and the slot log are double-buffered, so the traceback of one job overlaps the decode of the next.
- Per-path CRC-24C with the RNTI mask, CRC-11 and CRC-6, early termination on the interleaved CRC, and a CRC-aided final choice with a PM gap.
- lmt_dl: search descriptors through AXI4-Lite, LLR packets on AXI4-Stream bound to their search by tag, candidate dispatch by span end, shared LLR reuse, early drop, a duplicate check against the first eight hits, and exactly one summary per search, also for a search whose packet never comes.
- lmt_dl with two decoder cores: one token at a time to a free core, and when both are free to the one that holds the candidate's channel LLRs or else to core 0, a route FIFO of 12 that restores dispatch order, the LLR buffer's read port shared span by span with the older token first, CAPS[11:9] with the core count and STATUS.busy while either core works.
- Bit-flip retry (shifted pruning, SC-flip at L = 1) with `flips` from 0 to 8 per job. The first decode records the fork steps that discard children, with the PM gap at the split, in an eight-entry list of the smallest gaps. Retry t repeats the decode and at the t-th of those steps keeps the L worst valid children, through the same sorters and merge with complemented keys. The hit record and the uplink result carry the attempt number, and the decode cycles count every attempt. `CFG[11:8]` (lmt_dl), descriptor word 0 [47:44] (lmt_ul) and `CAPS[15:12]` hold the new fields.
- lmt_ul: descriptor ring walk with prefetch, up to four LLR bursts in flight, the coded-bit interleaver (ilv = 1) for every E up to 8,192, write-back in ring order overlapping the next job, and halt and restart on AXI errors.

### Uplink subset

lmt_ul covers only the uplink control payloads that need neither parity-check bits nor segmentation. 38.212 gives every CRC-6 payload three parity-check bits, which are not built, so a CRC-6 job here is a code without them. Payloads that the standard segments (A ≥ 1013, or A ≥ 360 with E ≥ 1088) are rejected with an error status.

## Running the checks

The test command is `make test`, which is also the test stage of CI, and plain `make` runs `make lint test elab`. `JOBS=n` sets the pytest workers (one per core by default, `JOBS=0` for one process). One case runs with `python3 -m pytest -p no:cacheprovider dv/tests/test_dl_search.py -k smoke`.

| target | what it does | in CI |
|---|---|---|
| `make lint` | Verilator `-Wall` and slang on both tops with their checkers, and `make lint-tables`, which checks that the generated tables match their generator | yes |
| `make test` | the model, unit and top-level tests in one pytest run, all but the soak, sweep and bler cases (`make test-model`, `make test-unit` and `make test-top` run one group) | yes |
| `make elab` | Yosys reads both tops and looks for latches, combinational loops and undriven or multiply driven nets | yes |
| `make formal` | the SymbiYosys proofs and cover runs of formal/, one run a file (`make -j2 formal` runs two at a time, the longest first) | yes |
| `make coverage` | the top-level tests again on coverage builds of both tops, counted from the first reset release, failing below 90 % of line or branch points, on an exclusion that matches no point or a point that was hit, or on a missed cover point | as `make coverage-report` |
| `make mutants` | each row of the mutant table on its own copy of the tree, against the test the row names | yes |
| `make perf` | the cycle measurements, which `make test` also runs | within `make test` |
| `make soak` | the long random runs of both tops (Verification plan, Soak) | no |
| `make bler` | the BLER comparison of the model against floating-point CA-SCL, and the retry's gain and false alarms, about twelve minutes on two workers | no |
| `make sweep` | the model checks that sweep every downlink code | no |
| `make perf-sweep` | lmt_ul jobs at N = 1,024 and L = 8, each alone on an idle engine, over every repetition K, punctured and shortened codes, the interleaver's triangle sizes up to E = 8,192 and CRC-6 at its largest N, with every record against the model, failing on an N = 1,024 job over 1,600 cycles (Verification plan, Targets), about 19 minutes on two workers | no |
| `make planted` | each deliberate test bug of syn/planted/bugs.toml on its own copy, passing only when the named test fails on the named check (Verification plan, Planted bugs) | no |
| `make mutant-proofs` | eqy proofs that the surviving mutants are equivalent to the RTL (Mutants) | no |
| `make synth` | the OpenROAD flow's synthesis of both tops at full size with the SRAM macros, timed at the slow corner after fanout buffering (`make synth-unit UNIT=<module>` for one unit) | no |
| `make pnr` | the layout builds of syn/pnr/builds.mk, unit by unit, on the port budgets in syn/pnr/budgets (`make pnr-budgets-<top>` writes them from a `make synth` netlist) | no |
| `make gl-reset`, `make gl-reset-<top>`, `make gl-top` | gate-level checks in Icarus. Every build netlist with a reset and both whole tops must leave reset from X with their control outputs known, and one lmt_dl search test and two lmt_ul jobs, with and without the coded-bit interleaver, must pass on the tops' `make synth` netlists (`make gl-top-<top>`, Layout, Gate-level checks) | no |

`bash .ci/run` installs the pinned Python packages (and ccache with apt when it is missing) and runs `make lint`, `make test` with `LMT_COVERAGE=1` and `make elab` beside it, `make formal`, `make coverage-report COVERAGE_JUNIT=build/pytest/test.xml` and `make mutants`, with one worker, proof or mutant copy per core. Because the test stage runs the top-level cases once on the coverage builds, the coverage stage only reports the data they left, and it fails when a top-level case left none. Verilator, slang, Yosys and SymbiYosys must be on PATH, eqy for `make mutant-proofs` and Icarus for the gate-level checks. The synthesis, layout and gate-level targets need `FLOW_HOME` (the OpenROAD flow scripts) and `PDK_ROOT` (a folder holding ihp-sg13g2).

Encoded test inputs come from py3gpp 0.6.0, whose tables also feed the generated ROMs. That version has no DCI encoder (nrDCIEncode), no puncturing or shortening adjustment of the frozen set, no rate matching below N and no coded-bit interleaver, so the testbench builds those steps itself on py3gpp's own tables. Every input is generated by the tests, so no input files are kept.

## Measured results

Both tops decode bit-exactly against the model in every record, at list sizes 1, 2, 4 and 8 with special leaves. A trace monitor on the core also compares every leaf LLR, selection, leaf metric and the CRC state of every list position with the model's trace, in the core testbench and in every job of the top-level tests but one (see the known issues). Cycle figures are clock cycles in simulation.

| what | measured | target |
|---|---|---|
| lmt_dl at two cores (the default), 36-candidate search mix, L = 8, special leaves, first beat to summary, early_stop = 1 / 0 (`make perf`) | 5,226 / 5,574, with 18 candidates on each core in both runs | 32,000 |
| lmt_dl at one core, the same (`make perf`) | 10,001 / 10,845 (decoder idle 82, schedule waits 4) | 32,000 |
| two-core figure against the one-core figure of the same run, early_stop = 1 / 0 (`make perf`) | 52.3 % / 51.4 % | at most 60 % |
| lmt_ul, idle core, L = 8, last LLR beat to result write response, (K, E) = (120, 1,600, ilv = 1), (370, 1,600), (512, 1,060) (`make perf`) | 767 / 1,270 / 1,400 | 1,600 |
| lmt_ul, the same jobs back to back (`make perf`) | 767 / 1,735 / 2,935 | reported only |
| lmt_ul, idle core, L = 8, last LLR beat to result write response at the largest E with the interleaver, E = 8,192, ilv = 1, CRC-11, at K = 370 and at K = 361, the slowest decode below the segmentation limit (test_ul_perf[perf_ilv_largest_e_k370] and [perf_ilv_largest_e_slowest_k], `make perf`) | 1,530 / 1,540 (decode 1,206 / 1,215) | 1,600 |
| lmt_ul, idle core, L = 8, last LLR beat to result write response for the slowest N = 1,024 job that `make perf-sweep` found, (K, E) = (620, 1,023), ilv = 1, CRC-11, a shortened code with the slowest decode of any N = 1,024 code, and its slowest job at E of 1,088 or more, (361, 8,133), ilv = 1 (test_ul_perf[perf_ilv_slowest_shortened] and [perf_ilv_longest_gather], `make perf`) | 1,572 / 1,542 (decode 1,459 / 1,215) | 1,600 |
| lmt_ul, 2,043 N = 1,024, L = 8 jobs one at a time on an idle engine over every repetition K, the slowest punctured and shortened codes, ilv = 0 and 1 and E up to 8,192 (`make perf-sweep`) | every record bit-exact, every job within 1,600 cycles, slowest 1,572 | 1,600 |
| lmt_dl, first decode step of the next candidate after an early drop with its preparation done | asserted in every simulation of the core (`make test`), and reached at the bound by `make coverage` (480 of 583 drops with the next candidate prepared, all 480 at 8 cycles, in the coverage data of `bash .ci/run`). test_dl_drop (`make test`) also reaches it with a decision queued in the PM unit (39 prepared drops, all at 8 cycles) and with the result queue full (57, all at 8 cycles) | 8 cycles (specification) |
| lmt_ul, the target job (K, E) = (512, 1,060) at L = 8 with flips = 8, passing at its first decode on an idle core, last LLR beat to result write response (test_ul_perf[perf_retry], `make perf`) | 1,400, as with flips = 0 | 1,600 |
| lmt_ul, the same job failing every attempt with flips = 8 (N = 1,024, L = 8, nine decodes) (`make perf`) | 12,088, of which 11,952 decode cycles (1,328 an attempt) | reported only |
| lmt_dl at two cores, the search mix with flips = 2, early_stop = 1 / 0, summary's cycle count (test_dl_perf_flips, `make perf`) | 14,382 / 15,554, 102 decodes in each run | reported only, the 32,000-cycle target is for flips = 0 |
| first decode step of a retry after the failing attempt's verdict | asserted in every simulation of the core (`make test`). The sequencer starts the retry 2 cycles after the verdict and issues its first step 4 cycles later | 8 cycles (specification) |

The search mix at both core counts is test_dl_perf, which runs it on both builds with the same stimulus and checks the bound between them; test_dl_search[perf_search_mix_target] and test_dl_one_core[perf_search_mix_target] also report the decoder's idle cycles and schedule waits at two cores and one. The figures are the summary's cycle count. The testbench's own count, from the cycle the first beat is presented to the cycle the summary is queued, is 19 cycles more (5,245 / 5,593 at two cores). The uplink jobs are test_ul_perf[perf_target]. The decode cycles per codeword below come from test_core_perf in dv/unit/core (`make perf`), on uplink codes, one code per N. The schedule waits 3 cycles on the first job after reset and none after it. No target applies to them.

| leaves, list size | N = 32 | 64 | 128 | 256 | 512 | 1024 |
|---|---|---|---|---|---|---|
| special leaves, L = 1 | 60 | 74 | 85 | 150 | 263 | 441 |
| special leaves, L = 8 | 85 | 107 | 132 | 248 | 470 | 877 |
| bit leaves (`SPECIAL_LEAVES = 0`), L = 1 | 156 | 255 | 462 | 828 | 1,664 | 3,144 |
| bit leaves (`SPECIAL_LEAVES = 0`), L = 8 | 193 | 310 | 559 | 996 | 2,031 | 3,860 |

At N = 1024 with special leaves, L = 2 and L = 4 take 615 and 697 cycles.

### Bit-error rate

| what | measured | target |
|---|---|---|
| fixed-point model against floating-point CA-SCL at L = 8, loss at BLER 1e-2, 10,000 frames a point, (K, E) = (64, 432, puncturing), (140, 240, shortening), (120, 1,600, repetition) (`make bler`) | +0.11 / +0.04 / +0.13 dB with special leaves, +0.06 / +0.01 / +0.08 dB with bit leaves | 0.3 dB |

`make bler` runs the fixed-point model and a floating-point CA-SCL decoder, both at L = 8, on the same noise (AWGN, QPSK), and steps Es/N0 by 0.25 dB until both curves cross BLER 1e-2, where the loss is read by log-linear interpolation. Channel LLRs enter the fixed-point model as round(4 x LLR) saturated to [-31, 31], where LLR is the natural-log likelihood ratio of the coded bit. The payload check of each frame is the model's own (CRC and payload against the one sent). The points around the crossing, with special leaves:

| (K, E) | Es/N0 (dB) | BLER fixed point | BLER floating point | crossing, fixed / floating (dB) |
|---|---|---|---|---|
| (64, 432), puncturing | −4.50 / −4.25 / −4.00 | 0.0185 / 0.0114 / 0.0059 | 0.0167 / 0.0084 / 0.0049 | −4.20 / −4.31 |
| (140, 240), shortening | +2.50 / +2.75 / +3.00 | 0.0437 / 0.0209 / 0.0073 | 0.0391 / 0.0182 / 0.0060 | +2.93 / +2.88 |
| (120, 1,600), repetition | −7.50 / −7.25 | 0.0194 / 0.0097 | 0.0144 / 0.0064 | −7.26 / −7.39 |

At high SNR, test_ul_jobs[py3gpp_sc_reference] also decodes repetition jobs at N = 512 and 1024 with py3gpp's own SC decoder and requires its payload and the block's to equal the one sent.

`make bler` also runs the model with flips = 8 against flips = 0 on the same noise. The gain is measured only, since the retry has no target.

| (K, E) | gain at BLER 1e-2, L = 1 | gain at BLER 1e-2, L = 8 |
|---|---|---|
| (64, 432), puncturing | +0.75 dB | +0.14 dB |
| (140, 240), shortening | +0.66 dB | +0.08 dB |
| (120, 1,600), repetition | +0.56 dB | +0.06 dB |

A blind search pays for the retry in time and in false alarms, because most of its candidates fail and every failing candidate is decoded flips + 1 times when it has candidate steps. On noise-only LLRs (the search mix at L = 8 with early_stop = 1, 72,000 candidates a run, `make bler`) the model decodes 1.00 times a candidate with flips = 0 and 9.00 times with flips = 8, and it returns 0 false hits with flips = 0 (below 4.2e-5 a candidate at 95 % confidence) and 1 with flips = 8 (1.4e-5, below 6.6e-5 at 95 %). The expected rate is about L times 2^-24 a decode, so these runs confirm the ninefold number of decodes but are too short to measure the rate itself. The search mix with flips = 2 takes 14,382 cycles at two cores against 5,226 with flips = 0 (`make perf`).

### Verification

| what | measured | target |
|---|---|---|
| coverage of rtl/ by the 259 top-level cases, line / branch points counted from the first reset release, 77 points excluded with reasons, none of them hit (coverage report of `bash .ci/run`, as `make coverage`) | 949 of 949 (100 %) / 1,680 of 1,680 (100 %) | 90 % |
| the test plan's cover points, three excluded with their reasons (`make coverage`) | 164 of 164 hit | every point |
| SymbiYosys proofs (`make formal`): sorter order and permutation (BMC of 3 steps, every input), exact merge, split set and candidate gap at L = 4 in ordinary steps and in retry steps with invalid inputs (BMC of 4 steps each, every input), the retry candidate list's order, count and contents (induction, unbounded), path manager list map at L = 1 to 8 (k-induction of depth 3, unbounded), copy-on-write pointers at N = 32 (PDR, unbounded), core router, route FIFO and merge at lmt_dl's FIFO of 12 (induction, unbounded) and at 4 (PDR, unbounded), read port at two cores (PDR, unbounded), with two cover runs | 9 of 9 proofs and 2 of 2 cover runs pass in the formal stage of `bash .ci/run` (142 s on eight cores beside three layout builds) | all pass |
| mutant table, 45 rows, six of them drawn from the retry's lines and four from the wide gather's (`make mutants`, in CI) | 43 killed, M17 and M36 proved equivalent (`make mutant-proofs`) | every row killed, or proved equivalent, at most two waived |

### Synthesis and layout

| what | measured | target |
|---|---|---|
| full-size synthesis of the two-core lmt_dl (`make synth`): cells, flip-flops, SRAM macros, area with macros | 1,382,479 cells, 80,159 flip-flops, 123 macros of 7.10 mm², 22.75 mm², against about 23 to 24 mm² that the architecture expects. Each core is about 10.30 mm² | none |
| the one-core lmt_dl of release 1.0, the same (`make synth` before the two-core revision) | 732,445 cells, 43,313 flip-flops, 70 macros of 4.06 mm², 12.48 mm² | none |
| the same for lmt_ul | 865,297 cells, 47,743 flip-flops, 78 macros of 4.68 mm², 14.63 mm², against about 16 to 18 mm² that the architecture expects. The channel memory takes 3.46 mm² of it with its sixteen write lanes | none |
| largest units of one core, lmt_dl / lmt_ul (`make synth` of release 1.0, area with macros, every unit in Lumut-SCL microarchitecture, Area by unit) | path LLR and channel memory 4.32 / 5.49 mm² (of which the channel memory 1.55 / 2.70 mm²), partial sums and message rows 2.09 / 2.75 mm², PM unit with survivor selection 1.00 / 0.99 mm², code construction with the downlink column table 1.18 / 0.77 mm², LLR buffer 0.92 / 1.38 mm² | code construction at most 1.5 mm² (architecture) |
| the two-core lmt_dl, slow-corner setup slack at 15.625 ns after fanout buffering, before placement (`make synth`): worst / register to register / input to register / register to output | +3.88 / +5.42 / +5.97 / +3.88 ns, no failing endpoint, no input-to-output path | no negative slack |
| lmt_ul, the same (`make synth`) | +5.42 / +5.42 / +7.43 / +7.13 ns, no failing endpoint, no input-to-output path | no negative slack |
| layout builds that pass with every net routed, no router DRC violation and no negative setup or hold slack at the slow and fast corners (`make pnr`, then `make pnr-recheck-<build>` on the committed files, each build in Layout, Results) | 37 of 49 on this revision's constraints and port budgets, among them every build that contains the wide gather. psum_slot misses slow setup by 0.080 ns, csr_dl has no finished route, and 10 builds have no route on this revision (Known issues) | all 49 |
| synthesized or routed build netlists that leave reset from X with every control output known (`make gl-reset`) | on the 25 routed netlists of the passing builds that have a control output (Layout, Results), none unknown. flip_list and psum_ptr have a reset but no control output. The other builds were checked on earlier revisions' netlists | all |
| the whole tops on their `make synth` netlists, the same check (`make gl-reset-lmt_dl`, `make gl-reset-lmt_ul`) | lmt_ul: 16 control outputs, lmt_dl: 9, both on this revision's netlists, none unknown (lmt_dl 3.0 minutes and 13.3 GB in Icarus, lmt_ul 1.9 minutes and 7.8 GB) | all known |
| two N = 1024 jobs at L = 8, each on an idle core after a reset, in one Icarus run on the `make synth` netlist of lmt_ul (`make gl-top-lmt_ul`): the firmware example (K = 120, E = 1,600, CRC-11, ilv = 1), whose gather reads the LLR buffer macros through both ports, and the target job (K = 512, E = 1,060, CRC-11, ilv = 0) | both pass bit-exactly on this revision's netlist, 767 and 1,400 cycles from the last LLR beat to the result's write response, as in RTL (1.1 minutes to compile and 8.7 to run, 7.8 GB peak) | passes |
| one L = 8 search test (low_half_then_bit_zero_list_size_8) on the `make synth` netlist of lmt_dl in Icarus (`make gl-top-lmt_dl`) | passes on this revision's two-core netlist, 1,673 cycles as in the RTL run (2,031 at one core on an earlier revision's one-core netlist), 1.8 minutes to compile and 6.4 to run, 13.3 GB peak | passes |

In `make synth` the worst paths start at the result queue macro in lmt_dl (register to output through the AXI4-Lite read data) and in the leaf reduction of lmt_ul (register to register, from a leaf group into the fold stage).

## Known issues

Layout and timing:

- Layout (`make pnr`): on this revision's constraints and port budgets, 37 of the 49 builds are routed and pass with recovery and removal timed (Layout, Results), among them every build that contains the wide gather (rate_recovery, ch_pack, ch_slice and llr_buffer_ul). psum_slot misses, csr_dl has no finished route, and 10 builds have no route on this revision: search_cand, search_dup, code_ctor_dl, llr_ctrl_dl, llr_slice, psum_ptr, psum_log, msg_rows, pm_lane and pm_commit. Their routed databases of earlier revisions were not kept, so they cannot be timed again on the current budget files.
- lmt_dl's port budget files are those of the previous revision's `make synth` netlist, kept so that the downlink builds routed on them stay signed off. This revision changes lmt_dl's logic only in rate recovery's gather-counter start. `make pnr-budgets-lmt_dl` on this revision's netlist, written to a side folder, gives the same ports with figures within 0.28 ns of the committed ones, but 13 of the 19 files have a figure up to 0.225 ns tighter (search_cand's ctrl_ing_hdr_ok output maximum), and no build was timed with those figures.
- A unit build takes the synchronized reset as arriving 0.19 to 0.70 ns after the edge at its own clk port, and the reset_sync build checks that window from the edge at its clk port. The two meet only if the top clocks both ports at the same time, and reset_sync passes the minimum at the fast corner only through its own 0.10 ns clock tree. Its hold repair also puts a 0.59 ns delay cell between the synchronizer's two flip-flops.
- lmt_ul's partial-sum slot has no passing layout. psum_slot at lmt_ul's N_MAX = 1,024 (9,363 pins on a 2,300 µm core), with its rebuilt combine and a 0.3 ns setup margin for the repair, misses slow setup by 0.080 ns at one endpoint on the committed budget (`make pnr-recheck-psum_slot`, commit_parent_ptr[0] to row[975], 98 minutes). This was its third attempt at 1,024, and the best figure remains +0.088 ns of the previous logic on the budget before this one. The slot at lmt_dl's 512 passed on release 1.1.
- csr_dl has no route on this revision. Its first run, started before it had a budget, stopped in the hold repair after clock tree synthesis at the flow's buffer cap, because its 0.4 ns hold margin put a buffer on nearly every register. With 0.4 ns at the result queue macro's pins only, the flow of `make pnr-csr_dl` on the committed budget passes both hold repairs, to global routing, with 739 hold buffers and +0.268 ns of slow setup (Layout, Results). Its passing route is of release 1.1, with +0.057 ns slow setup, the least margin of any build then.
- llr_slice passes only with a global routing capacity cut on Metal2 and Metal3 (60 % and 50 %) that moves its wiring to Metal4 and Metal5. At 30 % and 40 % utilization with the platform's capacities its detailed routing did not converge.
- result_writer_dl and pm_commit passed with 0.4 ns of hold margin instead of the flow's 0.2 ns, and csr_dl takes 0.4 ns at its macro's pins, because the repair after global routing saw their output or macro-pin hold better than the routed builds have it.
- pm_ctrl places by wirelength (`GPL_TIMING_DRIVEN=0`), because timing-driven global placement stopped with RSZ-2008 in its rebuffering.
- Port budgets are one sample of the top's timing: a second `make synth` of this revision gave budgets that differ by up to 0.5 ns on most builds and are 4.6 ns tighter on one port of pm_ctrl, so a build that passes on the committed budget can miss on another.
- A unit build judges the hold of its input ports pessimistically: an input launches from the ideal clock edge with the earliest arrival of its budget, often 0.1 to 0.3 ns, while the flip-flops and macros that capture it see 0.7 to 1.6 ns of the build's own clock tree, where in the top the launching flip-flops would see a similar tree. The hold repair then stacks delay cells on such paths, which is what cost psum_slot its setup and csr_dl its buffer cap.
- The path LLR bank builds need a 100 µm macro halo, because with 70 µm OpenROAD's global router stopped with GRT-0183 (a heap underflow) in its incremental route after hold repair.
- Both tops are routed only unit by unit, because each is well over 40,000 cells and has no N_MAX parameter for a reduced build, so the wires between units are routed by no build.
- psum_ptr and flip_list have a reset but no control output, so the gate-level reset check has nothing to look at in them.
- `make synth` times the netlist after fanout buffering only, before placement and timing repair, so its slack is an estimate.
- Icarus needs about 10 kB a cell to compile a netlist, 13.3 GB for the two-core lmt_dl, so the gate-level checks of the tops must run one at a time. `make gl-top-lmt_dl` checks the ports only, so it does not show that core 1 decoded, and the full route FIFO and the read-port contention are not reached at gate level.
- `make gl-reset` checks the control outputs during the 16 cycles after the reset release with every input at 0, not while reset is held.
- The top-level RTL tests build the tops with `IHP_MACRO = 0`, so the SRAM macro path of both tops is simulated at top level only by `make gl-top`.

Area and cycles:

- The channel memory is the largest array outside the macros (1.55 mm² in lmt_dl of release 1.0, 3.46 mm² in lmt_ul with the sixteen write lanes of its wide gather, `make synth`), because a root step reads 1,024 bits a cycle, which keeps it in flip-flops.
- The downlink column table is in registers, 0.75 mm² with its walk (`make synth`), because the CRC unit reads eight columns a cycle.
- The path LLR banks leave 62 % of the even banks' macro bits and 75 % of lmt_dl's odd banks' empty, because 64 words is the shallowest SG13G2 macro.
- With ilv = 1, rate recovery gathers a triangle row only once the row is complete, so up to about 260 cycles of gathering remain after the last LLR beat at E = 8,192, even at sixteen columns a cycle (257 in the cycle model dv/unit/rate_recovery/gather_schedule.py, which no make target runs, and 47, 67 and 284 cycles at E = 1,060, 1,600 and 8,192 in the rate recovery unit testbench, whose loads come eight a cycle, `make test-unit`). At the top level the latest release of the LLR buffer in the jobs of `make perf-sweep` is 266 cycles after the last beat, at E = 8,133. At N = 256 the gather stays at eight columns a cycle, which ends 497 cycles after the last beat at E = 8,192 in the cycle model, but the target binds only N = 1,024.
- Punctured and shortened uplink jobs can trail the fetch by up to (N - E)/8 cycles, because the fill positions are written first.
- A job's tables wait for the result writer of the job two places earlier to release its table half, which can stall a job after a very short decode.
- The schedule builder starts only after the information scan, about K/8 cycles later than it could.
- Bit-leaf decoding at L = 1 takes about three cycles a bit (3,144 at N = 1024, `make perf`), because every information bit passes the two-cycle leaf reduction and a registered commit.
- In the core alone, a job of another K waits for the release of the downlink column table and its 24-cycle rebuild (schedule waits of 13 to 47 cycles in test_core_perf, `make perf`). lmt_dl never reaches that wait, because its search controller takes a search only after the summary of the one before, so only test_crc_cols exercises it and its cover point is excluded on an argument from the RTL.
- The early-drop bound has no margin, because the shortest path from a drop to the next candidate's first step is eight cycles.
- In every early drop with a decision queued in the PM unit that the tests reach, the CRC unit takes that decision in the drop cycle. No test leaves a decision in the queue for the abort to discard, which would add a cycle to the bound per decision, so that case is not measured.

Verification:

- The trace monitor skips ring index 0 of test_ul_control[status_priority_and_exokay], because its failed fetch left buffer entries unwritten, whose LLRs the specification leaves undefined.
- The schedule build stop on its own job's early termination (lmt_sched_build) cannot happen with special leaves, so its coverage point is excluded on an argument over every downlink code (`make sweep`) and reached only in the bit-leaf core testbench.
- Four coverage exclusions are argued from the RTL, not proved.
- Blocks that end in a function return are excluded from coverage rather than measured, because Verilator 5.052 never counts them.
- Verilator's lint-only mode does not report inferred latches, so only the simulation builds of the tests and `make elab` catch them.
- The drain after a halt on a write error fetches and decodes up to nine jobs before it drops them, so the specification bounds it in jobs but not in cycles. Its bound in jobs and its other rules are asserted in every lmt_ul simulation and checked at the ports by test_ul_probe, but the nine-job bound is argued from the queue sizes, not proved, and only one case reaches it.
- The 64-cycle summary bound of a search closed for a missing packet is not checked where the timeout ends after the summary of a search ahead that held the LLR buffer, because the cycle in which that search freed the buffer is not seen at the ports.
- The scoreboard checks search cycles exactly only for searches that decode nothing. For a search that decodes, the end of its last result is not seen at the ports, so the scoreboard checks that the count lies between the later of the last beat and the summary ahead and the cycle in which its own summary was queued. test_dl_probe checks it exactly where every result is in before the last beat, where every candidate decoded gives a hit whose record finds room (its result is returned 8 cycles before the record is queued), where the last result is handed over right after a hit record that waited for room, and for searches closed without a packet. Where a candidate is decoded without a hit, it checks the count from the later of the last beat and 8 cycles before the last hit up to the queuing of the summary. A last hit whose own record waits for room, with no waiting record ahead of it, returns its result at a time that the ports do not show, so no case checks that count exactly.

Proofs and mutants:

- The sorters and the merge network are proved apart, because a proof of both together did not finish, and the merge proof assumes ordered inputs.
- The survivor ranks are proved only for inputs whose valid children are distinct, which the PM unit always delivers.
- The pointer proof at N = 32 has no RAM stages and leaves out the 32-bit root leaf.
- `bash .ci/run` on this tree passed every stage in 2,384 s beside three layout builds, 2,028 s of it in the test stage (754 tests). It was not run alone on the machine. Alone on eight cores, the tree before the 19 tests and four mutant rows added since took 788 s (519 s in the test stage, 735 tests), so the ten-minute aim is missed.
- At a load average of about 40 on eight cores llr_ptr reached its 600 s timeout in a serial `make formal`, so a busy CI machine can fail the formal stage on time alone.
- The eqy proof of mutant M17 holds only with lmt_search_rec driving the search start, so it must be run again after a change to that module.
- The planted bug of `make planted` is tied to the stimulus of its test case, so a change to that case needs the row updated (a stale row fails).

Bit-flip retry:

- Of the units whose logic the retry changed, tree_seq, pm_ctrl, survivor_sel, flip_list, the CRC units of both tops, csr_ul, search_issue, search_rec, axi_mgr, result_writer, result_writer_dl and crc_cols_ctrl pass on this revision (Layout, Results). csr_dl, pm_lane and psum_log have no route on this revision. `make synth` times the retry's added logic with the rest of each top, with no failing endpoint.
- A retry step with fewer than L valid parents, the case of the design review's first retry finding, cannot occur at the top level, because a path that fails an early check stays in the list, so every fork step that discards children has L valid parents. The complemented selection at p < L is covered only by dv/unit/survivor_sel and the L = 4 retry proof (formal/survivor_sel_l4_retry.sby), and its cover point u_pm_unit_cov.c_retry_partial is excluded for that reason.
- An lmt_dl job with no candidate step cannot come from an R1 root, because K is at least 36 there, so N is at least 64. test_dl_retry[fewer_candidates_than_flips] reaches a job without candidates through early termination before its only candidate step, and lmt_ul reaches an R1 root (K = E = 32).
- test_dl_retry[saturated_discarded_children] shows at L = 1, 2 and 4 that recording a saturated step would change a retry. At L = 8 a short search of the model found no such input, so that job has the saturated step without the effect.
- A job with flips > 0 that passes at its first decode holds the sequencer until the CRC unit's verdict, which costs the next job 2 cycles after a final check, and nothing after an early termination.
- A retry can end on a wrong codeword whose CRC matches, as any extra decode can. The model met one on the uplink with CRC-11 at (120, 400), L = 8 and -3 dB while it searched for test inputs. `make bler` counts such frames as errors.
- `seq_dp_abort` of the tree sequencer also fires for an early-terminated attempt that is retried, so a probe that counts early drops inside the core counts those attempts too.
- The trace monitor checks the candidate list of every job with flips > 0 against the model from the candidates offered to the list, its entry count and the retry steps that follow, not from the list's registers.
- The candidate list's 168 data flip-flops have a reset, so that a gate-level run from X never compares an unknown gap, although only valid entries are read.

Two decoder cores (lmt_dl):

- make formal proves the router, route FIFO and merge at lmt_dl's route FIFO of 12 with the cores modelled as free, without the one-cycle lag of their registered ready, and its reuse check counts searches modulo 4. The proof at 12 needs invariants that read the router's internal names and closes in time only with Bitwuzla (Yices did not finish in 600 s). It assumes that no search starts while a token is offered, which lmt_dl_chk asserts in every two-core simulation.
- lmt_llr_port_chk bounds a core's wait for the read port by the longest span (E = 8,192 at eight LLRs a cycle) and two cycles, 1,026 cycles. Only test_dl_stress[largest_spans_and_full_counts] has spans near that length (E = 8,192 and 8,191 on the two cores). The other tests' spans take at most about 220 cycles, so in them a port that slowed its owner moderately would still pass.
- The early-drop cover points of core 1 are hit almost only by test_dl_drop[drop_with_full_result_queue] (26 of 27 hits in a partial coverage run).
- The core part of STATUS.busy cannot be seen at the ports. A search leaves the job queue only when its summary is queued, after its last result, so the job-queue part of busy covers every cycle in which a core works. test_dl_control[busy_while_a_core_works] reads busy in windows where only core 0 or only core 1 works and after both are idle, but it would still pass if busy left out the cores.
- test_dl_cores[both_cores_free_together] lines up the two cores' readies with code construction latencies measured on this RTL (26 cycles at N = 512, 23 at N = 128) and the three-cycle gap between the two dispatches. A change of either makes it fail with the cycles it saw, without a fault, and its lengths must then be chosen again.
- The result merge passes the head core's result to the record stage through logic only, without a register.
- A core can take a token only every third cycle, because the router waits a cycle after every acceptance before it counts the core free again. This is far above the decode rate.
- The scheduling durations of dv/conftest.py for the lmt_dl cases were measured at one core and are high at two.

## Repository layout

| folder | contents |
|---|---|
| rtl/ | RTL, one module a file, and the file lists lmt_core.f, lmt_dl.f and lmt_ul.f |
| rtl/gen/ | generated constant tables and the script that writes them |
| rtl/chk/ | bound checkers with the concurrent assertions, the cover modules, and their file lists for each top |
| dv/model/ | fixed-point Python model and its self-tests |
| dv/tb/ | cocotb testbench components shared by the tests (builds, environments, core trace monitor, coverage report) |
| dv/tests/ | top-level cocotb tests |
| dv/unit/ | unit testbenches of the hardest units |
| dv/gl/ | gate-level checks of synthesized and routed netlists |
| dv/macro_models/ | simulation models of the SRAM macros, for the tests and the gate-level checks |
| doc/ | interface specification, microarchitecture, verification plan, design review, mutant table and layout |
| syn/ | lint waivers, elaboration script, synthesis configuration, constraints and report script, layout builds (syn/pnr/), mutant scripts and planted test bugs (syn/planted/) |
| formal/ | SymbiYosys proofs and their harnesses, and the mutant equivalence proofs (formal/mutants/) |
| sw/ | register header for software |
