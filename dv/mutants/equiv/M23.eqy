[gold]
read_slang gold/rtl/pra_pkg.sv gold/rtl/pra_chol_matrix.sv --top pra_chol_matrix -G Layers=1
prep -top pra_chol_matrix

[gate]
read_slang gate/rtl/pra_pkg.sv gate/rtl/pra_chol_matrix.sv --top pra_chol_matrix -G Layers=1
prep -top pra_chol_matrix

[strategy sat]
use sat
depth 2
