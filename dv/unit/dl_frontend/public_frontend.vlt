// Signals that the front-end test reads besides those of the top-level tests
`verilator_config

public_flat_rd -module "lmt_dl" -var "fe_core_job_valid"
public_flat_rd -module "lmt_dl" -var "core_fe_job_ready"
public_flat_rd -module "lmt_dl" -var "fe_core_job"
public_flat_rd -module "lmt_dl" -var "ctrl_disp_search_start"
public_flat_rd -module "lmt_dl" -var "core_fe_res_valid"
public_flat_rd -module "lmt_dl" -var "fe_core_res_ready"
public_flat_rd -module "lmt_dl" -var "core_fe_res_last"
