-f rtl/tnv_common.f
+incdir+dv/unit/rst
rtl/rst/tnv_rst_kill.sv
rtl/rst/tnv_rst.sv
dv/unit/rst/tb_rst.sv
