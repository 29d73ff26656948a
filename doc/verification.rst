Verification plan
=================

We verify Lumut-SCL against one transaction-level reference, the fixed-point Python model in dv/model. The model is written from the specification and is bit-exact in every decision, path metric and result record. Encoded inputs come from py3gpp (CRC, polar encoding and repetition rate matching), and the testbench builds the steps that py3gpp 0.6.0 lacks on py3gpp's own tables: the DCI payload, the puncturing and shortening frozen-set adjustment, rate matching below N and the coded-bit interleaver. Expected values come from the model or py3gpp and never from the design. Cycle counts in the records are checked against the bounds the specification states, never against the model, because the model has no notion of cycles.

All simulation runs under Verilator with assertions enabled (``--assert``), with X values and uninitialized state randomized, on fixed seeds. Each cocotb test module builds its top once into its own folder under build/, so the modules can run in parallel under pytest-xdist.

Model self-tests
----------------

The tests in dv/model/tests check the model against independent references before it is trusted as an oracle:

- CRC and encoding against py3gpp's nrCRCEncode and nrPolarEncode.
- Code construction, including the puncturing frozen prefix of 38.212 section 5.4.1.1, against an encoder that is built independently of the construction code.
- Decoding at high SNR against py3gpp's nrPolarDecode for repetition cases at N = 512 and 1024, and against a plain scalar SC and SCL decoder on the same inputs.
- Blind search and uplink job handling on short directed cases.
- BLER of the fixed-point model against floating-point CA-SCL (marked ``bler``, run by ``make bler`` outside CI).

Unit testbenches
----------------

Only the hardest units get a testbench of their own, both against the model:

.. list-table::
   :header-rows: 1
   :widths: 25 75

   * - Testbench
     - What it checks
   * - dv/unit/code_ctor
     - N, the rate-matching mode, the frozen set, node classes, CRC columns and the payload-bit map for every N, near the puncture and shorten boundary (E just above and below N), K near N, and punctured codes with the frozen prefix.
   * - dv/unit/rate_recovery
     - Channel LLRs for puncturing, shortening and repetition, saturation of repeated LLRs, and the uplink coded-bit de-interleaver.

Top-level tests
---------------

Each top-level test drives lmt_dl or lmt_ul through its real ports with AXI models that apply random backpressure, and scoreboards every record against the model.

.. list-table::
   :header-rows: 1
   :widths: 32 68

   * - Test
     - Case
   * - test_dl_smoke
     - One search with one candidate at L = 1, descriptor to summary.
   * - test_dl_all_n
     - Candidates at every N from 32 to 512.
   * - test_dl_rate_modes
     - Puncturing, shortening and repetition, including the frozen prefix of a punctured code and E just above and below N.
   * - test_dl_backpressure
     - Random stall on the stream, the AXI4-Lite channels and result reads.
   * - test_dl_full_queue_orphan
     - A submit refused on a full queue, its orphan packet, then normal searches that must decode their own LLRs.
   * - test_dl_invalid_header
     - An invalid-header search consumes its packet and returns an error summary, and the next search is unaffected.
   * - test_dl_long_stream
     - A packet past 1,024 beats whose candidates finish early. The summary carries the overflow flag.
   * - test_dl_short_stream
     - tlast before a candidate's span is loaded. That candidate is skipped with an error count.
   * - test_dl_cfg_change
     - Configuration changes between queued submits. Each search runs with the values in force at its submit.
   * - test_dl_same_first_candidate
     - Two consecutive searches with identical first candidates and different LLRs.
   * - test_dl_fast_slow_stream
     - The same search with a fast and a slow stream gives identical records.
   * - test_dl_reset_mid_search
     - Reset in mid-search and in mid-packet, then normal searches.
   * - test_dl_first_cycle_access
     - A register access and a stream beat in the first cycle after reset ends.
   * - test_dl_missing_packet
     - A packet that arrives before its submit. The search is closed with a missing-packet error after the timeout.
   * - test_dl_swapped_packets
     - Two packets in swapped order. The older search is closed with a missing-packet error and the newer one decodes.
   * - test_dl_back_to_back_traceback
     - A job whose first leaf is at bit 0 right after a job with information bits in the low half.
   * - test_ul_smoke
     - One descriptor at L = 1, fetch to status write.
   * - test_ul_ring_many
     - Many descriptors with random parameters around the ring.
   * - test_ul_axi_errors
     - SLVERR and DECERR on descriptor fetch, LLR fetch, result write and status write.
   * - test_ul_validation_boundaries
     - A = 359 and 360 around E = 1,088, and A = 1,012 and 1,013.
   * - test_ul_doorbell_during_fetch
     - Producer index writes while a fetch is in flight.
   * - test_ul_wrap
     - Producer and consumer indices wrapping the ring.
   * - test_ul_back_to_back_traceback
     - As test_dl_back_to_back_traceback, on the uplink.
   * - test_ul_reset_mid_job
     - Reset with AXI reads outstanding, the memory model reset alongside.
   * - test_ul_first_cycle_access
     - A register access in the first cycle after reset ends.

These follow once their features are built:

- test_dl_list_sizes and test_ul_list_sizes: L = 2, 4 and 8, with rate-0 leaves and path drops between forks.
- test_dl_special_leaves: rate-0, rate-1, repetition and single-parity-check leaves, K near N (rate-1 root).
- test_dl_early_termination: CRC drops down to one and two survivors at L = 4 and 8, and a candidate with no path left.
- test_dl_shared_llr_reuse: candidates over shared LLRs, including reuse across a table release.
- test_dl_duplicates: two candidates over shared LLRs that decode to the same DCI, and more than eight hits.
- test_ul_interleaver: ilv = 1 at E = 8,192, 7,801, small E and random E.

Targets
-------

.. list-table::
   :header-rows: 1
   :widths: 55 20 25

   * - Target
     - Limit
     - Measured by
   * - lmt_dl, 36-candidate search mix at L = 8, first beat to summary (test_dl_perf)
     - 32,000 cycles
     - make perf
   * - lmt_ul, N = 1024, L = 8, idle core, last LLR beat to result write response, for (K, E) = (120, 1,600, ilv = 1), (370, 1,600) and (512, 1,060) (test_ul_perf)
     - 1,600 cycles each
     - make perf
   * - Fixed-point model against floating-point CA-SCL at L = 8, BLER 1e-2
     - 0.3 dB loss
     - make bler (outside CI)

The perf tests also report the figure with early_stop = 0, the back-to-back uplink figure and the decoder's idle cycles. Coverage, formal proofs and mutants are added once every unit runs at the top level.

Cover points
------------

- Each rate-matching mode, and E just above and below N.
- Each N from 32 to 1024.
- Each list size.
- Each leaf class.
- Tie events in survivor selection.
- Path-metric saturation at 1023.
- Early termination.
- Result queue full, stalling the decoder.
- Every error outcome of the specification's error table.

Invariants
----------

.. list-table::
   :header-rows: 1
   :widths: 45 55

   * - Invariant
     - Checked in
   * - After each selection the survivors are distinct (parent, bit) pairs.
     - Bound checker assertion in rtl/chk on survivor selection, and the model comparison of every selection.
   * - The path pointer map is a permutation of the list after every step.
     - Bound checker assertion in rtl/chk on the path manager.
   * - Renormalization never reorders metrics.
     - Bound checker assertion in rtl/chk on survivor selection.
   * - Exactly one summary per descriptor (or one result per uplink descriptor), within the stated cycle bound.
     - Testbench scoreboards, which count records per descriptor and check each cycle count against its bound, and a watchdog on every test.

Running
-------

``make test`` runs the model, unit and top-level tests in one pytest run. ``make test-model``, ``make test-unit`` and ``make test-top`` run one group, ``make perf`` only the target measurements. A test that fails on a feature not yet built stays in the suite as an expected failure with its reason, and the README lists it as a known issue. Nothing has been measured yet.
