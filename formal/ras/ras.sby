[tasks]
bmc
walk
cover

[options]
bmc: mode bmc
bmc: depth 8
walk: mode bmc
walk: depth 7
cover: mode cover
cover: depth 8

[engines]
smtbmc bitwuzla

[script]
~walk: read_slang -DSYNTHESIS wh_pkg.sv wh_ram_1r1w.sv wh_ras_shadow.sv wh_ras_view.sv wh_ras_walk.sv wh_ras_step.sv wh_ras.sv wh_ras_formal.sv --top wh_ras_formal
walk: read_slang -DSYNTHESIS -DFORMAL_WALK wh_pkg.sv wh_ram_1r1w.sv wh_ras_shadow.sv wh_ras_view.sv wh_ras_walk.sv wh_ras_step.sv wh_ras.sv wh_ras_formal.sv --top wh_ras_formal
prep -top wh_ras_formal
memory_map

[files]
../../rtl/wh_pkg.sv
../../rtl/common/wh_ram_1r1w.sv
../../rtl/ras/wh_ras_shadow.sv
../../rtl/ras/wh_ras_view.sv
../../rtl/ras/wh_ras_walk.sv
../../rtl/ras/wh_ras_step.sv
../../rtl/ras/wh_ras.sv
wh_ras_formal.sv
