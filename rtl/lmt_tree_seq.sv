// placeholder until the unit lands
module lmt_tree_seq;
endmodule
