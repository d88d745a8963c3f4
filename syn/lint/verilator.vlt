`verilator_config
// Package constants and helpers serve every unit, the models and the tops,
// so a build that leaves some of them unused is expected.
lint_off -rule UNUSEDPARAM -file "*pra_pkg.sv"
lint_off -rule UNUSEDSIGNAL -file "*pra_pkg.sv"
// Outputs left open at an instance are deliberate: ring pointers in the
// inline build, statistics the top does not use.
lint_off -rule PINCONNECTEMPTY
// Statistics kept for the testbench only.
lint_off -rule UNUSEDSIGNAL -file "*pra_inline.sv" -match "*engine_*"
lint_off -rule UNUSEDSIGNAL -file "*pra_inline.sv" -match "*rob_max_latency*"
lint_off -rule UNUSEDSIGNAL -file "*pra_lookaside.sv" -match "*engine_*"
lint_off -rule UNUSEDSIGNAL -file "*pra_lookaside.sv" -match "*rob_max_latency*"
// The DMA package helpers take whole pointers and entries.
lint_off -rule UNUSEDSIGNAL -file "*pra_dma_pkg.sv"
lint_off -rule UNUSEDPARAM -file "*pra_dma_pkg.sv"
// The lookaside core has no precoder, so nothing reads its factor ready.
lint_off -rule UNUSEDSIGNAL -file "*pra_core.sv" -match "*precode_fact_ready_i*"
