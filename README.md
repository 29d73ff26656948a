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
- Code construction from generated 38.212 tables, double-buffered with a user count per half and reused when consecutive jobs share a code.
- Rate recovery at eight LLRs a cycle with saturating soft combining, zero fill for punctured and +127 for shortened positions.
- A decode engine in its final structure: 64 min-sum PEs in eight groups, banked path-LLR RAM with copy-on-write pointers for eight slots, partial sums updated in a leaf's last cycle, double-buffered message rows and slot log, so the traceback of one job overlaps the decode of the next.
- Per-path CRC-24C with the RNTI mask, CRC-11 and CRC-6, early termination on the interleaved CRC, CRC-aided final choice with a PM gap.
- lmt_dl: search descriptor through AXI4-Lite, LLR packets on AXI4-Stream bound to their search by tag, candidate dispatch by span end, hit records and exactly one summary per search, missing-packet closing.
- lmt_ul: descriptor ring walk with prefetch, LLR fetch with up to four bursts in flight, result and status write-back in ring order, halt and restart on AXI errors.

## Status

Both tops decode at list size 1 with bit leaves, bit-exactly against the model, from descriptor to result. List sizes 2, 4 and 8, the special leaves (rate-0, rate-1, repetition, single-parity-check), shared LLR reuse, the duplicate check and the uplink coded-bit interleaver are not built yet. The survivor selection in the diagram is part of the plan and not yet in the RTL.

## Running the checks

```
make lint test elab
```

`lint` runs Verilator `-Wall` and slang on both tops and checks that the generated tables match their generator. `test` runs the model, unit and top-level tests in one pytest run. `elab` has Yosys look for latches, combinational loops and undriven or multiply driven nets. `bash .ci/run` installs the Python packages it needs (pinned versions) and then runs the same three targets and `make mutants`. Verilator, slang and Yosys must already be on PATH. `make perf` runs the cycle measurements, and `make bler` the bit-error-rate comparison, which takes hours and stays out of CI.

## Measured results

All figures are clock cycles in simulation, measured by `make perf` (whose tests are also part of `make test`).

| what | measured | target |
|---|---|---|
| decode cycles per codeword at L = 1, bit leaves, N = 32 / 64 / 128 / 256 / 512 / 1024 | 63 / 129 / 261 / 527 / 1,063 / 2,143 | ceil(M/64) per step plus one bubble: 62 / 128 / 260 / 526 / 1,062 / 2,142 |
| lmt_dl, 36-candidate search mix, decoded at L = 1, first beat to summary, early_stop = 0 / 1 | 27,215 / 24,766 | 32,000 at L = 8 (not measurable yet) |
| lmt_ul, idle core, last LLR beat to result write response, L = 1, (K, E) = (120, 1,600), (370, 1,600), (512, 1,060) | 3,375 / 3,716 / 3,909 | 1,600 at L = 8 (not measurable yet) |

The model's BLER comparison has only been run in reduced form (2,000 and 4,000 frames a point, outside make): at L = 8 with special leaves the fixed-point model lost 0.06 to 0.11 dB against floating-point CA-SCL at the three (K, E) points of the requirements. The 10,000-frame run of `make bler` has not been done.

## Known issues

- List sizes 2, 4 and 8 are not built. The list size in `CFG` and in the uplink descriptor is accepted, and every job decodes at L = 1, so the PM gap is always 1023. Tests of larger lists are expected failures.
- The special leaves are not built. The RTL decodes with bit leaves and matches the model run with `leaves="bit"`.
- Shared LLR reuse and the duplicate check of lmt_dl are not built. `DUP` and `DUP_UNCHECKED` read 0.
- The uplink coded-bit interleaver is not built. An ilv = 1 descriptor returns status 0x12 without a decode.
- The two cycle targets are for L = 8 and cannot be measured yet. At L = 1 with bit leaves the uplink target jobs take about twice the 1,600-cycle target, because every bit is a leaf and the leaf schedule of N entries is built at one entry a cycle.
- A job whose N is larger than the previous job's waits 38 to 65 cycles for its leaf schedule when the core is busy.
- The 10,000-frame BLER comparison has not been run.
- The search-mix run does not yet report the decoder's idle cycles, and the uplink back-to-back latency is not reported, although the review table asks for both.
- No synthesis, timing or layout has been run (`make synth` and `make pnr` do not exist yet). The deepest expected paths are the search controller's 64-input minimum tree, the information-set scan in code construction, the channel-memory read mux and the partial-sum combine after a PE.
- Coverage and formal proofs are not set up yet.
- Three mutants of doc/mutants.rst survive: M09 and M26 act only at list sizes above 1, and M10 (the partial-sum store chain) is unexplained. Two more are waived on reasoning alone, without an equivalence proof.
- CI takes about 17 minutes, past its ten-minute aim, because the 30 mutants each build and run their own copy.
- Verilator's lint-only mode does not report inferred latches. The simulation builds of the tests do, and fail on them.
- With random-initialization seeds other than the one the test runner uses, assertions can fire at time 0 on clock edges that the simulator makes up before the testbench drives `clk` and `rst_n`.
- The result writer keeps a position-to-slot table of N_MAX x 3 flip-flops with a range comparator per position, which is large.
- lmt_ul writes back one job at a time: a job's result and status writes do not overlap the next job's.
- The lmt_ul LLR buffer is 1,152 entries deep, as the coded-bit interleaver layout needs, and fills its SRAM macros to 56 %.
- Nothing but the plan's rule stops a read of a two-port macro address in the cycle it is written; the macro output would then be undefined.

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
| dv/tests/ | top-level cocotb tests, with cases/ (inputs written here) and fixtures/ (inputs taken from elsewhere) |
| dv/unit/ | unit testbenches of the hardest units |
| doc/ | specification, architecture, verification plan and design review |
| syn/ | lint waivers and elaboration script |
| sw/ | register header for software |
