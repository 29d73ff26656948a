rtl/lmt_pkg.sv
rtl/gen/lmt_tables_pkg.sv
rtl/lmt_ilv_pkg.sv
rtl/lmt_leaf_pkg.sv
rtl/lmt_ram_1p.sv
rtl/lmt_ram_2p.sv
rtl/lmt_rom.sv
rtl/lmt_fifo.sv
rtl/lmt_reset_sync.sv
rtl/lmt_code_params.sv
rtl/lmt_info_walk.sv
rtl/lmt_info_scan.sv
rtl/lmt_crc_cols_ctrl.sv
rtl/lmt_crc_cols.sv
rtl/lmt_code_ctor.sv
rtl/lmt_ilv_geom.sv
rtl/lmt_rate_recovery.sv
rtl/lmt_sched_build.sv
rtl/lmt_tree_seq.sv
rtl/lmt_pe_array.sv
rtl/lmt_leaf_group.sv
rtl/lmt_leaf_fold.sv
rtl/lmt_leaf_reduce.sv
rtl/lmt_leaf_eval.sv
rtl/lmt_ch_pack.sv
rtl/lmt_ch_slice.sv
rtl/lmt_ch_mem.sv
rtl/lmt_llr_ctrl.sv
rtl/lmt_llr_slice.sv
rtl/lmt_llr_mem.sv
rtl/lmt_psum_slot.sv
rtl/lmt_msg_rows.sv
rtl/lmt_psum_ptr.sv
rtl/lmt_psum_log.sv
rtl/lmt_psum.sv
rtl/lmt_child_sort.sv
rtl/lmt_survivor_sel.sv
rtl/lmt_path_mgr.sv
rtl/lmt_pm_lane.sv
rtl/lmt_pm_commit.sv
rtl/lmt_pm_ctrl.sv
rtl/lmt_flip_list.sv
rtl/lmt_pm_unit.sv
rtl/lmt_crc_min_tree.sv
rtl/lmt_crc_unit.sv
rtl/lmt_rw_trace.sv
rtl/lmt_rw_compact.sv
rtl/lmt_rw_payload.sv
rtl/lmt_result_writer.sv
rtl/lmt_core_idle.sv
rtl/lmt_core.sv
