rtl/wh_pkg.sv
rtl/recovery/wh_recovery.sv
dv/unit/recovery/tb_recovery.sv
formal/sva/wh_recovery_sva.sv
