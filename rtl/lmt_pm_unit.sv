// placeholder until the unit lands
module lmt_pm_unit;
endmodule
