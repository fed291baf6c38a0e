+define+TNV_BUILD_CLIENT
rtl/common/tnv_pkg.sv
rtl/fn/tnv_fn_pkg.sv
-f rtl/common/asap7/models.f
+incdir+dv/tb
dv/tb/tb_clk_if.sv
dv/tb/tb_pkg.sv
dv/tb/tb_axil_master.sv
dv/tb/tb_host_mem.sv
dv/tb/tb_buf_mem.sv
dv/tb/tb_backend_port.sv
dv/tb/tb_top.sv
dv/gate/tb_gate_known.sv
