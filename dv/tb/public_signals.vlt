`verilator_config
// Signals that the testbenches reach through VPI

// Only the signals that a testbench drives are public_flat_rw. Verilator
// evaluates the fan-out of a writable signal again at every call into the
// model, as it does for the inputs of the top, so a signal that is only read
// is public_flat_rd.

// top ports
public_flat_rw -module "lmt_dl" -var "clk"
public_flat_rw -module "lmt_dl" -var "rst_n"
public_flat_rw -module "lmt_dl" -var "s_axil_*"
public_flat_rw -module "lmt_dl" -var "s_axis_*"
public_flat_rw -module "lmt_dl" -var "irq"
public_flat_rw -module "lmt_ul" -var "clk"
public_flat_rw -module "lmt_ul" -var "rst_n"
public_flat_rw -module "lmt_ul" -var "s_axil_*"
public_flat_rw -module "lmt_ul" -var "m_axi_*"
public_flat_rw -module "lmt_ul" -var "irq"

// power-on state of the reset synchronizer
public_flat_rw -module "lmt_reset_sync" -var "sync_q"

// lmt_dl front end
public_flat_rd -module "lmt_dl" -var "ing_csr_pkt_active"
public_flat_rd -module "lmt_dl" -var "csr_fe_jobq_valid"
public_flat_rd -module "lmt_dl" -var "csr_fe_jobq_pop"
public_flat_rd -module "lmt_search_rec" -var "run_q"
public_flat_rd -module "lmt_search_rec" -var "res_cnt_q"
public_flat_rd -module "lmt_search_issue" -var "disp_cnt_q"
public_flat_rd -module "lmt_search_issue" -var "job_valid_q"

// lmt_ul front end
public_flat_rd -module "lmt_csr_ul" -var "enable_q"
public_flat_rd -module "lmt_csr_ul" -var "prod_idx_q"
public_flat_rd -module "lmt_csr_ul" -var "cons_idx_q"
public_flat_rd -module "lmt_axi_mgr" -var "fetch_busy"
public_flat_rd -module "lmt_axi_mgr" -var "wb_busy"

// core ports
public_flat_rd -module "lmt_core" -var "fe_core_job_valid"
public_flat_rd -module "lmt_core" -var "fe_core_job"
public_flat_rd -module "lmt_core" -var "core_fe_job_ready"
public_flat_rd -module "lmt_core" -var "core_fe_idle"
public_flat_rd -module "lmt_core" -var "core_buf_rd_en"
public_flat_rd -module "lmt_core" -var "core_buf_rd_addr"
public_flat_rd -module "lmt_core" -var "buf_core_rd_llr"
public_flat_rd -module "lmt_core" -var "core_fe_llr_done"
public_flat_rd -module "lmt_core" -var "core_fe_llr_done_id"

// core trace monitor
public_flat_rd -module "lmt_core" -var "seq_dp_start"
public_flat_rd -module "lmt_core" -var "seq_dp_step_valid_s1"
public_flat_rd -module "lmt_core" -var "seq_dp_step_leaf_s1"
public_flat_rd -module "lmt_core" -var "seq_dp_step_last_s1"
public_flat_rd -module "lmt_core" -var "seq_dp_grp_valid_s1"
public_flat_rd -module "lmt_core" -var "seq_dp_grp_chunk_s1"
public_flat_rd -module "lmt_core" -var "seq_dp_leaf_s1"
public_flat_rd -module "lmt_core" -var "pe_dp_llr"
public_flat_rd -module "lmt_core" -var "pm_seq_path_log2"
public_flat_rd -module "lmt_core" -var "pm_seq_pos_slot"
public_flat_rd -module "lmt_core" -var "pm_dp_commit_valid"
public_flat_rd -module "lmt_core" -var "pm_dp_commit"
public_flat_rd -module "lmt_core" -var "pm_dp_commit_fork"
public_flat_rd -module "lmt_core" -var "seq_crc_end"
public_flat_rd -module "lmt_core" -var "seq_crc_cycles"
public_flat_rd -module "lmt_core" -var "seq_dp_attempt"
public_flat_rd -module "lmt_core" -var "crc_seq_verdict"
public_flat_rd -module "lmt_core" -var "crc_seq_retry"
public_flat_rd -module "lmt_flip_list" -var "clear"
public_flat_rd -module "lmt_flip_list" -var "attempt"
public_flat_rd -module "lmt_flip_list" -var "cand_valid"
public_flat_rd -module "lmt_flip_list" -var "cand_gap"
public_flat_rd -module "lmt_flip_list" -var "cand_step"
public_flat_rd -module "lmt_flip_list" -var "count"
public_flat_rd -module "lmt_pm_unit" -var "sel_valid"
public_flat_rd -module "lmt_pm_unit" -var "sel_first_bit"
public_flat_rd -module "lmt_pm_unit" -var "sel_step"
public_flat_rd -module "lmt_pm_unit" -var "sel_parent"
public_flat_rd -module "lmt_pm_unit" -var "sel_alt"
public_flat_rd -module "lmt_pm_unit" -var "sel_pm"
public_flat_rd -module "lmt_pm_unit" -var "sel_pos_valid"
public_flat_rd -module "lmt_pm_unit" -var "leaf_valid"
public_flat_rd -module "lmt_pm_unit" -var "leaf_first_bit"
public_flat_rd -module "lmt_pm_unit" -var "leaf_pm"
public_flat_rd -module "lmt_pm_unit" -var "leaf_pos_valid"
public_flat_rd -module "lmt_crc_unit" -var "trace_valid"
public_flat_rd -module "lmt_crc_unit" -var "trace_first_bit"
public_flat_rd -module "lmt_crc_unit" -var "trace_failed"
public_flat_rd -module "lmt_crc_unit" -var "trace_syndrome"
public_flat_rd -module "lmt_crc_unit" -var "trace_slot_valid"

// cover points and state checks
public_flat_rd -module "lmt_core" -var "rr_ch_wr_en"
public_flat_rd -module "lmt_core" -var "red_pm_valid"
public_flat_rd -module "lmt_core" -var "red_pm_leaf"
public_flat_rd -module "lmt_core" -var "red_pm_red"
public_flat_rd -module "lmt_code_ctor" -var "state_q"
public_flat_rd -module "lmt_code_ctor" -var "users_q"
public_flat_rd -module "lmt_pm_unit" -var "running_q"
public_flat_rd -module "lmt_crc_unit" -var "state_q"
public_flat_rd -module "lmt_result_writer" -var "state_q"
public_flat_rd -module "lmt_tree_seq" -var "run_state_q"
public_flat_rd -module "lmt_tree_seq" -var "sched_wait_cycles_q"
public_flat_rd -module "lmt_tree_seq" -var "build_busy"
public_flat_rd -module "lmt_tree_seq" -var "build_half_q"
public_flat_rd -module "lmt_tree_seq" -var "run_half_q"
public_flat_rd -module "lmt_tree_seq" -var "job_start"
public_flat_rd -module "lmt_tree_seq" -var "seq_dp_abort"
public_flat_rd -module "lmt_tree_seq" -var "sched_release"
public_flat_rd -module "lmt_tree_seq" -var "build_abort"
public_flat_rd -module "lmt_tree_seq" -var "queue_wr_q"
public_flat_rd -module "lmt_tree_seq" -var "queue_rd_q"
public_flat_rd -module "lmt_tree_seq" -var "queue_count_q"
public_flat_rd -module "lmt_tree_seq" -var "sched_rd_pending_q"
public_flat_rd -module "lmt_tree_seq" -var "sched_rd_index_q"
public_flat_rd -module "lmt_tree_seq_chk" -var "drop_ready"
public_flat_rd -module "lmt_tree_seq_chk" -var "drop_first_step"
public_flat_rd -module "lmt_tree_seq_chk" -var "drop_age_q"
public_flat_rd -module "lmt_pm_commit" -var "queue_count"
public_flat_rd -module "lmt_csr_dl" -var "resq_count_q"

// One public parameter keeps each package with functions in the model.
// Without it Verilator drops the coverage points of the package functions.
public_flat_rd -module "lmt_pkg" -var "L_MAX"
public_flat_rd -module "lmt_ilv_pkg" -var "TRI_W"
