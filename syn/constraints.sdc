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
# clk. Its arrival after the clock edge at the unit's clk port is taken as at
# most 0.70 ns and at least 0.19 ns at both corners, and the lmt_reset_sync
# build checks that window at its output (below). The minimum is the
# flip-flop's clock-to-output at the fast corner (0.21 ns at 0.17 ns clock
# slew and 0.04 pF) rounded out. The maximum also covers the synchronizer's
# own clock tree and output buffer, which put the reset at 0.66 ns at the
# slow corner in make pnr-reset_sync, where the flip-flop alone takes
# 0.49 ns. The wiring of the top between the synchronizer and the unit is in
# neither figure. The layout buffers the net inside the unit, and the flow
# times recovery and removal at the flip-flops' asynchronous pins at both
# corners.
set rst_sync_arrival_max 0.70
set rst_sync_arrival_min 0.19
set unit_build [expr {[info exists ::env(LMT_PNR_UNIT)] && $::env(LMT_PNR_UNIT) ne ""}]
set reset_sync_build [expr {$unit_build && $::env(DESIGN_NAME) eq "lmt_reset_sync"}]
if {$unit_build && !$reset_sync_build} {
  set_input_delay -max $rst_sync_arrival_max -clock clk [get_ports rst_n]
  set_input_delay -min $rst_sync_arrival_min -clock clk [get_ports rst_n]

  # The port gets the flip-flop's slew, from CLK, whose arc launches the
  # release. OpenSTA adds to the input delay only the cell's extra delay into
  # the port's load, not its whole clock-to-output.
  set_driving_cell -lib_cell sg13g2_dfrbpq_1 -from_pin CLK -pin Q [get_ports rst_n]
} else {
  set_input_delay -max $io_max -clock clk [get_ports rst_n]
  set_input_delay -min $input_min -clock clk [get_ports rst_n]
  set_false_path -from [get_ports rst_n]
}

# every input is driven by a medium buffer, every output drives a few loads
set_driving_cell -lib_cell sg13g2_buf_4 -pin X $data_inputs
set_load 0.02 [all_outputs]

# The lmt_reset_sync build must deliver rst_sync_n inside that window: its
# setup check at the port fails when the reset arrives later than the maximum
# and its hold check when it arrives earlier than the minimum (a negative
# minimum output delay asks the data to hold past the edge). Both measure from
# the clock edge at the build's clk port with the clock propagated, so the
# arrival contains the build's own clock tree as well as the flip-flop and the
# output buffer. A unit reads its rst_n delay from the edge at its own clk
# port, so the two meet if the top's clock reaches both ports together. The
# load stands for the top's first reset buffer, which the net needs because
# it fans out to every unit: pin A of sg13g2_buf_16, 0.019 pF at the fast
# corner.
if {$reset_sync_build} {
  set_output_delay -max [expr {$clk_period - $rst_sync_arrival_max}] -clock clk [get_ports rst_sync_n]
  set_output_delay -min [expr {-$rst_sync_arrival_min}] -clock clk [get_ports rst_sync_n]
  set_load 0.019 [get_ports rst_sync_n]
}

# A unit build with a port budget replaces the port delays above with the
# arrival and required times that the design around the unit leaves it
# (syn/pnr/budget.tcl). A port that faces the block's peers keeps the
# figures above.
if {[info exists ::env(LMT_PORT_BUDGET)] && $::env(LMT_PORT_BUDGET) ne ""} {
  source $::env(LMT_PORT_BUDGET)
}
