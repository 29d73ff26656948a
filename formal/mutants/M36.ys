# M36: n_pick raised to N_LOG2_MIN also when it already equals it, against the
# RTL, for every input at the N_MAX of both tops (512 downlink, 1024 uplink)
read_slang rtl/lmt_pkg.sv rtl/lmt_code_params.sv --top lmt_code_params -G N_MAX=512
read_slang rtl/lmt_pkg.sv build/mutant-proofs/M36/lmt_code_params_mutant.sv --top lmt_code_params_mutant -G N_MAX=512
miter -equiv -flatten -make_assert lmt_code_params lmt_code_params_mutant miter
hierarchy -top miter
sat -verify -prove-asserts -show-ports miter
design -reset

read_slang rtl/lmt_pkg.sv rtl/lmt_code_params.sv --top lmt_code_params -G N_MAX=1024
read_slang rtl/lmt_pkg.sv build/mutant-proofs/M36/lmt_code_params_mutant.sv --top lmt_code_params_mutant -G N_MAX=1024
miter -equiv -flatten -make_assert lmt_code_params lmt_code_params_mutant miter
hierarchy -top miter
sat -verify -prove-asserts -show-ports miter
