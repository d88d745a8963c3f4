`verilator_config
// Statistics the harness reads by name. A netlist of the top keeps only the
// engine ports, so the engine counts are read there.
public_flat_rd -module "pra_inline" -var "rob_max_latency"
public_flat_rd -module "pra_engine" -var "vectors_o"
public_flat_rd -module "pra_engine" -var "survivors_o"
public_flat_rd -module "pra_engine" -var "examined_o"
public_flat_rd -module "pra_engine" -var "occupancy_o"
// Context reads and vectors at each engine, for the factor dump
public_flat_rd -module "pra_engine" -var "ctx_*"
public_flat_rd -module "pra_engine" -var "vec_*"
// Record writes, for the latency bound
public_flat_rd -module "pra_engine" -var "llr_*"
public_flat_rd -module "pra_engine" -var "in_stages_o"
