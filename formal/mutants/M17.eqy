# M17: group_q holds its value in reset instead of clearing, against the RTL,
# with lmt_search_rec driving the search start. Only the ports are matched,
# because a matched net inside would cut the search start loose, and the
# outputs form one partition for the same reason (ord_iss_dispatch also gates
# the other outputs). abc pdr proves it unbounded.
[gold]
read_slang rtl/lmt_pkg.sv rtl/lmt_dl_pkg.sv rtl/lmt_search_rec.sv rtl/lmt_search_order.sv formal/mutants/lmt_search_order_eqy_fv.sv --top lmt_search_order_eqy_fv -G MUTANT=0

[gate]
read_slang rtl/lmt_pkg.sv rtl/lmt_dl_pkg.sv rtl/lmt_search_rec.sv build/mutant-proofs/M17/lmt_search_order_mutant.sv formal/mutants/lmt_search_order_eqy_fv.sv --top lmt_search_order_eqy_fv -G MUTANT=1

[script]
hierarchy -top lmt_search_order_eqy_fv
flatten
opt_dff -nodffe -nosdff
techmap -map formal/mutants/aldff_hold_map.v t:$aldff
select -assert-none t:$aldff
prep -top lmt_search_order_eqy_fv

[match lmt_search_order_eqy_fv]
gold-nomatch /.*[.].*/
gold-nomatch started,order_rst_n,rec_init_go,rec_run,order_dispatch,order_index

[partition lmt_search_order_eqy_fv]
name outputs ctrl_ing_buf_release
merge ctrl_ing_buf_release,ord_iss_dispatch,ord_iss_index,ord_rec_released,ord_rec_drained,ord_rec_invalid_cnt,ord_rec_span_cnt

[strategy pdr]
use sby
xprop off
engine abc pdr
timeout 3000
