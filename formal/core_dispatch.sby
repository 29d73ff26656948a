# core dispatch at two cores, route depth 12 and six tokens a core, unbounded by one-step induction
[options]
mode prove
depth 1
timeout 600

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
