# ORIGINAL AND MUTANT
read_slang gold/rtl/pra_pkg.sv gold/rtl/pra_extend_pkg.sv gold/rtl/pra_engine_pkg.sv gold/rtl/pra_stage_ctrl.sv gate/dv/mutants/equiv/pra_sort_cfg_assume.sv --top pra_stage_ctrl
prep -top pra_stage_ctrl
flatten
rename pra_stage_ctrl gold
design -stash gold
read_slang gate/rtl/pra_pkg.sv gate/rtl/pra_extend_pkg.sv gate/rtl/pra_engine_pkg.sv gate/rtl/pra_stage_ctrl.sv gate/dv/mutants/equiv/pra_sort_cfg_assume.sv --top pra_stage_ctrl
prep -top pra_stage_ctrl
flatten
rename pra_stage_ctrl gate
design -stash gate
design -copy-from gold -as gold gold
design -copy-from gate -as gate gate

# EQUIVALENCE
# Every output and register of the two copies is matched by name. The two
# blacklisted wires differ while no configuration is on offer, where nothing
# reads them.
async2sync
equiv_make -blacklist gate/dv/mutants/equiv/M25.blacklist gold gate equiv
hierarchy -top equiv
equiv_simple -seq 1
equiv_induct -set-assumes -seq 1
equiv_status -assert
