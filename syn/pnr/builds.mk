# Layout builds of make pnr
#
# Each build is one unit, synthesized from its top's file list with the
# parameters that its top gives it. Units of lmt_core take N_MAX = 1024, the
# uplink size and the larger of the two. <name>_LAYOUT sets the floorplan,
# either PNR_UTILIZATION (percent) or PNR_CORE_SIDE (a square core in
# microns, for builds that are mostly SRAM macros), and PNR_MAX_BUFFER_PERCENT
# where timing repair needs more buffers than the flow allows. A unit whose
# ports face other units names in <name>_BUDGET_FROM the top whose timing
# gives its port budget (make pnr-budgets-<top>), and its ports that face the
# block's ports keep the constraints' figures there.
#
# At 40 % utilization the flow's 0.60 placement density packs the cells into
# part of the core, and the detailed router of search_cand, result_writer_dl,
# psum_ptr, code_ctor, code_ctor_dl and llr_slice is left with 20,000 to
# 40,000 violations after two hours, although their setup slack is several
# nanoseconds. They take 30 % and a placement density of 0.40
# (PNR_PLACE_DENSITY), so that the cells spread over the core.

PNR_BUILDS :=

# A unit that is only wiring between submodules with builds of their own
# (the search controller, the partial sums and the PM unit, like lmt_core,
# the channel memory and the path LLR memory, which have no build at all)
# adds nothing to the cover, and its build would be its whole hierarchy, far
# over the build size. Such builds are in PNR_WIRING: make pnr-synth-<build>
# gives their cell count, and make pnr does not route them.
PNR_WIRING :=

# lmt_dl units
PNR_BUILDS += llr_ingest
llr_ingest_TOP = lmt_llr_ingest
llr_ingest_FLIST = rtl/lmt_dl.f
llr_ingest_PARAMS =
llr_ingest_LAYOUT = PNR_CORE_SIDE=200
llr_ingest_BUDGET_FROM = lmt_dl

# The result queue is one two-port 256 x 32 macro. At 40 % utilization global
# routing overflows on Metal4 and Metal2 around it while the layers as a whole
# are little used, so the macro gets a wider halo and the cells more room.
PNR_BUILDS += csr_dl
csr_dl_TOP = lmt_csr_dl
csr_dl_FLIST = rtl/lmt_dl.f
csr_dl_PARAMS = IHP_MACRO 1 CORES 2
# The macro's clock comes through a tree of its own, and with the flow's
# 0.2 ns hold margin the build misses hold by 0.071 ns at its A_ADDR[0], so
# hold repair aims at 0.4 ns at the macro's pins. The registers keep 0.2 ns,
# because over 5,000 of them have less than 0.4 ns of fast hold slack after
# clock tree synthesis, and 0.4 ns everywhere takes the repair to the flow's
# buffer cap.
csr_dl_LAYOUT = PNR_UTILIZATION=30 PNR_MACRO_HALO="70 70" PNR_MACRO_HOLD_MARGIN=0.4
csr_dl_BUDGET_FROM = lmt_dl

# The search controller is above the build size, so each of its five
# submodules has a build, and lmt_search_ctrl itself is only wiring.
PNR_WIRING += search_ctrl
search_ctrl_TOP = lmt_search_ctrl
search_ctrl_FLIST = rtl/lmt_dl.f
search_ctrl_PARAMS =
search_ctrl_LAYOUT = PNR_UTILIZATION=40

# no clock, every path runs from an input port to an output port
PNR_BUILDS += search_cand
search_cand_TOP = lmt_search_cand
search_cand_FLIST = rtl/lmt_dl.f
search_cand_PARAMS =
search_cand_LAYOUT = PNR_UTILIZATION=30 PNR_PLACE_DENSITY=0.40
search_cand_BUDGET_FROM = lmt_dl

PNR_BUILDS += search_order
search_order_TOP = lmt_search_order
search_order_FLIST = rtl/lmt_dl.f
search_order_PARAMS =
search_order_LAYOUT = PNR_UTILIZATION=40
search_order_BUDGET_FROM = lmt_dl

# Its 1,905 pins need a die edge of about 1.83 mm, more than 40 % utilization
# gives, so the core side is set by the pins.
PNR_BUILDS += search_issue
search_issue_TOP = lmt_search_issue
search_issue_FLIST = rtl/lmt_dl.f
search_issue_PARAMS =
search_issue_LAYOUT = PNR_CORE_SIDE=500
search_issue_BUDGET_FROM = lmt_dl

# Most of its inputs go straight into the record registers, early in the
# cycle, so hold repair needs more buffers than the flow's default allows.
PNR_BUILDS += search_rec
search_rec_TOP = lmt_search_rec
search_rec_FLIST = rtl/lmt_dl.f
search_rec_PARAMS =
search_rec_LAYOUT = PNR_UTILIZATION=40 PNR_MAX_BUFFER_PERCENT=100
search_rec_BUDGET_FROM = lmt_dl

PNR_BUILDS += search_dup
search_dup_TOP = lmt_search_dup
search_dup_FLIST = rtl/lmt_dl.f
search_dup_PARAMS =
search_dup_LAYOUT = PNR_UTILIZATION=40
search_dup_BUDGET_FROM = lmt_dl

# The router, route FIFO and result merge between the search controller and
# the two cores, at the parameters lmt_dl gives it
PNR_BUILDS += core_dispatch
core_dispatch_TOP = lmt_core_dispatch
core_dispatch_FLIST = rtl/lmt_dl.f
core_dispatch_PARAMS = CORES 2 ROUTE_DEPTH 12
core_dispatch_LAYOUT = PNR_UTILIZATION=40
core_dispatch_BUDGET_FROM = lmt_dl

# The LLR buffer's read port, shared by the two cores. Its read addresses
# pass from the cores to the buffer through a mux only, and their hold budget
# needs more buffers than the flow allows in the repair after clock tree
# synthesis, so the cap is raised as for msg_rows.
PNR_BUILDS += llr_port
llr_port_TOP = lmt_llr_port
llr_port_FLIST = rtl/lmt_dl.f
llr_port_PARAMS = CORES 2
llr_port_LAYOUT = PNR_CORE_SIDE=110 PNR_MAX_BUFFER_PERCENT=100
llr_port_BUDGET_FROM = lmt_dl

# 16 two-port 512 x 8 macros, 8 banks of 1,024 LLRs
PNR_BUILDS += llr_buffer_dl
llr_buffer_dl_TOP = lmt_llr_buffer
llr_buffer_dl_FLIST = rtl/lmt_dl.f
llr_buffer_dl_PARAMS = DEPTH 1024 IHP_MACRO 1
llr_buffer_dl_LAYOUT = PNR_CORE_SIDE=1400 PNR_MAX_BUFFER_PERCENT=100
llr_buffer_dl_BUDGET_FROM = lmt_dl

# lmt_ul units
PNR_BUILDS += csr_ul
csr_ul_TOP = lmt_csr_ul
csr_ul_FLIST = rtl/lmt_ul.f
csr_ul_PARAMS =
csr_ul_LAYOUT = PNR_UTILIZATION=40
csr_ul_BUDGET_FROM = lmt_ul

# with lmt_ul_fetch, lmt_ul_writeback and the write-back queue
PNR_BUILDS += axi_mgr
axi_mgr_TOP = lmt_axi_mgr
axi_mgr_FLIST = rtl/lmt_ul.f
axi_mgr_PARAMS = AXI_ADDR_W 32 AXI_ID_W 4
axi_mgr_LAYOUT = PNR_UTILIZATION=40
axi_mgr_BUDGET_FROM = lmt_ul

# 24 two-port 512 x 8 macros, 8 banks of 1,152 LLRs. With their halos the
# macros take 76 % of a 1,800 um core, where the macro placer finds no tiling.
PNR_BUILDS += llr_buffer_ul
llr_buffer_ul_TOP = lmt_llr_buffer
llr_buffer_ul_FLIST = rtl/lmt_ul.f
llr_buffer_ul_PARAMS = DEPTH 1152 IHP_MACRO 1 READ_A 1
llr_buffer_ul_LAYOUT = PNR_CORE_SIDE=2300 PNR_MAX_BUFFER_PERCENT=100
llr_buffer_ul_BUDGET_FROM = lmt_ul

# The reset synchronizer of both tops. It has no port budget, because rst_n
# is the block's reset input and rst_sync_n reaches only the units' reset
# pins. syn/constraints.sdc checks rst_sync_n against the arrival that the
# units' builds assume for their rst_n.
PNR_BUILDS += reset_sync
reset_sync_TOP = lmt_reset_sync
reset_sync_FLIST = rtl/lmt_ul.f
reset_sync_PARAMS =
reset_sync_LAYOUT = PNR_CORE_SIDE=110

# lmt_core units
# lmt_core itself is wiring, apart from its job count for the idle flag,
# which is lmt_core_idle.
PNR_BUILDS += core_idle
core_idle_TOP = lmt_core_idle
core_idle_FLIST = rtl/lmt_core.f
core_idle_PARAMS =
core_idle_LAYOUT = PNR_CORE_SIDE=110
core_idle_BUDGET_FROM = lmt_ul

# At N_MAX = 1024 its tables in flip-flops take it over the build size, so
# it is built at lmt_dl's size, with the same logic and smaller tables.
PNR_BUILDS += code_ctor
code_ctor_TOP = lmt_code_ctor
code_ctor_FLIST = rtl/lmt_core.f
code_ctor_PARAMS = N_MAX 512
code_ctor_LAYOUT = PNR_UTILIZATION=30 PNR_PLACE_DENSITY=0.40
code_ctor_BUDGET_FROM = lmt_dl

# lmt_dl's version, with the interleaved CRC's mask
PNR_BUILDS += code_ctor_dl
code_ctor_dl_TOP = lmt_code_ctor
code_ctor_dl_FLIST = rtl/lmt_core.f
code_ctor_dl_PARAMS = N_MAX 512 CRC_ILV 1
code_ctor_dl_LAYOUT = PNR_UTILIZATION=30 PNR_PLACE_DENSITY=0.40
code_ctor_dl_BUDGET_FROM = lmt_dl

# The downlink column table is lmt_crc_cols_ctrl and sixteen RAM wrappers in
# flip-flops, eight of each build below (21 rows of 30-bit columns and 21 rows
# of 8-bit payload indices). Only lmt_dl builds it, under CRC_ILV.
PNR_BUILDS += crc_cols_ctrl
crc_cols_ctrl_TOP = lmt_crc_cols_ctrl
crc_cols_ctrl_FLIST = rtl/lmt_dl.f
crc_cols_ctrl_PARAMS =
crc_cols_ctrl_LAYOUT = PNR_UTILIZATION=40
crc_cols_ctrl_BUDGET_FROM = lmt_dl

PNR_BUILDS += crc_col_ram
crc_col_ram_TOP = lmt_ram_1p
crc_col_ram_FLIST = rtl/lmt_dl.f
crc_col_ram_PARAMS = DEPTH 21 WIDTH 30
crc_col_ram_LAYOUT = PNR_UTILIZATION=40
crc_col_ram_BUDGET_FROM = lmt_dl
crc_col_ram_BUDGET_PATH = *u_crc_cols*u_col_ram*

PNR_BUILDS += crc_pay_ram
crc_pay_ram_TOP = lmt_ram_1p
crc_pay_ram_FLIST = rtl/lmt_dl.f
crc_pay_ram_PARAMS = DEPTH 21 WIDTH 8
crc_pay_ram_LAYOUT = PNR_UTILIZATION=40
crc_pay_ram_BUDGET_FROM = lmt_dl
crc_pay_ram_BUDGET_PATH = *u_crc_cols*u_pay_ram*

# with lmt_sched_build, and the leaf schedule in two two-port 1024 x 32 macros
PNR_BUILDS += tree_seq
tree_seq_TOP = lmt_tree_seq
tree_seq_FLIST = rtl/lmt_core.f
tree_seq_PARAMS = N_MAX 1024 IHP_MACRO 1 SPECIAL_LEAVES 1
tree_seq_LAYOUT = PNR_UTILIZATION=35
tree_seq_BUDGET_FROM = lmt_ul

# with lmt_ilv_geom
PNR_BUILDS += rate_recovery
rate_recovery_TOP = lmt_rate_recovery
rate_recovery_FLIST = rtl/lmt_core.f
rate_recovery_PARAMS = N_MAX 1024 GATHER_WIDE 1
rate_recovery_LAYOUT = PNR_UTILIZATION=40
rate_recovery_BUDGET_FROM = lmt_ul

PNR_BUILDS += pe_array
pe_array_TOP = lmt_pe_array
pe_array_FLIST = rtl/lmt_core.f
pe_array_PARAMS =
pe_array_LAYOUT = PNR_UTILIZATION=40
pe_array_BUDGET_FROM = lmt_ul

# The leaf reduction is a little over the build size, so its eight
# lmt_leaf_group instances (one build) and lmt_leaf_fold have builds of their
# own, and lmt_leaf_reduce itself is only wiring.
PNR_WIRING += leaf_reduce
leaf_reduce_TOP = lmt_leaf_reduce
leaf_reduce_FLIST = rtl/lmt_core.f
leaf_reduce_PARAMS =
leaf_reduce_LAYOUT = PNR_UTILIZATION=40
leaf_reduce_BUDGET_FROM = lmt_ul

PNR_BUILDS += leaf_group
leaf_group_TOP = lmt_leaf_group
leaf_group_FLIST = rtl/lmt_core.f
leaf_group_PARAMS =
leaf_group_LAYOUT = PNR_UTILIZATION=40
leaf_group_BUDGET_FROM = lmt_ul

PNR_BUILDS += leaf_fold
leaf_fold_TOP = lmt_leaf_fold
leaf_fold_FLIST = rtl/lmt_core.f
leaf_fold_PARAMS =
leaf_fold_LAYOUT = PNR_UTILIZATION=40
leaf_fold_BUDGET_FROM = lmt_ul

# The channel memory is cut into lmt_ch_pack and eight column slices of one
# build, and lmt_ch_mem itself is only the wiring between them. Both builds
# take lmt_ul's sixteen write lanes, the wider of the two tops.
PNR_BUILDS += ch_pack
ch_pack_TOP = lmt_ch_pack
ch_pack_FLIST = rtl/lmt_core.f
ch_pack_PARAMS = N_MAX 1024 WR_LANES 16
ch_pack_LAYOUT = PNR_UTILIZATION=40
ch_pack_BUDGET_FROM = lmt_ul

PNR_BUILDS += ch_slice
ch_slice_TOP = lmt_ch_slice
ch_slice_FLIST = rtl/lmt_core.f
ch_slice_PARAMS = N_MAX 1024 WR_LANES 16
ch_slice_LAYOUT = PNR_UTILIZATION=40
ch_slice_BUDGET_FROM = lmt_ul

# The path LLR memory's own logic is its control and four datapath slices,
# each carrying two bits of every LLR (four instances of one build).
# lmt_llr_mem itself holds the wiring between them, the 32 macros and the
# channel memory.
PNR_BUILDS += llr_ctrl
llr_ctrl_TOP = lmt_llr_ctrl
llr_ctrl_FLIST = rtl/lmt_core.f
llr_ctrl_PARAMS = N_MAX 1024 RAM_ADDR_W 6
llr_ctrl_LAYOUT = PNR_UTILIZATION=40
llr_ctrl_BUDGET_FROM = lmt_ul

# lmt_dl's controller, whose banks are addressed with one bit less
PNR_BUILDS += llr_ctrl_dl
llr_ctrl_dl_TOP = lmt_llr_ctrl
llr_ctrl_dl_FLIST = rtl/lmt_core.f
llr_ctrl_dl_PARAMS = N_MAX 512 RAM_ADDR_W 5
llr_ctrl_dl_LAYOUT = PNR_UTILIZATION=40
llr_ctrl_dl_BUDGET_FROM = lmt_dl

# Every operand mux and write lane reaches across the slice, so its wiring
# grows with the core and a lower density does not help. At 30 % global
# routing uses 41 % of Metal2 and 42 % of Metal3 but only 6 % of Metal4 and
# Metal5, and the detailed router is left with about 36,000 violations,
# nearly all of them Metal2 shorts and spacing. Taking 60 % of Metal2 and 50 % of Metal3
# out of the global router's count halves the Metal2 wiring and moves it up
# to Metal4 and Metal5.
PNR_BUILDS += llr_slice
llr_slice_TOP = lmt_llr_slice
llr_slice_FLIST = rtl/lmt_core.f
llr_slice_PARAMS = BITS 2
llr_slice_LAYOUT = PNR_UTILIZATION=30 PNR_PLACE_DENSITY=0.40 PNR_LAYER_ADJUSTMENT="Metal2 0.6 Metal3 0.5"
llr_slice_BUDGET_FROM = lmt_ul

# The path LLR banks, each one-port RAM of 128-bit words on two 64 x 64
# macros. The even banks have one shape in both tops, the odd banks one in
# each. A 64 x 64 macro is 784 um wide. On a 1,000 um core global routing
# overflows on Metal4 and Metal2 at the macro pins while the layers as a whole
# are under 15 % used, so the core is 1,400 um. With the 70 um halo of csr_dl,
# the incremental global route after hold repair stops with GRT-0183 (heap
# underflow in the 3D maze router, an OpenROAD fault) at cores of 1,200 to
# 1,600 um, so the halo is 100 um.
PNR_BUILDS += llr_bank_even
llr_bank_even_TOP = lmt_ram_1p
llr_bank_even_FLIST = rtl/lmt_core.f
llr_bank_even_PARAMS = DEPTH 24 WIDTH 128 IHP_MACRO 1 MACRO_ALWAYS 1
llr_bank_even_LAYOUT = PNR_CORE_SIDE=1400 PNR_MAX_BUFFER_PERCENT=100 PNR_MACRO_HALO="100 100"
llr_bank_even_BUDGET_FROM = lmt_ul
llr_bank_even_BUDGET_PATH = *u_llr_mem*u_even*

PNR_BUILDS += llr_bank_odd_ul
llr_bank_odd_ul_TOP = lmt_ram_1p
llr_bank_odd_ul_FLIST = rtl/lmt_core.f
llr_bank_odd_ul_PARAMS = DEPTH 48 WIDTH 128 IHP_MACRO 1 MACRO_ALWAYS 1
llr_bank_odd_ul_LAYOUT = PNR_CORE_SIDE=1400 PNR_MAX_BUFFER_PERCENT=100 PNR_MACRO_HALO="100 100"
llr_bank_odd_ul_BUDGET_FROM = lmt_ul
llr_bank_odd_ul_BUDGET_PATH = *u_llr_mem*u_odd*

PNR_BUILDS += llr_bank_odd_dl
llr_bank_odd_dl_TOP = lmt_ram_1p
llr_bank_odd_dl_FLIST = rtl/lmt_core.f
llr_bank_odd_dl_PARAMS = DEPTH 16 WIDTH 128 IHP_MACRO 1 MACRO_ALWAYS 1
llr_bank_odd_dl_LAYOUT = PNR_CORE_SIDE=1400 PNR_MAX_BUFFER_PERCENT=100 PNR_MACRO_HALO="100 100"
llr_bank_odd_dl_BUDGET_FROM = lmt_dl
llr_bank_odd_dl_BUDGET_PATH = *u_llr_mem*u_odd*

# The partial sums with their submodules are over three times the build
# size, so lmt_psum_slot (eight instances of one build), lmt_psum_ptr,
# lmt_psum_log and lmt_msg_rows also have builds of their own, and lmt_psum
# itself holds only the wiring between them.
PNR_WIRING += psum
psum_TOP = lmt_psum
psum_FLIST = rtl/lmt_core.f
psum_PARAMS = N_MAX 1024 IHP_MACRO 1
psum_LAYOUT = PNR_UTILIZATION=40
psum_BUDGET_FROM = lmt_ul

# Every slot's row comes in, so its 9,363 pins at N_MAX = 1024 set a
# 2,300 um core at about 5 % utilization, and pins far apart make long
# nets. Without a margin its setup slack after global routing is -0.007 ns,
# so the repair aims at 0.3 ns.
PNR_BUILDS += psum_slot
psum_slot_TOP = lmt_psum_slot
psum_slot_FLIST = rtl/lmt_core.f
psum_slot_PARAMS = N_MAX 1024
psum_slot_LAYOUT = PNR_CORE_SIDE=2300 PNR_SETUP_SLACK_MARGIN=0.3
psum_slot_BUDGET_FROM = lmt_ul

PNR_BUILDS += psum_ptr
psum_ptr_TOP = lmt_psum_ptr
psum_ptr_FLIST = rtl/lmt_core.f
psum_ptr_PARAMS = N_MAX 1024
psum_ptr_LAYOUT = PNR_UTILIZATION=30 PNR_PLACE_DENSITY=0.40
psum_ptr_BUDGET_FROM = lmt_ul

# four one-port macros, 512 x 64 and 512 x 8 for each half of the slot log
PNR_BUILDS += psum_log
psum_log_TOP = lmt_psum_log
psum_log_FLIST = rtl/lmt_core.f
psum_log_PARAMS = N_MAX 1024 IHP_MACRO 1
psum_log_LAYOUT = PNR_CORE_SIDE=1000 PNR_MAX_BUFFER_PERCENT=100
psum_log_BUDGET_FROM = lmt_ul

# 16 one-port 64 x 64 macros. Its input ports reach the macro pins through
# little logic, as in the LLR buffer, so hold repair gets the larger cap. The
# flow's macro placer stacks the macros, and global routing overflows in the
# channels between them with a 40 um and a 70 um halo, so
# syn/pnr/msg_rows_macros.tcl places them in four bands with every pin edge
# facing a 280 um channel.
PNR_BUILDS += msg_rows
msg_rows_TOP = lmt_msg_rows
msg_rows_FLIST = rtl/lmt_core.f
msg_rows_PARAMS = N_MAX 1024 IHP_MACRO 1
msg_rows_LAYOUT = PNR_CORE_SIDE=2000 PNR_MAX_BUFFER_PERCENT=100 PNR_MACRO_PLACEMENT=msg_rows_macros.tcl
msg_rows_BUDGET_FROM = lmt_ul

# The PM unit with its submodules is over three times the build size, so
# its submodules also have builds of their own, and lmt_pm_unit itself is
# only wiring. Its eight lmt_pm_lane instances take no parameters and share
# one build, as do the two lmt_child_sort instances. The lane build contains
# the lane's lmt_leaf_eval, which also has a build of its own.
PNR_WIRING += pm_unit
pm_unit_TOP = lmt_pm_unit
pm_unit_FLIST = rtl/lmt_core.f
pm_unit_PARAMS =
pm_unit_LAYOUT = PNR_UTILIZATION=40
pm_unit_BUDGET_FROM = lmt_ul

# 688 cells but 635 pins, so the core is sized for the pins
PNR_BUILDS += pm_ctrl
pm_ctrl_TOP = lmt_pm_ctrl
pm_ctrl_FLIST = rtl/lmt_core.f
pm_ctrl_PARAMS =
# Timing-driven global placement stops in its rebuffering with RSZ-2008
# (no wire step options for a pin), so placement here is by wirelength.
pm_ctrl_LAYOUT = PNR_CORE_SIDE=200 GPL_TIMING_DRIVEN=0
pm_ctrl_BUDGET_FROM = lmt_ul

# Its 3,057 pins need a die edge of about 734 um, more than 40 % utilization
# gives, so the core side is set by the pins.
PNR_BUILDS += pm_lane
pm_lane_TOP = lmt_pm_lane
pm_lane_FLIST = rtl/lmt_core.f
pm_lane_PARAMS =
pm_lane_LAYOUT = PNR_CORE_SIDE=750
pm_lane_BUDGET_FROM = lmt_ul

# with the decision queue
PNR_BUILDS += pm_commit
pm_commit_TOP = lmt_pm_commit
pm_commit_FLIST = rtl/lmt_core.f
pm_commit_PARAMS =
# Its pm_dp_commit outputs need 0.976 ns of hold from the port budget. With
# the flow's 0.2 ns margin the repair after global routing sees +0.235 ns
# there at the fast corner, and the routed build has -0.060 ns, because with
# extracted parasitics the path is 0.30 ns faster, 0.20 ns of it in the clock
# tree. The margin is 0.4 ns.
pm_commit_LAYOUT = PNR_UTILIZATION=40 PNR_HOLD_SLACK_MARGIN=0.4
pm_commit_BUDGET_FROM = lmt_ul

PNR_BUILDS += leaf_eval
leaf_eval_TOP = lmt_leaf_eval
leaf_eval_FLIST = rtl/lmt_core.f
leaf_eval_PARAMS =
leaf_eval_LAYOUT = PNR_UTILIZATION=40
leaf_eval_BUDGET_FROM = lmt_ul

PNR_BUILDS += child_sort
child_sort_TOP = lmt_child_sort
child_sort_FLIST = rtl/lmt_core.f
child_sort_PARAMS =
child_sort_LAYOUT = PNR_UTILIZATION=40
child_sort_BUDGET_FROM = lmt_ul

PNR_BUILDS += survivor_sel
survivor_sel_TOP = lmt_survivor_sel
survivor_sel_FLIST = rtl/lmt_core.f
survivor_sel_PARAMS =
survivor_sel_LAYOUT = PNR_UTILIZATION=40
survivor_sel_BUDGET_FROM = lmt_ul

# the retry's candidate list, eight entries of gap and step
PNR_BUILDS += flip_list
flip_list_TOP = lmt_flip_list
flip_list_FLIST = rtl/lmt_core.f
flip_list_PARAMS =
flip_list_LAYOUT = PNR_UTILIZATION=40
flip_list_BUDGET_FROM = lmt_ul

PNR_BUILDS += path_mgr
path_mgr_TOP = lmt_path_mgr
path_mgr_FLIST = rtl/lmt_core.f
path_mgr_PARAMS =
path_mgr_LAYOUT = PNR_UTILIZATION=40
path_mgr_BUDGET_FROM = lmt_ul

PNR_BUILDS += crc_unit
crc_unit_TOP = lmt_crc_unit
crc_unit_FLIST = rtl/lmt_core.f
crc_unit_PARAMS =
crc_unit_LAYOUT = PNR_UTILIZATION=40
crc_unit_BUDGET_FROM = lmt_ul

# lmt_dl's version, which reads the syndrome columns from the column table
PNR_BUILDS += crc_unit_dl
crc_unit_dl_TOP = lmt_crc_unit
crc_unit_dl_FLIST = rtl/lmt_core.f
crc_unit_dl_PARAMS = CRC_ILV 1
crc_unit_dl_LAYOUT = PNR_UTILIZATION=40
crc_unit_dl_BUDGET_FROM = lmt_dl

# The result writer with its traceback, compaction and payload parts is one
# build of about 30,000 cells.
PNR_BUILDS += result_writer
result_writer_TOP = lmt_result_writer
result_writer_FLIST = rtl/lmt_core.f
result_writer_PARAMS = N_MAX 1024
result_writer_LAYOUT = PNR_UTILIZATION=40
result_writer_BUDGET_FROM = lmt_ul

# lmt_dl's version, whose payload is K bits with the interleaved CRC
PNR_BUILDS += result_writer_dl
result_writer_dl_TOP = lmt_result_writer
result_writer_dl_FLIST = rtl/lmt_core.f
result_writer_dl_PARAMS = N_MAX 512 CRC_ILV 1
# With the flow's 0.2 ns margin it routes clean with +3.6 ns slow setup but
# misses fast hold by 0.054 ns (-0.341 ns total), because hold repair aims at
# its margin on estimated parasitics. The margin is 0.4 ns, as in pm_commit.
result_writer_dl_LAYOUT = PNR_UTILIZATION=30 PNR_PLACE_DENSITY=0.40 PNR_HOLD_SLACK_MARGIN=0.4
result_writer_dl_BUDGET_FROM = lmt_dl

# These units have no reset, so the reset check has nothing to look at. The
# PE array, the leaf evaluation and the search candidate checks have no clock
# either. The partial sums' pointers have a reset but no control output (their
# outputs are slot pointers and stage selects), so the check finds nothing to
# look at there too.
GL_RESET_NONE = llr_buffer_dl llr_buffer_ul llr_bank_even llr_bank_odd_ul llr_bank_odd_dl pe_array leaf_eval psum_slot msg_rows ch_slice search_cand \
  crc_col_ram crc_pay_ram psum_ptr llr_slice leaf_group
