wh_pkg.sv
bpu/wh_bpu_pkg.sv
aligner/wh_aligner_pkg.sv
decoder/wh_decoder_pkg.sv
common/wh_ram_pkg.sv
uopc/wh_uop_cache_pkg.sv
common/wh_ram_tiles.sv
common/wh_ram_1rw.sv
common/wh_ram_1r1w.sv
common/wh_reset_sync.sv
bpu/wh_bpu_block_form.sv
bpu/wh_bpu_ubtb.sv
bpu/wh_bpu_region.sv
bpu/wh_bpu_btb.sv
bpu/wh_bpu_hist.sv
bpu/wh_bpu_train.sv
bpu/wh_bpu_fold.sv
bpu/wh_bpu_tage.sv
bpu/wh_bpu_table_bank.sv
bpu/wh_bpu_ittage.sv
bpu/wh_bpu_pred_train.sv
bpu/wh_bpu.sv
ras/wh_ras_shadow.sv
ras/wh_ras_view.sv
ras/wh_ras_walk.sv
ras/wh_ras_step.sv
ras/wh_ras.sv
ftq/wh_ftq_meta.sv
ftq/wh_ftq_pd_merge.sv
ftq/wh_ftq.sv
itlb/wh_itlb_port.sv
itlb/wh_itlb.sv
cgp/wh_cgp_pkg.sv
icache/wh_icache_pkg.sv
icache/wh_icache_plru.sv
icache/wh_icache_valid.sv
icache/wh_icache_tags.sv
icache/wh_icache_data.sv
icache/wh_icache_hit.sv
icache/wh_icache_err.sv
icache/wh_icache_axi.sv
icache/wh_icache_mshr.sv
icache/wh_icache_prefetch.sv
icache/wh_icache_front.sv
icache/wh_icache_f2.sv
icache/wh_icache.sv
cgp/wh_cgp_learn.sv
cgp/wh_cgp_trail.sv
cgp/wh_cgp_walk.sv
cgp/wh_cgp_throttle.sv
cgp/wh_cgp.sv
aligner/wh_aligner_predecode.sv
aligner/wh_aligner_compact.sv
aligner/wh_aligner.sv
decoder/wh_decoder_rvc.sv
decoder/wh_decoder_fp.sv
decoder/wh_decoder_lane.sv
decoder/wh_decoder_fuse.sv
decoder/wh_decoder.sv
uopc/wh_uop_cache_array.sv
uopc/wh_uop_cache_build.sv
uopc/wh_uop_cache_lookup.sv
uopc/wh_uop_cache_check.sv
uopc/wh_uop_cache_deliver.sv
uopc/wh_uop_cache.sv
uopq/wh_uop_queue.sv
recovery/wh_recovery.sv
regs/wh_regs_errlog.sv
regs/wh_regs_counters.sv
regs/wh_regs.sv
wh_ifu.sv
