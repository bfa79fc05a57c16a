[tasks]
prove

[options]
prove: mode prove
prove: depth 6

[engines]
smtbmc boolector

[script]
read_slang -DSYNTHESIS --unroll-limit=100000 wh_pkg.sv wh_uop_cache_pkg.sv wh_ram_1r1w.sv wh_uop_cache_array.sv wh_uop_cache_build.sv wh_uop_cache_lookup.sv wh_uop_cache_check.sv wh_uop_cache_deliver.sv wh_uop_cache.sv wh_uop_cache_formal.sv --top wh_uop_cache_formal
prep -top wh_uop_cache_formal
memory_map

[files]
../../rtl/wh_pkg.sv
../../rtl/uopc/wh_uop_cache_pkg.sv
../../rtl/common/wh_ram_1r1w.sv
../../rtl/uopc/wh_uop_cache_array.sv
../../rtl/uopc/wh_uop_cache_build.sv
../../rtl/uopc/wh_uop_cache_lookup.sv
../../rtl/uopc/wh_uop_cache_check.sv
../../rtl/uopc/wh_uop_cache_deliver.sv
../../rtl/uopc/wh_uop_cache.sv
wh_uop_cache_formal.sv
