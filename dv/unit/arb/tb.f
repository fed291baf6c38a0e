-f rtl/tnv_common.f
rtl/arb/tnv_arb_pkg.sv
rtl/arb/tnv_arb_min.sv
rtl/arb/tnv_arb_reads.sv
rtl/arb/tnv_arb_pick.sv
rtl/arb/tnv_arb_sq.sv
rtl/arb/tnv_arb.sv
dv/unit/arb/tb_arb.sv
