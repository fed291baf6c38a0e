+define+TB_DUT=tb_selftest_dut
rtl/common/tnv_pkg.sv
+incdir+dv/tb
dv/tb/selftest/tb_selftest_dut.sv
dv/tb/tb_clk_if.sv
dv/tb/tb_pkg.sv
dv/tb/tb_axil_master.sv
dv/tb/tb_host_mem.sv
dv/tb/tb_buf_mem.sv
dv/tb/tb_backend_port.sv
dv/tb/tb_top.sv
