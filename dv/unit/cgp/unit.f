rtl/wh_pkg.sv
rtl/common/wh_ram_1rw.sv
rtl/cgp/wh_cgp_pkg.sv
rtl/cgp/wh_cgp_learn.sv
rtl/cgp/wh_cgp_trail.sv
rtl/cgp/wh_cgp_walk.sv
rtl/cgp/wh_cgp_throttle.sv
rtl/cgp/wh_cgp.sv
formal/sva/wh_cgp_sva.sv
dv/unit/cgp/tb_cgp.sv
