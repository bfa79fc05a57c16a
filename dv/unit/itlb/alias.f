+incdir+dv/unit/itlb
rtl/wh_pkg.sv
rtl/itlb/wh_itlb_port.sv
rtl/itlb/wh_itlb.sv
dv/unit/itlb/tb_itlb_alias.sv
formal/sva/wh_itlb_sva.sv
