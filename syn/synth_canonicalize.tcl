# Map every inferred array to flip-flops before the flow's synthesis script
#
# The arrays that stay in registers (channel memory, partial sums, message
# rows, small RAM wrapper arrays) would go to flip-flops in any case. Mapping
# them here skips Yosys's write-priority analysis, which did not finish in
# half an hour on the arrays with eight write ports, and keeps the wide read
# muxes out of the design-wide checks.
yosys proc
yosys memory_collect
yosys memory_map
yosys opt_clean
