# copy-on-write pointers at N = 32, unbounded by property-directed reachability
[options]
mode prove
timeout 600

[engines]
abc pdr

[script]
read_slang lmt_pkg.sv lmt_ram_1p.sv lmt_ch_pack.sv lmt_ch_slice.sv lmt_ch_mem.sv lmt_llr_ctrl.sv lmt_llr_slice.sv lmt_llr_mem.sv lmt_llr_ptr_fv.sv --top lmt_llr_ptr_fv
prep -top lmt_llr_ptr_fv

[files]
../rtl/lmt_pkg.sv
../rtl/lmt_ram_1p.sv
../rtl/lmt_ch_pack.sv
../rtl/lmt_ch_slice.sv
../rtl/lmt_ch_mem.sv
../rtl/lmt_llr_ctrl.sv
../rtl/lmt_llr_slice.sv
../rtl/lmt_llr_mem.sv
lmt_llr_ptr_fv.sv
