rtl/wh_pkg.sv
rtl/common/wh_ram_1rw.sv
rtl/common/wh_ram_1r1w.sv
rtl/ftq/wh_ftq_meta.sv
rtl/ftq/wh_ftq_pd_merge.sv
rtl/ftq/wh_ftq.sv
dv/unit/ftq/tb_ftq.sv
formal/sva/wh_ftq_sva.sv
