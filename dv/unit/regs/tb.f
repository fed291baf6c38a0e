-f rtl/tnv_common.f
rtl/regs/tnv_regs_seq.sv
rtl/regs/tnv_regs.sv
dv/unit/regs/tb_regs.sv
