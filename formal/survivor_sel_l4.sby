# survivor selection at L = 4 from two ordered lists in ordinary steps: exact
# merge, split set, set ranks and the candidate gap (survivor_sel_l4_retry.sby
# checks retry steps); two register stages, so four steps from reset check
# every input
[options]
mode bmc
depth 4
timeout 300

[engines]
smtbmc bitwuzla

[script]
read_slang lmt_pkg.sv lmt_survivor_sel.sv lmt_survivor_sel_fv.sv --top lmt_survivor_sel_fv -G LIST_LOG2=2 -G RETRY=0
prep -top lmt_survivor_sel_fv

[files]
../rtl/lmt_pkg.sv
../rtl/lmt_survivor_sel.sv
lmt_survivor_sel_fv.sv
