-f rtl/lmt_core.f
rtl/lmt_dl_pkg.sv
rtl/lmt_llr_buffer.sv
rtl/lmt_csr_dl.sv
rtl/lmt_llr_ingest.sv
rtl/lmt_search_ctrl.sv
rtl/lmt_dl.sv
rtl/chk/lmt_csr_dl_chk.sv
rtl/chk/lmt_llr_ingest_chk.sv
rtl/chk/lmt_search_ctrl_chk.sv
rtl/chk/lmt_dl_chk.sv
