`verilator_config
// Per-engine statistics, read at the engine ports, which a netlist of the
// top keeps as well
public_flat_rd -module "pra_engine" -var "vectors_o"
public_flat_rd -module "pra_engine" -var "survivors_o"
public_flat_rd -module "pra_engine" -var "examined_o"
public_flat_rd -module "pra_engine" -var "occupancy_o"
// Vector handshakes, context reads and record writes, for the latency bounds
public_flat_rd -module "pra_engine" -var "vec_*"
public_flat_rd -module "pra_engine" -var "ctx_*"
public_flat_rd -module "pra_engine" -var "llr_*"
public_flat_rd -module "pra_engine" -var "in_stages_o"
