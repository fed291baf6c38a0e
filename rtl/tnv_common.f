rtl/common/tnv_pkg.sv
rtl/fn/tnv_fn_pkg.sv
rtl/common/tnv_fifo.sv
rtl/common/tnv_skid.sv
rtl/common/tnv_rr_arb.sv
rtl/common/tnv_rst_sync.sv
rtl/common/tnv_ram_1rw.sv
rtl/common/tnv_ram_1r1w.sv
rtl/common/tnv_wlast_check.sv
