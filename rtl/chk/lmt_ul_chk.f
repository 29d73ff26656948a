rtl/chk/lmt_axi_mgr_chk.sv
rtl/chk/lmt_code_ctor_chk.sv
rtl/chk/lmt_crc_unit_chk.sv
rtl/chk/lmt_csr_ul_chk.sv
rtl/chk/lmt_fifo_chk.sv
rtl/chk/lmt_rate_recovery_chk.sv
rtl/chk/lmt_result_writer_chk.sv
rtl/chk/lmt_ul_writeback_chk.sv
