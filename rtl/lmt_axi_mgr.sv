// placeholder until the unit lands
module lmt_axi_mgr;
endmodule
