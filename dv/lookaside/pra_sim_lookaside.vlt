`verilator_config
// Per-engine vector counts, read by name when the top has them
public_flat_rd -module "pra_lookaside" -var "engine_vectors"
