[gold]
read_slang gold/rtl/pra_pkg.sv gold/rtl/pra_llr_scale.sv --top pra_llr_scale
prep -top pra_llr_scale

[gate]
read_slang gate/rtl/pra_pkg.sv gate/rtl/pra_llr_scale.sv --top pra_llr_scale
prep -top pra_llr_scale

# Partitions with a multiplier go to the second strategy, because SAT does
# not finish on two copies of a multiplier and ABC merges them.
[strategy sat]
use sat
depth 2
timeout 3

[strategy pdr]
use sby
depth 2
engine abc pdr
