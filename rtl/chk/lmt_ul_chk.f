rtl/chk/lmt_axi_mgr_chk.sv
rtl/chk/lmt_code_ctor_chk.sv
rtl/chk/lmt_core_chk.sv
rtl/chk/lmt_crc_unit_chk.sv
rtl/chk/lmt_csr_ul_chk.sv
rtl/chk/lmt_fifo_chk.sv
rtl/chk/lmt_ch_mem_chk.sv
rtl/chk/lmt_llr_mem_chk.sv
rtl/chk/lmt_child_sort_chk.sv
rtl/chk/lmt_path_mgr_chk.sv
rtl/chk/lmt_flip_list_chk.sv
rtl/chk/lmt_pm_unit_chk.sv
rtl/chk/lmt_psum_chk.sv
rtl/chk/lmt_rate_recovery_chk.sv
rtl/chk/lmt_result_writer_chk.sv
rtl/chk/lmt_survivor_sel_chk.sv
rtl/chk/lmt_sched_build_chk.sv
rtl/chk/lmt_seq_hold_chk.sv
rtl/chk/lmt_tree_seq_chk.sv
rtl/chk/lmt_ul_writeback_chk.sv
rtl/chk/lmt_ul_top_chk.sv
rtl/chk/lmt_llr_buffer_chk.sv
rtl/chk/lmt_leaf_reduce_chk.sv
rtl/chk/lmt_core_cov.sv
rtl/chk/lmt_pm_unit_cov.sv
rtl/chk/lmt_ul_cov.sv
