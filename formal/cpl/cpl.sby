[tasks]
bmc plain
prove plain
cover plain
live fair
live_cover fair
lane slots
lane_cover slots
hold_cover hold

[options]
bmc: mode bmc
bmc: depth 12
prove: mode prove
prove: depth 4
cover: mode cover
cover: depth 14
live: mode prove
live: depth 2
live_cover: mode cover
live_cover: depth 16
lane: mode prove
lane: depth 2
lane_cover: mode cover
lane_cover: depth 12
hold_cover: mode cover
hold_cover: depth 24

[engines]
bmc: abc bmc3
prove: smtbmc bitwuzla
cover: smtbmc bitwuzla
live: smtbmc bitwuzla
live_cover: smtbmc bitwuzla
lane: smtbmc bitwuzla
lane_cover: smtbmc bitwuzla
hold_cover: smtbmc bitwuzla

[script]
plain: read_slang tnv_pkg.sv tnv_fn_pkg.sv tnv_rr_arb.sv tnv_ram_1r1w.sv tnv_ram_1rw.sv tnv_fifo.sv tnv_cpl_coal.sv tnv_cpl_msix.sv tnv_cpl.sv tnv_cpl_formal.sv --top tnv_cpl_formal
fair: read_slang tnv_pkg.sv tnv_fn_pkg.sv tnv_rr_arb.sv tnv_ram_1r1w.sv tnv_ram_1rw.sv tnv_fifo.sv tnv_cpl_coal.sv tnv_cpl_msix.sv tnv_cpl.sv tnv_cpl_formal.sv --top tnv_cpl_formal -G Live=1 -G Bound=61
hold: read_slang tnv_pkg.sv tnv_fn_pkg.sv tnv_rr_arb.sv tnv_ram_1r1w.sv tnv_ram_1rw.sv tnv_fifo.sv tnv_cpl_coal.sv tnv_cpl_msix.sv tnv_cpl.sv tnv_cpl_formal.sv --top tnv_cpl_formal -G Live=1 -G Bound=61 -G HoldCover=1
slots: read_slang tnv_pkg.sv tnv_fn_pkg.sv tnv_rr_arb.sv tnv_ram_1r1w.sv tnv_ram_1rw.sv tnv_fifo.sv tnv_cpl_coal.sv tnv_cpl_msix.sv tnv_cpl.sv tnv_cpl_formal.sv --top tnv_cpl_formal -G Live=1 -G Bound=61 -G Lane=1 -G LaneBound=186
prep -top tnv_cpl_formal
memory_map
opt -fast

[files]
../../rtl/common/tnv_pkg.sv
../../rtl/fn/tnv_fn_pkg.sv
../../rtl/common/tnv_rr_arb.sv
../common/tnv_ram_1r1w.sv
../../rtl/common/tnv_ram_1rw.sv
../../rtl/common/tnv_fifo.sv
../../rtl/cpl/tnv_cpl_coal.sv
../../rtl/cpl/tnv_cpl_msix.sv
../../rtl/cpl/tnv_cpl.sv
tnv_cpl_formal.sv
