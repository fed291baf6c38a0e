-f rtl/tnv_common.f
rtl/fn/tnv_fn.sv
dv/unit/fn/tb_fn.sv
