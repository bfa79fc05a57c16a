rtl/wh_pkg.sv
rtl/aligner/wh_aligner_pkg.sv
rtl/aligner/wh_aligner_predecode.sv
rtl/aligner/wh_aligner_compact.sv
rtl/aligner/wh_aligner.sv
dv/unit/aligner/wh_aligner_tb_pkg.sv
dv/unit/aligner/tb_aligner.sv
