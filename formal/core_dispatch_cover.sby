# reachability of the core dispatch proof's interesting states at route depth 12, within 24 cycles of reset
[options]
mode cover
depth 24
timeout 300

[engines]
smtbmc bitwuzla

[script]
read_slang lmt_pkg.sv lmt_fifo.sv lmt_core_dispatch.sv lmt_core_dispatch_fv.sv --top lmt_core_dispatch_fv
prep -top lmt_core_dispatch_fv

[files]
../rtl/lmt_pkg.sv
../rtl/lmt_fifo.sv
../rtl/lmt_core_dispatch.sv
lmt_core_dispatch_fv.sv
