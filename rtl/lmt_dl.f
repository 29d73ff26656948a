-f rtl/lmt_core.f
rtl/lmt_dl_pkg.sv
rtl/lmt_llr_buffer.sv
rtl/lmt_csr_dl.sv
rtl/lmt_llr_ingest.sv
rtl/lmt_search_ctrl.sv
rtl/lmt_dl.sv
