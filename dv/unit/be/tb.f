-f rtl/tnv_common.f
rtl/be/tnv_be_queue.sv
rtl/be/tnv_be_fused.sv
rtl/be/tnv_be_out.sv
rtl/be/tnv_be_flush.sv
rtl/be/tnv_be_post.sv
rtl/be/tnv_be.sv
dv/unit/be/tb_be.sv
