# survivor selection at L = 4 in retry steps, from two ordered lists of
# complemented children with invalid ones among them and at least L valid:
# exactly the L worst valid children in ascending key order, renormalized, the
# same set a cycle early and its ranks; two register stages, so four steps
# from reset check every input
[options]
mode bmc
depth 4
timeout 300

[engines]
smtbmc bitwuzla

[script]
read_slang lmt_pkg.sv lmt_survivor_sel.sv lmt_survivor_sel_fv.sv --top lmt_survivor_sel_fv -G LIST_LOG2=2 -G RETRY=1
prep -top lmt_survivor_sel_fv

[files]
../rtl/lmt_pkg.sv
../rtl/lmt_survivor_sel.sv
lmt_survivor_sel_fv.sv
