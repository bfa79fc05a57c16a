rtl/wh_pkg.sv
rtl/uopc/wh_uop_cache_pkg.sv
rtl/common/wh_ram_1r1w.sv
rtl/uopc/wh_uop_cache_array.sv
rtl/uopc/wh_uop_cache_build.sv
rtl/uopc/wh_uop_cache_lookup.sv
rtl/uopc/wh_uop_cache_check.sv
rtl/uopc/wh_uop_cache_deliver.sv
rtl/uopc/wh_uop_cache.sv
formal/sva/wh_uop_cache_sva.sv
dv/unit/uopc/tb_uop_cache.sv
