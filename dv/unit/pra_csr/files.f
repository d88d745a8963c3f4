rtl/pra_pkg.sv
rtl/pra_job_check.sv
rtl/pra_jobq.sv
rtl/pra_csr.sv
dv/unit/pra_csr/tb_pra_csr.sv
dv/formal/sva/pra_jobq_sva.sv
dv/formal/sva/pra_jobq_bind.sv
