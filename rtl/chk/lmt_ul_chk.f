rtl/chk/lmt_fifo_chk.sv
