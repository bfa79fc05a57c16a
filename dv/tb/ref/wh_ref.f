+incdir+dv/tb/ref
rtl/wh_pkg.sv
dv/tb/ref/wh_ref_pkg.sv
