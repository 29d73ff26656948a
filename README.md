# Lumut-SCL: 5G NR polar list decoder

Lumut-SCL is a CRC-aided successive-cancellation list decoder for 5G NR polar codes, written in SystemVerilog for IHP SG13G2 at 64 MHz. The code is a run-time property of each job: list size 1, 2, 4 or 8, mother code length 32 to 1024 and any 3GPP TS 38.212 rate-matching mode (puncturing, shortening, repetition). It comes in two variants around one decoder core. lmt_dl serves a UE modem and decodes a whole downlink control search space from one descriptor. lmt_ul serves a base-station receiver and walks a ring of uplink control jobs in memory. A fixed-point Python model is the bit-exact reference for every decision, metric and result.

```
        lmt_dl                                        lmt_ul
  AXI4-Lite   AXI4-Stream                      AXI4-Lite    AXI4 (manager)
      |            |                               |           ^
      v            v                               v           v
  +--------+  +------------+                   +--------+  +-------------+
  | csr_dl |  | llr_ingest |                   | csr_ul |  | axi_mgr     |
  +--------+  +------------+                   +--------+  | ring, fetch,|
      |            |                               |       | write-back  |
      v            v                               |       +-------------+
  +-------------+  +------------+                  |           |
  | search_ctrl |  | llr_buffer |                  |       +------------+
  +-------------+  +------------+                  |       | llr_buffer |
         |               |                         |       +------------+
         +-------+-------+                         +-----+-----+
                 |                                       |
  +--------------v---------------------------------------v--------------+
  | lmt_core                                                            |
  |                                                                     |
  |  rate recovery ---> channel memory      code construction           |
  |                          |                     |                    |
  |                          v                     v                    |
  |  PE array + path LLR memory <---------- tree sequencer              |
  |        |                 |                                          |
  |        v                 v                                          |
  |  partial sums        PM unit ---> survivor selection ---> CRC unit  |
  |                                                              |      |
  |                                        result writer <-------+      |
  +---------------------------------------------|-----------------------+
                                                v
                          result queue (csr_dl) or result records (axi_mgr)
```

## Features

- Run-time K, E and CRC per job, with N from 32 to 512 (lmt_dl) or 1024 (lmt_ul), every 38.212 rate-matching mode, and the puncturing frozen prefix of 38.212 section 5.4.1.1.
- List sizes 1, 2, 4 and 8 per job. Both child lists are sorted by an eight-input network, merged and pruned to L in two pipeline stages and renormalized to the best path. A fork step takes three cycles and the next step starts from the survivor set.
- Special leaves: rate-0 of any size, repetition, single-parity-check and rate-1 up to 32 bits, with the leaf sums and the three smallest magnitudes reduced in the step that produces the leaf's LLRs. SPC and R1 leaves take two fork steps.
- Code construction from generated 38.212 tables, double-buffered with a user count per half and reused when consecutive jobs share a code. The leaf schedule is built at one leaf a cycle, and a job can start on a schedule that is still being built.
- Rate recovery at eight LLRs a cycle with saturating soft combining, zero fill for punctured and +127 for shortened positions.
- 64 min-sum PEs in eight groups shared by the active paths, banked path-LLR RAM with copy-on-write pointers for eight slots, partial sums updated in a leaf's last cycle, double-buffered message rows and slot log, so the traceback of one job overlaps the decode of the next.
- Per-path CRC-24C with the RNTI mask, CRC-11 and CRC-6, failed paths marked at the distributed checks, early termination on the interleaved CRC, CRC-aided final choice with a PM gap.
- lmt_dl: search descriptor through AXI4-Lite, LLR packets on AXI4-Stream bound to their search by tag, candidate dispatch by span end, shared LLR reuse within a search, early drop, a duplicate check against the search's first eight hits, hit records and exactly one summary per search, missing-packet closing.
- lmt_ul: descriptor ring walk with prefetch, jobs handed to the core at validation so code construction runs during the LLR fetch, LLR fetch with up to four bursts in flight, the coded-bit interleaver (ilv = 1) for every E up to 8,192, result and status write-back in ring order overlapping the next job, halt and restart on AXI errors.

## Status

Both tops decode at list sizes 1, 2, 4 and 8 with special leaves, bit-exactly against the model in every record, and the core testbench also compares every selection, leaf metric and CRC state with the model's trace. No top-level test is an expected failure. Both cycle targets are met in simulation. `make synth` exists but the full-size synthesis of either top did not finish in this round, so nothing is known yet about timing at full size. `lmt_core` keeps a build parameter `SPECIAL_LEAVES` (default 1); with 0 it decodes with bit leaves only, which the core testbench uses as a second configuration.

## Running the checks

```
make lint test elab
```

`lint` runs Verilator `-Wall` and slang on both tops and checks that the generated tables match their generator. `test` runs the model, unit and top-level tests in one pytest run. `elab` has Yosys look for latches, combinational loops and undriven or multiply driven nets. `bash .ci/run` installs the Python packages it needs (pinned versions), then runs the same three targets and `make mutants`, with as many workers as the machine has cores. Verilator, slang and Yosys must already be on PATH. `make perf` runs the cycle measurements, `make bler` the bit-error-rate comparison (hours, outside CI), and `make synth` the OpenROAD flow's synthesis of both tops on IHP SG13G2 with a slow-corner OpenSTA report (outside CI, needs `FLOW_HOME` and `PDK_ROOT`).

## Measured results

All figures are clock cycles in simulation, measured by `make perf` (whose tests are also part of `make test`).

| what | measured | target |
|---|---|---|
| lmt_dl, 36-candidate search mix, L = 8, special leaves, first beat to summary, early_stop = 1 / 0 | 10,007 / 10,855 (decoder idle 88, schedule waits 10) | 32,000 |
| lmt_ul, idle core, L = 8, last LLR beat to result write response, (K, E) = (120, 1,600, ilv = 1), (370, 1,600), (512, 1,060) | 811 / 1,284 / 1,428 | 1,600 |
| lmt_ul, the same jobs back to back | 811 / 1,749 / 2,961 | reported only |
| decode cycles per codeword, special leaves, N = 32 / 64 / 128 / 256 / 512 / 1024, L = 1 | 60 / 74 / 85 / 150 / 263 / 441 | none |
| the same at L = 8 | 85 / 107 / 132 / 248 / 470 / 877 | none |
| decode cycles at N = 1024, special leaves, L = 2 / 4 | 615 / 697 | none |
| decode cycles per codeword, bit leaves (`SPECIAL_LEAVES = 0`), N = 32 ... 1024, L = 1 / L = 8 | 156 / 255 / 462 / 828 / 1,664 / 3,144 and 193 / 310 / 559 / 996 / 2,031 / 3,860 | none |
| lmt_dl, early drop to the next candidate's first step | 8 | a few cycles, as doc/interface.rst states |

The decode cycles come from `test_core_perf` in dv/unit/core (uplink codes, one code per N, schedule waits 5 to 15 cycles on the first job after reset and none after it). The search-mix and uplink figures come from `test_dl_search[perf_search_mix_target]` and `test_ul_perf[perf_target]`.

The model's BLER comparison has only been run in reduced form (2,000 and 4,000 frames a point, outside make): at L = 8 with special leaves the fixed-point model lost 0.06 to 0.11 dB against floating-point CA-SCL at the three (K, E) points of the requirements. The 10,000-frame run of `make bler` has not been done.

## Known issues

- The full-size `make synth` of both tops did not finish in this round: the first attempts stalled in Yosys on the RAM wrappers' per-bit write ports (fixed in syn/synth_canonicalize.tcl), a second run did not finish on the loaded machine, and the last run of lmt_dl got through Yosys's synthesis in 42 minutes and then stopped at the flow's memory-size check, because the two constant ROMs of code construction (9,216 and 8,320 bits) count as memories. syn/config.mk now raises that limit, and the run has not been repeated since. There are no cell counts, area or full-size slack figures, and no path is known to fail. Synthesized alone at the slow corner, the child sorter has about 10 ns of logic from its inputs to its flops, the PM unit +13.1 ns and survivor selection +12.2 ns of register-to-register slack. The leaf reduction, the channel-memory read mux, the search controller's 64-input minimum tree and the partial-sum chain have not been timed.
- CI took 29 minutes on eight cores (`bash .ci/run` on a clean clone with CI=true, with the synthesis of both tops running beside it): lint 43 s, the test stage 21 minutes for 343 tests, elaboration beside it, and the mutant stage 7.5 minutes. The test stage waits for dv/unit/core, whose 36 cases stay on one worker (20 minutes), because pytest-xdist 3.8 under pytest 9.2 ignores the group marks that would split it by configuration. The tests sum to 64 minutes of worker time, so two cores should need about 80 minutes in all, inside the 120-minute limit but without a wide margin. The two-core time has not been measured.
- With ilv = 1, rate recovery ends about T²/32 cycles after the last beat (82, 121 and 550 cycles at E = 1,060, 1,600 and 8,192), because rows are gathered only once complete, at the rate the channel memory takes them.
- Punctured and shortened uplink jobs can trail the fetch by up to (N - E)/8 cycles.
- In lmt_dl nothing but the plan's rule stops a read of an LLR buffer entry in the cycle it is written, where the two-port macro's output would be undefined. lmt_ul asserts it.
- The top-level environments compare every record with the model but not the per-selection trace. The core testbench does, and there the CRC state is compared as a set over the valid paths, because the CRC unit's list positions can be newer than a decision waiting in the PM unit's queue.
- A job's tables wait for the result writer of the job two places earlier to release its table half, which can stall a job after a very short decode. The schedule builder starts only after the information scan, about K/8 cycles later than it could.
- Bit-leaf decoding at L = 1 got slower with the list PM unit (2,143 to 3,144 cycles at N = 1024), because every information bit now passes the two-cycle leaf reduction and a registered commit.
- Coverage and formal proofs are not set up yet.
- Mutants (`make mutants`): of the 32 rows of doc/mutants.rst, 29 are killed, M14 and M16 left the table because their lines are gone (two rows were drawn with a second seed to replace them), and M17 survives, waived on reasoning without an equivalence proof.
- Verilator's lint-only mode does not report inferred latches. The simulation builds of the tests do, and fail on them.

## Test inputs and py3gpp

Encoded test inputs come from py3gpp 0.6.0, whose tables also feed the generated ROMs. That version has no DCI encoder, no puncturing or shortening adjustment of the frozen set, no rate matching below N and no coded-bit interleaver. The testbench builds those steps itself on py3gpp's own tables.

## Uplink subset

lmt_ul covers only the uplink control payloads that need neither parity-check bits nor segmentation. 3GPP TS 38.212 gives every CRC-6 payload three parity-check bits, which are not built, so a CRC-6 job here is a code without them. Payloads that the standard segments (A ≥ 1013, or A ≥ 360 with E ≥ 1088) are rejected with an error status.

## Repository layout

| folder | contents |
|---|---|
| rtl/ | RTL, one module a file, and the file lists lmt_dl.f and lmt_ul.f |
| rtl/gen/ | generated constant tables and the script that writes them |
| rtl/chk/ | bound checker modules with the concurrent assertions |
| dv/model/ | fixed-point Python model and its self-tests |
| dv/tb/ | cocotb testbench components shared by the top-level tests |
| dv/tests/ | top-level cocotb tests; every input is generated by the tests from py3gpp and the model, so no input files are kept |
| dv/unit/ | unit testbenches of the hardest units |
| doc/ | specification, architecture, verification plan and design review |
| syn/ | lint waivers and elaboration script |
| sw/ | register header for software |
