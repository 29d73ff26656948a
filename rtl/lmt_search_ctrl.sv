// placeholder until the unit lands
module lmt_search_ctrl;
endmodule
