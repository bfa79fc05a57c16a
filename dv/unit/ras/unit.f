rtl/wh_pkg.sv
rtl/common/wh_ram_1r1w.sv
rtl/ras/wh_ras_shadow.sv
rtl/ras/wh_ras_view.sv
rtl/ras/wh_ras_walk.sv
rtl/ras/wh_ras_step.sv
rtl/ras/wh_ras.sv
formal/sva/wh_ras_sva.sv
dv/unit/ras/tb_ras.sv
