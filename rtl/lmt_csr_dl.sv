// placeholder until the unit lands
module lmt_csr_dl;
endmodule
