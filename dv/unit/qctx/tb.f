-f rtl/tnv_common.f
rtl/qctx/tnv_qctx_pkg.sv
rtl/qctx/tnv_qctx_exec.sv
rtl/qctx/tnv_qctx.sv
dv/unit/qctx/tb_qctx_ref.sv
dv/unit/qctx/tb_qctx.sv
