[options]
mode prove
depth 6

[engines]
smtbmc yices

[script]
read_slang tnv_pkg.sv tnv_ram_1r1w.sv tnv_fifo.sv tnv_cmd_tags.sv tnv_tags_formal.sv --top tnv_tags_formal
prep -top tnv_tags_formal

[files]
../../rtl/common/tnv_pkg.sv
../common/tnv_ram_1r1w.sv
../../rtl/common/tnv_fifo.sv
../../rtl/cmd/tnv_cmd_tags.sv
tnv_tags_formal.sv
