[tasks]
bmc

[options]
bmc: mode bmc
bmc: depth 12

[engines]
smtbmc yices

[script]
read_slang -DSYNTHESIS --unroll-limit=100000 wh_pkg.sv wh_uop_cache_pkg.sv wh_ram_1r1w.sv wh_uop_cache_array.sv wh_uop_cache_build.sv wh_uop_cache_build_formal.sv --top wh_uop_cache_build_formal
prep -top wh_uop_cache_build_formal
memory_map

[files]
../../rtl/wh_pkg.sv
../../rtl/uopc/wh_uop_cache_pkg.sv
../../rtl/common/wh_ram_1r1w.sv
../../rtl/uopc/wh_uop_cache_array.sv
../../rtl/uopc/wh_uop_cache_build.sv
wh_uop_cache_build_formal.sv
