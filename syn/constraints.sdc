# Timing constraints of lmt_dl and lmt_ul

set clk_period 15.625
create_clock -name clk -period $clk_period [get_ports clk]

# Every AXI peer (interconnect, stream source, memory) is a synchronous block
# on clk that launches from and captures into flip-flops. We give the peer 40 %
# of the cycle on each side (6.25 ns for its logic and wires), which leaves
# the block 60 % for its own input and output logic.
set io_max [expr {0.4 * $clk_period}]

# The earliest input change is a peer flip-flop's clock-to-output with a short
# wire, 0.5 ns, less the clock skew between the peer and the block.
set input_min 0.3

# A peer flip-flop needs its input held for its hold time plus the clock skew,
# 0.3 ns in all, so every output must stay stable 0.3 ns past the edge.
set output_min -0.3

set data_inputs [delete_from_list [all_inputs] [get_ports {clk rst_n}]]
set_input_delay -max $io_max -clock clk $data_inputs
set_input_delay -min $input_min -clock clk $data_inputs
set_output_delay -max $io_max -clock clk [all_outputs]
set_output_delay -min $output_min -clock clk [all_outputs]

# A top's rst_n reaches only lmt_reset_sync, whose first stages take it
# asynchronously, so its timing is cut, and so is the lmt_reset_sync build's.
# In a top's make synth the synchronized reset is one unbuffered net, so
# syn/sta_synth.tcl switches the recovery and removal checks off there.
#
# Every other unit takes the synchronized reset (rst_sync_n) on its rst_n
# port, launched by the synchronizer's last flip-flop (sg13g2_dfrbpq_1) on
# clk. Its arrival is that flip-flop's clock-to-output from the Liberty
# tables at 0.17 ns clock slew and 0.04 pF load, at most 0.49 ns at the slow
# corner and at least 0.21 ns at the fast one, which we round out to 0.50
# and 0.19 ns. One SDC serves both corners, so the 0.50 ns maximum also
# applies at the fast corner and the 0.19 ns minimum at the slow one, each
# more demanding there than that corner's own figure. The wiring of the top
# between the synchronizer and the unit is not in this figure. The layout
# buffers the net inside the unit, and the flow times recovery and removal
# at the flip-flops' asynchronous pins at both corners.
set reset_sync_clk_q_max 0.50
set reset_sync_clk_q_min 0.19
set unit_build [expr {[info exists ::env(LMT_PNR_UNIT)] && $::env(LMT_PNR_UNIT) ne ""}]
if {$unit_build && $::env(DESIGN_NAME) ne "lmt_reset_sync"} {
  set_input_delay -max $reset_sync_clk_q_max -clock clk [get_ports rst_n]
  set_input_delay -min $reset_sync_clk_q_min -clock clk [get_ports rst_n]
} else {
  set_input_delay -max $io_max -clock clk [get_ports rst_n]
  set_input_delay -min $input_min -clock clk [get_ports rst_n]
  set_false_path -from [get_ports rst_n]
}

# every input is driven by a medium buffer, every output drives a few loads
set_driving_cell -lib_cell sg13g2_buf_4 -pin X $data_inputs
set_load 0.02 [all_outputs]

# A unit build with a port budget replaces the port delays above with the
# arrival and required times that the design around the unit leaves it
# (syn/pnr/budget.tcl). A port that faces the block's peers keeps the
# figures above.
if {[info exists ::env(LMT_PORT_BUDGET)] && $::env(LMT_PORT_BUDGET) ne ""} {
  source $::env(LMT_PORT_BUDGET)
}
