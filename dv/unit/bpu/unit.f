rtl/wh_pkg.sv
rtl/common/wh_ram_1rw.sv
rtl/bpu/wh_bpu_pkg.sv
rtl/bpu/wh_bpu_block_form.sv
rtl/bpu/wh_bpu_ubtb.sv
rtl/bpu/wh_bpu_region.sv
rtl/bpu/wh_bpu_btb.sv
rtl/bpu/wh_bpu_hist.sv
rtl/bpu/wh_bpu_train.sv
rtl/bpu/wh_bpu_fold.sv
rtl/bpu/wh_bpu_tage.sv
rtl/bpu/wh_bpu_table_bank.sv
rtl/bpu/wh_bpu_ittage.sv
rtl/bpu/wh_bpu_pred_train.sv
rtl/bpu/wh_bpu.sv
dv/unit/bpu/tb_bpu.sv
