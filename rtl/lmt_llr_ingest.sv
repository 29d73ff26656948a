// placeholder until the unit lands
module lmt_llr_ingest;
endmodule
