# M17: group_q holds its value in reset instead of clearing, against the RTL.
# prove is unbounded by property-directed reachability, cover shows a dispatch
# and the mutant reaching the index, and free must fail: with the search start
# and state free as well, the mutant dispatches from its uncleared group_q.
[tasks]
prove
cover
free

[options]
prove: mode prove
cover: mode cover
cover: depth 10
free: mode bmc
free: depth 4
free: expect fail
timeout 1800

[engines]
prove: abc pdr
cover: smtbmc bitwuzla
free: smtbmc bitwuzla

[script]
~free: read_slang lmt_pkg.sv lmt_dl_pkg.sv lmt_search_rec.sv lmt_search_order.sv lmt_search_order_mutant.sv lmt_search_order_miter_fv.sv --top lmt_search_order_miter_fv
free: read_slang lmt_pkg.sv lmt_dl_pkg.sv lmt_search_rec.sv lmt_search_order.sv lmt_search_order_mutant.sv lmt_search_order_miter_fv.sv --top lmt_search_order_miter_fv -G FREE_START=1
opt_dff -nodffe -nosdff
techmap -map aldff_hold_map.v t:$aldff
select -assert-none t:$aldff
prep -top lmt_search_order_miter_fv

[files]
../../rtl/lmt_pkg.sv
../../rtl/lmt_dl_pkg.sv
../../rtl/lmt_search_rec.sv
../../rtl/lmt_search_order.sv
../../build/mutant-proofs/M17/lmt_search_order_mutant.sv
lmt_search_order_miter_fv.sv
aldff_hold_map.v
