# candidate list against the rule: order, count, the smallest keys kept and
# nothing else held, and the read port; an unbounded proof by induction over
# eight steps, with the base case checked to depth 8
[options]
mode prove
depth 8
timeout 300

[engines]
smtbmc bitwuzla

[script]
read_slang lmt_pkg.sv lmt_flip_list.sv lmt_flip_list_fv.sv --top lmt_flip_list_fv
prep -top lmt_flip_list_fv

[files]
../rtl/lmt_pkg.sv
../rtl/lmt_flip_list.sv
lmt_flip_list_fv.sv
