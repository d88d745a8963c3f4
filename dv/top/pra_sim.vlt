`verilator_config
// Statistics the harness reads directly
public_flat_rd -module "pra_inline" -var "engine_*"
public_flat_rd -module "pra_inline" -var "rob_max_latency"
// Context reads and vectors at each engine, for the factor dump
public_flat_rd -module "pra_engine" -var "ctx_*"
public_flat_rd -module "pra_engine" -var "vec_*"
// Record writes, for the latency bound
public_flat_rd -module "pra_engine" -var "llr_*"
public_flat_rd -module "pra_engine" -var "in_stages_o"
