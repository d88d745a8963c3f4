# ORIGINAL AND MUTANT
read_slang gold/rtl/pra_pkg.sv gold/rtl/pra_ram_1r1w.sv gold/rtl/pra_whiten_rr_arb.sv gold/rtl/pra_ctx_store.sv gate/dv/mutants/equiv/pra_ctx_store_slot_view.sv --top pra_ctx_store
prep -top pra_ctx_store
flatten
memory_map
opt_clean
rename pra_ctx_store gold
design -stash gold
read_slang gate/rtl/pra_pkg.sv gate/rtl/pra_ram_1r1w.sv gate/rtl/pra_whiten_rr_arb.sv gate/rtl/pra_ctx_store.sv gate/dv/mutants/equiv/pra_ctx_store_slot_view.sv --top pra_ctx_store
prep -top pra_ctx_store
flatten
memory_map
opt_clean
rename pra_ctx_store gate
design -stash gate
design -copy-from gold -as gold gold
design -copy-from gate -as gate gate

# EQUIVALENCE
# Every other output and every register is matched by name. The
# blacklisted wires carry the lowest free slot while no slot is free, where
# nothing but load_slot_o reads them.
async2sync
equiv_make -blacklist gate/dv/mutants/equiv/M42.blacklist gold gate equiv
hierarchy -top equiv
equiv_simple -seq 1
equiv_induct -seq 1
equiv_status -assert
