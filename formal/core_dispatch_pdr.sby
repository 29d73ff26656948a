# core dispatch at route depth 4 and two tokens a core by property-directed reachability, which needs none of the harness invariants to be inductive
[options]
mode prove
timeout 600

[engines]
abc scorr; dc2; pdr

[script]
read_slang lmt_pkg.sv lmt_fifo.sv lmt_core_dispatch.sv lmt_core_dispatch_fv.sv --top lmt_core_dispatch_fv -G ROUTE_DEPTH=4
prep -top lmt_core_dispatch_fv

[files]
../rtl/lmt_pkg.sv
../rtl/lmt_fifo.sv
../rtl/lmt_core_dispatch.sv
lmt_core_dispatch_fv.sv
