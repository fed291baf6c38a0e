-f rtl/tnv_common.f
rtl/cpl/tnv_cpl_coal.sv
rtl/cpl/tnv_cpl_msix.sv
dv/unit/coal/tb_coal.sv
