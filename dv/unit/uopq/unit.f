rtl/wh_pkg.sv
rtl/uopq/wh_uop_queue.sv
dv/unit/uopq/tb_uop_queue.sv
formal/sva/wh_uop_queue_sva.sv
