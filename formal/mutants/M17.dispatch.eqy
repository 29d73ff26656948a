# M17 check: the RTL with its dispatch tied low must differ from the RTL, so
# a dispatch is reachable with the search start from lmt_search_rec.
[gold]
read_slang rtl/lmt_pkg.sv rtl/lmt_dl_pkg.sv rtl/lmt_search_rec.sv rtl/lmt_search_order.sv formal/mutants/lmt_search_order_eqy_fv.sv --top lmt_search_order_eqy_fv -G MUTANT=0

[gate]
read_slang rtl/lmt_pkg.sv rtl/lmt_dl_pkg.sv rtl/lmt_search_rec.sv rtl/lmt_search_order.sv formal/mutants/lmt_search_order_eqy_fv.sv --top lmt_search_order_eqy_fv -G MUTANT=0 -G NO_DISPATCH=1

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

[strategy bmc]
use sby
xprop off
engine smtbmc bitwuzla
depth 8
timeout 600
