rtl/wh_pkg.sv
rtl/common/wh_ram_1r1w.sv
rtl/icache/wh_icache_pkg.sv
rtl/icache/wh_icache_tags.sv
rtl/icache/wh_icache_data.sv
rtl/icache/wh_icache_valid.sv
rtl/icache/wh_icache_plru.sv
rtl/icache/wh_icache_mshr.sv
rtl/icache/wh_icache_axi.sv
rtl/icache/wh_icache_prefetch.sv
rtl/icache/wh_icache_err.sv
rtl/icache/wh_icache_hit.sv
rtl/icache/wh_icache_front.sv
rtl/icache/wh_icache_f2.sv
rtl/icache/wh_icache.sv
dv/unit/icache/wh_icache_tb_pkg.sv
dv/unit/icache/tb_icache.sv
formal/sva/wh_icache_mshr_sva.sv
formal/sva/wh_icache_axi_id_sva.sv
