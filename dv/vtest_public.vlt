`verilator_config
// Internal state that target tests sample for their figures
public_flat_rd -module "rk_client_wbuf" -var "valid_reg"
public_flat_rd -module "rk_client_mshr" -var "free_any"
public_flat_rd -module "rk_client_mshr" -var "parked_reg"
