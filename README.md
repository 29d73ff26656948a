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

These are the features being built. The Status section says which of them work today.

- Run-time K, E, CRC length and list size per job, with N from 32 to 512 (lmt_dl) or 1024 (lmt_ul).
- Rate recovery for puncturing, shortening and repetition with saturating soft combining, and the uplink coded-bit de-interleaver.
- 64 min-sum PEs shared across the paths, copy-on-write path LLR and partial-sum pointers, no LLR copies on a fork.
- Rate-0, rate-1, repetition and single-parity-check leaves.
- Survivor selection by an odd-even merge of two ordered child lists, deterministic under ties.
- Per-path CRC with the interleaved CRC-24C, early termination, RNTI mask and a CRC-aided final choice with a PM gap.
- Blind search (lmt_dl): candidate ordering, shared LLR reuse, early drop and a duplicate check, with one summary per search.
- Descriptor ring engine (lmt_ul) with LLR prefetch and in-order result and status write-back.

## Status

The L = 1 main path, from descriptor to result through the real top level, is under construction. List sizes 2, 4 and 8, the special leaves, early termination, shared LLR reuse, the duplicate check and the uplink coded-bit interleaver are not built yet.

## Running the checks

```
make lint test elab
```

`lint` runs Verilator `-Wall` and slang on both tops, `test` runs the model, unit and top-level tests in one pytest run, and `elab` has Yosys look for latches, combinational loops and undriven or multiply driven nets. `bash .ci/run` installs the Python packages it needs (pinned versions) and then runs the same three targets. Verilator, slang and Yosys must already be on PATH. `make perf` runs the cycle-target measurements and `make bler` the bit-error-rate curves, which take hours and stay out of CI.

## Measured results

Nothing has been measured yet.

| target | limit | measured |
|---|---|---|
| lmt_dl, 36-candidate search mix, L = 8 | 32,000 cycles | not yet |
| lmt_ul, N = 1024, L = 8, three target jobs | 1,600 cycles each | not yet |
| fixed-point model against floating-point CA-SCL, L = 8 | 0.3 dB at BLER 1e-2 | not yet |

## Known issues

- List sizes 2, 4 and 8 are not built yet, because the L = 1 path through the real top level comes first.
- Rate-0, rate-1, repetition and single-parity-check leaves are not built yet, because they follow list selection in the build order.
- Early termination on the interleaved CRC is not built yet, because it acts on the list that list selection provides.
- Shared LLR reuse between candidates of one search is not built yet, because it belongs to the search controller stage that follows list selection.
- The duplicate check of search hits is not built yet, for the same reason.
- The uplink coded-bit interleaver (ilv = 1) is not built yet, because it comes last in the build order.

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
