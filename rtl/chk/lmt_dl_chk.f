rtl/chk/lmt_code_ctor_chk.sv
rtl/chk/lmt_crc_cols_chk.sv
rtl/chk/lmt_core_chk.sv
rtl/chk/lmt_crc_unit_chk.sv
rtl/chk/lmt_csr_dl_chk.sv
rtl/chk/lmt_dl_chk.sv
rtl/chk/lmt_fifo_chk.sv
rtl/chk/lmt_llr_ingest_chk.sv
rtl/chk/lmt_ch_mem_chk.sv
rtl/chk/lmt_llr_mem_chk.sv
rtl/chk/lmt_child_sort_chk.sv
rtl/chk/lmt_path_mgr_chk.sv
rtl/chk/lmt_flip_list_chk.sv
rtl/chk/lmt_pm_unit_chk.sv
rtl/chk/lmt_psum_chk.sv
rtl/chk/lmt_rate_recovery_chk.sv
rtl/chk/lmt_result_writer_chk.sv
rtl/chk/lmt_search_ctrl_chk.sv
rtl/chk/lmt_survivor_sel_chk.sv
rtl/chk/lmt_sched_build_chk.sv
rtl/chk/lmt_seq_hold_chk.sv
rtl/chk/lmt_tree_seq_chk.sv
rtl/chk/lmt_leaf_reduce_chk.sv
rtl/chk/lmt_core_cov.sv
rtl/chk/lmt_pm_unit_cov.sv
rtl/chk/lmt_dl_cov.sv
rtl/chk/lmt_core_dispatch_chk.sv
rtl/chk/lmt_llr_port_chk.sv
rtl/chk/lmt_llr_buffer_chk.sv
