[tasks]
bmc
cover

[options]
bmc: mode bmc
bmc: depth 16
cover: mode cover
cover: depth 24

[engines]
smtbmc yices

[script]
read_slang -DSYNTHESIS wh_pkg.sv wh_ram_pkg.sv wh_ram_1rw.sv wh_cgp_pkg.sv wh_cgp_learn.sv wh_cgp_trail.sv wh_cgp_walk.sv wh_cgp_throttle.sv wh_cgp.sv wh_cgp_formal.sv --top wh_cgp_formal
prep -top wh_cgp_formal
memory_map

[files]
../../rtl/wh_pkg.sv
../../rtl/common/wh_ram_pkg.sv
../../rtl/common/wh_ram_1rw.sv
../../rtl/cgp/wh_cgp_pkg.sv
../../rtl/cgp/wh_cgp_learn.sv
../../rtl/cgp/wh_cgp_trail.sv
../../rtl/cgp/wh_cgp_walk.sv
../../rtl/cgp/wh_cgp_throttle.sv
../../rtl/cgp/wh_cgp.sv
wh_cgp_formal.sv
