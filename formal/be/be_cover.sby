[options]
mode cover
depth 16

[engines]
smtbmc bitwuzla

[script]
read_slang tnv_pkg.sv tnv_ram_1r1w.sv tnv_fifo.sv tnv_skid.sv tnv_be_queue.sv tnv_be_fused.sv tnv_be_out.sv tnv_be_flush.sv tnv_be_post.sv tnv_be.sv tnv_be_formal.sv --top tnv_be_formal
prep -top tnv_be_formal

[files]
../../rtl/common/tnv_pkg.sv
../../rtl/common/tnv_ram_1r1w.sv
../../rtl/common/tnv_fifo.sv
../../rtl/common/tnv_skid.sv
../../rtl/be/tnv_be_queue.sv
../../rtl/be/tnv_be_fused.sv
../../rtl/be/tnv_be_out.sv
../../rtl/be/tnv_be_flush.sv
../../rtl/be/tnv_be_post.sv
../../rtl/be/tnv_be.sv
tnv_be_formal.sv
