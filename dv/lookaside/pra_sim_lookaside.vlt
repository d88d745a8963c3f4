`verilator_config
// Per-engine vector counts, read by name when the top has them
public_flat_rd -module "pra_lookaside" -var "engine_vectors"
// Vector handshakes and record writes, for the latency bounds
public_flat_rd -module "pra_engine" -var "vec_*"
public_flat_rd -module "pra_engine" -var "llr_*"
public_flat_rd -module "pra_engine" -var "in_stages_o"
