rtl/pra_pkg.sv
rtl/pra_engine_pkg.sv
rtl/pra_extend_pkg.sv
rtl/pra_event_queue.sv
dv/unit/pra_event_queue/tb_pra_event_queue.sv
