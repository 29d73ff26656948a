# Layout builds of make pnr
#
# Each build is one unit, synthesized from its top's file list with the
# parameters that its top gives it. Units of lmt_core take N_MAX = 1024, the
# uplink size and the larger of the two. <name>_LAYOUT sets the floorplan,
# either PNR_UTILIZATION (percent) or PNR_CORE_SIDE (a square core in
# microns, for builds that are mostly SRAM macros), and PNR_MAX_BUFFER_PERCENT
# where timing repair needs more buffers than the flow allows.

PNR_BUILDS :=

# lmt_dl units
PNR_BUILDS += llr_ingest
llr_ingest_TOP = lmt_llr_ingest
llr_ingest_FLIST = rtl/lmt_dl.f
llr_ingest_PARAMS =
llr_ingest_LAYOUT = PNR_CORE_SIDE=200

PNR_BUILDS += csr_dl
csr_dl_TOP = lmt_csr_dl
csr_dl_FLIST = rtl/lmt_dl.f
csr_dl_PARAMS = IHP_MACRO 1
csr_dl_LAYOUT = PNR_UTILIZATION=40

PNR_BUILDS += search_ctrl
search_ctrl_TOP = lmt_search_ctrl
search_ctrl_FLIST = rtl/lmt_dl.f
search_ctrl_PARAMS =
search_ctrl_LAYOUT = PNR_UTILIZATION=40

# 16 two-port 512 x 8 macros, 8 banks of 1,024 LLRs
PNR_BUILDS += llr_buffer_dl
llr_buffer_dl_TOP = lmt_llr_buffer
llr_buffer_dl_FLIST = rtl/lmt_dl.f
llr_buffer_dl_PARAMS = DEPTH 1024 IHP_MACRO 1
llr_buffer_dl_LAYOUT = PNR_CORE_SIDE=1400 PNR_MAX_BUFFER_PERCENT=100

# lmt_ul units
PNR_BUILDS += csr_ul
csr_ul_TOP = lmt_csr_ul
csr_ul_FLIST = rtl/lmt_ul.f
csr_ul_PARAMS =
csr_ul_LAYOUT = PNR_UTILIZATION=40

# with lmt_ul_fetch, lmt_ul_writeback and the write-back queue
PNR_BUILDS += axi_mgr
axi_mgr_TOP = lmt_axi_mgr
axi_mgr_FLIST = rtl/lmt_ul.f
axi_mgr_PARAMS = AXI_ADDR_W 32 AXI_ID_W 4
axi_mgr_LAYOUT = PNR_UTILIZATION=40

# 24 two-port 512 x 8 macros, 8 banks of 1,152 LLRs
PNR_BUILDS += llr_buffer_ul
llr_buffer_ul_TOP = lmt_llr_buffer
llr_buffer_ul_FLIST = rtl/lmt_ul.f
llr_buffer_ul_PARAMS = DEPTH 1152 IHP_MACRO 1
llr_buffer_ul_LAYOUT = PNR_CORE_SIDE=1800 PNR_MAX_BUFFER_PERCENT=100

# both tops
PNR_BUILDS += reset_sync
reset_sync_TOP = lmt_reset_sync
reset_sync_FLIST = rtl/lmt_ul.f
reset_sync_PARAMS =
reset_sync_LAYOUT = PNR_CORE_SIDE=110

# lmt_core units
PNR_BUILDS += code_ctor
code_ctor_TOP = lmt_code_ctor
code_ctor_FLIST = rtl/lmt_core.f
code_ctor_PARAMS = N_MAX 1024
code_ctor_LAYOUT = PNR_UTILIZATION=40

# with lmt_sched_build, and the leaf schedule in two two-port 1024 x 32 macros
PNR_BUILDS += tree_seq
tree_seq_TOP = lmt_tree_seq
tree_seq_FLIST = rtl/lmt_core.f
tree_seq_PARAMS = N_MAX 1024 IHP_MACRO 1 SPECIAL_LEAVES 1
tree_seq_LAYOUT = PNR_UTILIZATION=35

# with lmt_ilv_geom
PNR_BUILDS += rate_recovery
rate_recovery_TOP = lmt_rate_recovery
rate_recovery_FLIST = rtl/lmt_core.f
rate_recovery_PARAMS = N_MAX 1024
rate_recovery_LAYOUT = PNR_UTILIZATION=40

PNR_BUILDS += pe_array
pe_array_TOP = lmt_pe_array
pe_array_FLIST = rtl/lmt_core.f
pe_array_PARAMS =
pe_array_LAYOUT = PNR_UTILIZATION=40

PNR_BUILDS += leaf_reduce
leaf_reduce_TOP = lmt_leaf_reduce
leaf_reduce_FLIST = rtl/lmt_core.f
leaf_reduce_PARAMS =
leaf_reduce_LAYOUT = PNR_UTILIZATION=40

# The partial sums with their submodules are over three times the build
# size, so lmt_psum_slot (eight instances of one build) and lmt_msg_rows
# also have builds of their own.
PNR_BUILDS += psum
psum_TOP = lmt_psum
psum_FLIST = rtl/lmt_core.f
psum_PARAMS = N_MAX 1024 IHP_MACRO 1
psum_LAYOUT = PNR_UTILIZATION=40

PNR_BUILDS += psum_slot
psum_slot_TOP = lmt_psum_slot
psum_slot_FLIST = rtl/lmt_core.f
psum_slot_PARAMS = N_MAX 1024
psum_slot_LAYOUT = PNR_UTILIZATION=40

# 16 one-port 64 x 64 macros. Its input ports reach the macro pins through
# little logic, as in the LLR buffer, so hold repair gets the larger cap.
PNR_BUILDS += msg_rows
msg_rows_TOP = lmt_msg_rows
msg_rows_FLIST = rtl/lmt_core.f
msg_rows_PARAMS = N_MAX 1024 IHP_MACRO 1
msg_rows_LAYOUT = PNR_CORE_SIDE=1800 PNR_MAX_BUFFER_PERCENT=100

# The PM unit with its submodules is over three times the build size, so
# its submodules also have builds of their own. Its eight lmt_leaf_eval
# instances take no parameters and share one build, as do the two
# lmt_child_sort instances.
PNR_BUILDS += pm_unit
pm_unit_TOP = lmt_pm_unit
pm_unit_FLIST = rtl/lmt_core.f
pm_unit_PARAMS =
pm_unit_LAYOUT = PNR_UTILIZATION=40

PNR_BUILDS += leaf_eval
leaf_eval_TOP = lmt_leaf_eval
leaf_eval_FLIST = rtl/lmt_core.f
leaf_eval_PARAMS =
leaf_eval_LAYOUT = PNR_UTILIZATION=40

PNR_BUILDS += child_sort
child_sort_TOP = lmt_child_sort
child_sort_FLIST = rtl/lmt_core.f
child_sort_PARAMS =
child_sort_LAYOUT = PNR_UTILIZATION=40

PNR_BUILDS += survivor_sel
survivor_sel_TOP = lmt_survivor_sel
survivor_sel_FLIST = rtl/lmt_core.f
survivor_sel_PARAMS =
survivor_sel_LAYOUT = PNR_UTILIZATION=40

PNR_BUILDS += path_mgr
path_mgr_TOP = lmt_path_mgr
path_mgr_FLIST = rtl/lmt_core.f
path_mgr_PARAMS =
path_mgr_LAYOUT = PNR_UTILIZATION=40

PNR_BUILDS += crc_unit
crc_unit_TOP = lmt_crc_unit
crc_unit_FLIST = rtl/lmt_core.f
crc_unit_PARAMS =
crc_unit_LAYOUT = PNR_UTILIZATION=40

# The result writer is split into its traceback, compaction and payload, and
# each part has a build of its own.
PNR_BUILDS += result_writer
result_writer_TOP = lmt_result_writer
result_writer_FLIST = rtl/lmt_core.f
result_writer_PARAMS = N_MAX 1024
result_writer_LAYOUT = PNR_UTILIZATION=40

PNR_BUILDS += rw_trace
rw_trace_TOP = lmt_rw_trace
rw_trace_FLIST = rtl/lmt_core.f
rw_trace_PARAMS = N_MAX 1024
rw_trace_LAYOUT = PNR_UTILIZATION=40

PNR_BUILDS += rw_compact
rw_compact_TOP = lmt_rw_compact
rw_compact_FLIST = rtl/lmt_core.f
rw_compact_PARAMS = N_MAX 1024
rw_compact_LAYOUT = PNR_UTILIZATION=40

PNR_BUILDS += rw_payload
rw_payload_TOP = lmt_rw_payload
rw_payload_FLIST = rtl/lmt_core.f
rw_payload_PARAMS = N_MAX 1024
rw_payload_LAYOUT = PNR_UTILIZATION=40

# These units have no reset, so the reset check has nothing to look at. The
# PE array and the leaf evaluation have no clock either.
GL_RESET_NONE = llr_buffer_dl llr_buffer_ul pe_array leaf_eval psum_slot msg_rows
