rtl/wh_pkg.sv
rtl/decoder/wh_decoder_pkg.sv
rtl/decoder/wh_decoder_rvc.sv
rtl/decoder/wh_decoder_fp.sv
rtl/decoder/wh_decoder_lane.sv
rtl/decoder/wh_decoder_fuse.sv
rtl/decoder/wh_decoder.sv
dv/unit/decoder/wh_decoder_ref_pkg.sv
dv/unit/decoder/tb_wh_decoder.sv
