+define+TNV_ASAP7_MACROS
-f rtl/common/asap7/models.f
rtl/common/tnv_ram_1rw.sv
rtl/common/tnv_ram_1r1w.sv
dv/unit/ram_1rw/tb_ram_1rw.sv
