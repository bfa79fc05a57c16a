rtl/wh_pkg.sv
rtl/regs/wh_regs_errlog.sv
rtl/regs/wh_regs_counters.sv
rtl/regs/wh_regs.sv
dv/unit/regs/tb_regs.sv
