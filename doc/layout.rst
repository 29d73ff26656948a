Layout
======

Both tops are too large to route whole on a shared machine (each is well over 40,000 cells), so we route them unit by unit. A smaller top is not an option without an RTL change, because neither top has an N_MAX parameter (lmt_dl builds its two cores at 512 and lmt_ul its one core at 1024). Every build runs the stock OpenROAD flow on IHP SG13G2 from synthesis to the final report, from the same configuration (syn/config.mk) and constraints (syn/constraints.sdc) as ``make synth``. syn/pnr/config.mk adds what a floorplan needs, namely the core size, the placement density, the macro halo or placement, the power grid script and a report step after the flow's own final report. It also marks the run as a unit build, so that the constraints time the synchronized reset, and passes on the settings that single builds take (Build settings, below).

A build passes when every net is routed, the detailed router leaves no DRC violation, and neither setup nor hold slack is negative at the slow (1.08 V, 125 °C) or fast (1.32 V, −40 °C) corner, at the 15.625 ns clock. The SRAM macros' fast Liberty files are characterized at −55 °C. The flow keeps 0.2 ns of hold margin (``HOLD_SLACK_MARGIN``) when it repairs hold.

Builds
------

syn/pnr/builds.mk lists the builds. Each is one unit, synthesized with the file list of the top that contains it (so it sees that top's package) and with the parameters that the top passes to it. A unit that both tops contain with the same logic has one build, at the larger N_MAX of 1024 where the size matters, and a unit whose logic differs between the tops (lmt_dl's interleaved CRC, ``CRC_ILV = 1``, changes code construction, the CRC unit and the result writer) has a build of each shape. Code construction at N_MAX = 1024 is over the build size because of its tables in flip-flops, so lmt_ul's version is built at 512 with the same logic. Its port budget is taken from lmt_dl's netlist, which instantiates the same module at the downlink's parameters (N_MAX = 512, CRC_ILV = 1), so its budget gives the figures of those instances' ports, and the file is the same as code_ctor_dl's. The partial sums of one slot are built at lmt_ul's 1024, although every slot's row in its ports gives psum_slot 9,363 pins and a 2,300 µm core at about 5 % utilization, because the partial-sum chain has one stage per level and the slot at 512 lacks the longest path of lmt_ul's slot. A module that is instantiated several times with the same parameters has one build, which stands for every instance, so each core unit's build also stands for both cores of lmt_dl. lmt_dl has two more units between the search controller and the cores, the core router (lmt_core_dispatch) and the shared read port of the LLR buffer (lmt_llr_port), each built at CORES = 2 as lmt_dl instantiates them.


A unit's ports become the build's pins. A port that faces the block's peers is treated as the top's ports are: 40 % of the cycle for the logic outside on the maximum side, 0.3 ns earliest input change and 0.3 ns required hold at the outputs on the minimum side. A port that faces another unit takes its delays from the top's timing instead, in the build's port budget (next section). Every build except reset_sync has a budget. That includes the register blocks, the ingest, the AXI manager and the LLR buffers, which face the block's ports on one side, because on the other side the top's figures are beyond those defaults. The uplink LLR buffer's read enable, for example, comes combinationally from rate recovery at 6.30 ns, the ingest's job queue push arrives at 8.32 ns, and at the fast corner many of their inputs from other units change 0.10 to 0.30 ns after the edge, earlier than the default allows (``make pnr-budgets-lmt_ul``, ``make pnr-budgets-lmt_dl``). reset_sync faces only the block's reset input, and its output reaches only the units' reset pins, so it has no budget.

In every other build rst_n is the synchronized reset, launched in the top by the last flip-flop of lmt_reset_sync (sg13g2_dfrbpq_1). The constraints take its arrival as at most 0.70 ns and at least 0.19 ns after the clock edge at the unit's clk port, at both corners. The minimum is that flip-flop's clock-to-output at the fast corner from the Liberty tables (0.21 ns at 0.17 ns clock slew and 0.04 pF), rounded out. At the slow corner the flip-flop alone takes at most 0.49 ns, but the reset leaves the synchronizer's build only after its clock tree and output buffer as well (Results), so the maximum covers them. The same flip-flop is the driving cell of rst_n (from CLK to Q), so the port sees its transition and the first buffer of the unit's reset tree is timed with it. The flow buffers the reset inside the unit after placement and times recovery and removal at every asynchronous reset pin at both corners. The wiring of the top between the synchronizer and the unit is not in that arrival.

The reset_sync build checks the other side of that assumption. There rst_n is the block's asynchronous reset input, which both flip-flops take at their reset pins without a timing relation to clk, so every path from it is cut. The output rst_sync_n gets a maximum output delay of the cycle less 0.70 ns and a minimum output delay of −0.19 ns, so the build misses setup if the reset arrives later than 0.70 ns and misses hold if it arrives earlier than 0.19 ns, at either corner. Both are measured from the clock edge at the build's clk port with the propagated clock, so the arrival includes the build's own clock tree as well as the flip-flop and the output buffer. That is the reference that a unit's rst_n delay has on the other side, the edge at its own clk port, and the two figures meet if the top delivers the clock to both ports at the same time. The load on rst_sync_n is 0.019 pF, the input of sg13g2_buf_16 at the fast corner, because the net fans out to every unit and the top must buffer it.

The tops' ``make synth`` keeps the cut and switches the recovery and removal checks off (syn/sta_synth.tcl), because before placement the synchronized reset is one unbuffered net, and those checks would measure only its fanout.

.. list-table::
   :header-rows: 1
   :widths: 22 30 48

   * - build
     - top and parameters
     - contains
   * - llr_ingest
     - lmt_llr_ingest
     - AXI4-Stream ingest of lmt_dl
   * - csr_dl
     - lmt_csr_dl, IHP_MACRO = 1, CORES = 2
     - lmt_dl registers, job queue, and the result queue in one two-port 256 x 32 macro
   * - search_ctrl
     - lmt_search_ctrl
     - blind-search controller, only wiring between its five parts (not routed)
   * - search_cand
     - lmt_search_cand
     - header and candidate checks of the blind search (no clock)
   * - search_order
     - lmt_search_order
     - eligible candidates, minimum tree over span ends, dispatch, span errors and buffer release
   * - search_issue
     - lmt_search_issue
     - job tokens, LLR reuse, dispatch and LLR counts
   * - search_rec
     - lmt_search_rec
     - hit records, summary record and the search's run state
   * - search_dup
     - lmt_search_dup
     - duplicate table of the first eight hits and its comparators
   * - core_dispatch
     - lmt_core_dispatch, CORES = 2, ROUTE_DEPTH = 12
     - router of job tokens to the two cores, route FIFO and result merge
   * - llr_port
     - lmt_llr_port, CORES = 2
     - LLR buffer read port shared by the two cores
   * - llr_buffer_dl
     - lmt_llr_buffer, DEPTH = 1024, IHP_MACRO = 1
     - lmt_dl LLR buffer, 16 two-port 512 x 8 macros
   * - csr_ul
     - lmt_csr_ul
     - lmt_ul registers and queues
   * - axi_mgr
     - lmt_axi_mgr, AXI_ADDR_W = 32, AXI_ID_W = 4
     - AXI4 manager of lmt_ul with lmt_ul_fetch, lmt_ul_writeback and the write-back queue
   * - llr_buffer_ul
     - lmt_llr_buffer, DEPTH = 1152, IHP_MACRO = 1, READ_A = 1
     - lmt_ul LLR buffer, 24 two-port 512 x 8 macros, read through both ports
   * - reset_sync
     - lmt_reset_sync
     - reset synchronizer of both tops
   * - core_idle
     - lmt_core_idle
     - the core's job count for its idle flag, the only logic of lmt_core itself
   * - code_ctor
     - lmt_code_ctor, N_MAX = 512
     - code construction with its tables and ROMs, lmt_ul's logic
   * - code_ctor_dl
     - lmt_code_ctor, N_MAX = 512, CRC_ILV = 1
     - code construction of lmt_dl
   * - crc_cols_ctrl
     - lmt_crc_cols_ctrl
     - build, user count, bank addressing and read rotation of lmt_dl's column table
   * - crc_col_ram
     - lmt_ram_1p, DEPTH = 21, WIDTH = 30
     - one column bank of the column table in flip-flops (eight instances)
   * - crc_pay_ram
     - lmt_ram_1p, DEPTH = 21, WIDTH = 8
     - one payload index bank of the column table in flip-flops (eight instances)
   * - tree_seq
     - lmt_tree_seq, N_MAX = 1024, IHP_MACRO = 1, SPECIAL_LEAVES = 1
     - tree sequencer and schedule builder, leaf schedule in two two-port 1024 x 32 macros
   * - rate_recovery
     - lmt_rate_recovery, N_MAX = 1024, GATHER_WIDE = 1
     - rate recovery with lmt_ilv_geom and the sixteen-lane gather
   * - pe_array
     - lmt_pe_array
     - PE array (no clock)
   * - leaf_reduce
     - lmt_leaf_reduce
     - leaf reduction, only wiring between its parts (not routed)
   * - leaf_group
     - lmt_leaf_group
     - leaf reduction of one PE group, no reset (eight instances)
   * - leaf_fold
     - lmt_leaf_fold
     - capture control, join tree and running totals of the leaf reduction
   * - ch_pack
     - lmt_ch_pack, N_MAX = 1024, WR_LANES = 16
     - packing and read-modify-write control of the channel memory
   * - ch_slice
     - lmt_ch_slice, N_MAX = 1024, WR_LANES = 16
     - eight columns of every row of the channel memory (eight instances)
   * - llr_ctrl
     - lmt_llr_ctrl, N_MAX = 1024, RAM_ADDR_W = 6
     - addressing, copy lookup, bank ports and pointers of the path LLR memory
   * - llr_ctrl_dl
     - lmt_llr_ctrl, N_MAX = 512, RAM_ADDR_W = 5
     - the same of lmt_dl
   * - llr_slice
     - lmt_llr_slice, BITS = 2
     - two bits of every path LLR: register stages, operand select and bank write data (four instances)
   * - llr_bank_even
     - lmt_ram_1p, DEPTH = 24, WIDTH = 128, IHP_MACRO = 1, MACRO_ALWAYS = 1
     - an even path LLR bank of either top on two 64 x 64 macros (eight instances in each)
   * - llr_bank_odd_ul
     - lmt_ram_1p, DEPTH = 48, WIDTH = 128, IHP_MACRO = 1, MACRO_ALWAYS = 1
     - an odd path LLR bank of lmt_ul on two 64 x 64 macros
   * - llr_bank_odd_dl
     - lmt_ram_1p, DEPTH = 16, WIDTH = 128, IHP_MACRO = 1, MACRO_ALWAYS = 1
     - an odd path LLR bank of lmt_dl on two 64 x 64 macros
   * - psum
     - lmt_psum, N_MAX = 1024, IHP_MACRO = 1
     - partial sums, only wiring between its parts (not routed)
   * - psum_slot
     - lmt_psum_slot, N_MAX = 1024
     - partial sums of one list slot with its commit enable (eight instances)
   * - psum_ptr
     - lmt_psum_ptr, N_MAX = 1024
     - copy-on-write pointers of the partial sums and the G-step select
   * - psum_log
     - lmt_psum_log, N_MAX = 1024, IHP_MACRO = 1
     - message half users, message row write alignment and the slot log, four one-port macros
   * - msg_rows
     - lmt_msg_rows, N_MAX = 1024, IHP_MACRO = 1
     - message rows, 16 one-port 64 x 64 macros placed by syn/pnr/msg_rows_macros.tcl
   * - pm_unit
     - lmt_pm_unit
     - PM unit, only wiring between its parts (not routed)
   * - pm_ctrl
     - lmt_pm_ctrl
     - job state, fork pipeline, leaf register and sequencer hold of the PM unit
   * - pm_lane
     - lmt_pm_lane
     - front of one lane and state of one list position, with its lmt_leaf_eval (eight instances)
   * - pm_commit
     - lmt_pm_commit
     - leaf commits, decision queue and path metrics by slot
   * - leaf_eval
     - lmt_leaf_eval
     - leaf evaluation of one list position (no clock)
   * - child_sort
     - lmt_child_sort
     - sort of one child list (two instances)
   * - survivor_sel
     - lmt_survivor_sel
     - survivor selection
   * - flip_list
     - lmt_flip_list
     - the retry's candidate list of eight (gap, step) entries
   * - path_mgr
     - lmt_path_mgr
     - path manager
   * - crc_unit
     - lmt_crc_unit
     - CRC unit of lmt_ul
   * - crc_unit_dl
     - lmt_crc_unit, CRC_ILV = 1
     - CRC unit of lmt_dl, which reads the column table
   * - result_writer
     - lmt_result_writer, N_MAX = 1024
     - result writer of lmt_ul with lmt_rw_trace, lmt_rw_compact and lmt_rw_payload
   * - result_writer_dl
     - lmt_result_writer, N_MAX = 512, CRC_ILV = 1
     - result writer of lmt_dl

The units above the build size are split into submodules, each of which has a build, and the parent keeps only the wiring between them. They are the search controller, the partial sums, the PM unit, the leaf reduction, lmt_core (whose one counter is lmt_core_idle), the column table, the channel memory and the path LLR memory. A parent that is only wiring has no logic of its own to route, and its own build would be its whole hierarchy, several times the build size. So the search controller, the partial sums, the PM unit and the leaf reduction are listed in ``PNR_WIRING``, where ``make pnr-synth-<build>`` gives their cell count and ``make pnr`` does not route them, and lmt_core, the column table, the channel memory and the path LLR memory have no build at all. The wires between units are routed by no build.

In the synthesis that keeps every module as a level of hierarchy, a split can cost cells, because nothing is optimized across a boundary. The channel memory is cut by columns, since no column ever needs another's data, and at 218,574 cells in ``make synth-unit UNIT=lmt_ch_mem UNIT_PARAMS='N_MAX 1024'`` (eight write lanes) its total is about what the single module had. The path LLR memory is cut into a controller and four slices of two bits of every LLR, with one-hot write selects from the controller. Its own logic comes to 101,259 cells less buffers in ``make synth-unit UNIT=lmt_llr_mem UNIT_PARAMS='N_MAX 1024 IHP_MACRO 1'``, against 101,986 as one module in the same target. The leaf reduction is cut into eight lmt_leaf_group instances, one per PE group, which register the group's PE outputs and reduce its eight lanes, and lmt_leaf_fold, which decides which blocks the groups capture, joins their reductions and keeps the running total of every list position. Their shared types are in lmt_leaf_pkg. As one module it is only a little over the build size, at 43,320 cells (542,372 µm²) in ``make pnr-synth-leaf_reduce``, and here the split saves cells. The whole leaf_reduce comes to 37,820 cells (406,396 µm²) in the same target, with 2,583 cells (27,495 µm²) in ``make pnr-synth-leaf_group`` and 17,590 cells (185,145 µm²) in ``make pnr-synth-leaf_fold``. The PM unit's total varied by about 3,000 cells between two runs of the same RTL in two checkouts, so differences of that size are within the mapping's noise. Lumut-SCL microarchitecture describes each split with its unit.

The next table names, for every module of both tops, the build whose hierarchy contains it. It is kept by hand from the file lists (rtl/lmt_dl.f, rtl/lmt_ul.f and rtl/lmt_core.f), the module instances and syn/pnr/builds.mk, so a new module or build needs its row here. Where a build has another N_MAX than the top gives the module, the build has the same logic and submodules at another size, and the entry names that size. A module that sits in several places has a row for each place. The packages are not modules and are left out. Of the builds that contain a module, only those that pass (Results, below) count as its layout.

.. list-table:: Build of every module of both tops
   :header-rows: 1
   :widths: 22 34 22 22

   * - module
     - instantiated in (instances, where more than one)
     - build in lmt_dl
     - build in lmt_ul
   * - lmt_dl
     - top
     - no build, wiring
     - -
   * - lmt_ul
     - top
     - -
     - no build, wiring
   * - lmt_reset_sync
     - top
     - reset_sync
     - reset_sync
   * - lmt_csr_dl
     - lmt_dl
     - csr_dl
     - -
   * - lmt_ram_2p
     - lmt_csr_dl, result queue
     - csr_dl
     - -
   * - lmt_llr_ingest
     - lmt_dl
     - llr_ingest
     - -
   * - lmt_llr_buffer
     - top
     - llr_buffer_dl
     - llr_buffer_ul
   * - lmt_ram_2p
     - lmt_llr_buffer, banks (8)
     - llr_buffer_dl
     - llr_buffer_ul
   * - lmt_search_ctrl
     - lmt_dl
     - wiring only, not routed
     - -
   * - lmt_search_cand
     - lmt_search_ctrl
     - search_cand
     - -
   * - lmt_search_order
     - lmt_search_ctrl
     - search_order
     - -
   * - lmt_search_issue
     - lmt_search_ctrl
     - search_issue
     - -
   * - lmt_search_rec
     - lmt_search_ctrl
     - search_rec
     - -
   * - lmt_search_dup
     - lmt_search_ctrl
     - search_dup
     - -
   * - lmt_core_dispatch
     - lmt_dl
     - core_dispatch
     - -
   * - lmt_fifo
     - lmt_core_dispatch, route FIFO
     - core_dispatch
     - -
   * - lmt_llr_port
     - lmt_dl
     - llr_port
     - -
   * - lmt_csr_ul
     - lmt_ul
     - -
     - csr_ul
   * - lmt_axi_mgr
     - lmt_ul
     - -
     - axi_mgr
   * - lmt_ul_fetch
     - lmt_axi_mgr
     - -
     - axi_mgr
   * - lmt_ilv_geom
     - lmt_ul_fetch
     - -
     - axi_mgr
   * - lmt_fifo
     - lmt_axi_mgr, write-back queue
     - -
     - axi_mgr
   * - lmt_ul_writeback
     - lmt_axi_mgr
     - -
     - axi_mgr
   * - lmt_core
     - top (2 in lmt_dl)
     - no build, wiring
     - no build, wiring
   * - lmt_core_idle
     - lmt_core
     - core_idle
     - core_idle
   * - lmt_code_ctor
     - lmt_core
     - code_ctor_dl
     - code_ctor (N_MAX = 512)
   * - lmt_code_params
     - lmt_code_ctor
     - code_ctor_dl
     - code_ctor (N_MAX = 512)
   * - lmt_info_walk
     - lmt_code_ctor
     - code_ctor_dl
     - code_ctor (N_MAX = 512)
   * - lmt_rom
     - lmt_info_walk, reliability ROM
     - code_ctor_dl
     - code_ctor (N_MAX = 512)
   * - lmt_info_scan
     - lmt_code_ctor
     - code_ctor_dl
     - code_ctor (N_MAX = 512)
   * - lmt_ram_1p
     - lmt_code_ctor, frozen-map tables (4)
     - code_ctor_dl
     - code_ctor (N_MAX = 512)
   * - lmt_crc_cols
     - lmt_core of lmt_dl
     - no build, wiring
     - -
   * - lmt_crc_cols_ctrl
     - lmt_crc_cols
     - crc_cols_ctrl
     - -
   * - lmt_rom
     - lmt_crc_cols_ctrl, interleaver ROM
     - crc_cols_ctrl
     - -
   * - lmt_ram_1p
     - lmt_crc_cols, column banks (8)
     - crc_col_ram
     - -
   * - lmt_ram_1p
     - lmt_crc_cols, payload index banks (8)
     - crc_pay_ram
     - -
   * - lmt_rate_recovery
     - lmt_core
     - rate_recovery (N_MAX = 1024)
     - rate_recovery
   * - lmt_ilv_geom
     - lmt_rate_recovery
     - rate_recovery (N_MAX = 1024)
     - rate_recovery
   * - lmt_fifo
     - lmt_rate_recovery, prepared-job queue
     - rate_recovery (N_MAX = 1024)
     - rate_recovery
   * - lmt_tree_seq
     - lmt_core
     - tree_seq (N_MAX = 1024)
     - tree_seq
   * - lmt_sched_build
     - lmt_tree_seq
     - tree_seq (N_MAX = 1024)
     - tree_seq
   * - lmt_ram_2p
     - lmt_tree_seq, leaf schedule
     - tree_seq (N_MAX = 1024)
     - tree_seq
   * - lmt_pe_array
     - lmt_core
     - pe_array
     - pe_array
   * - lmt_leaf_reduce
     - lmt_core
     - wiring only, not routed
     - wiring only, not routed
   * - lmt_leaf_group
     - lmt_leaf_reduce (8)
     - leaf_group
     - leaf_group
   * - lmt_leaf_fold
     - lmt_leaf_reduce
     - leaf_fold
     - leaf_fold
   * - lmt_llr_mem
     - lmt_core
     - no build, wiring
     - no build, wiring
   * - lmt_llr_ctrl
     - lmt_llr_mem
     - llr_ctrl_dl
     - llr_ctrl
   * - lmt_llr_slice
     - lmt_llr_mem (4)
     - llr_slice
     - llr_slice
   * - lmt_ram_1p
     - lmt_llr_mem, even banks (8)
     - llr_bank_even
     - llr_bank_even
   * - lmt_ram_1p
     - lmt_llr_mem, odd banks (8)
     - llr_bank_odd_dl
     - llr_bank_odd_ul
   * - lmt_ch_mem
     - lmt_llr_mem
     - no build, wiring
     - no build, wiring
   * - lmt_ch_pack
     - lmt_ch_mem
     - ch_pack (N_MAX = 1024)
     - ch_pack
   * - lmt_ch_slice
     - lmt_ch_mem (8)
     - ch_slice (N_MAX = 1024)
     - ch_slice
   * - lmt_psum
     - lmt_core
     - wiring only, not routed
     - wiring only, not routed
   * - lmt_psum_slot
     - lmt_psum (8)
     - psum_slot (N_MAX = 1024)
     - psum_slot
   * - lmt_psum_ptr
     - lmt_psum
     - psum_ptr (N_MAX = 1024)
     - psum_ptr
   * - lmt_psum_log
     - lmt_psum
     - psum_log (N_MAX = 1024)
     - psum_log
   * - lmt_ram_1p
     - lmt_psum_log, slot log (2)
     - psum_log (N_MAX = 1024)
     - psum_log
   * - lmt_msg_rows
     - lmt_psum
     - msg_rows (N_MAX = 1024)
     - msg_rows
   * - lmt_ram_1p
     - lmt_msg_rows, message rows (4)
     - msg_rows (N_MAX = 1024)
     - msg_rows
   * - lmt_pm_unit
     - lmt_core
     - wiring only, not routed
     - wiring only, not routed
   * - lmt_pm_ctrl
     - lmt_pm_unit
     - pm_ctrl
     - pm_ctrl
   * - lmt_pm_lane
     - lmt_pm_unit (8)
     - pm_lane
     - pm_lane
   * - lmt_leaf_eval
     - lmt_pm_lane
     - leaf_eval, pm_lane
     - leaf_eval, pm_lane
   * - lmt_child_sort
     - lmt_pm_unit (2)
     - child_sort
     - child_sort
   * - lmt_survivor_sel
     - lmt_pm_unit
     - survivor_sel
     - survivor_sel
   * - lmt_flip_list
     - lmt_pm_unit
     - flip_list
     - flip_list
   * - lmt_path_mgr
     - lmt_pm_unit
     - path_mgr
     - path_mgr
   * - lmt_pm_commit
     - lmt_pm_unit
     - pm_commit
     - pm_commit
   * - lmt_fifo
     - lmt_pm_commit, decision queue
     - pm_commit
     - pm_commit
   * - lmt_crc_unit
     - lmt_core
     - crc_unit_dl
     - crc_unit
   * - lmt_crc_min_tree
     - lmt_crc_unit (3)
     - crc_unit_dl
     - crc_unit
   * - lmt_fifo
     - lmt_crc_unit, result queue
     - crc_unit_dl
     - crc_unit
   * - lmt_result_writer
     - lmt_core
     - result_writer_dl
     - result_writer
   * - lmt_rw_trace
     - lmt_result_writer
     - result_writer_dl
     - result_writer
   * - lmt_rw_compact
     - lmt_result_writer
     - result_writer_dl
     - result_writer
   * - lmt_fifo
     - lmt_rw_compact, frozen-map queue
     - result_writer_dl
     - result_writer
   * - lmt_rw_payload
     - lmt_result_writer
     - result_writer_dl
     - result_writer
   * - lmt_fifo
     - lmt_rw_payload, beat queue
     - result_writer_dl
     - result_writer


The PE array, the leaf evaluation and the search candidate checks have no clock port. The constraints then create clk as a virtual clock, which times their port-to-port paths against their budgets. The PE array, for example, gets its operands from the path LLR memory at about 6.1 ns and must deliver its outputs 1.4 ns before the edge, so it has about 8 ns, where treating its ports as the top's would give it 3.125 ns.

Port budgets
------------

The ports of a core unit face other units, and a path between two of them is one register-to-register path of the top, which make synth times whole. Treated as the top's ports, they would leave only 3.125 ns for a path from an input port to an output port, which crc_unit, path_mgr and the clockless PE array cannot meet although their paths pass in the top. So such a build takes its port delays from the top's own timing. ``make pnr-budgets-lmt_ul`` (and ``-lmt_dl``) reads the netlist that ``make synth-<top>`` wrote, with the same constraints and the same fanout buffering as make synth's timing step, and times it at the slow and the fast corner in one run, so that both corners see the same buffered netlist. syn/pnr/budget.tcl then writes one file per build into syn/pnr/budgets.

The maximum delays are slow-corner figures. For every input of the unit, the maximum input delay is the latest arrival at the pin that drives it in the top. For every output, the maximum output delay is the cycle less the required time of its loads outside the unit. The minimum delays are the earliest arrival at the driving pin and the hold requirement of the loads outside. A build reads its one SDC at both corners, and SDC has no port delay per corner, so each minimum delay is the more demanding figure of the two corners, the earlier arrival and the later hold requirement. The file is then safe at both corners, at the cost of judging slow-corner hold with arrivals that are nearly always the fast corner's. A port that meets a top port keeps the figures of the constraints. A bus gets its worst bit, so a build at a reduced size takes the same file, and a unit with several instances gets the worst of them. ``<build>_BUDGET_PATH`` limits the instances to those whose path matches a pattern, for a module such as lmt_ram_1p that the top also uses elsewhere. The builds name their top in ``<build>_BUDGET_FROM``, and syn/constraints.sdc sources the file after its own port delays. A path through a unit from an input to an output then has the time that the top leaves it, the unit's own delay in the top plus the top's slack on that path, and the wires between units, which no build routes, are not in it.

OpenSTA's pin properties give the worst arrival and slack over all corners, which would pair one corner's arrival with the other corner's slack, so the script walks each pin's timing paths and takes every figure from the paths of one corner. It stops without writing a file if a cell of the netlist has a Liberty cell at one corner only, or if a pin is timed at one corner and not at the other.

The files are committed, so make pnr needs no make synth first, and they must be written again after a change to the RTL of a unit that has a budget or of a unit beside it. A budget is one sample of the top's timing, not a bound. Two ``make synth`` runs whose RTL differed only in lmt_llr_ingest and lmt_ul_fetch, with two and three Yosys threads, gave core budgets that differed by up to 0.5 ns on most builds and by 4.6 ns on one port of pm_ctrl, because the two netlists of the top differ. The lmt_ul files come from the ``make synth`` netlist of lmt_ul of this revision, and the lmt_dl files from that of lmt_dl of the previous revision (Results). ``make pnr-recheck-<build>`` times a routed build again with its current file.

Because make synth keeps every module as a level of hierarchy, a submodule of a split unit takes its budget from the top directly, like any other unit. Budgets taken from the parent's own build are not an option, because OpenROAD's fanout buffering stopped with a segmentation fault on both parent netlists it was tried on (search_ctrl and psum), in the hierarchical mode (``link_design -hier``) that the budgets need. A build whose module the netlist does not contain, because the netlist is older than the RTL, gets no file, and the target fails after writing the others.

Floorplan and power
-------------------

A build gives either a core utilization or a square core side. The core starts 20 µm inside the die, which leaves room for the platform's TopMetal1 and TopMetal2 core ring, and the flow places the macros with its default 40 µm halo. The ring needs a core of at least 100 µm, and the flow trims the core to whole rows and sites, so the smallest builds ask for 110 µm and get 107 µm (a request of 100 µm gives 97 µm). Small units, the builds that are nearly all macros and the builds whose pins need a longer die edge than 40 % utilization gives get a fixed side, and the others a utilization of 30 to 40 %. The default placement density of syn/pnr/config.mk, 0.60, packs the cells of a 40 % build into part of the core. The builds whose detailed routing congests that way take 30 % and a density of 0.40, so that the cells spread over the core.

msg_rows places its 16 macros itself, with syn/pnr/msg_rows_macros.tcl, which the build names in ``PNR_MACRO_PLACEMENT`` and syn/pnr/config.mk passes to the flow as ``MACRO_PLACEMENT_TCL``. The script places every macro before the flow's macro placer runs, because that placer stacks them, and global routing then overflows in the channels between them with a 40 µm and with a 70 µm halo. Every signal pin of the 64 x 64 macro is on one edge, and the four macros of one 64-bit column of the row word (two halves, two copies) share that column's write data and mask. So each column gets a band of its own on the 2,000 µm core. Half 0 sits above a 280 µm channel, half 1 below it mirrored, and the two copies side by side, so every pin edge faces the channel. A shared write bit then crosses the channel to the macro opposite and runs along it to the other copy, and each copy's read data stays on its own side. A channel carries about 420 nets along its length, and 280 µm gives each horizontal layer about 580 tracks. Where two bands meet back to back the gap is blocked for cells, because a cell there would have no way out but along the gap. The script stops with an error if it does not find exactly 16 macros or if the four bands do not fit the core.

The path LLR banks take a 1,400 µm core and a 100 µm macro halo. A 600 µm core cannot hold the 784 µm wide 64 x 64 macro, and a 1,000 µm core overflows in global routing at the macro pins while the layers as a whole are under 15 % used. With a 70 µm halo, at cores of 1,200 to 1,600 µm, the incremental global route after hold repair stops with GRT-0183 (a heap underflow in OpenROAD's 3D maze router).

syn/pnr/pdn.tcl first builds the platform's own grid (Metal1 rails, TopMetal1 and TopMetal2 stripes and ring), then joins the macros to it. An SRAM macro brings its supplies up as vertical Metal4 columns, VDD! (periphery, most columns only 39 to 47 µm tall at one end), VDDARRAY! (array) and VSS!. Both VDD! and VDDARRAY! go to VDD, VSS! to VSS. Over every macro, horizontal Metal5 stripes 2 µm wide, a pair every 20 µm, cross every column at least once, and vias join them to the Metal4 columns below and to the platform's TopMetal1 stripes above. llr_buffer_dl, with 16 macros, is the build that checks this grid. In its route every shape of VDD and VSS, the VDD!, VDDARRAY! and VSS! pins of its macros among them, reaches the grid. PDN reports 80 places where a Metal5 stripe touches the end of a VDD! column by only 0.04 µm and gets no via, and the connectivity check still finds every shape connected.

Build settings
--------------

A build sets its floorplan and any repair settings in its ``<build>_LAYOUT`` line of syn/pnr/builds.mk, and syn/pnr/config.mk turns them into the flow's own variables:

- ``PNR_CORE_SIDE`` (a square core in µm) or ``PNR_UTILIZATION`` (40 % unless given), and ``PNR_PLACE_DENSITY`` (``PLACE_DENSITY``, 0.60 unless given).
- ``PNR_MACRO_HALO`` (``MACRO_PLACE_HALO``) and ``PNR_MACRO_PLACEMENT`` (``MACRO_PLACEMENT_TCL``).
- ``PNR_MAX_BUFFER_PERCENT``, the cap on the buffers that timing repair may insert, which syn/pnr/hold_buffers.tcl passes to the repair. The flow's own cap is 20 % of the instances.
- ``PNR_HOLD_SLACK_MARGIN`` (``HOLD_SLACK_MARGIN``) at every endpoint, or ``PNR_MACRO_HOLD_MARGIN`` at the SRAM macros' pins only.
- ``PNR_SETUP_SLACK_MARGIN`` (``SETUP_SLACK_MARGIN``).
- ``PNR_LAYER_ADJUSTMENT``, pairs of layer and fraction that syn/pnr/layer_adjust.tcl takes out of the global router's capacity instead of the platform's 5 %.
- ``GPL_TIMING_DRIVEN``, the flow's own switch for timing-driven global placement.

Hold margins need a word. The repair after global routing sees the clock tree through estimated parasitics, which put it about 0.2 ns later than the extracted ones, and a hold check at an output port sees that difference in full. pm_commit's pm_dp_commit outputs need 0.976 ns of hold from the port budget, and with the flow's 0.2 ns margin the repair sees +0.235 ns there while the routed build has −0.060 ns, because with extracted parasitics the path is 0.30 ns faster, 0.20 ns of it in the clock tree. result_writer_dl misses fast hold by 0.054 ns (−0.341 ns total) with the flow's margin. Both builds take 0.4 ns. In csr_dl the result queue macro's clock comes through a tree of its own, balanced against the registers' tree with delay buffers, and with 0.2 ns the build misses hold by 0.071 ns at the macro's A_ADDR[0]. A margin of 0.4 ns at every endpoint would put a hold buffer on nearly every one of its 5,520 registers and take the repair to the flow's buffer cap, because over 5,000 of them have less than 0.4 ns of fast hold slack after clock tree synthesis. So csr_dl keeps 0.2 ns and aims at 0.4 ns at the macro's pins alone. syn/pnr/hold_buffers.tcl sets the difference as a hold uncertainty on the macros' clock pins for the repairs after clock tree synthesis and after global routing, and removes it again, so that the written constraints and the final checks are those of every other build.

The builds with settings beyond the default 40 % utilization, and the reason for each setting:

.. list-table:: Build settings of syn/pnr/builds.mk
   :header-rows: 1
   :widths: 18 30 52

   * - build
     - settings
     - reason
   * - llr_ingest
     - core side 200 µm
     - a small unit (about 1,800 cells)
   * - csr_dl
     - 30 %, macro halo 70 µm, macro hold margin 0.4 ns
     - At 40 % global routing overflows on Metal4 and Metal2 around the result queue macro while the layers as a whole are little used, so the macro gets a wider halo and the cells more room. The hold margin is explained above.
   * - search_cand, code_ctor, code_ctor_dl, psum_ptr
     - 30 %, density 0.40
     - At 40 % and the default density, the detailed router was left with 20,000 to 40,000 violations after two hours, although setup slack was several nanoseconds.
   * - search_issue
     - core side 500 µm
     - Its 1,905 pins need a die edge of about 1.83 mm, more than 40 % utilization gives.
   * - search_rec
     - buffer cap 100 %
     - Most of its inputs go straight into the record registers, early in the cycle, so hold repair needs more buffers than the flow's cap allows.
   * - llr_port
     - core side 110 µm, buffer cap 100 %
     - A small unit. Its read addresses pass from the cores to the buffer through a mux only, and their hold budget takes the repair after clock tree synthesis to the flow's cap.
   * - llr_buffer_dl
     - core side 1,400 µm, buffer cap 100 %
     - 16 two-port 512 x 8 macros. Every port drives an SRAM pin directly, and its 0.3 ns of earliest input change is far short of the macros' hold time. With the flow's cap, hold repair stops with 0.49 ns still missing.
   * - llr_buffer_ul
     - core side 2,300 µm, buffer cap 100 %
     - 24 two-port 512 x 8 macros. With their halos the macros take 76 % of an 1,800 µm core, where the macro placer finds no tiling. The cap is as in llr_buffer_dl.
   * - reset_sync, core_idle
     - core side 110 µm
     - the smallest core that the power ring allows
   * - tree_seq
     - 35 %
     - two two-port 1024 x 32 macros. No reason for the utilization is recorded.
   * - llr_slice
     - 30 %, density 0.40, Metal2 0.6 and Metal3 0.5 taken from the global router
     - Every operand mux and write lane reaches across the slice, so its wiring grows with the core and a lower density alone does not help. At 30 % global routing uses 41 % of Metal2 and 42 % of Metal3 but only 6 % of Metal4 and Metal5, and detailed routing stopped with about 36,000 violations, nearly all Metal2 shorts and spacing. The adjustment moves about half of the Metal2 wiring up to Metal4 and Metal5.
   * - llr_bank_even, llr_bank_odd_ul, llr_bank_odd_dl
     - core side 1,400 µm, macro halo 100 µm, buffer cap 100 %
     - two 64 x 64 macros, 784 µm wide, for the core and halo given above. Every input drives an SRAM pin directly, so the cap is as in the LLR buffers.
   * - psum_slot
     - core side 2,300 µm, setup margin 0.3 ns
     - Its 9,363 pins at N_MAX = 1024 set the core at about 5 % utilization, and pins far apart make long nets. Without a margin its setup slack after global routing is −0.007 ns, which the detailed route's parasitics can take.
   * - psum_log
     - core side 1,000 µm, buffer cap 100 %
     - four one-port macros (512 x 64 and 512 x 8 for each half of the slot log). No reason for the cap is recorded.
   * - msg_rows
     - core side 2,000 µm, buffer cap 100 %, own macro placement
     - 16 one-port 64 x 64 macros, placed as described above. Its input ports reach the macro pins through little logic, as in the LLR buffers, so hold repair needs the larger cap.
   * - pm_ctrl
     - core side 200 µm, ``GPL_TIMING_DRIVEN=0``
     - 688 cells but 635 pins, so the core is sized for the pins. Timing-driven global placement stops in its rebuffering with RSZ-2008 (no wire step options for a pin), so placement is by wirelength.
   * - pm_lane
     - core side 750 µm
     - Its 3,057 pins need a die edge of about 734 µm, more than 40 % utilization gives.
   * - pm_commit
     - hold margin 0.4 ns
     - the hold of its pm_dp_commit outputs, explained above
   * - result_writer_dl
     - 30 %, density 0.40, hold margin 0.4 ns
     - the same congestion at 40 % as search_cand, and the fast hold miss explained above

Reports
-------

``make pnr-<build>`` runs one build in build/pnr/<build> with two cores (``PNR_CORES``), records its wall time and prints its summary. ``make pnr`` runs every build and then the summary of all of them, and ``make -j2 pnr`` runs two at a time. ``make pnr-report`` prints the summary of the builds already run. syn/pnr/final_checks.tcl runs at the end of the flow's final report, on the routed design with its extracted parasitics. It writes the worst and total negative slack of setup and hold per corner, the worst recovery and removal slack at the asynchronous reset pins per corner (or that the build has no such pin, or that its reset is cut), whether every shape and supply pin of VDD and VSS reaches the grid (OpenROAD's ``check_power_grid``, which the flow itself leaves switched off), and the number of signal nets that have two or more pins but no wire. syn/pnr/pnr_report.py reads the flow's final metrics (cells, area, utilization), that file and the detailed router's violation report, and prints one row per build. It fails on a missing file or metric, on a line it cannot parse, and on any build that misses a pass condition. ``make pnr-recheck-<build>`` runs syn/pnr/final_checks.tcl again on a routed build's final database and parasitics (syn/pnr/recheck.tcl) with this revision's constraints and port budget, and prints the summary again, which is how a build is timed again after its budget or its constraints changed. The flow writes the port delays of the build's own run into its 6_final.sdc as numbers, so the recheck reads syn/constraints.sdc and the current budget again on top of that file.

Gate-level checks
-----------------

Both checks run outside CI, in Icarus, on the PDK's cell models without timing (``-gno-specify``) and with our own models of the SRAM macros (dv/macro_models).

``make gl-reset`` runs ``gl-reset-<build>`` for every build that has a reset. It takes the routed netlist of the build, or the synthesized one when the build has not been routed (the target prints which). dv/gl/reset_from_x.py writes a testbench from the netlist's port list, in which every flip-flop starts at X, every input but the clock is held at 0, and the reset is held low for eight cycles. Through the 16 cycles after the reset is released, every control output must be known. A control output is every one-bit output (valid, ready, interrupt, AXI handshakes, flags) and every wider output whose name ends in a handshake or response word (AXI responses, per-bank enables). The builds without a reset are left out: the LLR buffers, the path LLR banks, the PE array, the leaf evaluation, the partial sums of one slot, the message rows, the channel memory's column slice, the path LLR slices, the column table's RAM banks, the search candidate checks and the groups of the leaf reduction. So are the partial sums' pointers, which have a reset but no control output.

``make gl-top`` runs ``make gl-top-lmt_dl`` and then ``make gl-top-lmt_ul``, each with top-level cases through cocotb on a netlist of the whole top, and fails when either fails. The two run one after the other because Icarus takes about 10 kB a cell to compile a netlist (13.3 GB for the two-core lmt_dl) and 3.5 kB a cell to run it. By default each takes the netlist that ``make synth-<top>`` writes, and ``GL_TOP_NETLIST_<top>`` names another one. dv/gl/top_test.py compiles the netlist once and runs all the cases it is given in one simulation. lmt_dl runs ``low_half_then_bit_zero_list_size_8`` of the downlink search tests (four short searches at L = 8, K = 64). lmt_ul runs the two cases of dv/gl/top_ul_job.py, each a job at N = 1024 and L = 8 on an idle core after a reset:

- ``one_job_list_size_8``, the firmware example at K = 120, E = 1,600, CRC-11 and ilv = 1, whose row gather reads the LLR buffer macros through both ports once the job is loaded.
- ``one_job_without_interleaver``, the target job at K = 512, E = 1,060, CRC-11 and ilv = 0. The wide gather stays idle in it, and the enables of its upper lanes come from the gather counters, which such a job starts at zero.

A netlist keeps none of the core's internal signals, so these cases have no core trace and check the result record, the status word and the latency from the last LLR beat to the result response against its target. In RTL the two cases take about 1,100 and 1,650 cycles, and each fails if its job is not consumed within 4,000 cycles of its submission.

Results
-------

A build counts as signed off on this revision when it was routed on this revision's RTL and then timed with ``make pnr-recheck-<build>`` on the committed constraints and port budget files. The lmt_ul files were written from this revision's ``make synth`` netlist of lmt_ul. The lmt_dl files are those of the previous revision's netlist, kept so that the downlink builds routed on them stay signed off. A ``make pnr-budgets-lmt_dl`` run on this revision's ``make synth`` netlist of lmt_dl, written to another folder, gives the same ports with figures within 0.28 ns of the committed ones. In 13 of its 19 files some figure is tighter than the committed one by more than 0.1 ns, at most by 0.225 ns (search_cand's ctrl_ing_hdr_ok output maximum), and no build was timed with them. This revision changes lmt_dl's logic only in rate recovery, whose gather counters now start at zero for a job without the interleaver (every lmt_dl job), on register inputs that no port delay times. The other modules that it changes are, at lmt_dl's parameters, the logic they had: Yosys proofs show it for lmt_ram_2p without the port-A read and for the channel memory's modules at eight lanes (at N_MAX = 1,024), and rate recovery without the wide gather synthesizes to the same cells, type by type. Every build below was routed on its own copy of the tree, three at a time with three cores each, and rechecked after the last budget files were written. Every one ends with 0 DRC violations, every net routed, a connected power grid and no negative slack at either corner. A "none" means the unit has no reset, and reset_sync keeps the cut at its asynchronous input.

.. list-table:: Builds that pass on this revision's constraints and port budgets (``make pnr-<build>``, then ``make pnr-recheck-<build>``, slack in ns)
   :header-rows: 1

   * - build
     - cells
     - utilization
     - slow setup / hold
     - slow recovery / removal
     - fast setup / hold
     - fast recovery / removal
     - route wall time (min)
   * - llr_ingest
     - 1,788
     - 56.7 %
     - +5.803 / +0.260
     - +12.881 / +0.724
     - +6.753 / +0.185
     - +14.132 / +0.402
     - 6
   * - search_order
     - 11,645
     - 41.1 %
     - +6.771 / +0.254
     - +12.414 / +0.557
     - +10.423 / +0.194
     - +13.973 / +0.289
     - 26
   * - search_issue
     - 6,730
     - 24.7 %
     - +9.310 / +0.326
     - +13.096 / +0.818
     - +11.897 / +0.194
     - +14.203 / +0.409
     - 39
   * - search_rec
     - 3,148
     - 69.0 %
     - +6.111 / +0.210
     - +14.137 / +0.512
     - +7.356 / +0.192
     - +14.648 / +0.276
     - 6
   * - core_dispatch
     - 3,112
     - 58.3 %
     - +8.088 / +0.342
     - +13.759 / +0.914
     - +10.915 / +0.191
     - +14.471 / +0.470
     - 16
   * - llr_port
     - 878
     - 93.2 %
     - +5.421 / +0.321
     - +14.757 / +0.321
     - +7.560 / +0.211
     - +14.870 / +0.230
     - 12
   * - llr_buffer_dl
     - 3,142 and 16 macros
     - 48.7 %
     - +5.641 / +0.739
     - none / none
     - +7.352 / +0.314
     - none / none
     - 5
   * - csr_ul
     - 1,499
     - 56.1 %
     - +6.763 / +0.273
     - +12.988 / +0.800
     - +7.745 / +0.192
     - +14.177 / +0.426
     - 8
   * - axi_mgr
     - 21,451
     - 46.0 %
     - +4.049 / +0.462
     - +11.734 / +0.982
     - +7.246 / +0.078
     - +13.708 / +0.468
     - 75
   * - llr_buffer_ul
     - 6,273
     - 27.4 %
     - +3.362 / +0.108
     - none / none
     - +7.378 / +0.165
     - none / none
     - 25
   * - reset_sync
     - 9
     - 1.7 %
     - +0.044 / +0.460
     - cut / cut
     - +0.423 / +0.086
     - cut / cut
     - 1
   * - core_idle
     - 51
     - 5.5 %
     - +7.306 / +0.375
     - +14.703 / +0.374
     - +8.025 / +0.207
     - +14.849 / +0.251
     - 1
   * - code_ctor
     - 38,430
     - 34.1 %
     - +6.238 / +0.457
     - +8.163 / +1.803
     - +10.123 / +0.189
     - +12.295 / +0.774
     - 98
   * - crc_cols_ctrl
     - 10,615
     - 44.3 %
     - +6.494 / +0.415
     - +12.517 / +1.065
     - +7.937 / +0.194
     - +14.002 / +0.504
     - 55
   * - crc_col_ram
     - 5,704
     - 47.6 %
     - +6.335 / +0.333
     - none / none
     - +8.242 / +0.191
     - none / none
     - 7
   * - crc_pay_ram
     - 1,591
     - 50.3 %
     - +7.728 / +0.225
     - none / none
     - +8.720 / +0.191
     - none / none
     - 3
   * - tree_seq
     - 9,486 and 2 macros
     - 37.0 %
     - +1.951 / +0.461
     - +10.571 / +1.084
     - +2.637 / +0.016
     - +13.263 / +0.494
     - 21
   * - rate_recovery
     - 27,965
     - 43.2 %
     - +4.842 / +0.460
     - +12.707 / +0.914
     - +7.724 / +0.041
     - +14.069 / +0.443
     - 96
   * - pe_array
     - 22,032
     - 44.5 %
     - +1.874 / +0.771
     - none / none
     - +5.563 / +0.050
     - none / none
     - 39
   * - leaf_group
     - 2,806
     - 42.4 %
     - +2.942 / +0.198
     - none / none
     - +6.583 / +0.199
     - none / none
     - 6
   * - leaf_fold
     - 20,392
     - 45.9 %
     - +0.553 / +0.461
     - +13.784 / +1.294
     - +6.497 / +0.191
     - +14.482 / +0.617
     - 104
   * - ch_pack
     - 10,842
     - 47.0 %
     - +4.889 / +0.461
     - +12.571 / +0.487
     - +5.244 / +0.192
     - +14.054 / +0.253
     - 58
   * - ch_slice
     - 31,831
     - 34.5 %
     - +2.014 / +0.505
     - none / none
     - +5.289 / +0.208
     - none / none
     - 122
   * - llr_ctrl
     - 16,128
     - 40.9 %
     - +3.041 / +0.474
     - +11.461 / +0.501
     - +6.205 / +0.159
     - +13.608 / +0.250
     - 111
   * - llr_bank_even
     - 1,286 and 2 macros
     - 5.9 %
     - +2.774 / +0.271
     - none / none
     - +4.974 / +0.376
     - none / none
     - 10
   * - llr_bank_odd_ul
     - 1,281 and 2 macros
     - 5.8 %
     - +2.679 / +0.272
     - none / none
     - +5.012 / +0.372
     - none / none
     - 7
   * - llr_bank_odd_dl
     - 1,264 and 2 macros
     - 5.9 %
     - +2.634 / +0.252
     - none / none
     - +4.636 / +0.405
     - none / none
     - 18
   * - pm_ctrl
     - 2,014
     - 53.6 %
     - +1.356 / +0.227
     - +13.634 / +0.418
     - +2.418 / +0.195
     - +14.441 / +0.260
     - 6
   * - leaf_eval
     - 1,787
     - 44.9 %
     - +5.675 / +0.691
     - none / none
     - +8.090 / +0.424
     - none / none
     - 8
   * - child_sort
     - 4,594
     - 43.2 %
     - +1.638 / +0.458
     - +14.485 / +0.593
     - +9.790 / +0.190
     - +14.769 / +0.331
     - 11
   * - survivor_sel
     - 10,552
     - 44.1 %
     - +4.497 / +0.463
     - +14.438 / +0.640
     - +7.551 / +0.105
     - +14.745 / +0.355
     - 39
   * - flip_list
     - 2,056
     - 43.8 %
     - +11.613 / +0.418
     - +12.325 / +0.731
     - +12.899 / +0.195
     - +13.910 / +0.394
     - 7
   * - path_mgr
     - 3,358
     - 40.3 %
     - +2.957 / +0.322
     - +13.563 / +0.322
     - +8.095 / +0.172
     - +14.407 / +0.226
     - 12
   * - crc_unit
     - 24,074
     - 46.7 %
     - +4.748 / +0.461
     - +13.462 / +0.984
     - +10.410 / +0.187
     - +14.393 / +0.460
     - 79
   * - crc_unit_dl
     - 24,202
     - 46.7 %
     - +4.407 / +0.259
     - +13.005 / +0.917
     - +8.601 / +0.191
     - +14.205 / +0.440
     - 82
   * - result_writer
     - 34,602
     - 44.3 %
     - +3.373 / +0.463
     - +11.327 / +1.985
     - +6.792 / +0.036
     - +13.524 / +0.861
     - 161
   * - result_writer_dl
     - 25,680
     - 36.8 %
     - +4.081 / +0.879
     - +11.725 / +1.869
     - +7.034 / +0.225
     - +13.673 / +0.806
     - 56


37 of the 49 builds pass in this way. axi_mgr, tree_seq, llr_buffer_ul, llr_buffer_dl, rate_recovery, pe_array, leaf_group, leaf_fold, ch_pack, ch_slice, llr_ctrl, llr_bank_even, llr_bank_odd_ul, pm_ctrl, leaf_eval, child_sort, survivor_sel, flip_list, path_mgr, crc_unit and result_writer were routed on this revision. The others were routed on the previous one, and neither their RTL nor their budget files have changed since. reset_sync delivers rst_sync_n 0.656 ns after the clock edge at the slow corner and 0.276 ns after it at the fast corner, inside the 0.19 to 0.70 ns that the unit builds assume. The worst path of its final report gives 0.24 ns to the build's clock tree (two sg13g2_buf_4), 0.29 ns to the flip-flop and 0.13 ns to the output buffer, which the repair sized up to sg13g2_buf_8. Hold repair also put a delay cell (sg13g2_dlygate4sd3_1, 0.59 ns at the slow corner) between the synchronizer's two flip-flops, because the flow's 0.2 ns hold margin is more than that path's own 0.13 ns. That costs the first stage about 0.6 ns of its 15.6 ns to settle.

``make gl-reset-<build>`` finds every control output known on the routed netlists of pm_ctrl (18 outputs), tree_seq (18), axi_mgr (17), result_writer_dl (15), result_writer (15), llr_ingest (11), csr_ul (11), rate_recovery (11), crc_unit_dl (6), crc_unit (6), core_dispatch (5), search_order (5), search_rec (5), llr_ctrl (5), ch_pack (5), crc_cols_ctrl (4), code_ctor (4), leaf_fold (3), survivor_sel (3), search_issue (2), path_mgr (2), llr_port (1), core_idle (1), child_sort (1) and reset_sync (1).

Other builds of this revision that do not pass:

- psum_slot at N_MAX = 1,024, with its rebuilt combine (Lumut-SCL microarchitecture, Partial sums) and the 0.3 ns setup margin, routes with 0 DRC violations but misses slow setup by 0.058 ns on its own budget and by 0.080 ns in ``make pnr-recheck-psum_slot`` on the committed one, at one endpoint, from commit_parent_ptr[0] to row[975] (25,747 cells at 5.3 % of the 2,300 µm core, +0.482 ns slow hold, +6.585 / +0.199 ns fast, 98 minutes). It has missed in three routes at 1,024, and the best figure is still that of the previous logic on the budget before the two-corner one, +0.088 ns, which the current budget turns into −0.160 ns. Before placement the rebuilt combine has +9.865 ns on its worst path into the row registers, against +9.036 ns before, so the miss comes from the hold delay cells that the repair stacks on the combine chain for inputs whose budget gives them an earliest arrival of about 0.1 ns against about 1 ns of clock tree at the capturing flip-flops.
- csr_dl has not been routed on this revision. Its last run, started before it had a budget, stopped in the hold repair after clock tree synthesis at the flow's buffer cap, with −0.680 ns of hold at a data pin of the result queue macro (A_DIN[12]) after 7,979 hold buffers. Its 0.4 ns hold margin then applied to every endpoint, and after clock tree synthesis 5,203 of its register-to-register endpoints have less than 0.4 ns of fast hold slack, against 290 under 0.2 ns. The build now aims at 0.4 ns at the macro's pins only. Run from synthesis to global routing on the committed budget (the flow of ``make pnr-csr_dl`` stopped after its ``grt`` step), both repairs end without a hold violation, with 739 hold buffers in 40,866 instances. On global-route parasitics it has +0.268 / +0.456 ns slow and +5.783 / +0.153 ns fast setup / hold, and at least +0.305 ns of fast hold at every pin of the macro. Detailed routing has not been run.

The other 10 builds have no route on this revision's files: search_cand, search_dup, code_ctor_dl, llr_ctrl_dl, llr_slice, psum_ptr, psum_log, msg_rows, pm_lane and pm_commit. Their routed databases of earlier revisions were not kept, so ``make pnr-recheck`` cannot time them on the current files. Their rows in the tables that follow are of earlier revisions and budgets.

Gate-level results
~~~~~~~~~~~~~~~~~~

The whole tops leave reset from X with none unknown, lmt_ul on this revision's ``make synth`` netlist (``make gl-reset-lmt_ul``, 16 control outputs, 1.9 minutes and 7.8 GB of Icarus) and lmt_dl on its own (``make gl-reset-lmt_dl``, 9 control outputs in 3.0 minutes and 13.3 GB). A netlist with one unreset flip-flop behind a one-bit output, simulated the same way, reports that output as unknown in all 16 cycles, so the check does see X. Icarus's options do little for the 13.3 GB that the lmt_dl netlist takes to compile. Compiling only the cells in use gains nothing, because Icarus elaborates only the instantiated cells, and no waveform is written.

In rate_recovery the half and accumulate flags of the channel memory write (rr_ch_wr_half, rr_ch_wr_acc) and the job number of the LLR-done report (rr_fe_llr_done_id) have a reset, although they are qualified by valids, because they go to the unit beside them and must be known when the reset ends. Its read-port request id (rr_fe_llr_req_id) reads 0 while no request is raised, because it comes from the job register, which has no reset. The read port looks only at the ids of requesting cores, so that changes none of its decisions. psum_ptr has a reset but no output that the check counts as control (its outputs are slot pointers and stage selects), so reset_from_x.py would find nothing to check and fail, and the build is listed with those that have no reset. leaf_reduce is only wiring and has no check of its own.

``make gl-top-lmt_ul`` passes on this revision's lmt_ul netlist of ``make synth``. Both jobs at N = 1024 and L = 8 are bit-exact, the firmware example (K = 120, E = 1,600, CRC-11, ilv = 1) with 767 cycles from the last LLR beat to the result's write response and the target job (K = 512, E = 1,060, CRC-11, ilv = 0) with 1,400, both as in RTL, after 1.1 minutes of compilation and 8.7 minutes of Icarus simulation, at a peak of 7.8 GB. The wide gather's upper lanes take their enables from the gather counters, which start at zero for a job without the interleaver, because otherwise those enables are unknown in an ilv = 0 job on a netlist, and the job never finishes. ``one_job_without_interleaver`` covers that case. The pair walk registers of the traceback (lmt_rw_trace) have a reset, because the synthesized next-state logic of the pair address reads the old value even while it loads a new one, and in four-valued simulation an X there would survive the load and reach the result valid. ``make gl-top-lmt_dl`` passes on this revision's two-core netlist. The search ends after 1,673 cycles, exactly as in the RTL run of the same case, with every check of the test, after 1.8 minutes of compilation and 6.4 minutes of simulation, at a peak of 13.3 GB. The case checks the ports only, and a netlist keeps no core signals, so it does not show which core decoded each candidate.
Run records of earlier revisions
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The tables and notes below record builds routed, synthesized or checked on releases 1.0 and 1.1 and on earlier files of this revision. None of them counts as a pass on this revision. The routes used budget files whose minimum delays were slow-corner figures, and their databases were not kept, so each of those builds needs a new route on the committed files.

The figures are from ``make pnr-<build>`` (the summary line of syn/pnr/pnr_report.py), ``make pnr-synth-<build>`` and ``make gl-reset-<build>``, run on a shared machine whose load average stayed between 15 and 45 on eight cores, so the wall times are several times what an idle machine takes. The revision of a row is the release whose RTL the figure stands for, and a build whose unit did not change between two releases counts for the later one. A run that had been stopped was continued from its last finished flow step, and a wall time marked resumed covers only the part after that step. Builds routed before the reset was timed have no recovery or removal figure, and builds routed before rst_n had its driving cell were timed with an ideal transition at the port and a latest arrival of 0.50 ns.

.. list-table:: Run record of routed builds that passed on releases 1.0 and 1.1 (``make pnr-<build>``)
   :header-rows: 1

   * - build
     - revision
     - cells
     - cell area (µm²)
     - core (µm²)
     - utilization
     - slow setup WNS / TNS (ns)
     - slow hold WNS / TNS (ns)
     - fast setup WNS / TNS (ns)
     - fast hold WNS / TNS (ns)
     - DRC
     - unrouted nets
     - power grid
     - wall time
   * - reset_sync
     - release 1.1
     - 10
     - 196
     - 11,583
     - 1.7 %
     - 8.093 / 0
     - 0.905 / 0
     - 8.836 / 0
     - 0.237 / 0
     - 0
     - 0
     - connected
     - 5 min
   * - llr_ingest
     - release 1.1
     - 1,757
     - 21,316
     - 39,249
     - 54.3 %
     - 1.103 / 0
     - 0.230 / 0
     - 2.321 / 0
     - 0.154 / 0
     - 0
     - 0
     - connected
     - 7 min
   * - csr_ul
     - release 1.1
     - 1,477
     - 21,648
     - 39,060
     - 55.4 %
     - 1.784 / 0
     - 0.220 / 0
     - 2.594 / 0
     - 0.165 / 0
     - 0
     - 0
     - connected
     - 5 min
   * - crc_pay_ram (port budget from lmt_dl)
     - release 1.1
     - 1,591
     - 21,479
     - 42,718
     - 50.3 %
     - 7.728 / 0
     - 0.289 / 0
     - 8.720 / 0
     - 0.191 / 0
     - 0
     - 0
     - connected
     - 23 min, resumed
   * - crc_col_ram (port budget from lmt_dl)
     - release 1.1
     - 5,657
     - 74,804
     - 158,696
     - 47.1 %
     - 7.014 / 0
     - 0.326 / 0
     - 8.658 / 0
     - 0.191 / 0
     - 0
     - 0
     - connected
     - 46 min, resumed
   * - search_rec (port budget from lmt_dl)
     - release 1.1
     - 3,289
     - 44,043
     - 67,612
     - 65.1 %
     - 10.630 / 0
     - 0.224 / 0
     - 12.181 / 0
     - 0.181 / 0
     - 0
     - 0
     - connected
     - 52 min
   * - llr_buffer_ul (24 macros, 1,377,540 µm²)
     - release 1.1
     - 4,935
     - 53,639
     - 5,276,520
     - 27.1 %
     - 0.908 / 0
     - 0.568 / 0
     - 6.046 / 0
     - 0.238 / 0
     - 0
     - 0
     - connected
     - 89 min, resumed
   * - search_issue (port budget from lmt_dl)
     - release 1.1
     - 6,680
     - 60,732
     - 247,432
     - 24.5 %
     - 7.671 / 0
     - 0.353 / 0
     - 11.745 / 0
     - 0.193 / 0
     - 0
     - 0
     - connected
     - 29 min
   * - search_order (port budget from lmt_dl)
     - release 1.1
     - 11,563
     - 105,248
     - 254,588
     - 41.3 %
     - 6.298 / 0
     - 0.468 / 0
     - 10.114 / 0
     - 0.199 / 0
     - 0
     - 0
     - connected
     - 177 min, resumed
   * - search_dup (port budget from lmt_dl)
     - release 1.1
     - 8,773
     - 126,865
     - 290,108
     - 43.7 %
     - 8.309 / 0
     - 0.302 / 0
     - 12.031 / 0
     - 0.192 / 0
     - 0
     - 0
     - connected
     - 208 min, resumed
   * - child_sort (port budget from lmt_ul)
     - release 1.1
     - 4,601
     - 45,449
     - 105,027
     - 43.3 %
     - 2.169 / 0
     - 0.461 / 0
     - 10.034 / 0
     - 0.191 / 0
     - 0
     - 0
     - connected
     - 16 min
   * - axi_mgr
     - release 1.1
     - 21,388
     - 271,554
     - 596,662
     - 45.5 %
     - 0.814 / 0
     - 0.460 / 0
     - 2.196 / 0
     - 0.190 / 0
     - 0
     - 0
     - connected
     - 53 min
   * - core_idle
     - release 1.1
     - 51
     - 639
     - 11,583
     - 5.5 %
     - 7.293 / 0
     - 0.506 / 0
     - 8.100 / 0
     - 0.206 / 0
     - 0
     - 0
     - connected
     - 8 min
   * - leaf_eval
     - release 1.1
     - 1,788
     - 15,007
     - 33,443
     - 44.9 %
     - 5.557 / 0
     - 1.041 / 0
     - 7.948 / 0
     - 0.767 / 0
     - 0
     - 0
     - connected
     - 39 min
   * - llr_buffer_dl (16 macros, 918,357 µm²)
     - release 1.1
     - 2,996
     - 30,097
     - 1,952,300
     - 48.6 %
     - 1.325 / 0
     - 0.652 / 0
     - 6.302 / 0
     - 0.282 / 0
     - 0
     - 0
     - connected
     - 20 min
   * - pm_ctrl
     - release 1.1
     - 1,387
     - 12,839
     - 39,249
     - 32.7 %
     - 2.267 / 0
     - 0.316 / 0
     - 2.889 / 0
     - 0.200 / 0
     - 0
     - 0
     - connected
     - 34 min
   * - ch_pack (port budget from lmt_ul)
     - release 1.1
     - 5,949
     - 74,710
     - 155,864
     - 47.9 %
     - 5.478 / 0
     - 0.326 / 0
     - 5.800 / 0
     - 0.171 / 0
     - 0
     - 0
     - connected
     - 36 min
   * - tree_seq (2 macros, 528,335 µm², port budget from lmt_ul)
     - release 1.1
     - 9,109
     - 122,122
     - 1,766,000
     - 36.8 %
     - 1.872 / 0
     - 0.428 / 0
     - 2.609 / 0
     - 0.038 / 0
     - 0
     - 0
     - connected
     - 33 min
   * - survivor_sel (port budget from lmt_ul)
     - release 1.1
     - 8,019
     - 85,524
     - 190,294
     - 44.9 %
     - 5.165 / 0
     - 0.337 / 0
     - 7.650 / 0
     - 0.124 / 0
     - 0
     - 0
     - connected
     - 41 min
   * - psum_log (4 macros, 352,481 µm², port budget from lmt_ul)
     - release 1.1
     - 5,941
     - 60,151
     - 993,981
     - 41.5 %
     - 4.987 / 0
     - 0.434 / 0
     - 10.526 / 0
     - 0.131 / 0
     - 0
     - 0
     - connected
     - 47 min
   * - path_mgr (port budget from lmt_ul)
     - release 1.1
     - 3,358
     - 32,951
     - 81,784
     - 40.3 %
     - 3.052 / 0
     - 0.480 / 0
     - 8.182 / 0
     - 0.154 / 0
     - 0
     - 0
     - connected
     - 32 min
   * - pm_lane (port budget from lmt_ul)
     - release 1.1
     - 11,674
     - 104,756
     - 558,316
     - 18.8 %
     - 3.276 / 0
     - 0.393 / 0
     - 5.554 / 0
     - 0.194 / 0
     - 0
     - 0
     - connected
     - 47 min
   * - llr_bank_even (2 macros, 100,978 µm², port budget from lmt_ul)
     - release 1.1
     - 1,142
     - 10,694
     - 1,952,300
     - 5.7 %
     - 2.711 / 0
     - 0.318 / 0
     - 5.139 / 0
     - 0.759 / 0
     - 0
     - 0
     - connected
     - 11 min
   * - llr_bank_odd_ul (2 macros, 100,978 µm², port budget from lmt_ul)
     - release 1.1
     - 1,058
     - 9,419
     - 1,952,300
     - 5.7 %
     - 2.849 / 0
     - 0.441 / 0
     - 5.242 / 0
     - 0.864 / 0
     - 0
     - 0
     - connected
     - 8 min
   * - llr_bank_odd_dl (2 macros, 100,978 µm², port budget from lmt_dl)
     - release 1.1
     - 1,092
     - 9,965
     - 1,952,300
     - 5.7 %
     - 2.792 / 0
     - 0.315 / 0
     - 5.279 / 0
     - 0.731 / 0
     - 0
     - 0
     - connected
     - 4 min
   * - crc_cols_ctrl (port budget from lmt_dl)
     - release 1.1
     - 10,603
     - 105,562
     - 239,207
     - 44.1 %
     - 6.329 / 0
     - 0.355 / 0
     - 8.156 / 0
     - 0.192 / 0
     - 0
     - 0
     - connected
     - 130 min
   * - pm_commit (port budget from lmt_ul)
     - release 1.1
     - 18,858
     - 245,243
     - 451,535
     - 54.3 %
     - 1.467 / 0
     - 0.669 / 0
     - 6.576 / 0
     - 0.147 / 0
     - 0
     - 0
     - connected
     - 86 min
   * - llr_ctrl (port budget from lmt_ul)
     - release 1.1
     - 15,790
     - 146,435
     - 372,159
     - 39.3 %
     - 4.458 / 0
     - 0.342 / 0
     - 6.714 / 0
     - 0.147 / 0
     - 0
     - 0
     - connected
     - 142 min
   * - ch_slice (port budget from lmt_ul)
     - release 1.1
     - 29,807
     - 331,320
     - 818,715
     - 40.5 %
     - 2.197 / 0
     - 0.505 / 0
     - 5.480 / 0
     - 0.208 / 0
     - 0
     - 0
     - connected
     - 145 min
   * - crc_unit_dl (port budget from lmt_dl)
     - release 1.1
     - 23,798
     - 267,981
     - 585,681
     - 45.8 %
     - 4.117 / 0
     - 0.448 / 0
     - 9.007 / 0
     - 0.191 / 0
     - 0
     - 0
     - connected
     - 147 min
   * - rate_recovery (port budget from lmt_ul)
     - release 1.1
     - 20,117
     - 223,621
     - 519,172
     - 43.1 %
     - 5.118 / 0
     - 0.338 / 0
     - 7.956 / 0
     - 0.032 / 0
     - 0
     - 0
     - connected
     - 37 min
   * - pe_array (port budget from lmt_ul)
     - release 1.1
     - 20,780
     - 177,701
     - 445,791
     - 39.9 %
     - 3.586 / 0
     - 0.541 / 0
     - 6.314 / 0
     - 0.163 / 0
     - 0
     - 0
     - connected
     - 41 min
   * - result_writer (port budget from lmt_ul)
     - release 1.0
     - 34,953
     - 410,668
     - 947,523
     - 43.3 %
     - 4.268 / 0
     - 0.394 / 0
     - 8.212 / 0
     - 0.015 / 0
     - 0
     - 0
     - connected
     - 193 min
   * - crc_unit (port budget from lmt_ul)
     - release 1.1
     - 23,420
     - 270,307
     - 597,032
     - 45.3 %
     - 5.282 / 0
     - 0.323 / 0
     - 10.408 / 0
     - 0.188 / 0
     - 0
     - 0
     - connected
     - 62 min
   * - llr_ctrl_dl (port budget from lmt_dl)
     - release 1.1
     - 14,064
     - 131,390
     - 323,326
     - 40.6 %
     - 4.478 / 0
     - 0.473 / 0
     - 6.763 / 0
     - 0.140 / 0
     - 0
     - 0
     - connected
     - 66 min
   * - code_ctor (port budget from lmt_dl)
     - release 1.1
     - 38,033
     - 479,782
     - 1,411,770
     - 34.0 %
     - 6.845 / 0
     - 0.458 / 0
     - 10.158 / 0
     - 0.190 / 0
     - 0
     - 0
     - connected
     - 175 min
   * - code_ctor_dl (port budget from lmt_dl)
     - release 1.1
     - 39,484
     - 487,743
     - 1,432,800
     - 34.0 %
     - 6.375 / 0
     - 0.460 / 0
     - 9.948 / 0
     - 0.190 / 0
     - 0
     - 0
     - connected
     - 169 min
   * - core_dispatch (ROUTE_DEPTH = 12, port budget from lmt_dl)
     - release 1.1
     - 3,129
     - 37,992
     - 67,242
     - 56.5 %
     - 9.770 / 0
     - 0.210 / 0
     - 12.343 / 0
     - 0.191 / 0
     - 0
     - 0
     - connected
     - 9 min
   * - llr_port (port budget from lmt_dl)
     - release 1.1
     - 699
     - 7,907
     - 11,583
     - 68.3 %
     - 7.178 / 0
     - 0.242 / 0
     - 8.350 / 0
     - 0.206 / 0
     - 0
     - 0
     - connected
     - 3 min
   * - leaf_group (port budget from lmt_ul)
     - release 1.1
     - 2,778
     - 28,063
     - 67,242
     - 41.7 %
     - 2.880 / 0
     - 0.204 / 0
     - 6.696 / 0
     - 0.202 / 0
     - 0
     - 0
     - connected
     - 8 min
   * - result_writer_dl (port budget from lmt_dl)
     - release 1.1
     - 25,542
     - 300,191
     - 821,317
     - 36.5 %
     - 3.119 / 0
     - 0.675 / 0
     - 8.343 / 0
     - 0.228 / 0
     - 0
     - 0
     - connected
     - 63 min
   * - leaf_fold (port budget from lmt_ul)
     - release 1.1
     - 19,754
     - 200,660
     - 460,210
     - 43.6 %
     - 1.814 / 0
     - 0.371 / 0
     - 7.047 / 0
     - 0.192 / 0
     - 0
     - 0
     - connected
     - 83 min, resumed
   * - msg_rows (16 macros, 807,826 µm², port budget from lmt_ul)
     - release 1.1
     - 9,411
     - 89,368
     - 3,991,040
     - 22.5 %
     - 1.514 / 0
     - 0.570 / 0
     - 9.256 / 0
     - 0.418 / 0
     - 0
     - 0
     - connected
     - 29 min
   * - csr_dl (1 macro, 96,267 µm²)
     - release 1.1
     - 48,927
     - 720,934
     - 2,278,980
     - 35.9 %
     - 0.057 / 0
     - 0.425 / 0
     - 1.830 / 0
     - 0.197 / 0
     - 0
     - 0
     - connected
     - 174 min
   * - llr_slice (port budget from lmt_ul)
     - release 1.1
     - 29,364
     - 269,092
     - 855,323
     - 31.5 %
     - 2.920 / 0
     - 0.470 / 0
     - 5.132 / 0
     - 0.188 / 0
     - 0
     - 0
     - connected
     - 61 min

The release 1.1 routes of search_rec, search_issue, search_order, search_dup, crc_col_ram and crc_pay_ram took their port budgets from the ``make synth`` netlist of an intermediate revision. Against those, the release 1.1 budget files were at most 0.23 ns tighter on the maximum side and 0.12 ns on the minimum side, less than each build's worst slack of that kind. result_writer's row is of release 1.0, whose traceback (lmt_rw_trace) had no reset on its pair walk registers.

Summary lines of the release 1.1 routes that give recovery and removal, as slow setup / hold, slow recovery / removal, fast setup / hold and fast recovery / removal, in ns. Each build ran with two cores, two or three builds at a time on eight cores:

- search_cand, at 30 % and a 0.40 density (``make pnr-recheck-search_cand``): 24,248 cells at 29.8 %, +5.102 / +0.938, no reset pin, +8.512 / +0.704, 0 DRC, 121.8 minutes.
- psum_ptr, at 30 % and a 0.40 density (``make pnr-recheck-psum_ptr``): 19,646 cells at 29.2 %, +2.590 / +0.479, +11.663 / +0.882, +6.921 / +0.199, +13.786 / +0.443, 0 DRC, 148.4 minutes.
- result_writer_dl, with the 0.4 ns hold margin: 25,542 cells at 36.5 %, +3.119 / +0.675, +11.476 / +1.666, +8.343 / +0.228, +13.711 / +0.742, 0 DRC, 63 minutes.
- leaf_fold, resumed from its global route: 19,754 cells at 43.6 %, +1.814 / +0.371, +14.096 / +1.182, +7.047 / +0.192, +14.724 / +0.576, 0 DRC, 83 minutes of detailed routing and the steps after it.
- msg_rows, with its macros placed by syn/pnr/msg_rows_macros.tcl: 9,411 cells and 16 macros on a 2,000 µm core, +1.514 / +0.570, +9.256 / +0.418, 0 DRC, 29 minutes.
- search_issue: 6,680 cells at 24.5 %, +7.671 / +0.353, +13.838 / +1.008, +11.745 / +0.193, +14.619 / +0.502, 0 DRC, 29 minutes.
- csr_ul: 1,477 cells at 55.4 %, +1.784 / +0.220, +12.662 / +0.821, +2.594 / +0.165, +14.171 / +0.424, 0 DRC, 5 minutes.
- core_dispatch at ROUTE_DEPTH = 12: 3,129 cells at 56.5 %, +9.770 / +0.210, +13.991 / +0.841, +12.343 / +0.191, +14.683 / +0.445, 0 DRC, 9 minutes.
- csr_dl, with a 0.4 ns hold margin at every endpoint: 48,927 cells at 35.9 % with the result queue macro, +0.057 / +0.425, +9.112 / +1.956, +1.830 / +0.197, +12.785 / +0.838, 0 DRC, 174 minutes. Its slow setup slack was the least of any build. The detailed router reached 0 violations in its first pass and then spent about an hour in five rounds of antenna repair (78, 8, 4, 4 and 2 antenna violations), each followed by another detailed route.
- llr_slice, with 60 % of Metal2 and 50 % of Metal3 taken from the global router: 29,364 cells at 31.5 %, +2.920 / +0.470, +5.132 / +0.188, 0 DRC, 61 minutes. Its detailed router came down from 5,844 violations to 1 in four iterations and to 0 soon after.
- rate_recovery, with its read-port request id gated by the request: 20,117 cells at 43.1 %, +5.118 / +0.338, +13.238 / +0.873, +7.956 / +0.032, +14.411 / +0.412, 0 DRC, 37 minutes.
- code_ctor and code_ctor_dl, at 30 % and a 0.40 density, with +5.87 and +5.25 ns setup after global routing and 0 violations at the end of detailed routing: +9.096 / +2.026 and +8.682 / +1.765 ns slow recovery / removal, +12.735 / +0.874 and +12.594 / +0.724 ns fast.
- core_dispatch at a route FIFO of 14, and llr_port: +13.961 / +0.876 and +15.036 / +0.242 ns slow recovery / removal, +14.673 / +0.459 and +15.094 / +0.206 ns fast. Hold repair adds most of their cells (3,225 against 1,811 synthesized in core_dispatch, 699 against 210 in llr_port), because the port budget asks hold at inputs that reach outputs or registers through little logic.

msg_rows and llr_slice have no reset port, but the summaries of these runs say that their reset is cut, because their flip-flops without reset are mapped to cells whose reset pin is tied off. syn/pnr/final_checks.tcl reports such a unit as having no reset port. Of the routes above, recovery and removal are timed in core_idle, psum_ptr, result_writer_dl, code_ctor, code_ctor_dl, core_dispatch, llr_port, leaf_fold, search_issue, csr_ul, csr_dl and rate_recovery, all with positive slack at both corners. reset_sync keeps its cut, and msg_rows, llr_slice and leaf_group have no reset port. The other builds of the table were routed with the reset cut. ``make gl-reset-<build>`` finds every control output known on the release 1.1 routed netlists of core_dispatch (5 outputs), search_issue (2), csr_ul (11), csr_dl (12), result_writer_dl (15) and leaf_fold (3).

The next builds were routed on the last revision of release 1.1, each on its own copy of the tree, three at a time with two or three cores each. They are the units with a reset whose logic the retry leaves alone, together with psum_slot and the two column table RAMs of the downlink. Every one ends with 0 DRC violations, every net routed, a connected power grid and no negative slack at either corner, and the figures are newer than their rows in the table above. A "none" under recovery and removal means the unit has no reset, and lmt_reset_sync keeps its cut. ``make gl-reset-<build>`` finds every control output known on the routed netlists of search_dup (2 outputs), search_order (4), llr_ingest (10), ch_pack (5), path_mgr (2), child_sort (1), pm_commit (5), llr_ctrl_dl (5) and reset_sync (1). llr_ctrl_dl has the job's prep in its ports, whose job token the retry widened by the four bits of ``flips``, which the unit does not read, so its netlist on this revision differs only in four unconnected input pins.

psum_slot is at N_MAX = 512 in this table, on the 1,200 µm core set by its 4,750 pins, and its detailed router came down from 13,149 violations in its first iteration to 0. pm_commit has the 0.4 ns hold margin of its build, with +0.863 ns slow setup.

.. list-table:: Run record of builds routed on the last revision of release 1.1, with recovery and removal timed (``make pnr-<build>``, slack in ns)
   :header-rows: 1

   * - build
     - cells
     - utilization
     - slow setup / hold
     - slow recovery / removal
     - fast setup / hold
     - fast recovery / removal
     - wall time (min)
   * - psum_slot
     - 11,582
     - 8.3 %
     - +3.716 / +0.473
     - none
     - +7.157 / +0.195
     - none
     - 63
   * - search_dup
     - 8,772
     - 43.7 %
     - +8.285 / +0.305
     - +14.518 / +0.757
     - +12.028 / +0.192
     - +14.903 / +0.395
     - 50
   * - search_order
     - 11,568
     - 41.3 %
     - +6.367 / +0.443
     - +12.481 / +0.594
     - +10.149 / +0.195
     - +14.119 / +0.309
     - 51
   * - llr_ingest
     - 1,748
     - 54.0 %
     - +1.230 / +0.219
     - +12.696 / +0.636
     - +2.369 / +0.160
     - +14.172 / +0.363
     - 7
   * - ch_pack
     - 5,948
     - 47.9 %
     - +5.454 / +0.322
     - +12.661 / +0.542
     - +5.792 / +0.171
     - +14.194 / +0.284
     - 29
   * - path_mgr
     - 3,358
     - 40.3 %
     - +2.626 / +0.390
     - +13.322 / +0.390
     - +8.197 / +0.164
     - +14.418 / +0.252
     - 26
   * - child_sort
     - 4,602
     - 43.3 %
     - +2.204 / +0.461
     - +14.742 / +0.537
     - +10.039 / +0.191
     - +14.988 / +0.312
     - 14
   * - pm_commit
     - 18,894
     - 54.3 %
     - +0.863 / +0.728
     - +13.003 / +1.775
     - +6.306 / +0.174
     - +14.280 / +0.826
     - 64
   * - llr_ctrl_dl
     - 14,058
     - 40.7 %
     - +4.459 / +0.397
     - +12.296 / +0.468
     - +6.773 / +0.142
     - +14.044 / +0.248
     - 97
   * - crc_pay_ram
     - 1,591
     - 50.3 %
     - +7.728 / +0.289
     - none
     - +8.720 / +0.191
     - none
     - 6
   * - crc_col_ram
     - 5,665
     - 47.2 %
     - +6.862 / +0.336
     - none
     - +8.578 / +0.192
     - none
     - 15
   * - reset_sync
     - 10
     - 1.7 %
     - +8.093 / +0.905
     - cut
     - +8.836 / +0.237
     - cut
     - 1

.. list-table:: Run record of synthesized builds, with the Yosys cell count of the flow's synthesis (``make pnr-synth-<build>`` or the synthesis step of ``make pnr-<build>``)
   :header-rows: 1

   * - build
     - cells
     - note
   * - csr_dl
     - 37,580
     - release 1.0, with the result queue macro
   * - axi_mgr
     - 19,585
     - release 1.1
   * - code_ctor_dl
     - 33,729
     - release 1.1
   * - search_cand
     - 23,171
     - release 1.1, no clock
   * - search_order
     - 10,556
     - release 1.1
   * - search_issue
     - 4,396
     - release 1.0
   * - search_rec
     - 1,878
     - release 1.1
   * - search_dup
     - 7,118
     - release 1.1
   * - core_dispatch
     - 1,811
     - release 1.1 at ROUTE_DEPTH = 8 (the build is at 12), 258 of them in the route FIFO, 679 pins
   * - llr_port
     - 210
     - release 1.1, 332 pins
   * - crc_col_ram
     - 4,583
     - release 1.1
   * - crc_cols_ctrl
     - 9,258
     - release 1.1, 1,493 of them the interleaver ROM
   * - core_idle
     - 39
     - release 1.1
   * - pm_ctrl
     - 688
     - release 1.1
   * - ch_pack
     - 8,614
     - this revision, sixteen write lanes (4,505 at eight)
   * - ch_slice
     - 32,763
     - this revision, sixteen write lanes (26,793 at eight)
   * - llr_ctrl
     - 15,093
     - release 1.1
   * - llr_slice
     - 26,035
     - release 1.1
   * - result_writer
     - 30,525
     - release 1.0, with its three parts
   * - result_writer_dl
     - 20,653
     - release 1.0, with its three parts
   * - crc_unit
     - 20,445
     - release 1.1
   * - tree_seq
     - 6,462
     - before release 1.0, with two macros
   * - survivor_sel
     - 6,945
     - before release 1.0, from the pm_unit run
   * - psum_slot
     - 7,687
     - release 1.1 at N_MAX = 512, 4,750 pins (15,077 cells and 9,363 pins at 1024 on this revision)
   * - psum_ptr
     - 17,904
     - release 1.1
   * - psum_log
     - 3,402
     - before release 1.0, with four macros
   * - rate_recovery
     - 17,827
     - release 1.0
   * - pe_array
     - 19,913
     - release 1.1
   * - leaf_reduce
     - 37,820
     - release 1.1, 406,396 µm², wiring between its parts (43,320 cells and 542,372 µm² as one module)
   * - leaf_group
     - 2,583
     - release 1.1, 27,495 µm²
   * - leaf_fold
     - 17,590
     - release 1.1, 185,145 µm²
   * - msg_rows
     - 3,495
     - release 1.1, with 16 macros
   * - pm_lane
     - 7,944
     - before release 1.0, with its lmt_leaf_eval
   * - pm_commit
     - 13,187
     - before release 1.0, with the decision queue
   * - pm_unit
     - 95,690
     - release 1.1, wiring between its parts
   * - psum
     - 142,798
     - before release 1.0, wiring between its parts, with 20 macros

The builds that are not in the synthesis table (code_ctor, crc_unit_dl, llr_ctrl_dl, the three path LLR bank builds, path_mgr and the LLR buffers) have no cell count in it.

.. list-table:: Run record of the reset check from X on netlists of earlier revisions (``make gl-reset-<build>``)
   :header-rows: 1

   * - build
     - netlist
     - control outputs checked
     - unknown
   * - reset_sync
     - routed, release 1.1
     - 1
     - 0
   * - llr_ingest
     - routed, release 1.2
     - 11
     - 0
   * - csr_ul
     - routed, release 1.1
     - 11
     - 0
   * - csr_dl
     - routed, release 1.1
     - 12
     - 0
   * - axi_mgr
     - routed, release 1.1
     - 17
     - 0
   * - search_rec
     - synthesized, release 1.1
     - 5
     - 0
   * - search_issue
     - routed, release 1.1
     - 2
     - 0
   * - search_dup
     - synthesized, release 1.1
     - 2
     - 0
   * - search_order
     - synthesized, release 1.1
     - 4
     - 0
   * - core_dispatch
     - routed, release 1.1
     - 5
     - 0
   * - llr_port
     - synthesized, release 1.1
     - 1
     - 0
   * - code_ctor_dl
     - synthesized, release 1.1
     - 4
     - 0
   * - core_idle
     - routed, release 1.1
     - 1
     - 0
   * - pm_ctrl
     - routed, release 1.2
     - 18
     - 0
   * - crc_cols_ctrl
     - routed, release 1.1
     - 4
     - 0
   * - llr_ctrl_dl
     - routed, release 1.1
     - 5
     - 0
   * - ch_pack
     - routed, release 1.1
     - 5
     - 0
   * - llr_ctrl
     - routed, release 1.1
     - 5
     - 0
   * - crc_unit
     - routed, release 1.2
     - 6
     - 0
   * - result_writer
     - routed, release 1.0
     - 15
     - 0
   * - result_writer_dl
     - routed, release 1.1
     - 15
     - 0
   * - tree_seq
     - routed, release 1.1
     - 18
     - 0
   * - psum_log
     - routed, release 1.1
     - 1
     - 0
   * - pm_lane
     - routed, release 1.1
     - 1
     - 0
   * - pm_commit
     - routed, release 1.1
     - 5
     - 0
   * - survivor_sel
     - routed, release 1.2
     - 3
     - 0
   * - path_mgr
     - routed, release 1.1
     - 2
     - 0
   * - code_ctor
     - synthesized, release 1.1
     - 4
     - 0
   * - crc_unit_dl
     - routed, release 1.2
     - 6
     - 0
   * - rate_recovery
     - routed, release 1.1
     - 10
     - 0
   * - child_sort
     - routed, release 1.1
     - 1
     - 0
   * - leaf_fold
     - routed, release 1.1
     - 3
     - 0

Every build that was checked passed.
