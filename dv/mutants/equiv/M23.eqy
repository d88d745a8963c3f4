[gold]
read_slang gold/rtl/pra_chol_pkg.sv gold/dv/mutants/equiv/pra_chol_sat_view.sv --top pra_chol_sat_view
prep -top pra_chol_sat_view

[gate]
read_slang gate/rtl/pra_chol_pkg.sv gold/dv/mutants/equiv/pra_chol_sat_view.sv --top pra_chol_sat_view
prep -top pra_chol_sat_view

[strategy sat]
use sat
depth 1
