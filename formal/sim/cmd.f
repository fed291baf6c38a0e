-f dv/unit/cmd/tb.f
formal/tags/tnv_tags_checker.sv
formal/sim/tb_cmd_checked.sv
