[tasks]
bmc
result
ctx
match
inflight
budget
pend
model
next
stage3
stage12
rest

[options]
bmc: mode bmc
bmc: depth 20
~bmc: mode prove
~bmc: depth 1

[engines]
inflight: smtbmc bitwuzla
~inflight: smtbmc yices

[script]
read_slang tnv_pkg.sv tnv_rr_arb.sv tnv_ram_1r1w.sv tnv_qctx_pkg.sv tnv_qctx_exec.sv tnv_qctx.sv tnv_qctx_ref_pkg.sv tnv_qctx_ref_step.sv tnv_qctx_ref.sv tnv_qctx_formal.sv --top tnv_qctx_formal -G NumSrc=2 -G BaseW=16
prep -top tnv_qctx_formal
# The tiny context RAMs prove faster as flops
memory_map
opt -fast
# Each task proves one group of properties by induction and assumes the
# others only of the cycle before, so that together the tasks prove them all
~bmc: chformal -lower
~bmc: select -set result t:$assert n:a_result_* n:a_post_room %u n:a_one_accept %u n:a_ready_has_valid %u n:a_rejected_doorbell %u %i
~bmc: select -set ctx t:$assert n:*a_sq_* n:*a_cq_* %u %i
~bmc: select -set match t:$assert n:g_match* %i
~bmc: select -set inflight t:$assert n:*s_inflight_reserved %i
~bmc: select -set budget t:$assert n:*s_budget_* n:*s_attached_users %u %i
~bmc: select -set pend t:$assert n:*s_pend_* %i
~bmc: select -set model t:$assert n:*s_model_* n:*s_sq_cq_range %u %i
~bmc: select -set next t:$assert n:*s_next_* %i
~bmc: select -set stage3 t:$assert n:s_s3* %i
~bmc: select -set stage12 t:$assert n:s_s1* n:s_s2* %u %i
~bmc: select -set rest t:$assert @result @ctx %u @match %u @inflight %u @budget %u @pend %u @model %u @next %u @stage3 %u @stage12 %u %d
result: select -set checked @result
ctx: select -set checked @ctx
match: select -set checked @match
inflight: select -set checked @inflight
budget: select -set checked @budget
pend: select -set checked @pend
model: select -set checked @model
next: select -set checked @next
stage3: select -set checked @stage3
stage12: select -set checked @stage12
rest: select -set checked @rest
~bmc: select -assert-min 1 @checked
~bmc: select -list @checked
~bmc: chformal -delay 1 t:$assert @checked %d
~bmc: chformal -assert2assume t:$assert @checked %d

[files]
../../rtl/common/tnv_pkg.sv
../../rtl/common/tnv_rr_arb.sv
../common/tnv_ram_1r1w.sv
../../rtl/qctx/tnv_qctx_pkg.sv
../../rtl/qctx/tnv_qctx_exec.sv
../../rtl/qctx/tnv_qctx.sv
tnv_qctx_ref_pkg.sv
tnv_qctx_ref_step.sv
tnv_qctx_ref.sv
tnv_qctx_formal.sv
