[tasks]
bmc

[options]
bmc: mode bmc
bmc: depth 8

[engines]
abc bmc3

[script]
read_slang -DSYNTHESIS --unroll-limit=100000 wh_pkg.sv wh_uop_cache_pkg.sv wh_uop_cache_build.sv wh_uop_cache_build_formal.sv --top wh_uop_cache_build_formal
prep -top wh_uop_cache_build_formal
memory_map

[files]
../../rtl/wh_pkg.sv
../../rtl/uopc/wh_uop_cache_pkg.sv
../../rtl/uopc/wh_uop_cache_build.sv
wh_uop_cache_build_formal.sv
