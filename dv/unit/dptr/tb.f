-f rtl/tnv_common.f
rtl/dptr/tnv_dptr_pkg.sv
rtl/dptr/tnv_dptr_step.sv
rtl/dptr/tnv_dptr_chan.sv
rtl/dptr/tnv_dptr_defer.sv
rtl/dptr/tnv_dptr.sv
dv/unit/dptr/tb_dptr.sv
