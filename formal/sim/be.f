-f dv/unit/be/tb.f
formal/be/tnv_be_checker.sv
formal/sim/tb_be_checked.sv
