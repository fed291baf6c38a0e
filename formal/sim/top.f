-f dv/tb/tb.f
formal/qctx/tnv_qctx_ref_pkg.sv
formal/qctx/tnv_qctx_ref_step.sv
formal/qctx/tnv_qctx_ref.sv
formal/qctx/tnv_qctx_checker.sv
formal/qctx/tnv_qctx_pipe_checker.sv
formal/cpl/tnv_cpl_checker.sv
formal/sim/tb_top_checked.sv
