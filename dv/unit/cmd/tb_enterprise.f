-f rtl/tnv_common.f
rtl/cmd/tnv_cmd_pkg.sv
rtl/cmd/tnv_cmd_admin_park.sv
rtl/cmd/tnv_cmd_admin_range.sv
rtl/cmd/tnv_cmd_admin.sv
dv/unit/cmd/tb_cmd_admin.sv
