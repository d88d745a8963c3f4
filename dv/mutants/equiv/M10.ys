# ORIGINAL AND MUTANT
# Both copies are read at the full configuration. Every flip-flop, memory,
# RAM and MAC lane is cut into a current-state input and a next-state
# output, so the miter compares one step of the two copies from any common
# state. The flip-flops behind the reset muxes get names first, because
# expose skips a flip-flop whose output wire has none.
read_slang gold/rtl/pra_pkg.sv gold/rtl/pra_ram_1r1w.sv gold/rtl/pra_gram_lane.sv gold/rtl/pra_gram.sv --top pra_gram --keep-hierarchy
hierarchy -top pra_gram
blackbox pra_ram_1r1w* pra_gram_lane*
prep -top pra_gram
memory_map
opt_clean
async2sync
setattr -unset keep pra_gram
autoname pra_gram/t:$dff %co:+[Q]
expose -evert -evert-dff pra_gram
opt_clean
rename pra_gram gold
design -stash gold

read_slang gate/rtl/pra_pkg.sv gate/rtl/pra_ram_1r1w.sv gate/rtl/pra_gram_lane.sv gate/rtl/pra_gram.sv --top pra_gram --keep-hierarchy
hierarchy -top pra_gram
blackbox pra_ram_1r1w* pra_gram_lane*
prep -top pra_gram
memory_map
opt_clean
async2sync
setattr -unset keep pra_gram
autoname pra_gram/t:$dff %co:+[Q]
expose -evert -evert-dff pra_gram
opt_clean
rename pra_gram gate
design -stash gate

design -copy-from gold -as gold gold
design -copy-from gate -as gate gate

# No state may be left in either copy
select -assert-none gold/t:$*ff* gold/t:$mem* gold/t:pra_* gate/t:$*ff* gate/t:$mem* gate/t:pra_*

# EQUIVALENCE
# opt merges the logic that the two copies share, which leaves SAT the
# scaling logic of gram_d.
miter -equiv -flatten -make_outputs gold gate miter
hierarchy -top miter
opt -full
sat -verify -prove trigger 0 -timeout 1200 miter
