# The checks of syn/pnr/final_checks.tcl again, on a routed build's final
# database and parasitics, with the constraints of this revision

source $::env(SCRIPTS_DIR)/load.tcl
load_design 6_final.odb 6_final.sdc

# 6_final.sdc holds the port budget that the build was routed with, so the
# constraints and the current budget are read again on top of it. Every port
# delay, the clock and the loads are set again by them.
read_sdc $::env(SDC_FILE)
set_propagated_clock [all_clocks]
read_spef $::env(RESULTS_DIR)/6_final.spef
source $::env(LMT_ROOT)/syn/pnr/final_checks.tcl
