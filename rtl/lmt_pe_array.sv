// placeholder until the unit lands
module lmt_pe_array;
endmodule
