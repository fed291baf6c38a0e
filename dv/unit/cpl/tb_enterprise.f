-f rtl/tnv_common.f
rtl/cpl/tnv_cpl_coal.sv
rtl/cpl/tnv_cpl_msix.sv
rtl/cpl/tnv_cpl.sv
dv/unit/cpl/tb_cpl_fn.sv
