-f rtl/tnv_common.f
rtl/pi/tnv_pi_crc_pkg.sv
rtl/pi/tnv_pi_pkg.sv
rtl/pi/tnv_pi_split.sv
rtl/pi/tnv_pi_check.sv
rtl/pi/tnv_pi_pack.sv
rtl/pi/tnv_pi_merge.sv
rtl/pi/tnv_pi.sv
dv/unit/pi/tb_pi.sv
