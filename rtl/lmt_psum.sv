// placeholder until the unit lands
module lmt_psum;
endmodule
