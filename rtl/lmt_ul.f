-f rtl/lmt_core.f
rtl/lmt_llr_buffer.sv
rtl/lmt_ul_pkg.sv
rtl/lmt_csr_ul.sv
rtl/lmt_ul_fetch.sv
rtl/lmt_ul_writeback.sv
rtl/lmt_axi_mgr.sv
rtl/lmt_ul.sv
