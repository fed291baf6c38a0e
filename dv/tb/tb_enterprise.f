+define+TB_DUT=tnv_enterprise_top
+define+TB_ENTERPRISE
-f rtl/tnv_enterprise.f
+incdir+dv/tb
dv/tb/tb_clk_if.sv
dv/tb/tb_pkg.sv
dv/tb/tb_axil_master.sv
dv/tb/tb_host_mem.sv
dv/tb/tb_buf_mem.sv
dv/tb/tb_backend_port.sv
dv/tb/tb_top.sv
