Mutants
=======

Every row of this table is a deliberate test bug: a one-line fault applied to a copy of the RTL under
build/mutants/, never to the product, to show that the named test notices it.

The lines were drawn with ``shuf`` by syn/mutants/draw.py, half in control logic (state machines,
handshakes, counters and enables, and every ``if`` condition) and half in the datapath, from the statement
lines of every module in rtl/ except the packages, the generated tables and the bound checkers. Seed 5 drew only from lmt_core_dispatch.sv and lmt_llr_port.sv, which were added after the earlier draws. Seed 6 drew only from the lines that the bit-flip retry revision added or changed since commit d796514, each against the test of that revision. Seed 7 drew only from the lines that the wide row gather revision added or changed since commit f481626, each against the test of that revision that exercises its file. The script
feeds ``shuf --random-source`` a byte stream made from SHA-256 of a fixed seed (1, 2, 3, 4, 5, 6, 7), so the same RTL
and the same GNU coreutils (shuf (GNU coreutils) 9.7) draw the same lines again. Each line gets the first operator of a
fixed list that applies to it: ``==`` and ``!=`` swapped, ``&&`` and ``||`` swapped, ``<`` and ``<=``
swapped (likewise ``>`` and ``>=``), binary ``+`` and ``-`` swapped, the arms of a top-level ternary
swapped, ``1'b0`` and ``1'b1`` swapped, then an ``if`` condition inverted, a register made to hold its
value (its right-hand side replaced by its own left-hand side) or a combinational value stuck at zero.

``make mutants`` (syn/mutants/run.py) applies each row to its own copy and runs the named test against it.
A mutant is killed when the test fails in simulation: a scoreboard mismatch, an assertion or the cycle
watchdog. A build error and a wall-clock time-out are not kills. The table was written before the first
run. A row leaves it only if its mutant does not build or its line is gone from the RTL, and later draws
only add rows. At most two survivors may be waived, each with its reason in the result column. A survivor or
time-out whose result begins with "known issue" is listed with its reason and the test that would kill it. It
does not fail the run, but it counts as one of the two waivers. No row is a known issue. A test column
may be corrected when the row's test was the wrong pick, and the result
says so. It may also be narrowed to one case of its test when that case alone kills the row, which saves a
build, and the result says that too. The run of a row stops at its first failing case.

A row finds its line by the old text, with any comment ignored. The line column is only where the line was
when the row was drawn or last checked, and the run notes when the line has moved. The occurrence column
says which of the lines with that text in the file is meant, counted from the top (2 of 2 is the second of
two). Before any copy is made, ``make mutants`` checks every row against the RTL and fails when a row's text
is gone, and that row then leaves the table. It also fails when the text occurs a different number of times
than the occurrence column says, because an added or removed copy of the line could move the mutant to
another place. Such a row is checked by hand and its occurrence set again. ``syn/mutants/run.py --lines``
prints the line that every row finds and runs nothing.

A survivor whose result begins with "equivalent" has been proved to behave as the RTL at every output its
neighbours read, so no test can kill it. ``make mutant-proofs`` runs these proofs outside CI, one target for each row
(``make mutant-proofs-M17``). Each applies its row to a copy of the module file alone under
build/mutant-proofs/, with the module renamed, and proves the copy against the unchanged RTL with eqy. The row's
eqy file in formal/mutants/ (M17.eqy) builds a small wrapper twice, with the RTL module as gold and the mutant
copy as gate. A file beside it (M17.free.eqy) is a check of the same wrapper that must find the two builds
different, to show that the proof reaches the mutant and that its environment matters. A proof that fails, errs,
times out or stays undecided fails its target, as does a check that ends in anything but a difference, and the
row then goes back to a waiver with its reason.


.. list-table::
   :header-rows: 1

   * - Id
     - Line
     - Occurrence
     - Unit
     - Class
     - Operator
     - Old text
     - New text
     - Test
     - Result
   * - M01
     - rtl/lmt_code_ctor.sv:362
     - 1 of 1
     - code_ctor
     - control
     - invert-condition
     - ``if (job_q.crc_ilv) begin``
     - ``if (!(job_q.crc_ilv)) begin``
     - ``dv/unit/code_ctor/test_code_ctor.py::test_code_ctor[512]``
     - line gone, leaves the table (line gone from rtl/lmt_code_ctor.sv)
   * - M02
     - rtl/lmt_code_ctor.sv:471
     - 1 of 1
     - code_ctor
     - datapath
     - add-to-sub
     - ``assign col_rd_slot = crc_ctor_col_addr + K_W'(col_rd_skew);``
     - ``assign col_rd_slot = crc_ctor_col_addr - K_W'(col_rd_skew);``
     - ``dv/unit/code_ctor/test_code_ctor.py::test_code_ctor[512]``
     - line gone, leaves the table (line gone from rtl/lmt_code_ctor.sv)
   * - M03
     - rtl/lmt_crc_cols_ctrl.sv:200
     - 1 of 1
     - code_ctor
     - datapath
     - stuck-at-zero
     - ``il_column[l] = entry[CRC_MAX-1:0];``
     - ``il_column[l] = '0;``
     - ``dv/unit/code_ctor/test_code_ctor.py::test_crc_cols``
     - killed (test failed); test corrected from test_code_ctor[512] to test_crc_cols, because the column table is now built only in the downlink variant and the uplink harness of test_code_ctor leaves it out
   * - M04
     - rtl/lmt_crc_cols_ctrl.sv:218
     - 2 of 2
     - code_ctor
     - control
     - hold
     - ``il_issued_q <= '0;``
     - ``il_issued_q <= il_issued_q;``
     - ``dv/unit/code_ctor/test_code_ctor.py::test_crc_cols``
     - killed (test failed); test corrected from test_code_ctor[512] to test_crc_cols, because the column table is now built only in the downlink variant and the uplink harness of test_code_ctor leaves it out
   * - M05
     - rtl/lmt_csr_dl.sv:230
     - 1 of 1
     - dl_frontend
     - datapath
     - stuck-at-0
     - ``aw_held_q <= 1'b1;``
     - ``aw_held_q <= 1'b0;``
     - ``dv/tests/test_dl_control.py::test_dl_control[write_orders]``
     - killed (test failed); test corrected from test_dl_frontend to test_dl_control[register_map], a correction of the test choice, not a row change, then to test_dl_control[write_orders], which bounds the response of each write and so kills it without the 400,000-cycle watchdog
   * - M06
     - rtl/lmt_csr_dl.sv:326
     - 1 of 1
     - dl_frontend
     - control
     - hold
     - ``irq_status_q <= '0;``
     - ``irq_status_q <= irq_status_q;``
     - ``dv/tests/test_dl_control.py::test_dl_control[register_map]``
     - killed (test failed); test corrected from test_dl_frontend to test_dl_control[register_map], a correction of the test choice, not a row change
   * - M07
     - rtl/lmt_llr_ingest.sv:243
     - 1 of 1
     - dl_frontend
     - control
     - stuck-at-0
     - ``bound[bind_entry] = 1'b1;``
     - ``bound[bind_entry] = 1'b0;``
     - ``dv/unit/dl_frontend/test_dl_frontend.py::test_dl_frontend``
     - killed (assertion in lmt_dl.u_ingest.u_chk.g_entry[0].a_ended_bound)
   * - M08
     - rtl/lmt_llr_ingest.sv:295
     - 1 of 1
     - dl_frontend
     - datapath
     - and-to-or
     - ``assign ing_csr_orphan = decide && !bind_any;``
     - ``assign ing_csr_orphan = decide || !bind_any;``
     - ``dv/unit/dl_frontend/test_dl_frontend.py::test_dl_frontend``
     - killed (test failed)
   * - M09
     - rtl/lmt_psum_log.sv:71
     - 1 of 1
     - core
     - control
     - hold
     - ``log_count_q[seq_dp_prep.msg_half] <= '0;``
     - ``log_count_q[seq_dp_prep.msg_half] <= log_count_q[seq_dp_prep.msg_half];``
     - ``dv/unit/core/test_core.py::test_core_random[512]``
     - killed (assertion in lmt_core.u_psum.u_lmt_psum_chk); test corrected from test_core_random to test_core_random[512], which kills it alone
   * - M10
     - rtl/lmt_psum.sv:177
     - 1 of 1
     - core
     - datapath
     - and-to-or
     - ``assign chain = g_chain[t-1].chain && pm_dp_commit.first_bit[t-1];``
     - ``assign chain = g_chain[t-1].chain || pm_dp_commit.first_bit[t-1];``
     - ``dv/unit/core/test_core.py::test_core_random[512]``
     - line gone, leaves the table (line gone from rtl/lmt_psum.sv)
   * - M11
     - rtl/lmt_ram_2p.sv:82
     - 1 of 1
     - ram_wrappers
     - control
     - and-to-or
     - ``if (IHP_MACRO && (DEPTH * WIDTH > MACRO_MIN_BITS)) begin``
     - ``if (IHP_MACRO || (DEPTH * WIDTH > MACRO_MIN_BITS)) begin``
     - ``dv/unit/ram_wrappers/test_ram_wrappers.py::test_random_traffic[2p]``
     - line gone, leaves the table (line gone from rtl/lmt_ram_2p.sv)
   * - M12
     - rtl/lmt_ram_2p.sv:115
     - 1 of 1
     - ram_wrappers
     - datapath
     - stuck-at-zero
     - ``best = plan;``
     - ``best = '0;``
     - ``dv/unit/ram_wrappers/test_ram_wrappers.py::test_random_traffic[2p]``
     - killed (test failed)
   * - M13
     - rtl/lmt_rate_recovery.sv:247
     - 1 of 1
     - rate_recovery
     - datapath
     - sub-to-add
     - ``sub_offset = lane_circ[lane] & ((POS_W'(1) << job_sub_shift) - 1'b1);``
     - ``sub_offset = lane_circ[lane] & ((POS_W'(1) << job_sub_shift) + 1'b1);``
     - ``dv/unit/rate_recovery/test_rate_recovery.py::test_rate_recovery``
     - killed (assertion in lmt_rate_recovery.u_lmt_rate_recovery_chk.g_lane[4].g_other[6])
   * - M14
     - rtl/lmt_rate_recovery.sv:265
     - 1 of 1
     - rate_recovery
     - control
     - eq-to-ne
     - ``end else if (state_q == RR_RUN) begin``
     - ``end else if (state_q != RR_RUN) begin``
     - ``dv/unit/rate_recovery/test_rate_recovery.py::test_rate_recovery``
     - line gone, leaves the table (line gone from rtl/lmt_rate_recovery.sv)
   * - M15
     - rtl/lmt_result_writer.sv:108
     - 1 of 1
     - crc_result
     - datapath
     - hold
     - ``hdr_q.tag <= crc_rw_prep.job.tag;``
     - ``hdr_q.tag <= hdr_q.tag;``
     - ``dv/unit/crc_result/test_crc_result.py::test_crc_result``
     - killed (test failed)
   * - M16
     - rtl/lmt_result_writer.sv:352
     - 1 of 1
     - crc_result
     - datapath
     - stuck-at-zero
     - ``assign out_in = '{data: beat_next, last: beat_last};``
     - ``assign out_in = '0;``
     - ``dv/unit/crc_result/test_crc_result.py::test_crc_result``
     - line gone, leaves the table (line gone from rtl/lmt_result_writer.sv)
   * - M17
     - rtl/lmt_search_order.sv:141
     - 1 of 1
     - dl_frontend
     - datapath
     - hold
     - ``group_q <= '0;``
     - ``group_q <= group_q;``
     - ``dv/unit/dl_frontend/test_dl_frontend.py::test_dl_frontend``
     - equivalent: ``make mutant-proofs-M17`` proves with eqy (sby strategy, abc pdr, unbounded) that the mutant copy of lmt_search_order gives the same dispatch, buffer release, released and drained flags and both counts as the RTL in every cycle, and the same index in every cycle with a dispatch. Gold and gate are the RTL and mutant builds of a wrapper in which lmt_search_rec drives rec_init_go and rec_run as in lmt_search_ctrl, and every other input is free. Every register starts at any value, and the reset is low in the first cycle and follows rst_n afterwards, so it clears every register but the mutant's group_q. Only the ports are matched and the outputs form one partition, because a matched net inside the wrapper would set the search start free. The index does differ in the second cycle after reset, where lmt_search_issue does not read it. Three checks of the same target must find the builds different, each in the base case of an smtbmc induction: with the index passed in every cycle (at step 2), with the dispatch of one RTL build tied low (at step 4, so a dispatch is reachable), and with rec_init_go and rec_run free, where the mutant dispatches from its uncleared group_q (at step 2). So the equivalence rests on every search starting with rec_init_go, which loads stale_q
   * - M18
     - rtl/lmt_search_order.sv:164
     - 1 of 1
     - dl_frontend
     - control
     - swap-ternary
     - ``elig_q <= head_ok ? cand_ok : '0;``
     - ``elig_q <= head_ok ? '0 : cand_ok;``
     - ``dv/unit/dl_frontend/test_dl_frontend.py::test_dl_frontend``
     - killed (test failed)
   * - M19
     - rtl/lmt_search_order.sv:185
     - 1 of 1
     - dl_frontend
     - control
     - invert-condition
     - ``if (release_go) begin``
     - ``if (!(release_go)) begin``
     - ``dv/unit/dl_frontend/test_dl_frontend.py::test_dl_frontend``
     - killed (assertion in lmt_dl.u_search_ctrl.u_chk.a_llr_done_order)
   * - M20
     - rtl/lmt_tree_seq.sv:154
     - 1 of 1
     - core
     - control
     - invert-condition
     - ``if (sched_release) begin``
     - ``if (!(sched_release)) begin``
     - ``dv/unit/core/test_core.py::test_core_random[512]``
     - killed (assertion in lmt_core.u_tree_seq.u_lmt_tree_seq_chk); test corrected from test_core_random to test_core_random[512], which kills it alone
   * - M21
     - rtl/lmt_tree_seq.sv:227
     - 1 of 1
     - core
     - control
     - stuck-at-1
     - ``start_q <= 1'b0;``
     - ``start_q <= 1'b1;``
     - ``dv/unit/core/test_core.py::test_core_random[512]``
     - killed (assertion in lmt_core.u_crc_unit.u_lmt_crc_unit_chk); test corrected from test_core_random to test_core_random[512], which kills it alone
   * - M22
     - rtl/lmt_tree_seq.sv:273
     - 1 of 1
     - core
     - control
     - stuck-at-0
     - ``counting_q <= 1'b1;``
     - ``counting_q <= 1'b0;``
     - ``dv/unit/core/test_core.py::test_core_random[512]``
     - killed (test failed); test corrected from test_core_random to test_core_random[512], which kills it alone
   * - M23
     - rtl/lmt_tree_seq.sv:319
     - 1 of 2
     - core
     - datapath
     - hold
     - ``queue_rd_q <= '0;``
     - ``queue_rd_q <= queue_rd_q;``
     - ``dv/unit/core/test_core.py::test_core_reset[512]``
     - killed (test failed); test corrected from test_core_random[512], which cannot see this fault because every job start clears the pointer, to test_core_reset[512], which now reads the leaf queue registers during its reset in mid-job
   * - M24
     - rtl/lmt_tree_seq.sv:328
     - 2 of 2
     - core
     - control
     - hold
     - ``queue_count_q <= '0;``
     - ``queue_count_q <= queue_count_q;``
     - ``dv/unit/core/test_core.py::test_core_random[512]``
     - killed (assertion in lmt_core.u_tree_seq.u_lmt_tree_seq_chk); test corrected from test_core_random to test_core_random[512], which kills it alone
   * - M25
     - rtl/lmt_tree_seq.sv:349
     - 1 of 1
     - core
     - datapath
     - hold
     - ``queue_q[queue_wr_q] <= sched_rd_leaf;``
     - ``queue_q[queue_wr_q] <= queue_q[queue_wr_q];``
     - ``dv/unit/core/test_core.py::test_core_random[512]``
     - killed (assertion in lmt_core.u_leaf_reduce.u_lmt_leaf_reduce_chk); test corrected from test_core_random to test_core_random[512], which kills it alone
   * - M26
     - rtl/lmt_tree_seq.sv:448
     - 3 of 3
     - core
     - datapath
     - hold
     - ``cur_block_q <= '0;``
     - ``cur_block_q <= cur_block_q;``
     - ``dv/unit/core/test_core.py::test_core_list[special_leaves_l2-512-special]``
     - killed (assertion in lmt_core.u_leaf_reduce.u_lmt_leaf_reduce_chk); test corrected from test_core_random, whose bit leaves at L = 1 take one block a step, to the special-leaf list case at L = 2
   * - M27
     - rtl/lmt_ul_fetch.sv:108
     - 1 of 1
     - ul_frontend
     - datapath
     - eq-to-ne
     - ``assign desc_beat = m_axi_rvalid && m_axi_rready && m_axi_rid == ID_DESC;``
     - ``assign desc_beat = m_axi_rvalid && m_axi_rready && m_axi_rid != ID_DESC;``
     - ``dv/unit/ul_frontend/test_ul_frontend.py::test_ul_frontend``
     - killed (cycle watchdog)
   * - M28
     - rtl/lmt_ul_fetch.sv:236
     - 1 of 1
     - ul_frontend
     - control
     - invert-condition
     - ``end else if (desc_segmented) begin``
     - ``end else if (!(desc_segmented)) begin``
     - ``dv/unit/ul_frontend/test_ul_frontend.py::test_ul_frontend``
     - killed (test failed)
   * - M29
     - rtl/lmt_ul_fetch.sv:496
     - 1 of 1
     - ul_frontend
     - datapath
     - lt-to-le
     - ``beat_mask[i] = 3'(i) < last_bytes_q;``
     - ``beat_mask[i] = 3'(i) <= last_bytes_q;``
     - ``dv/unit/ul_frontend/test_ul_frontend.py::test_ul_frontend``
     - killed (test failed)
   * - M30
     - rtl/lmt_ul_writeback.sv:190
     - 1 of 1
     - ul_frontend
     - control
     - and-to-or
     - ``assign pop = fetch_wb_valid && wb_fetch_ready;``
     - ``assign pop = fetch_wb_valid || wb_fetch_ready;``
     - ``dv/unit/ul_frontend/test_ul_frontend.py::test_ul_frontend``
     - killed (test failed)
   * - M31
     - rtl/lmt_csr_dl.sv:209
     - 1 of 1
     - dl_frontend
     - datapath
     - swap-ternary
     - ``assign wr_data = w_held_q ? w_data_q : s_axil_wdata;``
     - ``assign wr_data = w_held_q ? s_axil_wdata : w_data_q;``
     - ``dv/unit/dl_frontend/test_dl_frontend.py::test_dl_frontend``
     - killed (test failed)
   * - M32
     - rtl/lmt_csr_dl.sv:329
     - 1 of 1
     - dl_frontend
     - control
     - hold
     - ``err_q <= (err_q & ~err_clr) | err_set;``
     - ``err_q <= err_q;``
     - ``dv/unit/dl_frontend/test_dl_frontend.py::test_dl_frontend``
     - killed (test failed)
   * - M33
     - rtl/lmt_leaf_fold.sv:56
     - 1 of 1
     - leaf
     - datapath
     - add-to-sub
     - ``joined.sum_pos = low.sum_pos + high.sum_pos;``
     - ``joined.sum_pos = low.sum_pos - high.sum_pos;``
     - ``dv/unit/leaf/test_leaf.py::test_leaf_reduce``
     - killed (test failed); drawn in lmt_leaf_reduce.sv, whose join function moved to lmt_leaf_fold.sv when the unit was split for layout, with a copy for the lane sums in lmt_leaf_group.sv that the row does not change
   * - M34
     - rtl/lmt_llr_ctrl.sv:212
     - 2 of 2
     - core
     - control
     - stuck-at-0
     - ``ram_req[p][b] = 1'b1;``
     - ``ram_req[p][b] = 1'b0;``
     - ``dv/unit/core/test_core.py::test_core_random``
     - killed (test failed)
   * - M35
     - rtl/lmt_ram_1p.sv:167
     - 1 of 1
     - ram_wrappers
     - datapath
     - stuck-at-zero
     - ``assign rdata = row_rdata[row_sel_q][WIDTH-1:0];``
     - ``assign rdata = '0;``
     - ``dv/unit/ram_wrappers/test_ram_wrappers.py::test_random_traffic[1p]``
     - killed (test failed)
   * - M36
     - rtl/lmt_code_params.sv:70
     - 1 of 1
     - code_ctor
     - control
     - lt-to-le
     - ``if (n_pick < 4'(N_LOG2_MIN)) begin``
     - ``if (n_pick <= 4'(N_LOG2_MIN)) begin``
     - ``dv/unit/code_ctor/test_code_ctor.py::test_code_ctor``
     - equivalent: the mutant also sets n_pick to N_LOG2_MIN when it already equals N_LOG2_MIN, which changes nothing. ``make mutant-proofs-M36`` proves with eqy that the mutant copy of lmt_code_params gives every output of the RTL for every job_k and job_e, at N_MAX = 512 and 1024 (the downlink and uplink tops, both in one wrapper). eqy matches the nets of the two builds by name and proves each of the 278 partitions between them by SAT, with no clock and so no depth
   * - M37
     - rtl/lmt_code_params.sv:109
     - 1 of 1
     - code_ctor
     - datapath
     - stuck-at-zero
     - ``code_prefix = prefix_low;``
     - ``code_prefix = '0;``
     - ``dv/unit/code_ctor/test_code_ctor.py::test_code_ctor``
     - killed (test failed)
   * - M38
     - rtl/lmt_core_dispatch.sv:101
     - 1 of 1
     - core_dispatch
     - control
     - and-to-or
     - ``assign disp_fe_job_ready = (|core_free) && route_in_ready;``
     - ``assign disp_fe_job_ready = (|core_free) || route_in_ready;``
     - ``dv/unit/core_dispatch/test_core_dispatch.py::test_core_dispatch``
     - killed (test failed)
   * - M39
     - rtl/lmt_core_dispatch.sv:102
     - 1 of 1
     - core_dispatch
     - datapath
     - and-to-or
     - ``assign job_accept = fe_disp_job_valid && disp_fe_job_ready;``
     - ``assign job_accept = fe_disp_job_valid || disp_fe_job_ready;``
     - ``dv/unit/core_dispatch/test_core_dispatch.py::test_core_dispatch``
     - killed (test failed)
   * - M40
     - rtl/lmt_core_dispatch.sv:129
     - 1 of 1
     - core_dispatch
     - control
     - stuck-at-1
     - ``slot_valid_q[c] <= 1'b0;``
     - ``slot_valid_q[c] <= 1'b1;``
     - ``dv/unit/core_dispatch/test_core_dispatch.py::test_core_dispatch``
     - killed (test failed)
   * - M41
     - rtl/lmt_core_dispatch.sv:144
     - 1 of 1
     - core_dispatch
     - datapath
     - stuck-at-zero
     - ``assign disp_core_job = slot_job_q;``
     - ``assign disp_core_job = '0;``
     - ``dv/unit/core_dispatch/test_core_dispatch.py::test_core_dispatch``
     - killed (test failed)
   * - M42
     - rtl/lmt_crc_unit.sv:549
     - 1 of 1
     - crc_result
     - control
     - invert-condition
     - ``end else if (crc_seq_retry) begin``
     - ``end else if (!(crc_seq_retry)) begin``
     - ``dv/unit/core/test_core.py::test_core_retry``
     - killed (test failed)
   * - M43
     - rtl/lmt_pm_ctrl.sv:189
     - 2 of 2
     - core
     - datapath
     - stuck-at-1
     - ``fork_set_q <= 1'b0;``
     - ``fork_set_q <= 1'b1;``
     - ``dv/unit/core/test_core.py::test_core_retry``
     - killed (assertion in lmt_core.u_pm_unit.u_path_mgr.u_lmt_path_mgr_chk)
   * - M44
     - rtl/lmt_pm_ctrl.sv:261
     - 1 of 1
     - core
     - control
     - and-to-or
     - ``cand_valid_q <= fork_set && set_cand && !seq_dp_start && !seq_dp_abort;``
     - ``cand_valid_q <= fork_set || set_cand && !seq_dp_start && !seq_dp_abort;``
     - ``dv/unit/core/test_core.py::test_core_retry``
     - killed (assertion in lmt_core.u_pm_unit.u_flip_list.u_lmt_flip_list_chk)
   * - M45
     - rtl/lmt_pm_unit.sv:274
     - 1 of 1
     - core
     - datapath
     - eq-to-ne
     - ``assign flip_clear = seq_dp_start && (seq_dp_attempt == '0);``
     - ``assign flip_clear = seq_dp_start && (seq_dp_attempt != '0);``
     - ``dv/unit/core/test_core.py::test_core_retry``
     - killed (assertion in lmt_core.u_pm_unit.u_flip_list.u_lmt_flip_list_chk)
   * - M46
     - rtl/lmt_psum_log.sv:75
     - 1 of 1
     - core
     - control
     - ne-to-eq
     - ``if (user_add[h] != user_remove[h]) begin``
     - ``if (user_add[h] == user_remove[h]) begin``
     - ``dv/unit/core/test_core.py::test_core_retry``
     - killed (assertion in lmt_core.u_psum.u_lmt_psum_chk)
   * - M47
     - rtl/lmt_psum_log.sv:76
     - 1 of 1
     - core
     - datapath
     - add-to-sub
     - ``users_q[h] <= user_add[h] ? users_q[h] + 1'b1 : users_q[h] - 1'b1;``
     - ``users_q[h] <= user_add[h] ? users_q[h] - 1'b1 : users_q[h] - 1'b1;``
     - ``dv/unit/core/test_core.py::test_core_retry``
     - killed (assertion in lmt_core.u_psum.u_lmt_psum_chk)
   * - M48
     - rtl/lmt_ram_2p.sv:202
     - 1 of 2
     - ram_wrappers
     - control
     - invert-condition
     - ``if (rd_a_en) begin``
     - ``if (!(rd_a_en)) begin``
     - ``dv/unit/ram_wrappers/test_ram_wrappers.py::test_random_traffic[2p_read_a]``
     - killed (test failed)
   * - M49
     - rtl/lmt_rate_recovery.sv:262
     - 1 of 1
     - rate_recovery
     - datapath
     - lt-to-le
     - ``lane_read[lane]  = COUNT_W'(lane) < gather_count;``
     - ``lane_read[lane]  = COUNT_W'(lane) <= gather_count;``
     - ``dv/unit/rate_recovery/test_rate_recovery.py::test_rate_recovery[1]``
     - killed (test failed)
   * - M50
     - rtl/lmt_rate_recovery.sv:310
     - 1 of 1
     - rate_recovery
     - control
     - and-to-or
     - ``rr_buf_rd_en[bank] = walk_go && lane_read[int'(lane)];``
     - ``rr_buf_rd_en[bank] = walk_go || lane_read[int'(lane)];``
     - ``dv/unit/rate_recovery/test_rate_recovery.py::test_rate_recovery[1]``
     - killed (assertion in lmt_rate_recovery.u_lmt_rate_recovery_chk)
   * - M51
     - rtl/lmt_rate_recovery.sv:547
     - 1 of 1
     - rate_recovery
     - datapath
     - lt-to-le
     - ``llr  = (lane < LANES) ? buf_rr_rd_llr[bank] : buf_rr_rd_a_llr[bank];``
     - ``llr  = (lane <= LANES) ? buf_rr_rd_llr[bank] : buf_rr_rd_a_llr[bank];``
     - ``dv/unit/rate_recovery/test_rate_recovery.py::test_rate_recovery[1]``
     - killed (test failed)
