`verilator_config
// Keep the engine scopes that the harness reads. With a netlist in the
// design, the engines were otherwise inlined.
no_inline -module "pra_engine"
