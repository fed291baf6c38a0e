-f rtl/tnv_common.f
rtl/cmd/tnv_cmd_pkg.sv
rtl/cmd/tnv_cmd_tags.sv
rtl/cmd/tnv_cmd_refetch.sv
rtl/cmd/tnv_cmd_fetch.sv
rtl/cmd/tnv_cmd_decode.sv
rtl/cmd/tnv_cmd_admin_park.sv
rtl/cmd/tnv_cmd_admin_range.sv
rtl/cmd/tnv_cmd_admin.sv
rtl/cmd/tnv_cmd_event.sv
rtl/cmd/tnv_cmd_grant.sv
rtl/cmd/tnv_cmd_late.sv
rtl/cmd/tnv_cmd_fn_count.sv
rtl/cmd/tnv_cmd_last.sv
rtl/cmd/tnv_cmd_out.sv
rtl/cmd/tnv_cmd.sv
dv/unit/cmd/tb_cmd.sv
