[options]
mode prove
depth 5

[engines]
smtbmc bitwuzla

[script]
read_slang tnv_pkg.sv tnv_rr_arb.sv tnv_ram_1r1w.sv tnv_qctx_pkg.sv tnv_qctx_exec.sv tnv_qctx.sv tnv_qctx_ref.sv tnv_qctx_formal.sv --top tnv_qctx_formal -G NumSrc=2 -G BaseW=16
prep -top tnv_qctx_formal
# The tiny context RAMs prove faster as flops
memory_map
opt -fast

[files]
../../rtl/common/tnv_pkg.sv
../../rtl/common/tnv_rr_arb.sv
../common/tnv_ram_1r1w.sv
../../rtl/qctx/tnv_qctx_pkg.sv
../../rtl/qctx/tnv_qctx_exec.sv
../../rtl/qctx/tnv_qctx.sv
tnv_qctx_ref.sv
tnv_qctx_formal.sv
